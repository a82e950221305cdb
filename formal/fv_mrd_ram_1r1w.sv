// Formal harness of mrd_ram_1r1w: one address chosen by the solver is tracked,
// and every read of it returns its last write and holds until the next read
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);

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

  // Tracked address: a register with no initial value that never changes
  logic [ADDR_W-1:0] tracked;

  always_ff @(posedge i_clk) tracked <= tracked;

  // A read of the address written in the same cycle is not allowed
  always_comb begin
    assume (32'(tracked) < DEPTH);
    if (i_we) assume (32'(i_waddr) < DEPTH);
    if (i_re) assume (32'(i_raddr) < DEPTH);
    if (i_we && i_re) assume (i_waddr != i_raddr);
  end

  logic             written_r = 1'b0;
  logic [WIDTH-1:0] word_r;
  logic             read_r = 1'b0;
  logic [WIDTH-1:0] read_word_r;

  always_ff @(posedge i_clk) begin
    if (i_we && i_waddr == tracked) begin
      written_r <= 1'b1;
      word_r    <= i_wdata;
    end
    if (i_re) begin
      read_r      <= (i_raddr == tracked) && written_r;
      read_word_r <= word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      f_read_last_write : assert (rdata == read_word_r);
    end
  end

endmodule
