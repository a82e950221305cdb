// Formal harness of mrd_ram_1r1w
module fv_mrd_ram_1r1w #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 6
) (
    input logic                     i_clk,
    input logic                     i_we,
    input logic [$clog2(DEPTH)-1:0] i_waddr,
    input logic [        WIDTH-1:0] i_wdata,
    input logic                     i_re,
    input logic [$clog2(DEPTH)-1:0] i_raddr
);

  logic [WIDTH-1:0] rdata;

  mrd_ram_1r1w u_dut (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(rdata)
  );

  // A read of the address written in the same cycle is not allowed
  always_comb begin
    if (i_we && i_re) assume (i_waddr != i_raddr);
  end

  fv_mrd_ram_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .i_rdata(rdata)
  );

endmodule
