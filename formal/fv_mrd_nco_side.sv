// Formal harness of the mrd_nco sideband: every word leaves once, LAT_NCO
// cycles on, and every new frequency flags the block where it starts
module fv_mrd_nco_side
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
#(
    parameter int unsigned PARALLEL = 16
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input mrd_side_t                 i_side,
    input mrd_nco_cfg_t              i_cfg,
    input logic                      i_cfg_wr,
    input logic                      i_fest_valid,
    input logic signed  [NCO_W-1:0]  i_fest_freq,
    input logic                      i_restart
);

  // Latency from doc/architecture.rst, and the block grid counted at the
  // carrier-recovery input, which is the NCO output
  localparam int unsigned LAT = 4;
  localparam int unsigned WPB = (PARALLEL < 64) ? 64 / PARALLEL : 1;
  localparam int unsigned BLOCKS = (PARALLEL > 64) ? 2 : 1;
  localparam int unsigned EVENTS = 2 * LAT + WPB;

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

  // A new frequency: in manual mode a register write that differs from the
  // last frequency given, otherwise an accepted estimate or a restart
  logic new_freq;
  logic signed [NCO_W-1:0] given;
  logic signed [NCO_W-1:0] given_r;

  always_comb begin
    new_freq = 1'b0;
    given = given_r;
    if (i_cfg.manual) begin
      new_freq = i_cfg_wr && (i_cfg.freq != given_r);
      if (i_cfg_wr) given = i_cfg.freq;
    end else if (i_restart) begin
      new_freq = 1'b1;
      given = '0;
    end else if (i_fest_valid) begin
      new_freq = 1'b1;
      given = i_fest_freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) given_r <= i_cfg.manual ? i_cfg.freq : '0;
    else given_r <= given;
  end

  // Reference: the sideband LAT cycles back, new frequencies up to EVENTS
  // cycles back, and the word of the block at the output
  mrd_side_t [LAT-1:0] side_r;
  logic [EVENTS-1:0] new_r;
  logic [1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
      new_r  <= '0;
      word_r <= '0;
    end else begin
      side_r <= {side_r[LAT-2:0], i_side};
      new_r  <= {new_r[EVENTS-2:0], new_freq};
      word_r <= (word_r + 1'b1) & 2'(WPB - 1);
    end
  end

  // A new frequency applies to the first block that starts after the word
  // that is on the NCO input LAT cycles later. At 128 that is the second
  // block of that word, which leaves 2 * LAT cycles after the event. Below
  // 128 it is the next word on the block grid, 2 * LAT + 1 to 2 * LAT + WPB
  // cycles after the event, and several events in that window share a flag.
  logic [BLOCKS_MAX-1:0] flag;

  always_comb begin
    flag = '0;
    if (BLOCKS > 1) flag[1] = new_r[2*LAT-1];
    else flag[0] = (word_r == '0) && (new_r[EVENTS-1:2*LAT] != '0);
  end

  // Checks
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= started_r;

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      f_valid : assert (side.valid == side_r[LAT-1].valid);
      f_first : assert (side.first == side_r[LAT-1].first);
      f_commit :
      assert (side.commit == side_r[LAT-1].commit &&
          side.commit_slot == side_r[LAT-1].commit_slot);
      f_freq_new : assert (side.freq_new == flag);
    end
  end

endmodule
