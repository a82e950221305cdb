// Formal harness of the mrd_nco sideband: every word leaves once, LAT_NCO
// cycles on, and every new frequency flags the block where it starts with its
// step per block
module fv_mrd_nco_side
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
#(
    parameter int unsigned PARALLEL = 16
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input mrd_side_t                i_side,
    input mrd_nco_cfg_t             i_cfg,
    input logic                     i_cfg_wr,
    input logic                     i_fest_valid,
    input logic signed  [NCO_W-1:0] i_fest_freq,
    input logic                     i_restart
);

  // Latency from doc/architecture.rst, and the block grid counted at the
  // carrier-recovery input, which is the NCO output
  localparam int unsigned LAT = 4;
  localparam int unsigned WPB = (PARALLEL < 64) ? 64 / PARALLEL : 1;
  localparam int unsigned BLOCKS = (PARALLEL > 64) ? 2 : 1;

  mrd_side_t side;

  mrd_nco u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_side      (i_side),
      .i_x         ('0),
      .i_y         ('0),
      .i_cfg       (i_cfg),
      .i_cfg_wr    (i_cfg_wr),
      .i_fest_valid(i_fest_valid),
      .i_fest_freq (i_fest_freq),
      .i_restart   (i_restart),
      .o_x         (),
      .o_y         (),
      .o_side      (side),
      .o_freq      ()
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Events: in manual mode a register write, otherwise an accepted estimate
  // or a restart (forced), and the frequency last given
  logic forced;
  logic written;
  logic signed [NCO_W-1:0] given;
  logic signed [NCO_W-1:0] given_r;

  always_comb begin
    forced  = 1'b0;
    written = 1'b0;
    given   = given_r;
    if (i_cfg.manual) begin
      written = i_cfg_wr;
      if (i_cfg_wr) given = i_cfg.freq;
    end else if (i_restart) begin
      forced = 1'b1;
      given  = '0;
    end else if (i_fest_valid) begin
      forced = 1'b1;
      given  = i_fest_freq;
    end
  end

  // Events reach the first block start after the word that is on the NCO
  // input LAT cycles later. Below 128 the events of one block start form a
  // group, closed at the last word position of a block, and the group flags
  // when it has a forced event or leaves a frequency other than the one of the
  // block before. The flag leaves 2 * LAT + 1 cycles after the group closes,
  // and at 128 on the second block of the word 2 * LAT cycles after the event.
  localparam int unsigned DELAY = (BLOCKS > 1) ? 2 * LAT : 2 * LAT + 1;

  logic [1:0] pos_r;
  logic forced_r;
  logic signed [NCO_W-1:0] block_r;
  logic close;
  logic changed;
  logic changed_r;
  logic group_flag;
  logic [DELAY-1:0] flag_r;

  assign close = (pos_r == 2'(WPB - 1));

  // Writes of the group
  // We compare the frequency of each write with the block before and hold the
  // result. Without a forced event the frequency given moves only on a write,
  // so this equals a comparison at the close. PDR needs the held bit, because
  // two frequency registers that differ have no short clause form.
  assign changed = written ? given != block_r : changed_r;
  assign group_flag = forced || forced_r || changed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      given_r <= i_cfg.manual ? i_cfg.freq : '0;
      block_r <= i_cfg.manual ? i_cfg.freq : '0;
      pos_r <= 2'(4 % WPB);
      forced_r <= 1'b0;
      changed_r <= 1'b0;
    end else begin
      given_r <= given;
      pos_r <= close ? '0 : pos_r + 1'b1;
      forced_r <= !close && (forced || forced_r);
      changed_r <= !close && changed;
      if (close) block_r <= given;
    end
  end

  // Reference: the sideband LAT cycles back, and the flags due
  // A flagged group carries its new and old frequency and forms its step LAT
  // cycles before the flag leaves, where the design forms it. The result is
  // the same as forming it at the close, but PDR then needs only equalities
  // of frequencies and not of rounded differences.
  localparam int unsigned STEP_AT = DELAY - LAT;

  mrd_side_t [LAT-1:0] side_r;
  logic [STEP_AT-1:0][NCO_W-1:0] new_r;
  logic [STEP_AT-1:0][NCO_W-1:0] old_r;
  logic signed [NCO_W-1:0] new_due;
  logic signed [NCO_W-1:0] old_due;
  logic signed [NCO_W+1:0] change;
  logic signed [LAT-1:0][13:0] step_r;
  logic [LAT-1:0] far_r;

  assign new_due = new_r[STEP_AT-1];
  assign old_due = old_r[STEP_AT-1];
  assign change  = ((NCO_W + 2)'(new_due) - (NCO_W + 2)'(old_due) + 2) >>> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
      flag_r <= '0;
      new_r  <= '0;
      old_r  <= '0;
      step_r <= '0;
      far_r  <= '0;
    end else begin
      side_r <= {side_r[LAT-2:0], i_side};
      flag_r <= {flag_r[DELAY-2:0], close && group_flag};
      new_r  <= {new_r[STEP_AT-2:0], (close && group_flag) ? given : '0};
      old_r  <= {old_r[STEP_AT-2:0], (close && group_flag) ? block_r : '0};
      step_r <= {step_r[LAT-2:0], flag_r[STEP_AT-1] ? 14'(change) : 14'd0};
      far_r  <= {far_r[LAT-2:0], flag_r[STEP_AT-1] && (change < -8192 || change > 8191)};
    end
  end

  logic [BLOCKS_MAX-1:0] flag;

  always_comb begin
    flag = '0;
    flag[BLOCKS-1] = flag_r[DELAY-1];
  end

  // Checks
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= started_r;

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      f_valid : assert (side.valid == side_r[LAT-1].valid);
      f_first : assert (side.first == side_r[LAT-1].first);
      f_commit :
      assert (side.commit == side_r[LAT-1].commit && side.commit_slot == side_r[LAT-1].commit_slot);
      f_freq_new : assert (side.freq_new == flag);
      f_freq_step : assert (side.freq_step == step_r[LAT-1] && side.freq_far == far_r[LAT-1]);
    end
  end

endmodule
