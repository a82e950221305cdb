// Hard decision and error of one polarization, symbol by symbol in the
// format of each slot. Zero counts as positive.
module mrd_pilot_slicer
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    // Clock and reset of the assertions only
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  mrd_cr_sym_t [PARALLEL-1:0] i_sym,
    input  logic        [PARALLEL-1:0] i_qam,
    output mrd_dec_t    [PARALLEL-1:0] o_dec,
    output mrd_cr_sym_t [PARALLEL-1:0] o_err
);

  localparam logic signed [CR_W-1:0] THRESH = CR_W'(QAM_THRESH);

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      logic signed [CR_W-1:0] re;
      logic signed [CR_W-1:0] im;
      re = i_sym[k].re;
      im = i_sym[k].im;
      o_dec[k].re_sign = re[CR_W-1];
      o_dec[k].im_sign = im[CR_W-1];
      o_dec[k].re_inner = i_qam[k] && (re >= -THRESH) && (re < THRESH);
      o_dec[k].im_inner = i_qam[k] && (im >= -THRESH) && (im < THRESH);
      // Errors stay within 11 bits because the level has the sign of the value
      o_err[k].re = re - axis_level(o_dec[k].re_sign, o_dec[k].re_inner, i_qam[k]);
      o_err[k].im = im - axis_level(o_dec[k].im_sign, o_dec[k].im_inner, i_qam[k]);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic err_exact;

  always_comb begin
    err_exact = 1'b1;
    for (int k = 0; k < PARALLEL; k++) begin
      int re;
      int im;
      int re_level;
      int im_level;
      re = int'(i_sym[k].re);
      im = int'(i_sym[k].im);
      re_level = int'(axis_level(o_dec[k].re_sign, o_dec[k].re_inner, i_qam[k]));
      im_level = int'(axis_level(o_dec[k].im_sign, o_dec[k].im_inner, i_qam[k]));
      err_exact &= (re - re_level == int'(o_err[k].re)) && ((re < 0) == (re_level < 0));
      err_exact &= (im - im_level == int'(o_err[k].im)) && ((im < 0) == (im_level < 0));
    end
  end

  a_err_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_exact)
  else $error("mrd_pilot_slicer: error wrapped or level of the wrong sign");
`endif

endmodule
