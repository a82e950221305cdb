// Layout slice of mrd_spread: one fourth-power pipeline of the sample stage,
// whose ring-constant product ties the unit's slowest path. In the sample stage
// the symbol, its component squares and the ring flags come from the pick
// registers, so they are registered here.
module mrd_spread_slice
  import mrd_pkg::*;
(
    input  logic                         i_clk,
    input  mrd_format_e                  i_format,
    input  logic                         i_outer,
    input  mrd_sym_t                     i_sym,
    input  logic        [   2*SYM_W-2:0] i_sq_re,
    input  logic        [   2*SYM_W-2:0] i_sq_im,
    output logic signed [SPREAD_V_W-1:0] o_v_re,
    output logic signed [SPREAD_V_W-1:0] o_v_im
);

  mrd_format_e               format_r;
  logic                      outer_r;
  mrd_sym_t                  sym_r;
  logic        [2*SYM_W-2:0] sq_re_r;
  logic        [2*SYM_W-2:0] sq_im_r;

  always_ff @(posedge i_clk) begin
    format_r <= i_format;
    outer_r  <= i_outer;
    sym_r    <= i_sym;
    sq_re_r  <= i_sq_re;
    sq_im_r  <= i_sq_im;
  end

  mrd_spread_pow4 u_pow4 (
      .i_clk   (i_clk),
      .i_format(format_r),
      .i_outer (outer_r),
      .i_sym   (sym_r),
      .i_sq_re (sq_re_r),
      .i_sq_im (sq_im_r),
      .o_v_re  (o_v_re),
      .o_v_im  (o_v_im)
  );

endmodule
