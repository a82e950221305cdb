// One address chosen by the solver is tracked, and every read of it must
// return its last write and hold until the next read
module fv_mrd_ram_track #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 5
) (
    input logic                     i_clk,
    input logic                     i_we,
    input logic [$clog2(DEPTH)-1:0] i_waddr,
    input logic [        WIDTH-1:0] i_wdata,
    input logic                     i_re,
    input logic [$clog2(DEPTH)-1:0] i_raddr,
    input logic [        WIDTH-1:0] i_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // Tracked address: a register with no initial value that never changes
  logic [ADDR_W-1:0] tracked;

  always_ff @(posedge i_clk) tracked <= tracked;

  always_comb begin
    assume (32'(tracked) < DEPTH);
    if (i_we) assume (32'(i_waddr) < DEPTH);
    if (i_re) assume (32'(i_raddr) < DEPTH);
  end

  // Last write to the tracked address, and the word the last read returns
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
      f_read_last_write : assert (i_rdata == read_word_r);
    end
  end

endmodule
