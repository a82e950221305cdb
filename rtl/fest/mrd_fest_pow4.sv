// Fourth power of one symbol in the FFT input width
module mrd_fest_pow4
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
(
    input  logic          i_clk,
    input  mrd_sym_t      i_sym,
    output mrd_fest_val_t o_val
);

  localparam int unsigned SQ_W = 2 * SYM_W + 1;
  localparam int unsigned SQ2_W = 2 * Z2_W + 1;

  // Stage 1 products
  logic signed [SQ_W-1:0] re_sq_r;
  logic signed [SQ_W-1:0] im_sq_r;
  logic signed [SQ_W-1:0] cross_r;

  always_ff @(posedge i_clk) begin
    re_sq_r <= SQ_W'(i_sym.re) * SQ_W'(i_sym.re);
    im_sq_r <= SQ_W'(i_sym.im) * SQ_W'(i_sym.im);
    cross_r <= SQ_W'(i_sym.re) * SQ_W'(i_sym.im);
  end

  // Stage 2 square, rounded
  localparam logic signed [SQ_W:0] Z2_HALF = (SQ_W + 1)'(1) <<< (Z2_SHIFT - 1);

  logic signed [  SQ_W:0] sq_re;
  logic signed [  SQ_W:0] sq_im;
  logic signed [Z2_W-1:0] z2_re_r;
  logic signed [Z2_W-1:0] z2_im_r;

  assign sq_re = (SQ_W + 1)'(re_sq_r) - (SQ_W + 1)'(im_sq_r) + Z2_HALF;
  assign sq_im = ((SQ_W + 1)'(cross_r) <<< 1) + Z2_HALF;

  always_ff @(posedge i_clk) begin
    z2_re_r <= Z2_W'(sq_re >>> Z2_SHIFT);
    z2_im_r <= Z2_W'(sq_im >>> Z2_SHIFT);
  end

  // Stage 3 products
  logic signed [SQ2_W-1:0] re2_sq_r;
  logic signed [SQ2_W-1:0] im2_sq_r;
  logic signed [SQ2_W-1:0] cross2_r;

  always_ff @(posedge i_clk) begin
    re2_sq_r <= SQ2_W'(z2_re_r) * SQ2_W'(z2_re_r);
    im2_sq_r <= SQ2_W'(z2_im_r) * SQ2_W'(z2_im_r);
    cross2_r <= SQ2_W'(z2_re_r) * SQ2_W'(z2_im_r);
  end

  // Stage 4 fourth power
  always_ff @(posedge i_clk) begin
    o_val.re <= FFT_W'(re2_sq_r - im2_sq_r);
    o_val.im <= FFT_W'(cross2_r <<< 1);
  end

  // Assertions
`ifndef SYNTHESIS
  // A symbol on an axis or a diagonal has a real fourth power, never negative
  // from an axis and never positive from a diagonal
  logic [2:0] sva_age;
  initial sva_age = '0;
  always @(posedge i_clk) if (sva_age != 3'd4) sva_age <= sva_age + 1'b1;

  logic on_axis;
  logic on_diagonal;

  assign on_axis = i_sym.re == '0 || i_sym.im == '0;
  assign on_diagonal = int'(i_sym.re) == int'(i_sym.im) || int'(i_sym.re) == -int'(i_sym.im);

  // verilog_format: off
  a_real_power :
  assert property (@(posedge i_clk) sva_age == 3'd4 && $past(on_axis || on_diagonal, 4) |->
      o_val.im == '0 && ($past(on_axis, 4) ? o_val.re >= 0 : o_val.re <= 0))
  else $error("mrd_fest_pow4: fourth power %0d + j%0d of an axis or diagonal symbol", o_val.re, o_val.im);
  // verilog_format: on
`endif

endmodule
