// Fourth power of one symbol in the FFT input width. Four stages: square
// products, the square rounded to Z2_W bits, second products, the result.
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

endmodule
