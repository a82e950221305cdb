// Carrier NCO. Both polarizations are turned back by a phase that advances by
// the frequency in force at every symbol, valid or not, counted from reset.
// A new frequency from the estimator, or a register write that changes the
// frequency last planned, starts at a block boundary, and that block is
// flagged in the sideband together with the change of rotation per block it
// makes. A restart sets the estimator's frequency back to zero in the same way.
module mrd_nco
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  mrd_side_t                   i_side,
    input  mrd_sym_t     [PARALLEL-1:0] i_x,
    input  mrd_sym_t     [PARALLEL-1:0] i_y,
    input  mrd_nco_cfg_t                i_cfg,
    input  logic                        i_cfg_wr,
    input  logic                        i_fest_valid,
    input  logic signed  [   NCO_W-1:0] i_fest_freq,
    input  logic                        i_restart,
    output mrd_sym_t     [PARALLEL-1:0] o_x,
    output mrd_sym_t     [PARALLEL-1:0] o_y,
    output mrd_side_t                   o_side,
    // Frequency of the last symbol of the word on o_x
    output logic signed  [   NCO_W-1:0] o_freq
);

  localparam int unsigned BLOCKS = blocks_per_word(PARALLEL);

  // Frequency plan
  logic signed [NCO_W-1:0] next_freq;
  logic [BLOCKS_MAX-1:0] next_new;
  logic signed [NCO_W-1:0] cur_freq;
  logic [BLOCKS_MAX-1:0] cur_new;

  mrd_nco_sched #(
      .PARALLEL(PARALLEL)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_cfg_wr    (i_cfg_wr),
      .i_fest_valid(i_fest_valid),
      .i_fest_freq (i_fest_freq),
      .i_restart   (i_restart),
      .o_next_freq (next_freq),
      .o_next_new  (next_new),
      .o_cur_freq  (cur_freq),
      .o_cur_new   (cur_new)
  );

  // Phase ramp, stage 0
  logic [PARALLEL-1:0][TRIG_ADDR_W-1:0] idx;

  mrd_nco_ramp #(
      .PARALLEL(PARALLEL)
  ) u_ramp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_next_freq(next_freq),
      .i_next_load(next_new[BLOCKS-1]),
      .i_cur_freq (cur_freq),
      .o_idx      (idx)
  );

  // Symbols, stage 0
  mrd_sym_t [PARALLEL-1:0] x_r;
  mrd_sym_t [PARALLEL-1:0] y_r;

  always_ff @(posedge i_clk) begin
    x_r <= i_x;
    y_r <= i_y;
  end

  // Derotation, stages 1 to 3
  for (genvar k = 0; k < PARALLEL; k++) begin : g_rot
    mrd_nco_rot u_rot (
        .i_clk(i_clk),
        .i_idx(idx[k]),
        .i_x  (x_r[k]),
        .i_y  (y_r[k]),
        .o_x  (o_x[k]),
        .o_y  (o_y[k])
    );
  end

  // Sideband and frequency report
  mrd_side_t side_nxt;
  mrd_side_t side_r[LAT_NCO];
  logic signed [NCO_W-1:0] freq_r[LAT_NCO];

  // Step per block
  // freq_r[0] holds the frequency of the word before, which is also the one of
  // the block before a flagged block at every PARALLEL.
  localparam int unsigned STEP_W = $bits(side_nxt.freq_step);
  localparam int signed STEP_MAX = 2 ** (STEP_W - 1) - 1;
  localparam int signed STEP_MIN = -(2 ** (STEP_W - 1));

  logic signed [NCO_W+1:0] change_sum;
  logic signed [NCO_W-1:0] block_change;
  logic                    change_far;

  assign change_sum   = (NCO_W + 2)'(cur_freq) - (NCO_W + 2)'(freq_r[0]) + (NCO_W + 2)'(2);
  assign block_change = NCO_W'(change_sum >>> 2);
  assign change_far   = (block_change > NCO_W'(STEP_MAX)) || (block_change < NCO_W'(STEP_MIN));

  always_comb begin
    side_nxt           = i_side;
    side_nxt.freq_new  = cur_new;
    side_nxt.freq_step = (|cur_new) ? block_change[STEP_W-1:0] : '0;
    side_nxt.freq_far  = (|cur_new) && change_far;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LAT_NCO; i++) begin
        side_r[i] <= '0;
        freq_r[i] <= cur_freq;
      end
    end else begin
      side_r[0] <= side_nxt;
      freq_r[0] <= cur_freq;
      for (int i = 1; i < LAT_NCO; i++) begin
        side_r[i] <= side_r[i-1];
        freq_r[i] <= freq_r[i-1];
      end
    end
  end

  assign o_side = side_r[LAT_NCO-1];
  assign o_freq = freq_r[LAT_NCO-1];

  // Assertions
  // verilog_format: off
  a_tag_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_side.freq_new & ~BLOCKS_MAX'(1 << (BLOCKS - 1))) == '0);

  a_side_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* LAT_NCO + 1] |->
          o_side.valid == $past(i_side.valid, LAT_NCO) &&
          o_side.first == $past(i_side.first, LAT_NCO) &&
          o_side.commit == $past(i_side.commit, LAT_NCO) &&
          o_side.commit_slot == $past(i_side.commit_slot, LAT_NCO));

  a_freq_on_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $changed(o_freq) |-> |o_side.freq_new);

  a_step_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_side.freq_new == '0 |-> o_side.freq_step == '0 && !o_side.freq_far);

  // o_freq of the word before is the frequency of the block before the flag
  a_step_follows_freq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (|o_side.freq_new) |->
          o_side.freq_step == STEP_W'((32'(o_freq) - 32'($past(o_freq)) + 2) >>> 2) &&
          o_side.freq_far == (((32'(o_freq) - 32'($past(o_freq)) + 2) >>> 2) > STEP_MAX ||
                              ((32'(o_freq) - 32'($past(o_freq)) + 2) >>> 2) < STEP_MIN));
  // verilog_format: on

