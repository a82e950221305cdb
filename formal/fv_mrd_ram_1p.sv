// Formal harness of mrd_ram_1p: one address chosen by the solver is tracked,
// and every read of it returns its last write and holds until the next read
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] rdata;

  mrd_ram_1p u_dut (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(rdata)
  );

  // Tracked address: a register with no initial value that never changes
  logic [ADDR_W-1:0] tracked;

  always_ff @(posedge i_clk) tracked <= tracked;

  always_comb begin
    assume (32'(tracked) < DEPTH);
    if (i_en) assume (32'(i_addr) < DEPTH);
  end

  // Last write to the tracked address, and the word the last read returned
  logic             written_r = 1'b0;
  logic [WIDTH-1:0] word_r;
  logic             read_r = 1'b0;
  logic [WIDTH-1:0] read_word_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we && i_addr == tracked) begin
      written_r <= 1'b1;
      word_r    <= i_wdata;
    end
    if (i_en && !i_we) begin
      read_r      <= (i_addr == tracked) && written_r;
      read_word_r <= word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      f_read_last_write : assert (rdata == read_word_r);
    end
  end

endmodule
