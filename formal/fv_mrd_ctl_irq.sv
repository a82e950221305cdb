// Formal harness of mrd_ctl_irq
module fv_mrd_ctl_irq
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input mrd_ctl_reg_e                 i_sel,
    input logic                         i_wr,
    input logic         [   WORD_W-1:0] i_wdata,
    input logic         [   STRB_W-1:0] i_strb,
    input logic         [IRQ_COUNT-1:0] i_event,
    input logic         [IRQ_COUNT-1:0] i_enable
);

  logic [WORD_W-1:0] rdata;
  logic              irq;

  mrd_ctl_irq u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sel   (i_sel),
      .i_wr    (i_wr),
      .i_wdata (i_wdata),
      .i_strb  (i_strb),
      .o_rdata (rdata),
      .i_event (i_event),
      .i_enable(i_enable),
      .o_irq   (irq)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Reference status, bit by bit
  logic [IRQ_COUNT-1:0] clear;
  logic [IRQ_COUNT-1:0] status_r;

  always_comb begin
    for (int k = 0; k < IRQ_COUNT; k++) begin
      clear[k] = i_wr && (i_sel == REG_IRQ_STATUS) && i_wdata[k] && i_strb[k/8];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < IRQ_COUNT; k++) begin
      if (!i_rst_n) status_r[k] <= 1'b0;
      else if (i_event[k]) status_r[k] <= 1'b1;
      else if (clear[k]) status_r[k] <= 1'b0;
    end
  end

  // Checks
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= started_r;

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      f_irq_is_or : assert (irq == |(status_r & i_enable));
      if (i_sel == REG_IRQ_STATUS) begin
        f_read_status : assert (rdata == WORD_W'(status_r));
      end else begin
        f_read_zero : assert (rdata == '0);
      end
    end
    if (past_valid_r && $past(i_rst_n) && i_sel == REG_IRQ_STATUS) begin
      f_event_sets : assert ((rdata[IRQ_COUNT-1:0] & $past(i_event)) == $past(i_event));
      f_w1c : assert ((rdata[IRQ_COUNT-1:0] & $past(clear & ~i_event)) == '0);
    end
  end

endmodule
