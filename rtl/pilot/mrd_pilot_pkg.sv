// Slicer and pilot logic sizes and types
package mrd_pilot_pkg;

  import mrd_pkg::*;

  // Acquisition limits
  localparam int unsigned SEARCH_BLOCKS = 256;
  localparam int unsigned SEARCH_MIN = 128;
  localparam int unsigned HUNT_LIMIT = 256;
  localparam int unsigned COUNT_W = $clog2(SEARCH_BLOCKS + 1);
  localparam int unsigned SEARCH_BLOCKS_W = $clog2(SEARCH_BLOCKS);
  localparam int unsigned HUNT_W = $clog2(HUNT_LIMIT);
  localparam int unsigned RUN_W = $clog2(SLIP_CONFIRM);
  localparam int unsigned MISS_W = $clog2(FRAME_MISS_LIMIT);

  // Positions
  localparam int unsigned SLOT_W = BLOCK_LOG2 + 1;
  localparam int unsigned PHASE_W = BLOCK_LOG2;
  localparam int unsigned INDEX_W = $clog2(FRAME_BLOCKS);
  localparam int unsigned SUPER_FRAMES = 4;
  localparam int unsigned SUPER_W = $clog2(SUPER_FRAMES * FRAME_LEN);
  localparam int unsigned FRAME_W = $clog2(FRAME_LEN);
  localparam int unsigned WORD_SPAN = (WORD_LEN - 1) * BLOCK_LEN;
  localparam int unsigned ERR_INC_W = 5;

  typedef enum logic [1:0] {
    ACQ_SEARCH  = 2'd0,
    ACQ_HUNT    = 2'd1,
    ACQ_CONFIRM = 2'd2,
    ACQ_FRAMED  = 2'd3
  } mrd_acq_e;

  typedef enum logic [1:0] {
    SRCH_IDLE   = 2'd0,
    SRCH_ARMED  = 2'd1,
    SRCH_ACTIVE = 2'd2
  } mrd_search_e;

  // Pilot of the current word, with its slot in the word
  typedef struct packed {
    logic              present;
    logic [SLOT_W-1:0] slot;
    logic [1:0]        corr;
  } mrd_seg_t;

  // Sign and inner flag per axis, inner flags zero in QPSK
  typedef struct packed {
    logic re_sign;
    logic re_inner;
    logic im_sign;
    logic im_inner;
  } mrd_dec_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] quad;
  } mrd_pilot_t;

  typedef mrd_pilot_t [WORD_LEN-1:0] mrd_window_t;

  // Word checks of the window that ends at a pilot, per polarization (X
  // first) and for the close matches per correction
  typedef struct packed {
    logic [1:0]      match;
    logic [1:0][1:0] acquire_corr;
    logic [1:0][3:0] start_close;
    logic [1:0][3:0] announce_close;
  } mrd_check_t;

  // Acquisition state of one output. The pilot window is kept beside it.
  typedef struct packed {
    mrd_acq_e           state;
    logic [PHASE_W-1:0] slot;
    logic               pol;
    logic [1:0]         corr;
    logic [INDEX_W-1:0] index;
    logic [HUNT_W-1:0]  hunt_count;
    logic [RUN_W-1:0]   run_len;
    logic [1:0]         run_corr;
    logic [MISS_W-1:0]  misses;
  } mrd_track_t;

  typedef struct packed {
    logic             slip;
    logic             announce;
    logic             loss;
    logic             timeout;
    logic             acquire;
    logic             framed;
    logic [RUN_W-1:0] errors;
  } mrd_track_ev_t;

  function automatic logic [1:0] quadrant(logic re_sign, logic im_sign);
    return {im_sign, re_sign ^ im_sign};
  endfunction

  function automatic logic signed [CR_W-1:0] axis_level(logic sign, logic inner, logic qam);
    logic signed [CR_W-1:0] mag;
    if (!qam) mag = CR_W'(QPSK_LEVEL);
    else if (inner) mag = CR_W'(QAM_S);
    else mag = CR_W'(QAM_OUTER);
    return sign ? -mag : mag;
  endfunction

  function automatic logic [1:0] word_quad(logic [2*WORD_LEN-1:0] word, int unsigned i);
    return word[2*i+:2];
  endfunction

  function automatic logic [2*WORD_LEN-1:0] start_word(logic pol);
    return pol ? START_WORD_Y : START_WORD_X;
  endfunction

  function automatic logic [2*WORD_LEN-1:0] announce_word(logic pol);
    return pol ? ANNOUNCE_WORD_Y : ANNOUNCE_WORD_X;
  endfunction

  // Differential match: every valid pilot sits at the same offset from the word
  function automatic logic word_match(mrd_window_t window, logic [2*WORD_LEN-1:0] word);
    logic [1:0] last;
    logic match;
    last  = window[WORD_LEN-1].quad - word_quad(word, WORD_LEN - 1);
    match = 1'b1;
    for (int i = 0; i < WORD_LEN; i++) begin
      match &= window[i].valid && (window[i].quad - word_quad(word, i) == last);
    end
    return match;
  endfunction

  // Absolute match under correction corr, with one mismatch allowed and
  // invalid pilots left out
  function automatic logic word_close(mrd_window_t window, logic [2*WORD_LEN-1:0] word,
                                      logic [1:0] corr);
    logic [WORD_LEN-1:0] miss;
    for (int i = 0; i < WORD_LEN; i++) begin
      miss[i] = window[i].valid && (window[i].quad - word_quad(word, i) != corr);
    end
    return (miss & (miss - 1'b1)) == '0;
  endfunction

  // The oldest pilot drops out
  // verilator lint_off UNUSEDSIGNAL
  function automatic mrd_window_t shift_in(mrd_window_t window, mrd_pilot_t pilot);
    return {pilot, window[WORD_LEN-1:1]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic mrd_check_t window_check(mrd_window_t window);
    mrd_check_t check;
    for (int pol = 0; pol < 2; pol++) begin
      check.match[pol] = word_match(window, start_word(1'(pol)));
      check.acquire_corr[pol] = window[WORD_LEN-1].quad -
          word_quad(start_word(1'(pol)), WORD_LEN - 1);
      for (int c = 0; c < 4; c++) begin
        check.start_close[pol][c] = word_close(window, start_word(1'(pol)), 2'(c));
        check.announce_close[pol][c] = word_close(window, announce_word(1'(pol)), 2'(c));
      end
    end
    return check;
  endfunction

endpackage
