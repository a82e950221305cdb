// Tracking spread and deadzoned spread from the two running sums. The
// magnitude comes from the arccos table, or from the sine of the mean angle
// when the cosine is close to one, where the table is coarse. An empty vote
// gives a zero tracking spread but leaves the deadzoned spread positive.
module mrd_spread_theta
  import mrd_pkg::*;
#(
    localparam int unsigned DEADZONE_W = $bits(CR_CFG_DEFAULT.deadzone)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_tick,
    input  logic signed [SPREAD_SUM_W-1:0] i_sum_c,
    input  logic signed [SPREAD_SUM_W-1:0] i_sum_s,
    input  logic                           i_full,
    input  logic                           i_vote_pos,
    input  logic                           i_vote_empty,
    input  logic        [  DEADZONE_W-1:0] i_deadzone,
    output logic signed [     ANGLE_W-1:0] o_track,
    output logic signed [     ANGLE_W-1:0] o_theta
);

  localparam int unsigned NORM_LAT = 8;

  localparam logic signed [ANGLE_W-1:0] THETA_MAX = ANGLE_W'(ANGLE_EIGHTH);
  localparam logic signed [COS_W-1:0] SINE_FROM = COS_W'(SPREAD_SINE_FROM);

  // Cosine of the mean vector
  logic                            norm_valid;
  logic signed [        COS_W-1:0] cos;
  logic        [SPREAD_NORM_W-1:0] sine;

  mrd_spread_norm u_norm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tick),
      .i_sum_c(i_sum_c),
      .i_sum_s(i_sum_s),
      .o_valid(norm_valid),
      .o_cos  (cos),
      .o_sine (sine)
  );

  // Block controls beside the cosine
  logic [NORM_LAT:1]                 tick_r;
  logic [NORM_LAT:1]                 full_r;
  logic [NORM_LAT:1]                 vote_r;
  logic [NORM_LAT:1]                 empty_r;
  logic [NORM_LAT:1][DEADZONE_W-1:0] deadzone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tick_r <= '0;
    else tick_r <= {tick_r[NORM_LAT-1:1], i_tick};
  end

  always_ff @(posedge i_clk) begin
    full_r     <= {full_r[NORM_LAT-1:1], i_full};
    vote_r     <= {vote_r[NORM_LAT-1:1], i_vote_pos};
    empty_r    <= {empty_r[NORM_LAT-1:1], i_vote_empty};
    deadzone_r <= {deadzone_r[NORM_LAT-1:1], i_deadzone};
  end

  // Stage 9 magnitude. Adding COS_ONE flips the sign bit of the 13-bit cosine.
  logic [    ACOS_W-1:0] magnitude_r;
  logic                  s9_full_r;
  logic                  s9_vote_r;
  logic                  s9_empty_r;
  logic [DEADZONE_W-1:0] s9_deadzone_r;

  always_ff @(posedge i_clk) begin
    if (cos >= SINE_FROM) magnitude_r <= ACOS_W'(sine);
    else magnitude_r <= mrd_acos_pkg::ACOS_TABLE[{~cos[COS_W-2], cos[COS_W-3:3]}];
    s9_full_r     <= full_r[NORM_LAT];
    s9_vote_r     <= vote_r[NORM_LAT];
    s9_empty_r    <= empty_r[NORM_LAT];
    s9_deadzone_r <= deadzone_r[NORM_LAT];
  end

  // Stage 10 sign and deadzone
  logic signed [ANGLE_W-1:0] signed_magnitude;
  logic signed [ANGLE_W-1:0] track_r;
  logic signed [ANGLE_W-1:0] theta_r;

  assign signed_magnitude = s9_vote_r ? ANGLE_W'(magnitude_r) : -ANGLE_W'(magnitude_r);

  always_ff @(posedge i_clk) begin
    track_r <= (s9_full_r && !s9_empty_r) ? signed_magnitude : '0;
    if (!s9_full_r || (magnitude_r < ACOS_W'(s9_deadzone_r))) theta_r <= '0;
    else theta_r <= signed_magnitude;
  end

  assign o_track = track_r;
  assign o_theta = theta_r;

  // Assertions
  a_norm_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_valid == tick_r[NORM_LAT])
  else $error("mrd_spread_theta: cosine and block controls out of step");

  a_zero_until_full :
  assert property (@(posedge i_clk) !s9_full_r |=> (theta_r == '0) && (track_r == '0))
  else $error("mrd_spread_theta: spread %0d, %0d while the window is not full", track_r, theta_r);

  a_magnitude :
  assert property (@(posedge i_clk) ##2 ((track_r <= THETA_MAX) && (track_r >= -THETA_MAX)))
  else $error("mrd_spread_theta: spread %0d beyond pi/4", track_r);

  a_empty_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tick_r[NORM_LAT] ##1 s9_empty_r |=> (track_r == '0) && (theta_r >= 0))
  else $error("mrd_spread_theta: spread %0d, %0d from an empty vote", track_r, theta_r);

  // Shadow of the magnitude and sign rule from the cosine and sine
`ifndef SYNTHESIS
  int sva_magnitude_r;
  int sva_signed;
  int sva_track;
  int sva_theta;

  always_ff @(posedge i_clk) begin
    if (int'(cos) >= SPREAD_SINE_FROM) sva_magnitude_r <= int'(sine);
    else sva_magnitude_r <= int'(mrd_acos_pkg::ACOS_TABLE[(int'(cos)+COS_ONE)>>>3]);
  end

  always_comb begin
    sva_signed = s9_vote_r ? sva_magnitude_r : -sva_magnitude_r;
    sva_track  = (s9_full_r && !s9_empty_r) ? sva_signed : 0;
    sva_theta  = (s9_full_r && (sva_magnitude_r >= int'(s9_deadzone_r))) ? sva_signed : 0;
  end

  int sva_track_r;
  int sva_theta_r;

  always_ff @(posedge i_clk) begin
    sva_track_r <= sva_track;
    sva_theta_r <= sva_theta;
  end

  a_spread_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tick_r[NORM_LAT] |=> ##1 (int'(track_r) == sva_track_r) && (int'(theta_r) == sva_theta_r))
  else $error("mrd_spread_theta: spreads %0d, %0d against the rule", track_r, theta_r);
`endif

  // Cover points
  c_deadzone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s9_full_r && (magnitude_r != '0) && (magnitude_r < ACOS_W'(s9_deadzone_r)));

  c_sine_magnitude :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_valid && (cos >= SINE_FROM) && (sine != '0));

  c_spread_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) theta_r > 0);

  c_spread_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) theta_r < 0);

endmodule
