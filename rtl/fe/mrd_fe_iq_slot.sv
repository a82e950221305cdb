// IQ correction of one sample: Q' = g*Q - c*I, rounded and saturated
module mrd_fe_iq_slot
  import mrd_pkg::*;
#(
    parameter int unsigned Q_W = FE_W + FE_FRAC + 1,
    parameter int unsigned COEF_W = 16,
    parameter int unsigned GAIN_FRAC = COEF_W - 2
) (
    input  logic                     i_clk,
    input  logic signed [COEF_W-1:0] i_gain,
    input  logic signed [COEF_W-1:0] i_cross,
    input  logic signed [  FE_W-1:0] i_i,
    input  logic signed [   Q_W-1:0] i_q,
    output logic signed [  FE_W-1:0] o_q
);

  localparam int unsigned PROD_GAIN_W = COEF_W + Q_W;
  localparam int unsigned PROD_CROSS_W = COEF_W + FE_W;
  localparam int unsigned TOTAL_W = PROD_GAIN_W + 2;
  localparam int unsigned OUT_DROP = GAIN_FRAC + FE_FRAC;
  localparam int unsigned SCALED_W = TOTAL_W - OUT_DROP;
  localparam logic signed [TOTAL_W-1:0] OUT_ROUND = TOTAL_W'(1 << (OUT_DROP - 1));
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'((1 << (FE_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] OUT_MIN = -SCALED_W'(1 << (FE_W - 1));

  logic signed [ PROD_GAIN_W-1:0] prod_gain_r;
  logic signed [PROD_CROSS_W-1:0] prod_cross_r;
  logic signed [        FE_W-1:0] q_nxt;

  // Products
  always_ff @(posedge i_clk) begin
    prod_gain_r  <= PROD_GAIN_W'(i_gain) * PROD_GAIN_W'(i_q);
    prod_cross_r <= PROD_CROSS_W'(i_cross) * PROD_CROSS_W'(i_i);
  end

  // Difference, rounding and saturation
  always_comb begin
    logic signed [ TOTAL_W-1:0] total;
    logic signed [SCALED_W-1:0] scaled;
    total  = TOTAL_W'(prod_gain_r) - (TOTAL_W'(prod_cross_r) <<< FE_FRAC) + OUT_ROUND;
    scaled = SCALED_W'(total >>> OUT_DROP);
    if (scaled > OUT_MAX) begin
      q_nxt = OUT_MAX[FE_W-1:0];
    end else if (scaled < OUT_MIN) begin
      q_nxt = OUT_MIN[FE_W-1:0];
    end else begin
      q_nxt = scaled[FE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    o_q <= q_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  // Unit gain and no cross term pass Q, rounded half up to FE_W and saturated
  localparam logic signed [COEF_W-1:0] GAIN_ONE = COEF_W'(1 << GAIN_FRAC);
  localparam int PASS_MAX = (1 << (FE_W - 1)) - 1;
  localparam int PASS_MIN = -(1 << (FE_W - 1));

  logic [1:0] sva_age;
  initial sva_age = '0;
  always @(posedge i_clk) if (sva_age != 2'd2) sva_age <= sva_age + 1'b1;

  logic bypass;
  int   pass_q;

  assign bypass = i_gain == GAIN_ONE && i_cross == '0;

  always_comb begin
    pass_q = (int'(i_q) + (1 << (FE_FRAC - 1))) >>> FE_FRAC;
    if (pass_q > PASS_MAX) pass_q = PASS_MAX;
    if (pass_q < PASS_MIN) pass_q = PASS_MIN;
  end

  // verilog_format: off
  a_bypass :
  assert property (@(posedge i_clk) sva_age == 2'd2 && $past(bypass, 2) |->
      int'(o_q) == $past(pass_q, 2))
  else $error("mrd_fe_iq_slot: bypass gave %0d, expected %0d", o_q, $past(pass_q, 2));
  // verilog_format: on
`endif

endmodule
