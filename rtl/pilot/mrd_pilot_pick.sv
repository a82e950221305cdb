// Pilot quadrants of one output. The live pilots come from the word at the
// pilot input. When a search result arrives, the HUNT pilots that passed
// while the winner was being chosen are picked from the three words behind
// it, which are still in the decision pipeline.
module mrd_pilot_pick
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned WPB      = words_per_block(PARALLEL),
    localparam int unsigned WORD_W   = (WPB > 1) ? $clog2(WPB) : 1,
    localparam int unsigned REPLAY   = 3 * BPW - 1
) (
    // Word of the block at the pilot input
    input  logic       [  WORD_W-1:0]               i_word,
    input  logic       [ PHASE_W-1:0]               i_slot,
    input  logic                                    i_valid,
    input  logic       [PARALLEL-1:0]               i_re_sign,
    input  logic       [PARALLEL-1:0]               i_im_sign,
    // Words one, two and three cycles behind. The third only counts at 128.
    input  logic       [ PHASE_W-1:0]               i_found_slot,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                    i_found_split,
    input  logic       [         2:0]               i_back_valid,
    input  logic       [         2:0][PARALLEL-1:0] i_back_re_sign,
    input  logic       [         2:0][PARALLEL-1:0] i_back_im_sign,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [     BPW-1:0]               o_present,
    output logic       [     BPW-1:0][  SLOT_W-1:0] o_slot,
    output mrd_pilot_t [     BPW-1:0]               o_pilot,
    output logic       [  REPLAY-1:0]               o_replay_present,
    output mrd_pilot_t [  REPLAY-1:0]               o_replay
);

  localparam int unsigned SPAN = (PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN;
  localparam int unsigned SPAN_W = $clog2(SPAN);
  localparam int unsigned SEL_W = $clog2(PARALLEL);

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
  for (genvar b = 0; b < BPW; b++) begin : g_live
    assign o_present[b] = pilot_here(i_slot, i_word);
    assign o_slot[b]    = pilot_slot(i_slot[SPAN_W-1:0], b);
    assign o_pilot[b]   = pilot_at(i_valid, i_re_sign, i_im_sign, o_slot[b][SEL_W-1:0]);
  end

  // Replay, oldest first: the second block of the word that ended the
  // search at 128, then every pilot of the next two words
  logic [1:0][WORD_W-1:0] back_word;

  for (genvar w = 0; w < 2; w++) begin : g_back_word
    assign back_word[w] = i_word - WORD_W'(w + 1);
  end

  if (BPW == 2) begin : g_split
    assign o_replay_present[0] = i_found_split;
    assign o_replay[0] = pilot_at(
        i_back_valid[2],
        i_back_re_sign[2],
        i_back_im_sign[2],
        SEL_W'(pilot_slot(
            i_found_slot[SPAN_W-1:0], 1))
    );
  end

  for (genvar w = 0; w < 2; w++) begin : g_replay
    for (genvar b = 0; b < BPW; b++) begin : g_pilot
      localparam int unsigned R = BPW - 1 + (1 - w) * BPW + b;
      assign o_replay_present[R] = pilot_here(i_found_slot, back_word[w]);
      assign o_replay[R] = pilot_at(
          i_back_valid[w],
          i_back_re_sign[w],
          i_back_im_sign[w],
          SEL_W'(pilot_slot(
              i_found_slot[SPAN_W-1:0], b))
      );
    end
  end

endmodule
