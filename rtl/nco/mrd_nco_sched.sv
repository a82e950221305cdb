// NCO frequency plan. Every cycle we decide the frequency of the word that will
// be on i_x NCO_APPLY_DELAY cycles later, then carry that plan down a short
// delay line so the ramp can rebuild its slot products before the word arrives.
module mrd_nco_sched
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  mrd_nco_cfg_t                  i_cfg,
    input  logic                          i_cfg_wr,
    input  logic                          i_fest_valid,
    input  logic signed  [     NCO_W-1:0] i_fest_freq,
    input  logic                          i_restart,
    output logic signed  [     NCO_W-1:0] o_next_freq,
    output logic         [BLOCKS_MAX-1:0] o_next_new,
    output logic signed  [     NCO_W-1:0] o_cur_freq,
    output logic         [BLOCKS_MAX-1:0] o_cur_new
);

  localparam int unsigned BLOCKS = blocks_per_word(PARALLEL);
  localparam int unsigned WORDS_PER_BLOCK = words_per_block(PARALLEL);
  localparam int unsigned POS_W = (WORDS_PER_BLOCK > 1) ? $clog2(WORDS_PER_BLOCK) : 1;
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(WORDS_PER_BLOCK - 1);
  localparam logic [POS_W-1:0] POS_RESET = POS_W'(NCO_APPLY_DELAY % WORDS_PER_BLOCK);
  localparam int unsigned DEPTH = NCO_APPLY_DELAY;

  // The word at the rotation input reaches the carrier-recovery grid LAT_NCO
  // cycles later, and the position counter ignores that offset, so the latency
  // must span whole blocks
  if (LAT_NCO % WORDS_PER_BLOCK != 0) begin : g_grid_check
    $error(
        "LAT_NCO (%0d) is not a multiple of the words per block (%0d)", LAT_NCO, WORDS_PER_BLOCK
    );
  end

  // Events
  // A restart is a new frequency of zero, and it wins over an estimate in the
  // same cycle. With the manual frequency in force there is nothing to clear.
  // A register write counts only when it changes the frequency last planned,
  // whatever its source, because a flag would empty the spread average for a
  // frequency that did not change.
  logic                    clear_hit;
  logic                    write_hit;
  logic                    event_hit;
  logic signed [NCO_W-1:0] event_freq;
  logic signed [NCO_W-1:0] init_freq;
  logic signed [NCO_W-1:0] last_freq;

  assign init_freq  = i_cfg.manual ? i_cfg.freq : '0;
  assign clear_hit  = i_restart && !i_cfg.manual;
  assign write_hit  = i_cfg_wr && (i_cfg.freq != last_freq);
  assign event_hit  = clear_hit || (i_cfg.manual ? write_hit : i_fest_valid);
  assign event_freq = clear_hit ? '0 : (i_cfg.manual ? i_cfg.freq : i_fest_freq);

  // Plan for the look-ahead word
  // plan_*_r[i] describes the word i+1 cycles behind the look-ahead word, so the
  // last entry belongs to the word on i_x now. The frequency kept is the one of
  // the last block of that word.
  logic signed [     NCO_W-1:0] plan_freq_r   [DEPTH];
  logic        [BLOCKS_MAX-1:0] plan_new_r    [DEPTH];
  logic signed [     NCO_W-1:0] plan_freq_nxt;
  logic        [BLOCKS_MAX-1:0] plan_new_nxt;

  if (BLOCKS > 1) begin : g_split
    // The next block start always falls inside the look-ahead word itself, so an
    // event never waits and there is nothing to replace.
    assign last_freq     = plan_freq_r[0];
    assign plan_freq_nxt = event_hit ? event_freq : plan_freq_r[0];
    assign plan_new_nxt  = event_hit ? BLOCKS_MAX'(1 << (BLOCKS - 1)) : '0;
  end else begin : g_whole
    logic                    pend_r;
    logic                    pend_nxt;
    logic                    pend_written_r;
    logic                    pend_written_nxt;
    logic signed [NCO_W-1:0] pend_freq_r;
    logic signed [NCO_W-1:0] pend_freq_nxt;
    logic        [POS_W-1:0] pos_r;
    logic        [POS_W-1:0] pos_nxt;
    logic                    apply;
    logic                    waiting;
    logic                    cancel;

    // Hold the event until the look-ahead word opens a block. A later event
    // before then only swaps the value.
    assign last_freq = pend_r ? pend_freq_r : plan_freq_r[0];
    assign apply = pend_r && (pos_r == '0);
    assign waiting = pend_r && !apply;
    assign pend_freq_nxt = event_hit ? event_freq : pend_freq_r;
    assign pos_nxt = (pos_r == POS_LAST) ? '0 : pos_r + 1'b1;
    assign plan_freq_nxt = apply ? pend_freq_r : plan_freq_r[0];
    assign plan_new_nxt = BLOCKS_MAX'(apply);

    // A waiting change made by register writes alone is dropped when a write
    // brings the frequency back to the planned one, because its block would
    // be flagged with no change of frequency. An estimate or a restart merged
    // into it keeps the flag.
    assign cancel = waiting && pend_written_r && i_cfg.manual && i_cfg_wr &&
        (i_cfg.freq == plan_freq_r[0]);
    assign pend_nxt = !cancel && (event_hit || waiting);
    assign pend_written_nxt = event_hit ? i_cfg.manual && (pend_written_r || !waiting) :
        pend_written_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r         <= 1'b0;
        pend_written_r <= 1'b0;
        pos_r          <= POS_RESET;
      end else begin
        pend_r         <= pend_nxt;
        pend_written_r <= pend_written_nxt;
        pos_r          <= pos_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      pend_freq_r <= pend_freq_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        plan_freq_r[i] <= init_freq;
        plan_new_r[i]  <= '0;
      end
    end else begin
      plan_freq_r[0] <= plan_freq_nxt;
      plan_new_r[0]  <= plan_new_nxt;
      for (int i = 1; i < DEPTH; i++) begin
        plan_freq_r[i] <= plan_freq_r[i-1];
        plan_new_r[i]  <= plan_new_r[i-1];
      end
    end
  end

  // Plan outputs
  // During reset the next word is word 0, and it must see the register bank as
  // sampled on the last reset edge, so bypass the delay line.
  assign o_next_freq = i_rst_n ? plan_freq_r[DEPTH-2] : init_freq;
  assign o_next_new  = plan_new_r[DEPTH-2];
  assign o_cur_freq  = i_rst_n ? plan_freq_r[DEPTH-1] : init_freq;
  assign o_cur_new   = plan_new_r[DEPTH-1];

  // Assertions
  // verilog_format: off
  if (BLOCKS > 1) begin : g_split_check
    a_tag_delay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n [* DEPTH + 1] |-> o_cur_new == {$past(event_hit, DEPTH), 1'b0});
  end else begin : g_whole_check
    a_pend_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_whole.pend_r |-> ##[0:WORDS_PER_BLOCK-1] (g_whole.apply || g_whole.cancel));
    a_pend_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_whole.apply && !event_hit |=> !g_whole.pend_r);
    a_cancel_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_whole.cancel |=> !g_whole.pend_r);
    a_written_changes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_whole.pend_r && g_whole.pend_written_r |-> g_whole.pend_freq_r != plan_freq_r[0]);
  end
  // verilog_format: on

endmodule