`ifndef SYNTHESIS
  // Shadow of the flag rule. Events are grouped by the block start they reach
  // on the grid of the look-ahead word, which is reset-aligned like the
  // carrier-recovery input. A group flags its block when it holds an estimate
  // or a restart, or when the writes in it leave a frequency other than the one
  // of the block before. The flag leaves LAT_NCO cycles after its word enters.
  localparam int unsigned WORDS_PER_BLOCK = words_per_block(PARALLEL);
  localparam int unsigned FLAG_DELAY = (BLOCKS > 1) ? 2 * LAT_NCO : 2 * LAT_NCO + 1;

  typedef struct packed {
    logic                     flag;
    logic signed [STEP_W-1:0] step;
    logic                     far_step;
  } sva_flag_t;

  logic                                sva_forced;
  logic                                sva_written;
  logic signed [            NCO_W-1:0] sva_given;
  logic                                sva_close;
  logic                                sva_group_flag;
  logic signed [                 31:0] sva_change;
  logic signed [            NCO_W-1:0] sva_given_r;
  logic signed [            NCO_W-1:0] sva_block_r;
  logic                                sva_forced_r;
  logic                                sva_written_r;
  logic        [                  1:0] sva_pos_r;
  sva_flag_t                           sva_line_r     [FLAG_DELAY];
  sva_flag_t                           sva_due;
  logic        [$clog2(LAT_NCO+1)-1:0] sva_since_r;
  logic        [       BLOCKS_MAX-1:0] sva_flag;

  // Events of this cycle
  always_comb begin
    sva_forced  = 1'b0;
    sva_written = 1'b0;
    sva_given   = sva_given_r;
    if (i_cfg.manual) begin
      sva_written = i_cfg_wr;
      sva_given   = i_cfg_wr ? i_cfg.freq : sva_given_r;
    end else if (i_restart) begin
      sva_forced = 1'b1;
      sva_given  = '0;
    end else if (i_fest_valid) begin
      sva_forced = 1'b1;
      sva_given  = i_fest_freq;
    end
  end

  // Group of the block start ahead
  assign sva_close = (32'(sva_pos_r) == WORDS_PER_BLOCK - 1);
  assign sva_group_flag = sva_forced || sva_forced_r ||
      ((sva_written || sva_written_r) && (sva_given != sva_block_r));
  assign sva_change = (32'(sva_given) - 32'(sva_block_r) + 2) >>> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_given_r   <= i_cfg.manual ? i_cfg.freq : '0;
      sva_block_r   <= i_cfg.manual ? i_cfg.freq : '0;
      sva_forced_r  <= 1'b0;
      sva_written_r <= 1'b0;
      sva_pos_r     <= 2'(NCO_APPLY_DELAY % WORDS_PER_BLOCK);
      sva_since_r   <= '0;
      for (int i = 0; i < FLAG_DELAY; i++) sva_line_r[i] <= '0;
    end else begin
      sva_given_r   <= sva_given;
      sva_forced_r  <= sva_close ? 1'b0 : sva_forced || sva_forced_r;
      sva_written_r <= sva_close ? 1'b0 : sva_written || sva_written_r;
      sva_pos_r     <= sva_close ? '0 : sva_pos_r + 1'b1;
      if (sva_close) sva_block_r <= sva_given;
      sva_line_r[0] <= '0;
      if (sva_close && sva_group_flag) begin
        sva_line_r[0] <= '{
            flag: 1'b1,
            step: STEP_W'(sva_change),
            far_step: (sva_change > STEP_MAX) || (sva_change < STEP_MIN)
        };
      end
      for (int i = 1; i < FLAG_DELAY; i++) sva_line_r[i] <= sva_line_r[i-1];
      if (32'(sva_since_r) < LAT_NCO) sva_since_r <= sva_since_r + 1'b1;
    end
  end

  assign sva_due = sva_line_r[FLAG_DELAY-1];

  always_comb begin
    sva_flag = '0;
    sva_flag[BLOCKS-1] = sva_due.flag;
  end

  a_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(sva_since_r) < LAT_NCO) |-> (o_side == '0))
  else $error("mrd_nco: sideband out within LAT_NCO of reset");

  a_flag_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.freq_new == sva_flag)
  else $error("mrd_nco: new-frequency flag %b where %b was due", o_side.freq_new, sva_flag);

  a_step_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_side.freq_step == sva_due.step && o_side.freq_far == sva_due.far_step)
  else
    $error(
        "mrd_nco: step %0d far %b where %0d %b was due",
        o_side.freq_step,
        o_side.freq_far,
        sva_due.step,
        sva_due.far_step
    );
`endif

  // Cover points
  c_new_frequency :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid && (|o_side.freq_new));

endmodule
