// Invalid words at a residual offset while framed, included in tb_mrd_top

// Patterns of i_adc_valid, each held for one phase of the test
typedef enum int {
  GAPS_OFF,
  GAPS_RANDOM,
  GAPS_BURST,
  GAPS_ONE_IN_29,
  GAPS_TWO_IN_64
} gaps_pattern_e;

localparam int unsigned GAPS_BURST_LEN = 7;

gaps_pattern_e gaps_pattern = GAPS_OFF;
real gaps_probability;
int unsigned gaps_burst_left = 0;
int unsigned gaps_offsets[2];
longint gaps_phase_start;
longint gaps_invalid_words = 0;
longint gaps_phase_words[5] = '{default: 0};

function automatic bit gaps_test(string name);
  return name == "gap_offset" || fill_test(name);
endfunction

function automatic bit fill_test(string name);
  return name inside {"gap_fill_commit", "gap_fill_freq", "gap_fill_restart", "gap_fill_mixed"};
endfunction

function automatic void setup_gaps_test(string name);
  if (!gaps_test(name)) return;
  snr_db = plusarg_real("SNR", 200.0);
  plant.snr_db = snr_db;
  if (name == "gap_fill_freq" || name == "gap_fill_mixed") nco_track = 1'b1;
endfunction

function automatic longint gaps_phase_cycles();
  return plusarg_int("PHASE_CYCLES", (PARALLEL >= 128) ? 1250 : 7500);
endfunction

