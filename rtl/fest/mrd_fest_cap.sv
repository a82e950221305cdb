// Capture buffer. One single-port RAM per pair of slots takes the whole word in
// a capture cycle, and the load reads back one slot pair of both polarizations
// per cycle, registered after the RAM select. Enable, address and read select
// come from registered copies, one set per group of RAMs, so no control net
// fans out to the whole buffer.
module mrd_fest_cap
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
#(
    parameter  int unsigned PARALLEL    = 128,
    localparam int unsigned DEPTH       = FEST_N_MAX / PARALLEL,
    localparam int unsigned WADDR_W     = $clog2(DEPTH),
    localparam int unsigned PAIRS       = PARALLEL / 2,
    localparam int unsigned PAIR_W      = (PAIRS > 1) ? $clog2(PAIRS) : 1,
    localparam int unsigned GROUP_PAIRS = (PAIRS < CAP_GROUP_PAIRS) ? PAIRS : CAP_GROUP_PAIRS,
    localparam int unsigned GROUPS      = PAIRS / GROUP_PAIRS,
    localparam int unsigned MEMBER_W    = (GROUP_PAIRS > 1) ? $clog2(GROUP_PAIRS) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Capture, window of the next cycle and word of this one
    input  logic                    i_capture_next,
    input  logic                    i_valid,
    input  mrd_sym_t [PARALLEL-1:0] i_x,
    input  mrd_sym_t [PARALLEL-1:0] i_y,
    // Load read of the next cycle
    input  logic                    i_rd_next,
    input  logic     [  PAIR_W-1:0] i_rd_pair_next,
    input  logic     [ WADDR_W-1:0] i_raddr_next,
    output mrd_sym_t [         1:0] o_x,
    output mrd_sym_t [         1:0] o_y
);

  typedef struct packed {
    mrd_sym_t [1:0] y;
    mrd_sym_t [1:0] x;
  } cap_word_t;

  cap_word_t [ PAIRS-1:0]               rd_word;

  // Control copies, one set per group
  logic      [GROUPS-1:0]               capture_r;
  logic      [GROUPS-1:0][ WADDR_W-1:0] waddr_r;
  logic      [GROUPS-1:0]               rd_hit_r;
  logic      [GROUPS-1:0][MEMBER_W-1:0] rd_member_r;
  logic      [GROUPS-1:0][ WADDR_W-1:0] raddr_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic rd_hit_next;

    assign rd_hit_next = i_rd_next && ((i_rd_pair_next >> MEMBER_W) == PAIR_W'(g));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        capture_r[g] <= 1'b0;
        waddr_r[g]   <= '0;
        rd_hit_r[g]  <= 1'b0;
      end else begin
        capture_r[g] <= i_capture_next;
        waddr_r[g]   <= (capture_r[g] && i_valid) ? waddr_r[g] + 1'b1 : '0;
        rd_hit_r[g]  <= rd_hit_next;
      end
    end

    always_ff @(posedge i_clk) begin
      rd_member_r[g] <= i_rd_pair_next[MEMBER_W-1:0];
      raddr_r[g]     <= i_raddr_next;
    end
  end

  // RAMs. Every capture cycle writes, valid or not, so the enable never waits
  // for i_valid. A word written in a gap is overwritten by the valid run that
  // follows, because that run restarts at row 0 and covers every row.
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    localparam int unsigned G = p / GROUP_PAIRS;

    logic                    en;
    logic      [WADDR_W-1:0] addr;
    cap_word_t               wdata;

    assign en      = capture_r[G] || (rd_hit_r[G] && rd_member_r[G] == MEMBER_W'(p % GROUP_PAIRS));
    assign addr    = capture_r[G] ? waddr_r[G] : raddr_r[G];
    assign wdata.x = i_x[2*p+:2];
    assign wdata.y = i_y[2*p+:2];

    mrd_ram_1p #(
        .WIDTH(CAP_WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (capture_r[G]),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rd_word[p])
    );
  end

  // Slot pair select
  logic [PAIR_W-1:0] pair_issue_r;
  logic [PAIR_W-1:0] pair_r;

  always_ff @(posedge i_clk) begin
    pair_issue_r <= i_rd_pair_next;
    pair_r       <= pair_issue_r;
    o_x          <= rd_word[pair_r].x;
    o_y          <= rd_word[pair_r].y;
  end

  // Assertions
  // verilog_format: off
  for (genvar g = 1; g < GROUPS; g++) begin : g_chk_copy
    a_copies_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        capture_r[g] == capture_r[0] && waddr_r[g] == waddr_r[0]);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_chk_next
    a_capture_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        capture_r[g] == $past(i_rst_n && i_capture_next));
  end

  a_no_read_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(capture_r[0] && |rd_hit_r));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_hit_r));
  // verilog_format: on

endmodule
