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

  // Assertions
`ifndef SYNTHESIS
  localparam logic signed [CR_W-1:0] ERR_MIN = {1'b1, {(CR_W - 1) {1'b0}}};

  a_square_fits :
  assert property (@(posedge i_clk) i_err.re != ERR_MIN && i_err.im != ERR_MIN |->
      re_sq[2*CR_W-1:SQ_W] == '0 && im_sq[2*CR_W-1:SQ_W] == '0)
  else $error("mrd_pilot_evm_square: square wider than the output");
`endif

endmodule
