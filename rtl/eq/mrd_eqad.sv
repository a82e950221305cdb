// Equalizer tap storage and adaptation. The tap bank holds the working taps
// behind the register window and hands the rounded set to mrd_eq after reset
// and after every LOAD. The adaptation engine is not part of this revision. It
// will sit beside the bank and request its own hand-over after each update.
module mrd_eqad
  import mrd_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter  int unsigned PARALLEL   = 128,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned TAP_WORDS  = 2 * EQ_TAP_COUNT,
    localparam int unsigned TAP_ADDR_W = $clog2(TAP_WORDS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Adaptation controls, freeze stops tap updates
    // verilator lint_off UNUSEDSIGNAL
    input  mrd_reg_pkg::mrd_eq_cfg_t                    i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // EQ_CTRL.LOAD written
    input  logic                                        i_load,
    // Tap window, word 2t real and 2t+1 imaginary part of tap t
    input  logic                                        i_tap_req,
    input  logic                                        i_tap_we,
    input  logic                     [  TAP_ADDR_W-1:0] i_tap_addr,
    input  logic signed              [   TAP_ACC_W-1:0] i_tap_wdata,
    output logic                                        o_tap_ack,
    output logic signed              [   TAP_ACC_W-1:0] o_tap_rdata,
    output mrd_tap_t                 [EQ_TAP_COUNT-1:0] o_taps
);

  mrd_eqad_taps u_taps (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_tap_req),
      .i_we      (i_tap_we),
      .i_addr    (i_tap_addr),
      .i_wdata   (i_tap_wdata),
      .o_ack     (o_tap_ack),
      .o_rdata   (o_tap_rdata),
      .i_handover(i_load),
      .o_taps    (o_taps)
  );

  // Assertions

  a_ack_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_tap_ack == $past(
      i_tap_req
  ))
  else $error("mrd_eqad: tap ack is not one cycle after the request");

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_req |-> i_tap_addr < TAP_ADDR_W'(TAP_WORDS))
  else $error("mrd_eqad: tap address out of range");

  a_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_load, i_tap_req}))
  else $error("mrd_eqad: unknown load or tap request");

endmodule
