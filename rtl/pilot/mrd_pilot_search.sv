// Pilot slot search of one output. Every valid symbol is compared with the
// one 64 symbols earlier and the counter of its slot counts equal decisions
// over 256 blocks. A search that ends goes on at the next block by itself, so
// the counters must hand their final counts to the argmax for one cycle. At
// 128 a search can end in the first block of a word, and then the second
// block's increments wait one cycle in the stash.
module mrd_pilot_search
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned WPB      = words_per_block(PARALLEL),
    localparam int unsigned WORD_W   = (WPB > 1) ? $clog2(WPB) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  mrd_dec_t [PARALLEL-1:0] i_dec,
    input  logic     [PARALLEL-1:0] i_qam,
    // Word of the block, zero at 64 and 128
    input  logic     [  WORD_W-1:0] i_word,
    input  logic                    i_restart,
    // SEARCH entered after i_enter_slot of this word. Only the second block
    // at 128 depends on the slot.
    input  logic                    i_enter,
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [  SLOT_W-1:0] i_enter_slot,
    // verilator lint_on UNUSEDSIGNAL
    // HUNT entered at the start of this word
    input  logic                    i_stop,
    // Winner, three cycles after the word that ended the search
    output logic                    o_found,
    output logic                    o_found_split,
    output logic     [ PHASE_W-1:0] o_found_slot
);

  localparam int unsigned CODE_W = $bits(mrd_dec_t) + 1;
  localparam int unsigned SPAN = (PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN;
  localparam logic [SEARCH_BLOCKS_W-1:0] BLOCKS_LAST = SEARCH_BLOCKS_W'(SEARCH_BLOCKS - 1);

  typedef logic [CODE_W-1:0] code_t;

  code_t [PARALLEL-1:0] code;

  for (genvar k = 0; k < PARALLEL; k++) begin : g_code
    assign code[k] = {i_qam[k], i_dec[k]};
  end

  // Increments, per slot of the block, for each block of the word
  logic [BPW-1:0][BLOCK_LEN-1:0] inc;

  if (BPW == 2) begin : g_hist_two
    code_t [BLOCK_LEN-1:0] hist_r;
    logic                  hist_valid_r;

    always_ff @(posedge i_clk) begin
      hist_r <= code[PARALLEL-1:BLOCK_LEN];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hist_valid_r <= 1'b0;
      end else begin
        hist_valid_r <= i_valid;
      end
    end

    for (genvar k = 0; k < BLOCK_LEN; k++) begin : g_inc
      assign inc[0][k] = i_valid && hist_valid_r && (code[k] == hist_r[k]);
      assign inc[1][k] = i_valid && (code[BLOCK_LEN+k] == code[k]);
    end
  end else begin : g_hist_one
    code_t [     WPB-1:0][PARALLEL-1:0] hist_r;
    logic  [     WPB-1:0]               hist_valid_r;
    logic  [PARALLEL-1:0]               inc_word;

    always_ff @(posedge i_clk) begin
      hist_r[0] <= code;
      for (int w = 1; w < WPB; w++) hist_r[w] <= hist_r[w-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hist_valid_r <= '0;
      end else begin
        hist_valid_r[0] <= i_valid;
        for (int w = 1; w < WPB; w++) hist_valid_r[w] <= hist_valid_r[w-1];
      end
    end

    for (genvar k = 0; k < PARALLEL; k++) begin : g_inc_word
      assign inc_word[k] = i_valid && hist_valid_r[WPB-1] && (code[k] == hist_r[WPB-1][k]);
    end

    for (genvar k = 0; k < BLOCK_LEN; k++) begin : g_inc
      assign inc[0][k] = (WORD_W'(k / SPAN) == i_word) && inc_word[k%SPAN];
    end
  end

  // Search control
  typedef enum logic [1:0] {
    BASE_KEEP,
    BASE_ZERO,
    BASE_STASH
  } base_e;

  // The run values assume no SEARCH entry in this word. An entry comes late
  // from the trackers, so it only selects at the end.
  mrd_search_e                       mode_r;
  mrd_search_e                       mode_run;
  mrd_search_e                       mode_nxt;
  logic        [SEARCH_BLOCKS_W-1:0] blocks_r;
  logic        [SEARCH_BLOCKS_W-1:0] blocks_run;
  logic        [SEARCH_BLOCKS_W-1:0] blocks_nxt;
  base_e                             base;
  logic        [            BPW-1:0] take;
  logic                              update_run;
  logic                              update;
  logic                              ended_run;
  logic                              ended;
  logic                              split_run;
  logic                              split;
  logic                              enter;
  logic                              enter_update;

  assign enter = i_enter && !i_restart;

  if (BPW == 2) begin : g_ctl_two
    logic stash_use_r;
    logic stash_run;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stash_use_r <= 1'b0;
      end else begin
        stash_use_r <= !enter && stash_run;
      end
    end

    always_comb begin
      mode_run = mode_r;
      blocks_run = blocks_r;
      stash_run = 1'b0;
      base = BASE_KEEP;
      take = '0;
      update_run = 1'b0;
      ended_run = 1'b0;
      split_run = 1'b0;
      if (i_restart) begin
        update_run = 1'b1;
        base = BASE_ZERO;
        take = 2'b11;
        mode_run = SRCH_ACTIVE;
        blocks_run = 2;
      end else if (i_stop) begin
        mode_run = SRCH_IDLE;
      end else if (stash_use_r) begin
        update_run = 1'b1;
        base = BASE_STASH;
        take = 2'b11;
        blocks_run = 3;
      end else begin
        case (mode_r)
          SRCH_ARMED: begin
            update_run = 1'b1;
            base = BASE_ZERO;
            take = 2'b11;
            mode_run = SRCH_ACTIVE;
            blocks_run = 2;
          end
          SRCH_ACTIVE: begin
            update_run = 1'b1;
            if (blocks_r == BLOCKS_LAST) begin
              take = 2'b01;
              ended_run = 1'b1;
              split_run = 1'b1;
              stash_run = 1'b1;
            end else begin
              take = 2'b11;
              if (blocks_r == BLOCKS_LAST - 1'b1) begin
                ended_run = 1'b1;
                mode_run  = SRCH_ARMED;
              end else begin
                blocks_run = blocks_r + SEARCH_BLOCKS_W'(2);
              end
            end
          end
          default: ;
        endcase
      end
    end

    // Entered in the first block: the search starts with the second
    assign enter_update = !i_enter_slot[SLOT_W-1];
    assign mode_nxt = !enter ? mode_run : enter_update ? SRCH_ACTIVE : SRCH_ARMED;
    assign blocks_nxt = !enter ? blocks_run : enter_update ? SEARCH_BLOCKS_W'(1) : blocks_r;
  end else begin : g_ctl_one
    logic first;
    logic last;

    assign first = i_word == '0;
    assign last  = i_word == WORD_W'(WPB - 1);

    always_comb begin
      mode_run = mode_r;
      blocks_run = blocks_r;
      base = BASE_KEEP;
      take = '0;
      update_run = 1'b0;
      ended_run = 1'b0;
      split_run = 1'b0;
      if ((i_restart || (mode_r == SRCH_ARMED && !i_stop)) && first) begin
        update_run = 1'b1;
        base = BASE_ZERO;
        take = 1'b1;
        mode_run = SRCH_ACTIVE;
        blocks_run = last ? 1 : 0;
      end else if (i_restart) begin
        mode_run = SRCH_ARMED;
      end else if (i_stop) begin
        mode_run = SRCH_IDLE;
      end else if (mode_r == SRCH_ACTIVE) begin
        update_run = 1'b1;
        take = 1'b1;
        if (last) begin
          if (blocks_r == BLOCKS_LAST) begin
            ended_run = 1'b1;
            mode_run  = SRCH_ARMED;
          end else begin
            blocks_run = blocks_r + 1'b1;
          end
        end
      end
    end

    assign enter_update = 1'b0;
    assign mode_nxt = enter ? SRCH_ARMED : mode_run;
    assign blocks_nxt = enter ? blocks_r : blocks_run;
  end

  assign update = enter ? enter_update : update_run;
  assign ended  = !enter && ended_run;
  assign split  = !enter && split_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= SRCH_ARMED;
      blocks_r <= '0;
    end else begin
      mode_r   <= mode_nxt;
      blocks_r <= blocks_nxt;
    end
  end

  // Counters
  logic [BLOCK_LEN-1:0][COUNT_W-1:0] count_r;
  logic [BLOCK_LEN-1:0][COUNT_W-1:0] count_run;
  logic [BLOCK_LEN-1:0][COUNT_W-1:0] count_nxt;
  logic [BLOCK_LEN-1:0]              stash;
  logic                              end_r;
  logic                              end_split_r;

  if (BPW == 2) begin : g_stash
    logic [BLOCK_LEN-1:0] stash_r;

    always_ff @(posedge i_clk) begin
      stash_r <= inc[1];
    end

    assign stash = stash_r;
  end else begin : g_no_stash
    assign stash = '0;
  end

  always_comb begin
    for (int k = 0; k < BLOCK_LEN; k++) begin
      case (base)
        BASE_ZERO: count_run[k] = '0;
        BASE_STASH: count_run[k] = COUNT_W'(stash[k]);
        default: count_run[k] = count_r[k];
      endcase
      for (int b = 0; b < BPW; b++) count_run[k] += COUNT_W'(take[b] && inc[b][k]);
      // A first-block entry counts the second block alone
      count_nxt[k] = enter ? COUNT_W'(inc[BPW-1][k]) : count_run[k];
    end
  end

  // Cleared at the start of every search, so no reset
  always_ff @(posedge i_clk) begin
    if (update) count_r <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r <= 1'b0;
      end_split_r <= 1'b0;
    end else begin
      end_r <= ended;
      end_split_r <= split;
    end
  end

  // Winner
  mrd_pilot_argmax u_argmax (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (end_r),
      .i_split (end_split_r),
      .i_cancel(i_restart || i_enter),
      .i_count (count_r),
      .o_found (o_found),
      .o_split (o_found_split),
      .o_slot  (o_found_slot)
  );

  // Assertions
`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r inside {SRCH_IDLE, SRCH_ARMED, SRCH_ACTIVE})
  else $error("mrd_pilot_search: illegal search mode");

  if (BPW == 2) begin : g_sva_two
    a_stash_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_ctl_two.stash_use_r |-> mode_r == SRCH_ACTIVE)
    else $error("mrd_pilot_search: stash in use outside a search");
  end

  if (WPB == 1) begin : g_sva_one
    a_word_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word == '0)
    else $error("mrd_pilot_search: word of the block set at one word per block");
  end

  a_end_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended |-> mode_r == SRCH_ACTIVE)
  else $error("mrd_pilot_search: search ended while not active");

  // Block parts taken since the search started, counted apart from blocks_r
  int unsigned taken_r;
  int unsigned taken_nxt;

  always_comb begin
    taken_nxt = taken_r;
    if (enter) begin
      taken_nxt = 32'(enter_update);
    end else if (update_run) begin
      case (base)
        BASE_ZERO: taken_nxt = 0;
        BASE_STASH: taken_nxt = 1;
        default: ;
      endcase
      taken_nxt += 32'($countones(take));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) taken_r <= 0;
    else taken_r <= taken_nxt;
  end

  a_search_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ended |-> taken_nxt == SEARCH_BLOCKS * WPB)
  else $error("mrd_pilot_search: search of the wrong length");

  a_split_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ended |-> split == (BPW == 2 && take == BPW'(1)))
  else $error("mrd_pilot_search: split flag off the block where the search ended");
`endif

endmodule
