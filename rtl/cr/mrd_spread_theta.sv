// Signed spread from the averaged cosine, three stages
module mrd_spread_theta
  import mrd_pkg::*;
#(
    localparam int unsigned AVG_W = $bits(CR_CFG_DEFAULT.avg_log2),
    localparam int unsigned DEADZONE_W = $bits(CR_CFG_DEFAULT.deadzone)
) (
    input  logic                           i_clk,
    input  logic signed [SPREAD_SUM_W-1:0] i_sum,
    input  logic                           i_full,
    input  logic                           i_vote_pos,
    input  logic        [       AVG_W-1:0] i_avg_log2,
    input  logic        [  DEADZONE_W-1:0] i_deadzone,
    output logic signed [     ANGLE_W-1:0] o_theta
);

  // The clamped mean spans 2*COS_ONE, so the index keeps its top bits
  localparam int unsigned MEAN_W = $clog2(2 * COS_ONE);
  localparam int unsigned IDX_SHIFT = MEAN_W - ACOS_ADDR_W;

  localparam logic signed [ANGLE_W-1:0] THETA_MAX = ANGLE_W'(ANGLE_EIGHTH);
  localparam logic signed [SPREAD_SUM_W-1:0] MEAN_MAX = SPREAD_SUM_W'(COS_ONE - 1);
  localparam logic signed [SPREAD_SUM_W-1:0] MEAN_MIN = -SPREAD_SUM_W'(COS_ONE);

  // Stage 1 mean and table index
  logic signed [SPREAD_SUM_W-1:0] mean;
  logic signed [      MEAN_W-1:0] mean_clamped;
  logic        [ ACOS_ADDR_W-1:0] index_r;
  logic                           s1_full_r;
  logic                           s1_vote_r;
  logic        [  DEADZONE_W-1:0] s1_deadzone_r;

  assign mean = i_sum >>> i_avg_log2;

  always_comb begin
    if (mean > MEAN_MAX) mean_clamped = MEAN_W'(MEAN_MAX);
    else if (mean < MEAN_MIN) mean_clamped = MEAN_W'(MEAN_MIN);
    else mean_clamped = MEAN_W'(mean);
  end

  // Adding COS_ONE flips the sign bit of the clamped mean
  always_ff @(posedge i_clk) begin
    index_r       <= {~mean_clamped[MEAN_W-1], mean_clamped[MEAN_W-2:IDX_SHIFT]};
    s1_full_r     <= i_full;
    s1_vote_r     <= i_vote_pos;
    s1_deadzone_r <= i_deadzone;
  end

  // Stage 2 arccos table
  logic [    ACOS_W-1:0] magnitude_r;
  logic                  s2_full_r;
  logic                  s2_vote_r;
  logic [DEADZONE_W-1:0] s2_deadzone_r;

  always_ff @(posedge i_clk) begin
    magnitude_r   <= mrd_acos_pkg::ACOS_TABLE[index_r];
    s2_full_r     <= s1_full_r;
    s2_vote_r     <= s1_vote_r;
    s2_deadzone_r <= s1_deadzone_r;
  end

  // Stage 3 dead zone and sign
  logic signed [ANGLE_W-1:0] theta_r;

  always_ff @(posedge i_clk) begin
    if (!s2_full_r || (magnitude_r < ACOS_W'(s2_deadzone_r))) theta_r <= '0;
    else if (s2_vote_r) theta_r <= ANGLE_W'(magnitude_r);
    else theta_r <= -ANGLE_W'(magnitude_r);
  end

  assign o_theta = theta_r;

  // Assertions, after the unreset stages have loaded
  a_zero_until_full :
  assert property (@(posedge i_clk) !s2_full_r |=> (theta_r == '0))
  else $error("mrd_spread_theta: spread %0d while the window is not full", theta_r);

  a_magnitude :
  assert property (@(posedge i_clk) ##2 ((theta_r <= THETA_MAX) && (theta_r >= -THETA_MAX)))
  else $error("mrd_spread_theta: spread %0d beyond pi/4", theta_r);

endmodule