function automatic longint gaps_test_cycles(string name);
  longint event_cycles;
  if (fill_test(name)) begin
    event_cycles = COMMIT_CYCLES + 2 * fill_cycles(spread_setting[3:0]);
    event_cycles += longint'(ACQUIRE_FRAMES + 4) * FRAME_WORDS;
    return fill_event_count(name) * event_cycles;
  end
  if (!gaps_test(name)) return 0;
  return 4 * gaps_phase_cycles() + (longint'(4) << spread_setting[3:0]) * BLOCK_LEN / PARALLEL;
endfunction

// Whether a traffic word goes out valid under the pattern of this phase
function automatic bit gaps_word_valid();
  longint word = cycle - gaps_phase_start;
  bit valid = 1'b1;
  case (gaps_pattern)
    GAPS_RANDOM: valid = pattern_rng.uniform() >= gaps_probability;
    GAPS_BURST: begin
      if (gaps_burst_left == 0 && pattern_rng.uniform() < 0.02) gaps_burst_left = GAPS_BURST_LEN;
      valid = gaps_burst_left == 0;
      if (gaps_burst_left > 0) gaps_burst_left--;
    end
    GAPS_ONE_IN_29: valid = word % 29 != longint'(gaps_offsets[0]);
    GAPS_TWO_IN_64:
    valid = word % 64 != longint'(gaps_offsets[0]) && word % 64 != longint'(gaps_offsets[1]);
    default: ;
  endcase
  if (!valid) begin
    gaps_invalid_words++;
    gaps_phase_words[gaps_pattern]++;
  end
  return valid;
endfunction

// Every valid decision against the transmitters, and with +SCOREBOARD=1
// against the model as well
task automatic test_gap_offset();
  bit ok;
  longint spread_full;
  string names[5];

  names   = '{"none", "random", "bursts of 7", "one in 29", "two in 64"};
  acquire = 1'b0;
  configure(format);
  traffic = 1'b1;
  spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
  wait_status(32'h3 << STATUS_FRAMED_X, 32'h3 << STATUS_FRAMED_X,
              longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);

  for (int phase = GAPS_RANDOM; phase <= GAPS_TWO_IN_64; phase++) begin
    gaps_probability = 0.05 + 0.2 * pattern_rng.uniform();
    gaps_offsets[0] = int'(pattern_rng.next() % 29);
    gaps_offsets[1] = (gaps_offsets[0] + 1 + int'(pattern_rng.next() % 63)) % 64;
    gaps_phase_start = cycle;
    gaps_pattern = gaps_pattern_e'(phase);
    $display("cycle %0d: invalid words %s%s", cycle, names[phase],
             (phase == GAPS_RANDOM) ? $sformatf(", %.1f%%", 100.0 * gaps_probability) : "");
    run_symbols(gaps_phase_cycles() * PARALLEL, 1'b1);
  end
  gaps_pattern = GAPS_OFF;
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fec.disarm();

  $display("%0d invalid words: %0d random, %0d in bursts, %0d one in 29, %0d two in 64",
           gaps_invalid_words, gaps_phase_words[GAPS_RANDOM], gaps_phase_words[GAPS_BURST],
           gaps_phase_words[GAPS_ONE_IN_29], gaps_phase_words[GAPS_TWO_IN_64]);
  for (int phase = GAPS_RANDOM; phase <= GAPS_TWO_IN_64; phase++)
    if (gaps_phase_words[phase] == 0)
      fail($sformatf("no invalid word with pattern %s", names[phase]));
  $display("%0d wrong decisions, %0d bit errors", fec.symbol_errors, fec.bit_errors);
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in valid words around gaps", fec.bit_errors));
  expect_quiet_counters(1'b0);
endtask

// Gaps inside the refill of the spread average
typedef enum int {
  FILL_COMMIT,
  FILL_FREQ,
  FILL_RESTART
} fill_event_e;

localparam int unsigned FILL_LEAD_BLOCKS = 16;
localparam int unsigned FILL_RUN = 16;

function automatic longint fill_cycles(logic [3:0] avg_log2);
  return ((longint'(1) << avg_log2) * BLOCK_LEN + PARALLEL - 1) / PARALLEL;
endfunction

function automatic longint fill_event_count(string name);
  return plusarg_int("EVENTS", (name == "gap_fill_mixed") ? 12 : 8);
endfunction

// Quadrant of the decisions against the line, per output. Without frame lock
// the outputs carry the raw quadrant, so we follow its turn against the
// transmitted symbols and count the turns that hold for FILL_RUN symbols.
bit fill_watch = 1'b0;
longint fill_watch_from;
int fill_turn[2];
int fill_candidate[2];
int unsigned fill_run[2];
int unsigned fill_turns[2];
longint fill_off[2];
longint fill_watched;

// A framed output under noise starts from turn 0, because its first decision
// may be an error
function automatic void fill_watch_start(longint source, int first_turn = -1);
  fill_watch_from = source;
  fill_watched = 0;
  for (int o = 0; o < 2; o++) begin
    fill_turn[o]  = first_turn;
    fill_run[o]   = 0;
    fill_turns[o] = 0;
    fill_off[o]   = 0;
  end
  fill_watch = 1'b1;
endfunction

// Only the position, format and nibble of a tag are read
// verilator lint_off UNUSEDSIGNAL
function automatic void fill_watch_word();
  longint source;
  mrd_tx_tag_t sent;
  int turn;

  source = cycle - longint'(SPEC_LATENCY);
  if (!dec_valid || source < fill_watch_from) return;
  for (int k = 0; k < PARALLEL; k++) begin
    for (int o = 0; o < 2; o++) begin
      sent = fec.tag_at(o[0], source * PARALLEL + k);
      if (!sent.sent || is_pilot_pos(sent.pos)) continue;
      turn = nibble_rotation(sent.nibble, dec_data[8*k+4*o+:4], sent.format);
      fill_watched++;
      if (fill_turn[o] < 0 && turn >= 0) begin
        fill_turn[o] = turn;
        continue;
      end
      if (turn == fill_turn[o]) begin
        fill_run[o] = 0;
        continue;
      end
      fill_off[o]++;
      if (turn < 0) continue;
      if (fill_run[o] > 0 && turn == fill_candidate[o]) fill_run[o]++;
      else begin
        fill_candidate[o] = turn;
        fill_run[o] = 1;
      end
      if (fill_run[o] < FILL_RUN) continue;
      if (fill_turns[0] + fill_turns[1] < 8)
        $display(
            "cycle %0d: output %0d turned from %0d to %0d quarter turns against the line",
            cycle,
            o,
            fill_turn[o],
            turn
        );
      fill_off[o] -= FILL_RUN;
      fill_turns[o]++;
      fill_turn[o] = turn;
      fill_run[o]  = 0;
    end
  end
endfunction
// verilator lint_on UNUSEDSIGNAL

// Restart pulses at the carrier-recovery input, latched for the test
bit fill_restart_seen = 1'b0;

initial
  forever begin
    @(tick);
    if (dut.cr_restart === 1'b1) fill_restart_seen = 1'b1;
    if (fill_watch && fec != null) fill_watch_word();
  end

task automatic fill_gaps_on(int index);
  string names[5];
  names = '{"none", "random", "bursts of 7", "one in 29", "two in 64"};
  gaps_probability = 0.05 + 0.2 * pattern_rng.uniform();
  gaps_offsets[0] = int'(pattern_rng.next() % 29);
  gaps_offsets[1] = (gaps_offsets[0] + 1 + int'(pattern_rng.next() % 63)) % 64;
  gaps_phase_start = cycle;
  gaps_pattern = gaps_pattern_e'(GAPS_RANDOM + index % 4);
  $display("cycle %0d: invalid words %s%s", cycle, names[gaps_pattern],
           (gaps_pattern == GAPS_RANDOM) ? $sformatf(", %.1f%%", 100.0 * gaps_probability) : "");
endtask

// One event and the gaps after it. A commit of AVG_LOG2 keeps the advance,
// so its gaps start with the write. A new frequency clears the advance, and
// its gaps wait for FILL_LEAD_BLOCKS blocks with estimates. A restart with
// NCO_CTRL.MANUAL set keeps the advance, and its gaps wait as long.
task automatic fill_event(fill_event_e kind, int index, logic [3:0] avg_base,
                          logic signed [NCO_W-1:0] freq_offset);
  logic [3:0] avg;
  logic [31:0] spread_next;
  logic signed [NCO_W-1:0] freq;
  longint start, span, first, lead;
  string what;
  real   residual;
  bit seen, framed;
  bit ok;

  avg = spread_setting[3:0];
  lead = (longint'(FILL_LEAD_BLOCKS) * BLOCK_LEN + PARALLEL - 1) / PARALLEL;
  framed = kind != FILL_RESTART;
  if (framed) fill_watch_start(cycle - longint'(SPEC_LATENCY));

  // The event, and the cycle it reaches carrier recovery
  seen  = 1'b0;
  start = cycle;
  case (kind)
    FILL_COMMIT: begin
      avg = (avg == avg_base) ? ((avg_base == 0) ? 4'd1 : avg_base - 4'd1) : avg_base;
      spread_next = {spread_setting[31:4], avg};
      apb.write(ADDR_SPREAD, spread_next);
      spread_setting = spread_next;
      fill_gaps_on(index);
      while (!seen && cycle - start < 2 * COMMIT_CYCLES) begin
        @(tick);
        seen = dut.cr_cfg.avg_log2 == avg;
      end
    end
    FILL_FREQ: begin
      freq = (nco_written == '0) ? freq_offset : '0;
      apb.write(ADDR_NCO_FREQ, 32'(freq));
      nco_written = freq;
      while (!seen && cycle - start < 4 * longint'(LATENCY)) begin
        @(tick);
        seen = dut.cr_in_side.freq_new != '0;
      end
    end
    default: begin
      fec.disarm();
      fill_restart_seen = 1'b0;
      apb.write(ADDR_ACTION, 32'h1);
      while (!fill_restart_seen && cycle - start < 64) @(tick);
      seen = fill_restart_seen;
    end
  endcase
  if (!seen) begin
    fail($sformatf("event %0d did not reach carrier recovery", index));
    gaps_pattern = GAPS_OFF;
    return;
  end
  case (kind)
    FILL_COMMIT: what = $sformatf("AVG_LOG2 %0d", avg);
    FILL_FREQ: begin
      residual = plant.dfts - real'(nco_written) / 16777216.0;
      what = $sformatf("NCO_FREQ %0d, residual %.2e", nco_written, residual);
    end
    default: what = "ACTION.RESTART";
  endcase
  $display("cycle %0d: event %0d at carrier recovery: %s", cycle, index, what);

  // Gaps until the average has refilled, timed from carrier recovery
  if (kind != FILL_COMMIT) begin
    wait_cycles(lead);
    fill_gaps_on(index);
  end
  if (!framed) fill_watch_start(cycle);
  span = 2 * fill_cycles(avg);
  if (!framed) begin
    // Decisions of the old frame lock are still in the pipeline
    first = longint'(LATENCY) + 8 - lead;
    if (first > 0) run_symbols(first * PARALLEL, 1'b0);
    fec.arm(1'b1, 1'b0);
    span -= (first > 0) ? first : 0;
  end
  run_symbols(span * PARALLEL, framed);
  gaps_pattern = GAPS_OFF;

  if (!framed) begin
    wait_status(32'hF << STATUS_FRAME_LOCK, 32'h7 << STATUS_FRAME_LOCK,
                longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "frame lock after the restart", ok);
    if (!ok) return;
  end
  run_symbols(2 * FRAME_LEN, 1'b1);

  $display("event %0d: %0d symbols watched, turns %0d/%0d, off the turn %0d/%0d", index,
           fill_watched, fill_turns[0], fill_turns[1], fill_off[0], fill_off[1]);
  for (int o = 0; o < 2; o++) begin
    if (fill_turns[o] > (framed ? 0 : 1))
      fail($sformatf(
           "event %0d: output %0d turned %0d times against the line", index, o, fill_turns[o]));
    if (fill_off[o] != 0)
      fail($sformatf(
           "event %0d: %0d decisions of output %0d off the line's turn", index, fill_off[o], o));
  end
  if (fill_watched == 0) fail($sformatf("event %0d: no decision watched", index));
  fill_watch = 1'b0;
endtask

// Front end off and frozen, the NCO manual at zero, no noise, then events
// that clear the spread sums, each followed by invalid words while the
// average refills. Every valid decision against the transmitters, and with
// +SCOREBOARD=1 against the model as well.
task automatic test_gap_fill(string name);
  fill_event_e kind;
  logic [3:0] avg_base;
  logic signed [NCO_W-1:0] freq_offset;
  longint spread_full, compared;
  int unsigned events, freq_events;
  string names[5];
  bit ok;

  names   = '{"none", "random", "bursts of 7", "one in 29", "two in 64"};
  acquire = 1'b0;
  configure(format);
  traffic = 1'b1;
  spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
  wait_status(32'h3 << STATUS_FRAMED_X, 32'h3 << STATUS_FRAMED_X,
              longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);

  // The new frequency leaves the residual of the other sign
  avg_base = spread_setting[3:0];
  freq_offset = NCO_W'($rtoi(2.0 * dfts * 16777216.0 + ((dfts < 0.0) ? -0.5 : 0.5)));
  events = int'(fill_event_count(name));
  freq_events = 0;
  for (int i = 0; i < int'(events); i++) begin
    case (name)
      "gap_fill_commit": kind = FILL_COMMIT;
      "gap_fill_freq": kind = FILL_FREQ;
      "gap_fill_restart": kind = FILL_RESTART;
      default: kind = fill_event_e'(i % 3);
    endcase
    if (kind == FILL_FREQ) freq_events++;
    compared = fec.compared_symbols;
    fill_event(kind, i, avg_base, freq_offset);
    if (fec.compared_symbols == compared)
      fail($sformatf("event %0d: no decision compared with the line", i));
  end
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fec.disarm();

  $display("%0d invalid words: %0d random, %0d in bursts, %0d one in 29, %0d two in 64",
           gaps_invalid_words, gaps_phase_words[GAPS_RANDOM], gaps_phase_words[GAPS_BURST],
           gaps_phase_words[GAPS_ONE_IN_29], gaps_phase_words[GAPS_TWO_IN_64]);
  for (int phase = GAPS_RANDOM; phase <= GAPS_TWO_IN_64; phase++)
    if (phase - GAPS_RANDOM < int'(events) && gaps_phase_words[phase] == 0)
      fail($sformatf("no invalid word with pattern %s", names[phase]));
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in valid words around gaps in the fill", fec.bit_errors));
  expect_quiet_counters(1'b0);
  if (scoreboard_on && nco_track) begin
    $display("%0d flagged blocks, %0d flag mismatches", nco_flags, nco_flag_errors);
    if (nco_flag_errors != 0)
      fail($sformatf("%0d words with a new-frequency flag other than the model's", nco_flag_errors
           ));
    if (nco_flags != freq_events)
      fail($sformatf("%0d flagged blocks, expected %0d", nco_flags, freq_events));
    nco_check_steps();
  end
endtask

task automatic run_gaps_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gap_offset": test_gap_offset();
    "gap_fill_commit", "gap_fill_freq", "gap_fill_restart", "gap_fill_mixed": test_gap_fill(name);
    default: handled = 1'b0;
  endcase
endtask

// Driver hooks: the pattern of this phase, and random samples on its invalid words
function automatic bit gaps_valid(bit valid);
  if (!valid || gaps_pattern == GAPS_OFF) return valid;
  return gaps_word_valid();
endfunction

function automatic void gaps_scramble(bit valid);
  if (valid || gaps_pattern == GAPS_OFF) return;
  for (int k = 0; k < PARALLEL; k++) begin
    adc_xi[8*k+:8] = 8'(pattern_rng.next());
    adc_xq[8*k+:8] = 8'(pattern_rng.next());
    adc_yi[8*k+:8] = 8'(pattern_rng.next());
    adc_yq[8*k+:8] = 8'(pattern_rng.next());
  end
endfunction
