// Fractional-delay filter of one Q sample
module mrd_fe_skew_slot
  import mrd_pkg::*;
#(
    parameter  int unsigned TAPS   = 7,
    parameter  int unsigned COEF_W = 12,
    parameter  int unsigned PROD_W = 21,
    parameter  int unsigned SUM_W  = 22,
    parameter  int unsigned DROP   = 6,
    parameter  int unsigned Q_W    = FE_W + FE_FRAC + 1,
    localparam int unsigned FIR_W  = SUM_W - DROP
) (
    input  logic                     i_clk,
    input  logic signed [  FE_W-1:0] i_sample[TAPS],
    input  logic signed [COEF_W-1:0] i_coef  [TAPS],
    output logic signed [   Q_W-1:0] o_q
);

  logic signed [COEF_W-1:0] coef_r [TAPS];
  logic signed [PROD_W-1:0] prod_r [TAPS];
  logic signed [ FIR_W-1:0] fir;
  logic signed [   Q_W-1:0] fir_fit;

  // Each slot keeps its own copy of the coefficient row, because one shared
  // row register would drive about 5,000 multiplier inputs.
  always_ff @(posedge i_clk) begin
    coef_r <= i_coef;
  end

  // Tap products
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TAPS; k++) begin
      prod_r[k] <= PROD_W'(i_sample[k]) * PROD_W'(coef_r[k]);
    end
  end

  // Tap sum, floored to 2^-FE_FRAC of the output LSB
  always_comb begin
    logic signed [SUM_W-1:0] total;
    total = '0;
    for (int k = 0; k < TAPS; k++) begin
      total += SUM_W'(prod_r[k]);
    end
    fir = total[SUM_W-1:DROP];
  end

  if (FIR_W > Q_W) begin : g_saturate
    localparam logic signed [FIR_W-1:0] FIT_MAX = FIR_W'((1 << (Q_W - 1)) - 1);
    localparam logic signed [FIR_W-1:0] FIT_MIN = -FIR_W'(1 << (Q_W - 1));
    always_comb begin
      if (fir > FIT_MAX) begin
        fir_fit = FIT_MAX[Q_W-1:0];
      end else if (fir < FIT_MIN) begin
        fir_fit = FIT_MIN[Q_W-1:0];
      end else begin
        fir_fit = fir[Q_W-1:0];
      end
    end
  end else begin : g_extend
    assign fir_fit = Q_W'(fir);
  end

  always_ff @(posedge i_clk) begin
    o_q <= fir_fit;
  end

  // Assertions
`ifndef SYNTHESIS
  // The unity row (centre tap 2^(DROP+FE_FRAC), the rest zero) passes the
  // centre sample with FE_FRAC fraction bits
  localparam int unsigned CENTER = TAPS / 2;
  localparam logic signed [COEF_W-1:0] UNITY = COEF_W'(1 << (DROP + FE_FRAC));

  logic [1:0] sva_age;
  initial sva_age = '0;
  always @(posedge i_clk) if (sva_age != 2'd3) sva_age <= sva_age + 1'b1;

  logic unity_row;
  logic signed [FE_W-1:0] center_sample;

  assign center_sample = i_sample[CENTER];

  always_comb begin
    unity_row = 1'b1;
    for (int k = 0; k < TAPS; k++) begin
      if (i_coef[k] != ((k == CENTER) ? UNITY : '0)) unity_row = 1'b0;
    end
  end

  // verilog_format: off
  a_unity_pass :
  assert property (@(posedge i_clk) sva_age == 2'd3 && $past(unity_row, 3) |->
      o_q == (Q_W'($past(center_sample, 2)) <<< FE_FRAC))
  else $error("mrd_fe_skew_slot: unity row gave %0d for sample %0d", o_q, $past(center_sample, 2));
  // verilog_format: on
`endif

endmodule
