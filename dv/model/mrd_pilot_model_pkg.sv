// Slicer and pilot reference model, bit exact, symbol by symbol
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
package mrd_pilot_model_pkg;
  import mrd_pkg::*;

  typedef enum int {
    ACQ_SEARCH,
    ACQ_HUNT,
    ACQ_CONFIRM,
    ACQ_FRAMED
  } mrd_acq_e;

  localparam int POL_X = 0;
  localparam int POL_Y = 1;
  localparam int SEARCH_BLOCKS = 256;
  localparam int SEARCH_WIN = 128;
  localparam int HUNT_PILOTS = 256;
  localparam int WORD_ERRORS_MAX = 1;

  // Lengths in symbols for the 64-bit symbol arithmetic
  localparam longint BLOCK_SYMBOLS = longint'(BLOCK_LEN);
  localparam longint FRAME_SYMBOLS = longint'(FRAME_LEN);
  localparam longint WORD_SYMBOLS = longint'(WORD_LEN) * BLOCK_SYMBOLS;
  localparam longint ANNOUNCE_SYMBOLS = longint'(ANNOUNCE_LEAD) * FRAME_SYMBOLS;

  // Slicer

  function automatic int slice_axis(int v, mrd_format_e format);
    if (format == FMT_QPSK) return (v >= 0) ? QPSK_LEVEL : -QPSK_LEVEL;
    if (v >= QAM_THRESH) return QAM_OUTER;
    if (v >= 0) return QAM_S;
    if (v >= -QAM_THRESH) return -QAM_S;
    return -QAM_OUTER;
  endfunction

  function automatic int quadrant_of(int re, int im);
    if (re >= 0) return (im >= 0) ? 0 : 3;
    return (im >= 0) ? 1 : 2;
  endfunction

  // Multiply by exp(-j*c*pi/2)
  function automatic void rotate_back(int c, inout int re, inout int im);
    int a = re;
    int b = im;
    case (c & 3)
      1: begin
        re = b;
        im = -a;
      end
      2: begin
        re = -a;
        im = -b;
      end
      3: begin
        re = -b;
        im = a;
      end
      default: ;
    endcase
  endfunction

  function automatic logic [1:0] gray_axis(int level);
    logic sign = level < 0;
    logic inner = (level == QAM_S) || (level == -QAM_S);
    return {sign, inner};
  endfunction

  function automatic logic [3:0] gray_nibble(int re, int im, mrd_format_e format);
    if (format == FMT_QPSK) return {2'b00, 1'(re < 0), 1'(im < 0)};
    return {gray_axis(re), gray_axis(im)};
  endfunction

  function automatic int word_quadrant(logic [2*WORD_LEN-1:0] word, int i);
    return int'(word[2*i+:2]);
  endfunction

  function automatic logic [2*WORD_LEN-1:0] start_word(int pol);
    return (pol == POL_X) ? START_WORD_X : START_WORD_Y;
  endfunction

  function automatic logic [2*WORD_LEN-1:0] announce_word(int pol);
    return (pol == POL_X) ? ANNOUNCE_WORD_X : ANNOUNCE_WORD_Y;
  endfunction

  function automatic longint floor_mod(longint v, longint m);
    longint r = v % m;
    return (r < 0) ? r + m : r;
  endfunction

  // First block start at or after a symbol
  function automatic longint block_ceil(longint n);
    return ((n + BLOCK_SYMBOLS - 1) / BLOCK_SYMBOLS) * BLOCK_SYMBOLS;
  endfunction

  // One equalizer output
  class mrd_pilot_output;
    int index;
    int verbose;
    mrd_acq_e state;
    int correction;
    int slot;
    int pol;

    // Slot search
    longint search_first;
    int counts[BLOCK_LEN];

    // Last 64 decisions, by n mod 64
    int history_re[BLOCK_LEN];
    int history_im[BLOCK_LEN];
    bit history_valid[BLOCK_LEN];

    // Last 16 pilots in HUNT and CONFIRM
    int pilot_q[$];
    bit pilot_valid[$];
    int hunt_pilots;
    longint confirm_at;

    // Framed
    longint frame_start;
    int word_q[WORD_LEN];
    bit word_valid[WORD_LEN];
    int word_c[WORD_LEN];
    int misses;
    int run_c;
    int run_len;
    bit run_crossed;
    bit hunt_invalid;

    // Events of the word in progress
    bit slip;
    int err_inc;
    bit announce;
    bit lost;
    longint announce_target;

    // Counters for coverage
    int slips;
    int errors;
    int announces;
    int words_missed;
    int words_found;
    int frames;

    // Coverage of the limits and of the invalid-pilot rules
    int words_found_one_off;
    int announces_one_off;
    int words_found_after_five;
    int words_kept_by_invalid;
    int runs_short;
    int slips_across_word;
    int run_skips;
    int matches_blocked;
    int timeouts_with_invalid;
    int words_at_hunt_entry;

    function new(int output_index);
      index   = output_index;
      verbose = 0;
      restart(0, 1'b1);
    endfunction

    function void log(longint n, string message);
      if (verbose != 0)
        $display("pilot model %s symbol %0d: %s", (index == 0) ? "x" : "y", n, message);
    endfunction

    // The decisions before a restart stay in the history: a search right
    // after it compares its first block with them, as with any valid symbol
    // n - 64. Only a reset empties the history.
    function void restart(longint first_symbol, bit clear_history);
      state = ACQ_SEARCH;
      correction = 0;
      slot = 0;
      pol = POL_X;
      for (int i = 0; i < BLOCK_LEN; i++) begin
        counts[i] = 0;
        if (clear_history) begin
          history_valid[i] = 1'b0;
          history_re[i] = 0;
          history_im[i] = 0;
        end
      end
      search_first = block_ceil(first_symbol);
      pilot_q.delete();
      pilot_valid.delete();
      hunt_pilots = 0;
      misses = 0;
      run_len = 0;
      run_c = 0;
      frame_start = 0;
    endfunction

    function void clear_events();
      slip = 1'b0;
      err_inc = 0;
      announce = 1'b0;
      lost = 1'b0;
    endfunction

    // Back to SEARCH from the symbol after n. A HUNT timeout keeps the
    // correction, a loss of frame clears it.
    function void enter_search(longint n);
      log(n, $sformatf("%s -> SEARCH", state.name()));
      state = ACQ_SEARCH;
      search_first = block_ceil(n + 1);
      for (int i = 0; i < BLOCK_LEN; i++) counts[i] = 0;
      run_len = 0;
      misses  = 0;
    endfunction

    function void lose_frame(longint n);
      enter_search(n);
      correction = 0;
    endfunction

    function void enter_hunt();
      state = ACQ_HUNT;
      pilot_q.delete();
      pilot_valid.delete();
      hunt_pilots  = 0;
      hunt_invalid = 1'b0;
    endfunction

    function void push_pilot(int q, bit valid);
      pilot_q.push_back(q);
      pilot_valid.push_back(valid);
      if (pilot_q.size() > WORD_LEN) begin
        void'(pilot_q.pop_front());
        void'(pilot_valid.pop_front());
      end
    endfunction

    // The last 16 pilots match the differences of a word
    function bit differential_match(logic [2*WORD_LEN-1:0] word);
      if (pilot_q.size() < WORD_LEN) return 1'b0;
      foreach (pilot_valid[i]) if (!pilot_valid[i]) return 1'b0;
      for (int i = 1; i < WORD_LEN; i++) begin
        int d_pilot = (pilot_q[i] - pilot_q[i-1]) & 3;
        int d_word = (word_quadrant(word, i) - word_quadrant(word, i - 1)) & 3;
        if (d_pilot != d_word) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int word_mismatches(logic [2*WORD_LEN-1:0] word);
      int count = 0;
      for (int i = 0; i < WORD_LEN; i++)
      if (word_valid[i] && (((word_q[i] - word_c[i]) & 3) != word_quadrant(word, i))) count++;
      return count;
    endfunction

    // As word_mismatches, with the invalid pilots counted
    function int raw_mismatches(logic [2*WORD_LEN-1:0] word);
      int count = 0;
      for (int i = 0; i < WORD_LEN; i++)
      if (((word_q[i] - word_c[i]) & 3) != word_quadrant(word, i)) count++;
      return count;
    endfunction

    // A differential match that only an invalid pilot prevents
    function bit blocked_match(logic [2*WORD_LEN-1:0] word);
      if (pilot_q.size() < WORD_LEN || differential_match(word)) return 1'b0;
      for (int i = 1; i < WORD_LEN; i++)
      if (((pilot_q[i] - pilot_q[i-1]) & 3) != ((word_quadrant(
              word, i
          ) - word_quadrant(
              word, i - 1
          )) & 3))
        return 1'b0;
      return 1'b1;
    endfunction

    function void end_search(longint n);
      int best = 0;
      for (int i = 1; i < BLOCK_LEN; i++) if (counts[i] > counts[best]) best = i;
      log(n, $sformatf("search ends, slot %0d count %0d", best, counts[best]));
      if (counts[best] >= SEARCH_WIN) begin
        slot = best;
        enter_hunt();
      end
      for (int i = 0; i < BLOCK_LEN; i++) counts[i] = 0;
      search_first = n + 1;
    endfunction

    // Reference pilot of a framed output
    function void track(int q);
      if (((q - correction) & 3) == 0) begin
        if (run_len == int'(SLIP_CONFIRM) - 1) runs_short++;
        err_inc += run_len;
        errors += run_len;
        run_len = 0;
        return;
      end
      if (run_len > 0 && run_c == q) begin
        run_len++;
      end else begin
        if (run_len == int'(SLIP_CONFIRM) - 1) runs_short++;
        err_inc += run_len;
        errors += run_len;
        run_c = q;
        run_len = 1;
        run_crossed = 1'b0;
      end
      if (run_len == int'(SLIP_CONFIRM)) begin
        log(0, $sformatf("slip, c %0d -> %0d", correction, q));
        correction = q;
        slip = 1'b1;
        slips++;
        if (run_crossed) slips_across_word++;
        run_len = 0;
      end
    endfunction

    // Start word check after pilot 15
    function void check_word(longint n);
      log(n, $sformatf(
          "word check, start %0d announce %0d mismatches, misses %0d",
          word_mismatches(
              start_word(pol)
          ),
          word_mismatches(
              announce_word(pol)
          ),
          misses
          ));
      if (run_len > 0) run_crossed = 1'b1;
      if (word_mismatches(start_word(pol)) <= WORD_ERRORS_MAX) begin
        if (word_mismatches(start_word(pol)) == WORD_ERRORS_MAX) words_found_one_off++;
        if (raw_mismatches(start_word(pol)) > WORD_ERRORS_MAX) words_kept_by_invalid++;
        if (misses == int'(FRAME_MISS_LIMIT) - 1) words_found_after_five++;
        misses = 0;
        words_found++;
      end else if (word_mismatches(announce_word(pol)) <= WORD_ERRORS_MAX) begin
        if (word_mismatches(announce_word(pol)) == WORD_ERRORS_MAX) announces_one_off++;
        if (misses == int'(FRAME_MISS_LIMIT) - 1) words_found_after_five++;
        misses   = 0;
        announce = 1'b1;
        announces++;
        announce_target = n + BLOCK_SYMBOLS - WORD_SYMBOLS + ANNOUNCE_SYMBOLS;
      end else begin
        misses++;
        words_missed++;
        if (misses >= int'(FRAME_MISS_LIMIT)) lost = 1'b1;
      end
    endfunction

    // State update with one decided symbol
    function void update(longint n, bit valid, int level_re, int level_im, int q);
      int position = int'(floor_mod(n, BLOCK_SYMBOLS));
      case (state)
        ACQ_SEARCH: begin
          if (n >= search_first) begin
            if (valid && history_valid[position] && history_re[position] == level_re &&
                history_im[position] == level_im)
              counts[position]++;
            if (n == search_first + SEARCH_BLOCKS * BLOCK_LEN - 1) end_search(n);
          end
        end
        ACQ_HUNT: begin
          if (position == slot) begin
            push_pilot(q, valid);
            hunt_pilots++;
            if (!valid) hunt_invalid = 1'b1;
            if (blocked_match(START_WORD_X) || blocked_match(START_WORD_Y)) matches_blocked++;
            if (differential_match(START_WORD_X) || differential_match(START_WORD_Y)) begin
              pol = differential_match(START_WORD_X) ? POL_X : POL_Y;
              if (hunt_pilots == int'(WORD_LEN)) words_at_hunt_entry++;
              correction = (q - word_quadrant(start_word(pol), WORD_LEN - 1)) & 3;
              state = ACQ_CONFIRM;
              confirm_at = n + FRAME_SYMBOLS;
              log(n, $sformatf("HUNT -> CONFIRM, pol %0d c %0d", pol, correction));
            end else if (hunt_pilots >= HUNT_PILOTS) begin
              if (hunt_invalid) timeouts_with_invalid++;
              enter_search(n);
            end
          end
        end
        ACQ_CONFIRM: begin
          if (position == slot) begin
            push_pilot(q, valid);
            if (n == confirm_at) begin
              if (blocked_match(start_word(pol))) matches_blocked++;
              if (differential_match(start_word(pol))) begin
                state = ACQ_FRAMED;
                frame_start = n + BLOCK_SYMBOLS - WORD_SYMBOLS;
                log(n, $sformatf("CONFIRM -> FRAMED, slot %0d", slot));
                misses  = 0;
                run_len = 0;
                frames++;
              end else begin
                string window = "";
                foreach (pilot_q[i])
                window = {window, $sformatf(" %0d%s", pilot_q[i], pilot_valid[i] ? "" : "i")};
                log(n, {"CONFIRM -> HUNT, pilots", window});
                enter_hunt();
              end
            end
          end
        end
        default: begin
          if (position == slot) begin
            int j = int'(floor_mod(n - frame_start, FRAME_SYMBOLS) / BLOCK_SYMBOLS);
            if (j < int'(WORD_LEN)) begin
              word_q[j] = q;
              word_valid[j] = valid;
              word_c[j] = correction;
              if (j == int'(WORD_LEN) - 1) check_word(n);
            end else if (valid) begin
              track(q);
            end else if (run_len > 0) begin
              run_skips++;
            end
          end
        end
      endcase
      history_re[position] = level_re;
      history_im[position] = level_im;
      history_valid[position] = valid;
    endfunction
  endclass

  // Everything the unit produces for one input word
  class mrd_pilot_result;
    longint word;
    bit valid;
    logic [8*PARALLEL_MAX-1:0] data;
    logic [PARALLEL_MAX-1:0] pilot;
    bit sof;
    int sof_slot;

    // Slicer, before correction
    int level_re[2][$];
    int level_im[2][$];
    int err_re[2][$];
    int err_im[2][$];
    longint err_sq[2];
    int err_count;

    // Events of the word's pilots
    bit slip[2];
    int err_inc[2];
    bit loss_of_frame;
    bit announce;

    // For coverage: the output behind each event and the slot it sits in
    bit lost_by[2];
    int loss_slot;
    bit announce_by[2];
    int slip_slot[2];

    // Status after the word
    mrd_acq_e state[2];
    bit framed[2];
    bit frame_lock;
    bit swap;
    bit same_pol;
    int xy_offset;
    int correction[2];

    // ADC word of this cycle, D words ahead, ignoring frame lock
    bit adc_sof;
    int adc_sof_slot;
    bit adc_sof_announced;
  endclass

  class mrd_pilot_model;
    int unsigned parallel;
    int unsigned ahead;
    int unsigned status_delay;
    longint symbol;
    mrd_format_e format;
    mrd_pilot_output out[2];
    longint announced[$];

    int verbose;
    int lock_gains;
    int lock_losses;
    int losses_of_frame;
    int commits;
    int commits_invalid;
    bit lock_before;

    function new(int unsigned symbols_per_word);
      parallel = symbols_per_word;
      ahead = lat_to_pilot(parallel);
      status_delay = 2;
      for (int o = 0; o < 2; o++) out[o] = new(o);
      format = FMT_QPSK;
      lock_gains = 0;
      lock_losses = 0;
      losses_of_frame = 0;
      commits = 0;
      commits_invalid = 0;
      verbose = 0;
      reset(FMT_QPSK);
    endfunction

    // i_rst_n: symbol count restarts, format from the committed one
    function void reset(mrd_format_e committed);
      symbol = 0;
      format = committed;
      for (int o = 0; o < 2; o++) out[o].restart(0, 1'b1);
      announced.delete();
      lock_before = 1'b0;
    endfunction

    // i_preset_n: only the format working copy
    function void preset();
      format = FMT_QPSK;
    endfunction

    // i_restart: before the word of this cycle
    function void restart();
      for (int o = 0; o < 2; o++) out[o].restart(symbol, 1'b0);
      announced.delete();
      lock_before = 1'b0;
    endfunction

    function bit frame_lock();
      return out[0].state == ACQ_FRAMED && out[1].state == ACQ_FRAMED && out[0].pol == POL_X &&
          out[1].pol == POL_Y && out[0].slot == out[1].slot &&
          floor_mod(out[0].frame_start - out[1].frame_start, FRAME_SYMBOLS) == 0;
    endfunction

    function bit both_framed();
      return out[0].state == ACQ_FRAMED && out[1].state == ACQ_FRAMED;
    endfunction

    function longint word_index();
      return symbol / longint'(parallel);
    endfunction

    // One word at the pilot input
    function mrd_pilot_result push_word(mrd_side_t side, const ref mrd_cr_sym_t x[$],
                                        const ref mrd_cr_sym_t y[$], input mrd_format_e committed,
                                        input bit restart_pulse);
      mrd_pilot_result r = new();
      for (int o = 0; o < 2; o++) out[o].verbose = verbose;
      if (restart_pulse) restart();
      r.word = word_index();
      r.valid = side.valid;
      r.data = '0;
      r.pilot = '0;
      r.sof = 1'b0;
      r.sof_slot = 0;
      r.err_sq[0] = 0;
      r.err_sq[1] = 0;
      r.err_count = side.valid ? int'(parallel) : 0;
      for (int o = 0; o < 2; o++) out[o].clear_events();

      for (int k = 0; k < int'(parallel); k++) begin
        longint n = symbol + longint'(k);
        int level_re[2], level_im[2], q[2];
        logic [3:0] nibble[2];
        bit lock;
        if (side.commit && k == int'(side.commit_slot)) begin
          format = committed;
          commits++;
          if (!side.valid) commits_invalid++;
        end

        // Decide and correct
        for (int o = 0; o < 2; o++) begin
          int re = (o == 0) ? int'(x[k].re) : int'(y[k].re);
          int im = (o == 0) ? int'(x[k].im) : int'(y[k].im);
          int corrected_re, corrected_im;
          level_re[o] = slice_axis(re, format);
          level_im[o] = slice_axis(im, format);
          q[o] = quadrant_of(level_re[o], level_im[o]);
          r.level_re[o].push_back(level_re[o]);
          r.level_im[o].push_back(level_im[o]);
          r.err_re[o].push_back(re - level_re[o]);
          r.err_im[o].push_back(im - level_im[o]);
          if (side.valid)
            r.err_sq[o] += longint'(r.err_re[o][k]) * longint'(r.err_re[o][k]) +
                longint'(r.err_im[o][k]) * longint'(r.err_im[o][k]);
          corrected_re = level_re[o];
          corrected_im = level_im[o];
          rotate_back(out[o].correction, corrected_re, corrected_im);
          nibble[o] = gray_nibble(corrected_re, corrected_im, format);
        end

        // Pilot removal under frame lock. The flag and the sof mark are
        // left off in invalid words, the nibbles are zero in any word.
        lock = frame_lock();
        if (lock && floor_mod(n, BLOCK_SYMBOLS) == longint'(out[0].slot)) begin
          nibble[0]  = '0;
          nibble[1]  = '0;
          r.pilot[k] = side.valid;
          if (side.valid && floor_mod(n - out[0].frame_start, FRAME_SYMBOLS) == 0) begin
            r.sof = 1'b1;
            r.sof_slot = k;
          end
        end
        r.data[8*k+:8] = {nibble[1], nibble[0]};

        // Pilot state of both outputs, then a loss of frame from either
        for (int o = 0; o < 2; o++) begin
          bit slipped = out[o].slip;
          out[o].update(n, side.valid, level_re[o], level_im[o], q[o]);
          if (out[o].slip && !slipped) r.slip_slot[o] = k;
        end
        if (out[0].lost || out[1].lost) begin
          r.lost_by[0] = out[0].lost;
          r.lost_by[1] = out[1].lost;
          r.loss_slot  = k;
          out[0].lose_frame(n);
          out[1].lose_frame(n);
          out[0].lost = 1'b0;
          out[1].lost = 1'b0;
          r.loss_of_frame = 1'b1;
          losses_of_frame++;
        end
      end

      // Events and status
      for (int o = 0; o < 2; o++) begin
        r.slip[o] = out[o].slip;
        r.err_inc[o] = out[o].err_inc;
        if (out[o].announce) begin
          r.announce = 1'b1;
          r.announce_by[o] = 1'b1;
          announced.push_back(out[o].announce_target);
        end
        r.state[o] = out[o].state;
        r.framed[o] = out[o].state == ACQ_FRAMED;
        r.correction[o] = out[o].correction;
      end
      r.frame_lock = frame_lock();
      if (r.frame_lock && !lock_before) lock_gains++;
      if (!r.frame_lock && lock_before) lock_losses++;
      lock_before = r.frame_lock;
      r.swap = both_framed() && out[0].pol == POL_Y && out[1].pol == POL_X;
      r.same_pol = both_framed() && out[0].pol == out[1].pol;
      r.xy_offset = both_framed() ? out[1].slot - out[0].slot : 0;

      symbol += longint'(parallel);
      project(r);
      return r;
    endfunction

    // The ADC-side frame leaves status_delay cycles after its word, with the
    // ADC word of that cycle, which reaches the pilot input ahead words later.
    function void project(mrd_pilot_result r);
      longint first = (r.word + longint'(status_delay) + longint'(ahead)) * longint'(parallel);
      longint offset;
      r.adc_sof = 1'b0;
      r.adc_sof_slot = 0;
      r.adc_sof_announced = 1'b0;
      if (out[0].state != ACQ_FRAMED) return;
      offset = floor_mod(out[0].frame_start - first, FRAME_SYMBOLS);
      if (offset >= longint'(parallel)) return;
      r.adc_sof = 1'b1;
      r.adc_sof_slot = int'(offset);
      foreach (announced[i]) if (announced[i] == first + offset) r.adc_sof_announced = 1'b1;
      while (announced.size() > 0 && announced[0] < first) void'(announced.pop_front());
    endfunction
  endclass

endpackage
