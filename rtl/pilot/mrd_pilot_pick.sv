// Pilot quadrants of one output. The live pilots are picked from the word at
// the pilot input and registered, so the tracker sees them one cycle later
// together with the rest of stage one. A search result enters HUNT one word
// after it arrives, and in that cycle the pilots that passed since the search
// ended are picked from the four words behind the input and packed into the
// HUNT window.
module mrd_pilot_pick
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned WPB      = words_per_block(PARALLEL),
    localparam int unsigned WORD_W   = (WPB > 1) ? $clog2(WPB) : 1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Word of the block at the pilot input
    input  logic        [  WORD_W-1:0]               i_word,
    input  logic        [ PHASE_W-1:0]               i_slot,
    input  logic                                     i_valid,
    input  logic        [PARALLEL-1:0]               i_re_sign,
    input  logic        [PARALLEL-1:0]               i_im_sign,
    // Search result and the words one to four cycles behind. The fourth only
    // counts at 128.
    input  logic                                     i_found,
    input  logic        [ PHASE_W-1:0]               i_found_slot,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                     i_found_split,
    input  logic        [         3:0]               i_back_valid,
    input  logic        [         3:0][PARALLEL-1:0] i_back_re_sign,
    input  logic        [         3:0][PARALLEL-1:0] i_back_im_sign,
    // verilator lint_on UNUSEDSIGNAL
    // Pilots of the word one cycle behind the input
    output logic        [     BPW-1:0]               o_present,
    output logic        [     BPW-1:0][  SLOT_W-1:0] o_slot,
    output mrd_pilot_t  [     BPW-1:0]               o_pilot,
    // HUNT window and pilot count, one cycle after i_found
    output mrd_window_t                              o_hunt_window,
    output logic        [  HUNT_W-1:0]               o_hunt_count
);

  localparam int unsigned SPAN = (PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN;
  localparam int unsigned SPAN_W = $clog2(SPAN);
  localparam int unsigned SEL_W = $clog2(PARALLEL);
  localparam int unsigned REPLAY = 4 * BPW - 1;

  // Slot of pilot b of a word, and whether that word holds it
  function automatic logic [SLOT_W-1:0] pilot_slot(logic [SPAN_W-1:0] low, int unsigned b);
    return SLOT_W'(b * BLOCK_LEN) + SLOT_W'(low);
  endfunction

  function automatic logic pilot_here(logic [PHASE_W-1:0] slot, logic [WORD_W-1:0] word);
    return (WPB == 1) || (WORD_W'(slot >> SPAN_W) == word);
  endfunction

  function automatic mrd_pilot_t pilot_at(logic valid, logic [PARALLEL-1:0] re_sign,
                                          logic [PARALLEL-1:0] im_sign, logic [SEL_W-1:0] slot);
    mrd_pilot_t p;
    p.valid = valid;
    p.quad  = quadrant(re_sign[slot], im_sign[slot]);
    return p;
  endfunction

  // Live pilots
  logic       [BPW-1:0]             present;
  logic       [BPW-1:0][SLOT_W-1:0] slot;
  mrd_pilot_t [BPW-1:0]             pilot;

  for (genvar b = 0; b < BPW; b++) begin : g_live
    assign present[b] = pilot_here(i_slot, i_word);
    assign slot[b]    = pilot_slot(i_slot[SPAN_W-1:0], b);
    assign pilot[b]   = pilot_at(i_valid, i_re_sign, i_im_sign, slot[b][SEL_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    o_present <= present;
    o_slot    <= slot;
    o_pilot   <= pilot;
  end

  // Replay, oldest first: the second block of the word that ended the
  // search at 128, then every pilot of the next three words
  logic       [       2:0][WORD_W-1:0] back_word;
  logic       [REPLAY-1:0]             replay_present;
  mrd_pilot_t [REPLAY-1:0]             replay;

  for (genvar w = 0; w < 3; w++) begin : g_back_word
    assign back_word[w] = i_word - WORD_W'(w + 1);
  end

  if (BPW == 2) begin : g_split
    assign replay_present[0] = i_found_split;
    assign replay[0] = pilot_at(
        i_back_valid[3],
        i_back_re_sign[3],
        i_back_im_sign[3],
        SEL_W'(pilot_slot(
            i_found_slot[SPAN_W-1:0], 1))
    );
  end

  for (genvar w = 0; w < 3; w++) begin : g_replay
    for (genvar b = 0; b < BPW; b++) begin : g_pilot
      localparam int unsigned R = BPW - 1 + (2 - w) * BPW + b;
      assign replay_present[R] = pilot_here(i_found_slot, back_word[w]);
      assign replay[R] = pilot_at(
          i_back_valid[w],
          i_back_re_sign[w],
          i_back_im_sign[w],
          SEL_W'(pilot_slot(
              i_found_slot[SPAN_W-1:0], b))
      );
    end
  end

  // HUNT window
  mrd_window_t              hunt_window;
  logic        [HUNT_W-1:0] hunt_count;

  always_comb begin
    hunt_window = '0;
    hunt_count  = '0;
    for (int r = 0; r < REPLAY; r++) begin
      if (replay_present[r]) begin
        hunt_window = shift_in(hunt_window, replay[r]);
        hunt_count  = hunt_count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_found) begin
      o_hunt_window <= hunt_window;
      o_hunt_count  <= hunt_count;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_hunt_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_found |-> hunt_count <= HUNT_W'(WORD_LEN - 1))
  else $error("mrd_pilot_pick: replay long enough for a start word");
`endif

endmodule
