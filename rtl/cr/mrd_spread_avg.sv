// Running spread sums, fill count and direction vote of one polarization
//
// Samples get consecutive delay-line slots as they arrive, and the (c, s) pair
// that leaves the window is read from the delay line one cycle ahead of the
// update. The blocks of one word are applied in order with a single
// multi-operand add on each sum, and the state after every block is registered
// for its output. At two blocks per word the delay line is split into even and
// odd slots. Each block brings up to two direction samples, head then tail.
module mrd_spread_avg
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL),
    localparam int unsigned AVG_W = $bits(CR_CFG_DEFAULT.avg_log2)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_tick,
    input  logic                                           i_restart,
    input  logic             [         BPW-1:0]            i_clear,
    input  logic             [         BPW-1:0][AVG_W-1:0] i_avg_log2,
    input  logic             [         BPW-1:0]            i_has_spread,
    input  mrd_spread_pair_t [         BPW-1:0]            i_pair,
    input  logic             [         BPW-1:0][      1:0] i_has_dir,
    input  logic             [         BPW-1:0][      1:0] i_dir_pos,
    output logic signed      [SPREAD_SUM_W-1:0]            o_sum_c     [BPW],
    output logic signed      [SPREAD_SUM_W-1:0]            o_sum_s     [BPW],
    output logic             [         BPW-1:0]            o_full,
    output logic             [         BPW-1:0]            o_vote_pos
);

  localparam int unsigned PTR_W = AVG_LOG2_MAX;
  localparam int unsigned CNT_W = AVG_LOG2_MAX + 1;
  localparam int unsigned SUM_W = SPREAD_SUM_W;
  localparam int unsigned BANKS = BPW;
  localparam int unsigned BANK_LOG2 = $clog2(BANKS);
  localparam int unsigned ROW_W = PTR_W - BANK_LOG2;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned HELD_W = $clog2(VOTE_LEN + 1);
  localparam int unsigned TALLY_W = HELD_W + 1;
  localparam int unsigned DIRS = 2;
  localparam int unsigned DELTA_W = $clog2(2 * DIRS * BPW + 1) + 1;
  localparam int unsigned PAIR_W = $bits(mrd_spread_pair_t);

  // The latest NEAR samples can still be on their way into the delay line
  // when a window of 2^A <= NEAR needs them, so they are kept in flops.
  localparam int unsigned NEAR = BPW;
  localparam int unsigned NEAR_LOG2 = $clog2(NEAR);

  localparam logic signed [SUM_W-1:0] SUM_ZERO = '0;

  function automatic logic [ROW_W-1:0] row_of(input logic [PTR_W-1:0] slot);
    return ROW_W'(slot >> BANK_LOG2);
  endfunction

  function automatic logic signed [SUM_W-1:0] term(input logic on,
                                                   input logic signed [COS_W-1:0] value);
    return on ? SUM_W'(value) : SUM_ZERO;
  endfunction

  // Stage A slots and read requests
  logic [PTR_W-1:0]           wptr_r;
  logic [PTR_W-1:0]           wptr_nxt;
  logic [PTR_W-1:0]           slot     [BPW];
  logic [PTR_W-1:0]           old_slot [BPW];
  logic [  BPW-1:0]           add;
  logic [  BPW-1:0]           clear;
  logic [  BPW-1:0][DIRS-1:0] dir;
  logic [  BPW-1:0]           far;
  logic [  BPW-1:0]           rd;

  // After a clear in the word the count stays below any far window, so no
  // read is issued. This also keeps the two reads of a word in distinct banks.
  always_comb begin
    logic [PTR_W-1:0] next;
    logic             cleared;
    next    = (i_tick && i_restart) ? '0 : wptr_r;
    cleared = 1'b0;
    for (int b = 0; b < int'(BPW); b++) begin
      add[b]      = i_tick && i_has_spread[b];
      clear[b]    = i_tick && i_clear[b];
      dir[b]      = i_tick ? i_has_dir[b] : '0;
      far[b]      = i_avg_log2[b] > AVG_W'(NEAR_LOG2);
      cleared     = cleared || clear[b];
      slot[b]     = next;
      old_slot[b] = next - PTR_W'(1 << i_avg_log2[b]);
      rd[b]       = add[b] && far[b] && !cleared;
      next        = next + PTR_W'(add[b]);
    end
    wptr_nxt = next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wptr_r <= '0;
    else wptr_r <= wptr_nxt;
  end

  logic                                   a_tick_r;
  logic             [  BPW-1:0]           a_add_r;
  logic             [  BPW-1:0]           a_clear_r;
  logic             [  BPW-1:0][DIRS-1:0] a_dir_r;
  logic             [  BPW-1:0][DIRS-1:0] a_dir_pos_r;
  logic             [  BPW-1:0]           a_far_r;
  logic             [  BPW-1:0]           a_two_r;
  mrd_spread_pair_t                       a_pair_r     [BPW];
  logic             [PTR_W-1:0]           a_slot_r     [BPW];
  logic             [CNT_W-1:0]           a_length_r   [BPW];
  logic             [CNT_W-1:0]           a_length_m1_r[BPW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_tick_r  <= 1'b0;
      a_add_r   <= '0;
      a_clear_r <= '0;
      a_dir_r   <= '0;
    end else begin
      a_tick_r  <= i_tick;
      a_add_r   <= add;
      a_clear_r <= clear;
      a_dir_r   <= dir;
    end
  end

  always_ff @(posedge i_clk) begin
    a_dir_pos_r <= i_dir_pos;
    a_far_r     <= far;
    for (int b = 0; b < int'(BPW); b++) begin
      a_two_r[b]       <= i_avg_log2[b] == AVG_W'(1);
      a_pair_r[b]      <= i_pair[b];
      a_slot_r[b]      <= slot[b];
      a_length_r[b]    <= CNT_W'(1 << i_avg_log2[b]);
      a_length_m1_r[b] <= CNT_W'((1 << i_avg_log2[b]) - 1);
    end
  end

  // Delay line banks
  mrd_spread_pair_t old_far[BPW];

  if (BANKS == 1) begin : g_one_bank

    mrd_spread_pair_t rdata;

    mrd_ram_1r1w #(
        .WIDTH(PAIR_W),
        .DEPTH(ROWS)
    ) u_line (
        .i_clk  (i_clk),
        .i_we   (a_add_r[0]),
        .i_waddr(row_of(a_slot_r[0])),
        .i_wdata(a_pair_r[0]),
        .i_re   (rd[0]),
        .i_raddr(row_of(old_slot[0])),
        .o_rdata(rdata)
    );

    assign old_far[0] = rdata;

  end else begin : g_two_banks

    // Even and odd slots, so the consecutive slots of one word never share a bank
    mrd_spread_pair_t rdata[BANKS];
    logic [BPW-1:0] a_bank_r;

    always_ff @(posedge i_clk) begin
      for (int b = 0; b < int'(BPW); b++) a_bank_r[b] <= old_slot[b][0];
    end

    for (genvar j = 0; j < int'(BANKS); j++) begin : g_bank
      logic                         we;
      logic             [ROW_W-1:0] waddr;
      mrd_spread_pair_t             wdata;
      logic                         re;
      logic             [ROW_W-1:0] raddr;

      always_comb begin
        we    = 1'b0;
        waddr = '0;
        wdata = '0;
        re    = 1'b0;
        raddr = '0;
        for (int b = 0; b < int'(BPW); b++) begin
          if (a_add_r[b] && (a_slot_r[b][0] == 1'(j))) begin
            we    = 1'b1;
            waddr = row_of(a_slot_r[b]);
            wdata = a_pair_r[b];
          end
          if (rd[b] && (old_slot[b][0] == 1'(j))) begin
            re    = 1'b1;
            raddr = row_of(old_slot[b]);
          end
        end
      end

      mrd_ram_1r1w #(
          .WIDTH(PAIR_W),
          .DEPTH(ROWS)
      ) u_line (
          .i_clk  (i_clk),
          .i_we   (we),
          .i_waddr(waddr),
          .i_wdata(wdata),
          .i_re   (re),
          .i_raddr(raddr),
          .o_rdata(rdata[j])
      );
    end

    for (genvar b = 0; b < int'(BPW); b++) begin : g_old
      assign old_far[b] = rdata[a_bank_r[b]];
    end

  end

  // Stage B sums, count and vote per block
  logic signed      [   SUM_W-1:0] sum_c_r;
  logic signed      [   SUM_W-1:0] sum_s_r;
  logic             [   CNT_W-1:0] count_r;
  logic             [VOTE_LEN-1:0] vote_hist_r;
  logic             [  HELD_W-1:0] vote_held_r;
  logic signed      [ TALLY_W-1:0] vote_tally_r;
  mrd_spread_pair_t                recent_r        [NEAR];

  mrd_spread_pair_t                old             [ BPW];
  logic             [     BPW-1:0] sub;
  logic             [     BPW-1:0] full_after;
  logic             [   CNT_W-1:0] count_after     [ BPW];
  logic signed      [   SUM_W-1:0] sum_c_after     [ BPW];
  logic signed      [   SUM_W-1:0] sum_s_after     [ BPW];
  logic             [VOTE_LEN-1:0] vote_hist_nxt;
  logic             [  HELD_W-1:0] vote_held_nxt;
  logic signed      [ TALLY_W-1:0] vote_tally_nxt;
  logic             [     BPW-1:0] vote_sign_after;
  mrd_spread_pair_t                recent_nxt      [NEAR];

  // Leaving pair, from the flops for short windows
  always_comb begin
    mrd_spread_pair_t window[NEAR];
    window = recent_r;
    for (int b = 0; b < int'(BPW); b++) begin
      if (a_far_r[b]) old[b] = old_far[b];
      else if (NEAR > 1 && a_two_r[b]) old[b] = window[NEAR-1];
      else old[b] = window[0];
      if (a_add_r[b]) begin
        for (int n = int'(NEAR) - 1; n > 0; n--) window[n] = window[n-1];
        window[0] = a_pair_r[b];
      end
    end
    recent_nxt = window;
  end

  // Count. The full flags that gate the subtractions come straight from
  // comparisons on count_r to keep the increment off the sum's path.
  always_comb begin
    logic [CNT_W-1:0] count;
    logic             full;
    logic             almost;
    count  = count_r;
    full   = count_r == a_length_r[0];
    almost = count_r == a_length_m1_r[0];
    for (int b = 0; b < int'(BPW); b++) begin
      if (a_clear_r[b]) begin
        count  = '0;
        full   = 1'b0;
        almost = a_length_m1_r[b] == '0;
      end
      sub[b] = a_add_r[b] && full;
      if (a_add_r[b] && !full) count = count + 1'b1;
      full           = full || (a_add_r[b] && almost);
      almost         = count == a_length_m1_r[b];
      full_after[b]  = full;
      count_after[b] = count;
    end
  end

  // Sums after each block as one add of masked terms each. A clear at block j
  // drops the held sums and the terms of the blocks before j.
  always_comb begin
    for (int b = 0; b < int'(BPW); b++) begin
      logic           keep;
      logic [BPW-1:0] keep_term;
      keep = 1'b1;
      keep_term = '0;
      for (int j = b; j >= 0; j--) begin
        keep_term[j] = keep;
        keep = keep && !a_clear_r[j];
      end
      sum_c_after[b] = keep ? sum_c_r : SUM_ZERO;
      sum_s_after[b] = keep ? sum_s_r : SUM_ZERO;
      for (int j = 0; j <= b; j++) begin
        sum_c_after[b] = sum_c_after[b] + term(keep_term[j] && a_add_r[j], a_pair_r[j].c) -
            term(keep_term[j] && sub[j], old[j].c);
        sum_s_after[b] = sum_s_after[b] + term(keep_term[j] && a_add_r[j], a_pair_r[j].s) -
            term(keep_term[j] && sub[j], old[j].s);
      end
    end
  end

  // Vote as a running tally of +1 and -1 entries. The entry that leaves a
  // full vote is the oldest bit of the history. The entries of one word are
  // summed in a short delta, so the wide tally takes a single add per block.
  always_comb begin
    logic        [VOTE_LEN-1:0] hist;
    logic        [  HELD_W-1:0] held;
    logic signed [ TALLY_W-1:0] base;
    logic signed [ DELTA_W-1:0] delta;
    hist  = vote_hist_r;
    held  = vote_held_r;
    base  = vote_tally_r;
    delta = '0;
    for (int b = 0; b < int'(BPW); b++) begin
      if (a_clear_r[b]) begin
        held  = '0;
        base  = '0;
        delta = '0;
      end
      for (int d = 0; d < int'(DIRS); d++) begin
        if (a_dir_r[b][d]) begin
          if (held == HELD_W'(VOTE_LEN))
            delta = delta - (hist[VOTE_LEN-1] ? DELTA_W'(1) : -DELTA_W'(1));
          else held = held + 1'b1;
          delta = delta + (a_dir_pos_r[b][d] ? DELTA_W'(1) : -DELTA_W'(1));
          hist  = {hist[VOTE_LEN-2:0], a_dir_pos_r[b][d]};
        end
      end
      vote_sign_after[b] = (base + TALLY_W'(delta)) >= 0;
    end
    vote_tally_nxt = base + TALLY_W'(delta);
    vote_hist_nxt  = hist;
    vote_held_nxt  = held;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_c_r      <= '0;
      sum_s_r      <= '0;
      count_r      <= '0;
      vote_held_r  <= '0;
      vote_tally_r <= '0;
    end else begin
      sum_c_r      <= sum_c_after[BPW-1];
      sum_s_r      <= sum_s_after[BPW-1];
      count_r      <= count_after[BPW-1];
      vote_held_r  <= vote_held_nxt;
      vote_tally_r <= vote_tally_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    recent_r    <= recent_nxt;
    vote_hist_r <= vote_hist_nxt;
  end

  // Per-block results
  logic signed [SUM_W-1:0] sum_c_out_r[BPW];
  logic signed [SUM_W-1:0] sum_s_out_r[BPW];
  logic        [  BPW-1:0] full_out_r;
  logic        [  BPW-1:0] vote_out_r;

  always_ff @(posedge i_clk) begin
    if (a_tick_r) begin
      sum_c_out_r <= sum_c_after;
      sum_s_out_r <= sum_s_after;
      full_out_r  <= full_after;
      vote_out_r  <= vote_sign_after;
    end
  end

  assign o_sum_c    = sum_c_out_r;
  assign o_sum_s    = sum_s_out_r;
  assign o_full     = full_out_r;
  assign o_vote_pos = vote_out_r;

  // Assertions
  for (genvar b = 0; b < int'(BPW); b++) begin : g_chk
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_tick_r |-> (count_after[b] <= a_length_r[b]))
    else $error("mrd_spread_avg: count %0d above %0d", count_after[b], a_length_r[b]);

    a_full_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_tick_r |-> (full_after[b] == (count_after[b] == a_length_r[b])))
    else $error("mrd_spread_avg: full flag disagrees with the count");

    a_sum_c_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_tick_r |-> ((int'(sum_c_after[b]) <= int'(count_after[b]) * COS_ONE)
                    && (int'(sum_c_after[b]) >= -int'(count_after[b]) * COS_ONE)))
    else
      $error("mrd_spread_avg: cosine sum %0d beyond %0d samples", sum_c_after[b], count_after[b]);

    a_sum_s_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_tick_r |-> ((int'(sum_s_after[b]) <= int'(count_after[b]) * COS_ONE)
                    && (int'(sum_s_after[b]) >= -int'(count_after[b]) * COS_ONE)))
    else $error("mrd_spread_avg: sine sum %0d beyond %0d samples", sum_s_after[b], count_after[b]);
  end

  if (BPW > 1) begin : g_chk_banks
    a_read_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd[0] && rd[1]) |-> (old_slot[0][0] != old_slot[1][0]))
    else $error("mrd_spread_avg: two reads of one bank");

    a_write_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (a_add_r[0] && a_add_r[1]) |-> (a_slot_r[0][0] != a_slot_r[1][0]))
    else $error("mrd_spread_avg: two writes to one bank");
  end

  function automatic int held_tally(input logic [VOTE_LEN-1:0] hist, input logic [HELD_W-1:0] held);
    int t = 0;
    for (int i = 0; i < int'(VOTE_LEN); i++) if (i < int'(held)) t += hist[i] ? 1 : -1;
    return t;
  endfunction

  int vote_entries;
  assign vote_entries = held_tally(vote_hist_r, vote_held_r);

  a_vote_tally :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(vote_tally_r) == vote_entries)
  else
    $error("mrd_spread_avg: vote tally %0d, held entries sum to %0d", vote_tally_r, vote_entries);

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (a_tick_r && a_clear_r[BPW-1] && !a_add_r[BPW-1]) |=> (count_r == '0))
  else $error("mrd_spread_avg: clear left samples behind");

endmodule
