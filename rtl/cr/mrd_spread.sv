// Spread and direction estimator of the carrier recovery
//
// Every block gives a spread sample and up to two direction samples per
// polarization, which update running sums, a fill count and a vote. The mean
// (c, s) vector of the window is turned into a tracking spread and a deadzoned
// spread. A register chain pads both to LAT_SBPS so that they leave together
// with the SBPS angle of the same block.
module mrd_spread
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  mrd_side_t                               i_side,
    input  mrd_cr_cfg_t [     BPW-1:0]              i_blk_cfg,
    input  mrd_sym_t    [PARALLEL-1:0]              i_x,
    input  mrd_sym_t    [PARALLEL-1:0]              i_y,
    input  logic                                    i_restart,
    output logic        [     BPW-1:0]              o_blk,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_theta_x,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_theta_y,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_track_x,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_track_y
);

  localparam int unsigned CAND = 3 * RING_L_MAX;
  localparam int unsigned POLS = 2;
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned RING_W = $bits(CR_CFG_DEFAULT.ring_l);
  localparam int unsigned AVG_W = $bits(CR_CFG_DEFAULT.avg_log2);
  localparam int unsigned DEADZONE_W = $bits(CR_CFG_DEFAULT.deadzone);

  // Stage of each result, counted from the block's last word
  localparam int unsigned LAUNCH_AT = 1;
  localparam int unsigned SAMPLE_AT = LAUNCH_AT + 9;
  localparam int unsigned AVG_AT = SAMPLE_AT + 2;
  localparam int unsigned THETA_AT = AVG_AT + 10;
  localparam int unsigned PAD = LAT_SBPS - THETA_AT;

  // Block launch
  logic                                  tick;
  logic        [BPW-1:0]                 valid;
  logic        [BPW-1:0]                 clear;
  logic                                  restart;
  mrd_format_e [BPW-1:0]                 format;
  logic        [BPW-1:0][    RING_W-1:0] ring_l;
  logic        [BPW-1:0][     AVG_W-1:0] avg_log2;
  logic        [BPW-1:0][DEADZONE_W-1:0] deadzone;
  mrd_sym_t    [BPW-1:0][      CAND-1:0] cand_x;
  mrd_sym_t    [BPW-1:0][      CAND-1:0] cand_y;

  mrd_spread_gather #(
      .PARALLEL(PARALLEL)
  ) u_gather (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_side    (i_side),
      .i_blk_cfg (i_blk_cfg),
      .i_x       (i_x),
      .i_y       (i_y),
      .i_restart (i_restart),
      .o_tick    (tick),
      .o_valid   (valid),
      .o_clear   (clear),
      .o_restart (restart),
      .o_format  (format),
      .o_ring_l  (ring_l),
      .o_avg_log2(avg_log2),
      .o_deadzone(deadzone),
      .o_cand_x  (cand_x),
      .o_cand_y  (cand_y)
  );

  // Block controls alongside the datapath, indexed by stage
  logic                           tick_r    [ LAT_SBPS:LAUNCH_AT+1];
  logic [BPW-1:0]                 clear_r   [SAMPLE_AT:LAUNCH_AT+1];
  logic                           restart_r [SAMPLE_AT:LAUNCH_AT+1];
  logic [BPW-1:0][     AVG_W-1:0] avg_log2_r[SAMPLE_AT:LAUNCH_AT+1];
  logic [BPW-1:0][DEADZONE_W-1:0] deadzone_r[   AVG_AT:LAUNCH_AT+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = LAUNCH_AT + 1; s <= int'(LAT_SBPS); s++) tick_r[s] <= 1'b0;
    end else begin
      tick_r[LAUNCH_AT+1] <= tick;
      for (int s = LAUNCH_AT + 2; s <= int'(LAT_SBPS); s++) tick_r[s] <= tick_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    clear_r[LAUNCH_AT+1]    <= clear;
    restart_r[LAUNCH_AT+1]  <= restart;
    avg_log2_r[LAUNCH_AT+1] <= avg_log2;
    deadzone_r[LAUNCH_AT+1] <= deadzone;
    for (int s = LAUNCH_AT + 2; s <= int'(SAMPLE_AT); s++) begin
      clear_r[s]    <= clear_r[s-1];
      restart_r[s]  <= restart_r[s-1];
      avg_log2_r[s] <= avg_log2_r[s-1];
    end
    for (int s = LAUNCH_AT + 2; s <= int'(AVG_AT); s++) deadzone_r[s] <= deadzone_r[s-1];
  end

  // Samples per block and polarization
  logic [POLS-1:0][BPW-1:0] has_spread;
  logic [POLS-1:0][BPW-1:0][1:0] has_dir;
  logic [POLS-1:0][BPW-1:0][1:0] dir_pos;
  mrd_spread_pair_t [POLS-1:0][BPW-1:0] pair;

  for (genvar b = 0; b < int'(BPW); b++) begin : g_blk
    for (genvar p = 0; p < int'(POLS); p++) begin : g_pol
      mrd_spread_sample u_sample (
          .i_clk       (i_clk),
          .i_valid     (valid[b]),
          .i_format    (format[b]),
          .i_ring_l    (ring_l[b]),
          .i_cand      ((p == 0) ? cand_x[b] : cand_y[b]),
          .o_has_spread(has_spread[p][b]),
          .o_pair      (pair[p][b]),
          .o_has_dir   (has_dir[p][b]),
          .o_dir_pos   (dir_pos[p][b])
      );
    end
  end

  // Running sums, votes and spread
  logic signed [ANGLE_W-1:0] track[POLS][BPW];
  logic signed [ANGLE_W-1:0] theta[POLS][BPW];

  for (genvar p = 0; p < int'(POLS); p++) begin : g_avg
    logic signed [SPREAD_SUM_W-1:0] sum_c[BPW];
    logic signed [SPREAD_SUM_W-1:0] sum_s[BPW];
    logic [BPW-1:0] full;
    logic [BPW-1:0] vote_pos;

    mrd_spread_avg #(
        .PARALLEL(PARALLEL)
    ) u_avg (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_tick      (tick_r[SAMPLE_AT]),
        .i_restart   (restart_r[SAMPLE_AT]),
        .i_clear     (clear_r[SAMPLE_AT]),
        .i_avg_log2  (avg_log2_r[SAMPLE_AT]),
        .i_has_spread(has_spread[p]),
        .i_pair      (pair[p]),
        .i_has_dir   (has_dir[p]),
        .i_dir_pos   (dir_pos[p]),
        .o_sum_c     (sum_c),
        .o_sum_s     (sum_s),
        .o_full      (full),
        .o_vote_pos  (vote_pos)
    );

    for (genvar b = 0; b < int'(BPW); b++) begin : g_theta
      mrd_spread_theta u_theta (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_tick    (tick_r[AVG_AT]),
          .i_sum_c   (sum_c[b]),
          .i_sum_s   (sum_s[b]),
          .i_full    (full[b]),
          .i_vote_pos(vote_pos[b]),
          .i_deadzone(deadzone_r[AVG_AT][b]),
          .o_track   (track[p][b]),
          .o_theta   (theta[p][b])
      );
    end
  end

  // Pad to the SBPS latency
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_x_r[LAT_SBPS:THETA_AT+1];
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_y_r[LAT_SBPS:THETA_AT+1];
  logic signed [BPW-1:0][ANGLE_W-1:0] track_x_r[LAT_SBPS:THETA_AT+1];
  logic signed [BPW-1:0][ANGLE_W-1:0] track_y_r[LAT_SBPS:THETA_AT+1];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < int'(BPW); b++) begin
      theta_x_r[THETA_AT+1][b] <= theta[0][b];
      theta_y_r[THETA_AT+1][b] <= theta[1][b];
      track_x_r[THETA_AT+1][b] <= track[0][b];
      track_y_r[THETA_AT+1][b] <= track[1][b];
    end
    for (int s = THETA_AT + 2; s <= int'(LAT_SBPS); s++) begin
      theta_x_r[s] <= theta_x_r[s-1];
      theta_y_r[s] <= theta_y_r[s-1];
      track_x_r[s] <= track_x_r[s-1];
      track_y_r[s] <= track_y_r[s-1];
    end
  end

  assign o_blk     = {BPW{tick_r[LAT_SBPS]}};
  assign o_theta_x = theta_x_r[LAT_SBPS];
  assign o_theta_y = theta_y_r[LAT_SBPS];
  assign o_track_x = track_x_r[LAT_SBPS];
  assign o_track_y = track_y_r[LAT_SBPS];

  // Assertions
  localparam logic signed [ANGLE_W-1:0] THETA_MAX = ANGLE_W'(ANGLE_EIGHTH);

  if (PAD < 1) begin : g_bad_latency
    $error("mrd_spread: pipeline of %0d stages does not fit LAT_SBPS", THETA_AT);
  end

  if (WPB > 1) begin : g_chk_cadence
    a_blk_cadence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk[0] |=> !o_blk[0] [* WPB - 1] ##1 o_blk[0])
    else $error("mrd_spread: o_blk cadence broken");
  end else begin : g_chk_every
    a_blk_every :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk[0] |=> o_blk[0])
    else $error("mrd_spread: o_blk dropped a cycle");
  end

  for (genvar b = 0; b < int'(BPW); b++) begin : g_chk_out
    logic signed [ANGLE_W-1:0] theta_x;
    logic signed [ANGLE_W-1:0] theta_y;
    logic signed [ANGLE_W-1:0] track_x;
    logic signed [ANGLE_W-1:0] track_y;
    assign theta_x = o_theta_x[b];
    assign theta_y = o_theta_y[b];
    assign track_x = o_track_x[b];
    assign track_y = o_track_y[b];

    a_theta_magnitude :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk[b] |-> (track_x <= THETA_MAX) && (track_x >= -THETA_MAX)
                   && (track_y <= THETA_MAX) && (track_y >= -THETA_MAX))
    else $error("mrd_spread: spread beyond pi/4 in block %0d", b);

    a_theta_from_track :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk[b] |-> ((theta_x == '0) || (theta_x == track_x)) && ((theta_y == '0) || (theta_y == track_y)))
    else $error("mrd_spread: deadzoned spread differs from the tracking spread in block %0d", b);
  end

endmodule
