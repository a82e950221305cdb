// Capture buffer. One single-port RAM per pair of slots takes the whole word in
// a capture cycle, and the load reads back one slot pair of both polarizations
// per cycle, registered after the RAM select.
module mrd_fest_cap
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned DEPTH    = FEST_N_MAX / PARALLEL,
    localparam int unsigned WADDR_W  = $clog2(DEPTH),
    localparam int unsigned PAIRS    = PARALLEL / 2,
    localparam int unsigned PAIR_W   = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Capture
    input  logic                    i_we,
    input  logic     [ WADDR_W-1:0] i_waddr,
    input  mrd_sym_t [PARALLEL-1:0] i_x,
    input  mrd_sym_t [PARALLEL-1:0] i_y,
    // Load
    input  logic                    i_rd,
    input  logic     [  PAIR_W-1:0] i_rd_pair,
    input  logic     [ WADDR_W-1:0] i_raddr,
    output mrd_sym_t [         1:0] o_x,
    output mrd_sym_t [         1:0] o_y
);

  typedef struct packed {
    mrd_sym_t [1:0] y;
    mrd_sym_t [1:0] x;
  } cap_word_t;

  cap_word_t [PAIRS-1:0] rd_word;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    logic                    en;
    logic      [WADDR_W-1:0] addr;
    cap_word_t               wdata;

    assign en      = i_we || (i_rd && i_rd_pair == PAIR_W'(p));
    assign addr    = i_we ? i_waddr : i_raddr;
    assign wdata.x = i_x[2*p+:2];
    assign wdata.y = i_y[2*p+:2];

    mrd_ram_1p #(
        .WIDTH(CAP_WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (i_we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rd_word[p])
    );
  end

  // Slot pair select
  logic [PAIR_W-1:0] pair_r;

  always_ff @(posedge i_clk) begin
    pair_r <= i_rd_pair;
    o_x    <= rd_word[pair_r].x;
    o_y    <= rd_word[pair_r].y;
  end

  // Assertions
  // verilog_format: off
  a_no_read_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && i_rd));
  // verilog_format: on

endmodule
