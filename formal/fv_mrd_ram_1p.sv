// Formal harness of mrd_ram_1p
module fv_mrd_ram_1p #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 5
) (
    input logic                     i_clk,
    input logic                     i_en,
    input logic                     i_we,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [        WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] rdata;

  mrd_ram_1p u_dut (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(rdata)
  );

  fv_mrd_ram_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .i_clk  (i_clk),
      .i_we   (i_en && i_we),
      .i_waddr(i_addr),
      .i_wdata(i_wdata),
      .i_re   (i_en && !i_we),
      .i_raddr(i_addr),
      .i_rdata(rdata)
  );

endmodule
