// FEC-side checker: decisions against the transmitted line at latency L
// verilator lint_off DECLFILENAME
// Tags are read one field at a time.
// verilator lint_off UNUSEDSIGNAL
// Cycle and symbol counts are longint, and the package constants they meet are 32 bits wide.
// verilator lint_off WIDTHEXPAND
package mrd_fec_pkg;
  import mrd_pkg::*;
  import mrd_plant_pkg::*;

  // A stretch of ADC symbols where a forced event may disturb the data
  typedef struct packed {
    longint first;
    longint last;
    logic [1:0] onset;
    logic [1:0] restore;
    logic [7:0] onsets;
  } mrd_window_t;

  class mrd_fec_checker #(
      int unsigned PARALLEL = 16
  );
    localparam int unsigned RING_WORDS = 512;
    localparam int unsigned RING_SYMBOLS = RING_WORDS * PARALLEL;
    localparam int unsigned RUN_CONFIRM = 32;
    localparam int SHIFT_MAX = 2;
    localparam int unsigned SHIFT_WINDOW = 1024;
    localparam int LAG_SPAN = 4;
    localparam int unsigned REPORT_LIMIT = 8;

    int unsigned latency;

    // Input record
    local bit word_valid[RING_WORDS];
    local mrd_tx_tag_t tag[2][RING_SYMBOLS];
    local longint last_reset;
    local longint last_cycle;

    // Mode
    bit framed;
    bit swap;
    bit lag_scan;
    local bit waiting;
    bit armed;
    mrd_window_t windows[$];

    // Results
    longint compared_symbols;
    longint compared_bits;
    longint bit_errors;
    longint window_bit_errors;
    longint symbol_errors;
    longint pilot_errors;
    longint sof_errors;
    longint valid_errors;
    longint rotated_symbols;
    longint onsets;
    longint restores;
    longint unforced_onsets;
    longint shift_events;
    longint sof_seen;
    longint valid_words;
    longint lag_match[2*LAG_SPAN+1];
    longint lag_total[2*LAG_SPAN+1];
    longint shift_match[2*SHIFT_MAX+1];
    longint shift_total;
    string first_error;

    // Rotation and shift tracking per output polarization
    local int rotation[2];
    local int candidate[2];
    local int unsigned run[2];
    local longint run_start[2];
    local int unsigned window_count[2];
    local int unsigned window_match[2][2*SHIFT_MAX+1];
    local int unsigned reports;
    local int unsigned error_reports;

    function new(int unsigned pipeline_latency);
      latency = pipeline_latency;
      last_reset = -1;
      last_cycle = -1;
      framed = 1'b1;
      swap = 1'b0;
      lag_scan = 1'b0;
      waiting = 1'b0;
      armed = 1'b0;
      foreach (word_valid[i]) word_valid[i] = 1'b0;
      foreach (tag[p, i]) tag[p][i] = '0;
      clear_results();
    endfunction

    function void clear_results();
      compared_symbols = 0;
      compared_bits = 0;
      bit_errors = 0;
      window_bit_errors = 0;
      symbol_errors = 0;
      pilot_errors = 0;
      sof_errors = 0;
      valid_errors = 0;
      rotated_symbols = 0;
      onsets = 0;
      restores = 0;
      unforced_onsets = 0;
      shift_events = 0;
      sof_seen = 0;
      valid_words = 0;
      shift_total = 0;
      foreach (lag_match[i]) begin
        lag_match[i] = 0;
        lag_total[i] = 0;
      end
      foreach (shift_match[i]) shift_match[i] = 0;
      first_error = "";
      reports = 0;
      error_reports = 0;
      for (int p = 0; p < 2; p++) begin
        rotation[p] = 0;
        candidate[p] = 0;
        run[p] = 0;
        run_start[p] = 0;
        window_count[p] = 0;
        foreach (window_match[p][s]) window_match[p][s] = 0;
      end
    endfunction

    // Start comparing at the next o_dec_sof (framed) or the next valid word
    function void arm(bit framed_mode, bit swapped);
      framed = framed_mode;
      swap = swapped;
      waiting = 1'b1;
      armed = 1'b0;
      for (int p = 0; p < 2; p++) begin
        rotation[p] = 0;
        run[p] = 0;
        window_count[p] = 0;
      end
    endfunction

    function void disarm();
      waiting = 1'b0;
      armed   = 1'b0;
    endfunction

    function void add_window(longint first, longint last);
      mrd_window_t window;
      window.first = first;
      window.last = last;
      window.onset = '0;
      window.restore = '0;
      window.onsets = '0;
      windows.push_back(window);
    endfunction

    local function void error(string message);
      if (first_error == "") first_error = message;
      if (reports < REPORT_LIMIT) $display("checker: %s", message);
      reports++;
    endfunction

    local function int window_of(longint symbol);
      foreach (windows[i]) if (symbol >= windows[i].first && symbol < windows[i].last) return i;
      return -1;
    endfunction

    // One ADC word: call after check_word of the same cycle
    function void record_word(longint cycle, bit valid, bit reset_active);
      word_valid[int'(cycle%RING_WORDS)] = valid && !reset_active;
      if (reset_active) last_reset = cycle;
      last_cycle = cycle;
    endfunction

    function void record_tag(longint cycle, int unsigned slot, mrd_tx_tag_t tag_x,
                             mrd_tx_tag_t tag_y);
      longint symbol;
      symbol = cycle * PARALLEL + slot;
      tag[0][int'(symbol%RING_SYMBOLS)] = tag_x;
      tag[1][int'(symbol%RING_SYMBOLS)] = tag_y;
    endfunction

    function mrd_tx_tag_t tag_at(bit pol, longint symbol);
      if (symbol < 0) return '0;
      return tag[pol][int'(symbol%RING_SYMBOLS)];
    endfunction

    local function bit input_valid(longint cycle);
      if (cycle < 0 || cycle > last_cycle || last_cycle - cycle >= RING_WORDS) return 1'b0;
      return word_valid[int'(cycle%RING_WORDS)];
    endfunction

    local function void track_rotation(bit out_pol, longint symbol, int turn);
      int w;
      if (turn < 0) return;
      if (turn == rotation[out_pol]) begin
        run[out_pol] = 0;
      end else if (run[out_pol] > 0 && turn == candidate[out_pol]) begin
        run[out_pol]++;
      end else begin
        candidate[out_pol] = turn;
        run[out_pol] = 1;
        run_start[out_pol] = symbol;
      end
      if (run[out_pol] < RUN_CONFIRM) return;

      w = window_of(run_start[out_pol]);
      if (rotation[out_pol] == 0) begin
        onsets++;
        if (w >= 0) begin
          windows[w].onset[out_pol] = 1'b1;
          if (windows[w].onsets != 8'hFF) windows[w].onsets++;
        end else begin
          unforced_onsets++;
          error($sformatf(
                "output %0d rotated by %0d quarter turns from ADC symbol %0d",
                out_pol,
                candidate[out_pol],
                run_start[out_pol]
                ));
        end
      end else if (candidate[out_pol] == 0) begin
        restores++;
        if (w >= 0) windows[w].restore[out_pol] = 1'b1;
      end
      rotation[out_pol] = candidate[out_pol];
      run[out_pol] = 0;
    endfunction

    local function void track_shift(bit out_pol, bit tx_pol, longint symbol, logic [3:0] decided);
      mrd_tx_tag_t nearby;
      for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
        nearby = tag_at(tx_pol, symbol + s);
        if (nearby.sent && !is_pilot_pos(nearby.pos) && nearby.nibble == decided)
          window_match[out_pol][s+SHIFT_MAX]++;
      end
      window_count[out_pol]++;
      if (window_count[out_pol] < SHIFT_WINDOW) return;

      for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
        shift_match[s+SHIFT_MAX] += window_match[out_pol][s+SHIFT_MAX];
        if (s != 0 && window_match[out_pol][s+SHIFT_MAX] > SHIFT_WINDOW * 9 / 10 &&
            window_match[out_pol][SHIFT_MAX] < SHIFT_WINDOW / 2) begin
          shift_events++;
          error($sformatf(
                "output %0d decisions match the line shifted by %0d symbols near %0d",
                out_pol,
                s,
                symbol
                ));
        end
        window_match[out_pol][s+SHIFT_MAX] = 0;
      end
      shift_total += window_count[out_pol];
      window_count[out_pol] = 0;
    endfunction

    local function void scan_lags(longint cycle, logic [8*PARALLEL-1:0] data);
      mrd_tx_tag_t sent;
      longint source;
      for (int d = -LAG_SPAN; d <= LAG_SPAN; d++) begin
        source = cycle - longint'(latency) + d;
        if (!input_valid(source)) continue;
        for (int k = 0; k < PARALLEL; k++) begin
          for (int o = 0; o < 2; o++) begin
            sent = tag_at(swap ^ o[0], source * PARALLEL + k);
            if (!sent.sent || is_pilot_pos(sent.pos)) continue;
            lag_total[d+LAG_SPAN]++;
            if (data[8*k+4*o+:4] == sent.nibble) lag_match[d+LAG_SPAN]++;
          end
        end
      end
    endfunction

    // One decision word, sampled in the cycle it is presented
    function void check_word(longint cycle, bit dec_valid, logic [8*PARALLEL-1:0] data,
                             logic [PARALLEL-1:0] pilot, bit sof, int unsigned sof_slot);
      longint source, symbol;
      bit expect_valid, expect_sof;
      int unsigned expect_slot, errors;
      bit tx_pol;
      mrd_tx_tag_t sent;
      logic [3:0] decided, difference;
      int turn, w;

      source = cycle - longint'(latency);
      expect_valid = input_valid(source) && last_reset < source;
      if (dec_valid !== expect_valid) begin
        valid_errors++;
        error($sformatf(
              "cycle %0d: o_dec_valid %0b, expected %0b (ADC word of cycle %0d)",
              cycle,
              dec_valid,
              expect_valid,
              source
              ));
      end
      if (!dec_valid || !expect_valid) return;
      valid_words++;

      if (sof) sof_seen++;
      if (waiting) begin
        if (framed && !sof) return;
        waiting = 1'b0;
        armed   = 1'b1;
      end
      if (!armed) return;

      if (lag_scan) scan_lags(cycle, data);

      // Frame marks follow output X
      expect_sof  = 1'b0;
      expect_slot = 0;
      for (int k = 0; k < PARALLEL; k++) begin
        sent = tag_at(swap ? 1 : 0, source * PARALLEL + k);
        if (sent.sent && sent.pos == 0) begin
          expect_sof  = 1'b1;
          expect_slot = k;
        end
      end
      if (!framed) begin
        if (sof || pilot != '0) begin
          sof_errors++;
          error($sformatf(
                "cycle %0d: frame marks without frame lock (sof %0b, pilot %h)", cycle, sof, pilot
                ));
        end
      end else if (sof !== expect_sof || (expect_sof && sof_slot != expect_slot)) begin
        sof_errors++;
        error($sformatf(
              "cycle %0d: o_dec_sof %0b slot %0d, expected %0b slot %0d",
              cycle,
              sof,
              sof_slot,
              expect_sof,
              expect_slot
              ));
      end

      for (int k = 0; k < PARALLEL; k++) begin
        symbol = source * PARALLEL + k;
        for (int o = 0; o < 2; o++) begin
          tx_pol = swap ^ o[0];
          sent = tag_at(tx_pol, symbol);
          decided = data[8*k+4*o+:4];
          if (!sent.sent) continue;

          // Pilot slots
          if (is_pilot_pos(sent.pos)) begin
            if (framed && (decided != 4'h0 || !pilot[k])) begin
              pilot_errors++;
              error(
                  $sformatf(
                  "cycle %0d slot %0d: pilot slot nibble %h, flag %0b", cycle, k, decided, pilot[k]
                  ));
            end
            continue;
          end
          if (framed && pilot[k] && tx_pol == 0) begin
            pilot_errors++;
            error($sformatf("cycle %0d slot %0d: pilot flag on a data slot", cycle, k));
          end

          // Data slots
          difference = decided ^ sent.nibble;
          errors = $countones(difference);
          compared_symbols++;
          compared_bits += sent.format ? 4 : 2;
          if (errors != 0) begin
            if (error_reports < REPORT_LIMIT)
              $display(
                  "checker: cycle %0d slot %0d output %0d: decided %h, sent %h (frame %0d position %0d)",
                  cycle,
                  k,
                  o,
                  decided,
                  sent.nibble,
                  sent.frame,
                  sent.pos
              );
            error_reports++;
            symbol_errors++;
            w = window_of(symbol);
            if (w >= 0) window_bit_errors += errors;
            else bit_errors += errors;
          end
          turn = nibble_rotation(sent.nibble, decided, sent.format);
          track_rotation(o[0], symbol, turn);
          if (rotation[o[0]] != 0) rotated_symbols++;
          track_shift(o[0], tx_pol, symbol, decided);
        end
      end
    endfunction

    function int rotation_of(bit out_pol);
      return rotation[out_pol];
    endfunction
  endclass

endpackage
