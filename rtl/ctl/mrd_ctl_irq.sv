// Interrupt status (i_rst_n domain), write one to clear
module mrd_ctl_irq
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Register access
    input  mrd_ctl_reg_e                 i_sel,
    input  logic                         i_wr,
    input  logic         [   WORD_W-1:0] i_wdata,
    input  logic         [   STRB_W-1:0] i_strb,
    output logic         [   WORD_W-1:0] o_rdata,
    // Events and enables
    input  logic         [IRQ_COUNT-1:0] i_event,
    input  logic         [IRQ_COUNT-1:0] i_enable,
    output logic                         o_irq
);

  logic [IRQ_COUNT-1:0] clear;
  logic [IRQ_COUNT-1:0] status_r;

  assign clear = (i_wr && i_sel == REG_IRQ_STATUS) ? IRQ_COUNT'(i_wdata & strobe_mask(i_strb)) : '0;

  // An event wins over a clear of the same bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~clear) | i_event;
    end
  end

  assign o_irq   = |(status_r & i_enable);
  assign o_rdata = (i_sel == REG_IRQ_STATUS) ? WORD_W'(status_r) : '0;

  // Assertions
  a_event_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_event |=> (status_r & $past(
      i_event
  )) == $past(
      i_event
  ))
  else $error("mrd_ctl_irq: event lost");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_event == '0) && (clear == '0) |=> $stable(
      status_r
  ))
  else $error("mrd_ctl_irq: status changed without an event or a clear");

  a_w1c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |(clear & ~i_event) |=> (status_r & $past(
      clear & ~i_event
  )) == '0)
  else $error("mrd_ctl_irq: written one did not clear");

  a_irq_enabled :
  assert property (@(posedge i_clk) o_irq == |(status_r & i_enable))
  else $error("mrd_ctl_irq: o_irq differs from the enabled status bits");

endmodule
