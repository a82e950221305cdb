// Rotation of one symbol by the conjugate rotor of its group, products in the
// first cycle and the rounded sums in the second.
module mrd_unwrap_slot
  import mrd_pkg::*;
(
    input  logic                     i_clk,
    input  mrd_sym_t                 i_sym,
    input  logic signed [TRIG_W-1:0] i_cos,
    input  logic signed [TRIG_W-1:0] i_sin,
    output mrd_cr_sym_t              o_rot
);

  // Symbols reach -512 and table entries 4096 at most, so a product fits in
  // one bit less than the full width, and so does the rotated sum
  localparam int unsigned PROD_W = SYM_W + TRIG_W - 1;
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(2 ** (TRIG_FRAC - 1));

  // Products
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= i_sym.re * i_cos;
    im_sin_r <= i_sym.im * i_sin;
    im_cos_r <= i_sym.im * i_cos;
    re_sin_r <= i_sym.re * i_sin;
  end

  // Rounding
  logic signed [PROD_W-1:0] sum_re;
  logic signed [PROD_W-1:0] sum_im;

  assign sum_re = re_cos_r + im_sin_r + ROUND_HALF;
  assign sum_im = im_cos_r - re_sin_r + ROUND_HALF;

  always_ff @(posedge i_clk) begin
    o_rot.re <= CR_W'(sum_re >>> TRIG_FRAC);
    o_rot.im <= CR_W'(sum_im >>> TRIG_FRAC);
  end

endmodule
