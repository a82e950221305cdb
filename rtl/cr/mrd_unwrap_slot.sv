// Rotation of one symbol by the conjugate rotor of its group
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

  // Assertions
`ifndef SYNTHESIS
  // A rotor inside the unit circle (one table step of slack) cannot grow the
  // symbol by more than the rounding, about 0.9 in magnitude. The L1 norm of
  // the input stands in for its magnitude in the squared bound.
  logic [1:0] sva_age;
  initial sva_age = '0;
  always @(posedge i_clk) if (sva_age != 2'd2) sva_age <= sva_age + 1'b1;

  logic rotor_inside;
  int   in_bound;
  int   out_square;

  always_comb begin
    int re, im, cosine, sine;
    re = int'(i_sym.re);
    im = int'(i_sym.im);
    cosine = int'(i_cos);
    sine = int'(i_sin);
    rotor_inside = cosine * cosine + sine * sine <= (2 ** TRIG_FRAC + 1) ** 2;
    in_bound = re * re + im * im + 2 * ((re < 0 ? -re : re) + (im < 0 ? -im : im)) + 1;
    out_square = int'(o_rot.re) * int'(o_rot.re) + int'(o_rot.im) * int'(o_rot.im);
  end

  // verilog_format: off
  a_no_growth :
  assert property (@(posedge i_clk) sva_age == 2'd2 && $past(rotor_inside, 2) |->
      out_square <= $past(in_bound, 2))
  else $error("mrd_unwrap_slot: rotated symbol grew from %0d to %0d", $past(in_bound, 2), out_square);
  // verilog_format: on
`endif

endmodule
