// Carrier NCO. Both polarizations are turned back by a phase that advances by
// the frequency in force at every symbol, valid or not, counted from reset.
// A new frequency from the estimator, or a register write that changes the
// frequency last planned, starts at a block boundary, and that block is
// flagged in the sideband. A restart sets the estimator's frequency back to
// zero in the same way.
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

  always_comb begin
    side_nxt          = i_side;
    side_nxt.freq_new = cur_new;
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
  // verilog_format: on

`ifndef SYNTHESIS
  // No valid word within LAT_NCO cycles of reset, and every new frequency
  // flagged on the first block that starts after the word on i_x LAT_NCO
  // cycles after it: the second block of that word at 128, otherwise the next
  // block on the grid counted at the carrier-recovery input from reset
  localparam int unsigned WORDS_PER_BLOCK = words_per_block(PARALLEL);
  localparam int unsigned FLAG_SPAN = 2 * LAT_NCO + WORDS_PER_BLOCK;

  logic                                sva_new;
  logic signed [            NCO_W-1:0] sva_freq;
  logic signed [            NCO_W-1:0] sva_freq_r;
  logic        [        FLAG_SPAN-1:0] sva_new_r;
  logic        [                  1:0] sva_word_r;
  logic        [$clog2(LAT_NCO+1)-1:0] sva_since_r;
  logic        [       BLOCKS_MAX-1:0] sva_flag;

  // A manual write is new only when it differs from the last frequency given
  always_comb begin
    sva_new  = 1'b0;
    sva_freq = sva_freq_r;
    if (i_cfg.manual) begin
      sva_new  = i_cfg_wr && (i_cfg.freq != sva_freq_r);
      sva_freq = i_cfg_wr ? i_cfg.freq : sva_freq_r;
    end else if (i_restart) begin
      sva_new  = 1'b1;
      sva_freq = '0;
    end else if (i_fest_valid) begin
      sva_new  = 1'b1;
      sva_freq = i_fest_freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_freq_r  <= i_cfg.manual ? i_cfg.freq : '0;
      sva_new_r   <= '0;
      sva_word_r  <= '0;
      sva_since_r <= '0;
    end else begin
      sva_freq_r <= sva_freq;
      sva_new_r  <= {sva_new_r[FLAG_SPAN-2:0], sva_new};
      sva_word_r <= (sva_word_r + 1'b1) & 2'(WORDS_PER_BLOCK - 1);
      if (32'(sva_since_r) < LAT_NCO) sva_since_r <= sva_since_r + 1'b1;
    end
  end

  always_comb begin
    sva_flag = '0;
    if (BLOCKS > 1) sva_flag[1] = sva_new_r[2*LAT_NCO-1];
    else sva_flag[0] = (sva_word_r == '0) && (sva_new_r[FLAG_SPAN-1:2*LAT_NCO] != '0);
  end

  a_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(sva_since_r) < LAT_NCO) |-> (o_side == '0))
  else $error("mrd_nco: sideband out within LAT_NCO of reset");

  a_flag_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.freq_new == sva_flag)
  else $error("mrd_nco: new-frequency flag %b where %b was due", o_side.freq_new, sva_flag);
`endif

  // Cover points
  c_new_frequency :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid && (|o_side.freq_new));

endmodule
