// Squared slicer error of one symbol, registered
module mrd_pilot_evm_square
  import mrd_pkg::*;
#(
    localparam int unsigned SQ_W = 2 * (CR_W - 1)
) (
    input  logic                   i_clk,
    input  mrd_cr_sym_t            i_err,
    output logic        [SQ_W-1:0] o_re_sq,
    output logic        [SQ_W-1:0] o_im_sq
);

  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*CR_W-1:0] re_sq;
  logic signed [2*CR_W-1:0] im_sq;
  // verilator lint_on UNUSEDSIGNAL

  assign re_sq = i_err.re * i_err.re;
  assign im_sq = i_err.im * i_err.im;

  always_ff @(posedge i_clk) begin
    o_re_sq <= re_sq[SQ_W-1:0];
    o_im_sq <= im_sq[SQ_W-1:0];
  end

endmodule
