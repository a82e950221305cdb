// Tracking spread and deadzoned spread from the two running sums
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
    input  logic        [  DEADZONE_W-1:0] i_deadzone,
    output logic signed [     ANGLE_W-1:0] o_track,
    output logic signed [     ANGLE_W-1:0] o_theta
);

  localparam int unsigned NORM_LAT = 8;

  localparam logic signed [ANGLE_W-1:0] THETA_MAX = ANGLE_W'(ANGLE_EIGHTH);

  // Cosine of the mean vector
  logic                    norm_valid;
  logic signed [COS_W-1:0] cos;

  mrd_spread_norm u_norm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tick),
      .i_sum_c(i_sum_c),
      .i_sum_s(i_sum_s),
      .o_valid(norm_valid),
      .o_cos  (cos)
  );

  // Block controls beside the cosine
  logic [NORM_LAT:1]                 tick_r;
  logic [NORM_LAT:1]                 full_r;
  logic [NORM_LAT:1]                 vote_r;
  logic [NORM_LAT:1][DEADZONE_W-1:0] deadzone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tick_r <= '0;
    else tick_r <= {tick_r[NORM_LAT-1:1], i_tick};
  end

  always_ff @(posedge i_clk) begin
    full_r     <= {full_r[NORM_LAT-1:1], i_full};
    vote_r     <= {vote_r[NORM_LAT-1:1], i_vote_pos};
    deadzone_r <= {deadzone_r[NORM_LAT-1:1], i_deadzone};
  end

  // Stage 9 arccos table. Adding COS_ONE flips the sign bit of the 13-bit cosine.
  logic [    ACOS_W-1:0] magnitude_r;
  logic                  s9_full_r;
  logic                  s9_vote_r;
  logic [DEADZONE_W-1:0] s9_deadzone_r;

  always_ff @(posedge i_clk) begin
    magnitude_r   <= mrd_acos_pkg::ACOS_TABLE[{~cos[COS_W-2], cos[COS_W-3:3]}];
    s9_full_r     <= full_r[NORM_LAT];
    s9_vote_r     <= vote_r[NORM_LAT];
    s9_deadzone_r <= deadzone_r[NORM_LAT];
  end

  // Stage 10 sign and deadzone
  logic signed [ANGLE_W-1:0] signed_magnitude;
  logic signed [ANGLE_W-1:0] track_r;
  logic signed [ANGLE_W-1:0] theta_r;

  assign signed_magnitude = s9_vote_r ? ANGLE_W'(magnitude_r) : -ANGLE_W'(magnitude_r);

  always_ff @(posedge i_clk) begin
    track_r <= s9_full_r ? signed_magnitude : '0;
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

  a_deadzone_only :
  assert property (@(posedge i_clk) ##2 ((theta_r == '0) || (theta_r == track_r)))
  else
    $error("mrd_spread_theta: spread %0d differs from the tracking spread %0d", theta_r, track_r);

  // Cover points
  c_deadzone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s9_full_r && (magnitude_r != '0) && (magnitude_r < ACOS_W'(s9_deadzone_r)));

  c_spread_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) theta_r > 0);

  c_spread_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) theta_r < 0);

endmodule
