// Long runs of invalid words and gaps right after NCO writes, included in tb_mrd_top

typedef struct packed {
  longint first;
  longint last;
} runs_gap_t;

localparam int unsigned RUNS_MARGIN_BLOCKS = 4;
localparam longint RUNS_STEP_DEFAULT = 13422;

// Planned gaps by ADC cycle, in order, and random invalid words
runs_gap_t runs_gaps[$];
bit runs_active = 1'b0;
real runs_probability = 0.0;
longint runs_invalid_words = 0;
longint runs_line_freq = 0;

// First invalid word at the carrier-recovery input from a given cycle on
longint runs_cr_from = -1;
longint runs_cr_invalid = -1;

function automatic bit runs_test(string name);
  return name inside {"gap_long", "gap_random", "gap_after_write"};
endfunction

function automatic void setup_runs_test(string name);
  real noisy_snr;
  if (!runs_test(name)) return;
  noisy_snr = (format == FMT_16QAM) ? 26.0 : 20.0;
  snr_db = plusarg_real("SNR", (name == "gap_long") ? noisy_snr : 200.0);
  plant.snr_db = snr_db;

  // A line offset that NCO_FREQ takes out exactly
  runs_line_freq = plusarg_int("LINE_FREQ", 0);
  if (runs_line_freq != 0) begin
    dfts = real'(runs_line_freq) / 16777216.0;
    plant.dfts = dfts;
  end
  nco_track = 1'b1;
endfunction

function automatic longint runs_words(longint blocks);
  return (blocks * BLOCK_LEN + PARALLEL - 1) / PARALLEL;
endfunction

function automatic longint runs_test_cycles(string name);
  longint start;
  if (!runs_test(name)) return 0;
  start = longint'(ACQUIRE_FRAMES + 4) * FRAME_WORDS +
      runs_words(longint'(2) << spread_setting[3:0]);
  case (name)
    "gap_long":
    return start + plusarg_int(
        "RUNS", 6
    ) * (plusarg_int(
        "APART", 3
    ) * FRAME_WORDS + runs_words(
        plusarg_int("GAP_MAX", 160)
    ) + 64) + 4 * FRAME_WORDS;
    "gap_random": return start + plusarg_int("CYCLES", 30000) + 4 * FRAME_WORDS;
    default:
    return start + plusarg_int("EVENTS", 8) * (plusarg_int("SETTLE", 3) * FRAME_WORDS + 256);
  endcase
endfunction

// Driver hooks: planned gaps and random invalid words, with random samples
// on the invalid words
function automatic bit runs_valid(bit valid);
  bit keep;
  while (runs_gaps.size() > 0 && runs_gaps[0].last < cycle) void'(runs_gaps.pop_front());
  if (!valid || !runs_active) return valid;
  keep = 1'b1;
  if (runs_gaps.size() > 0 && cycle >= runs_gaps[0].first) keep = 1'b0;
  else if (runs_probability > 0.0 && pattern_rng.uniform() < runs_probability) keep = 1'b0;
  if (!keep) runs_invalid_words++;
  return keep;
endfunction

function automatic void runs_scramble(bit valid);
  if (valid || !traffic || !runs_active) return;
  for (int k = 0; k < PARALLEL; k++) begin
    adc_xi[8*k+:8] = 8'(pattern_rng.next());
    adc_xq[8*k+:8] = 8'(pattern_rng.next());
    adc_yi[8*k+:8] = 8'(pattern_rng.next());
    adc_yq[8*k+:8] = 8'(pattern_rng.next());
  end
endfunction

initial
  forever begin
    @(tick);
    if (runs_cr_from >= 0 && runs_cr_invalid < 0 && cycle >= runs_cr_from &&
        dut.cr_in_side.valid !== 1'b1)
      runs_cr_invalid = cycle;
  end

function automatic void runs_add_gap(longint first, longint words);
  runs_gaps.push_back('{first: first, last: first + words - 1});
  fec.add_window(first * PARALLEL - BLOCK_LEN,
                 (first + words) * PARALLEL + RUNS_MARGIN_BLOCKS * BLOCK_LEN);
endfunction

// Front end off and frozen, NCO_CTRL.MANUAL with the line offset, then traffic
task automatic runs_start(output longint spread_full, output bit ok);
  acquire = 1'b0;
  configure(format);
  if (runs_line_freq != 0) begin
    nco_written = NCO_W'(runs_line_freq);
    apb.write(ADDR_NCO_FREQ, 32'(nco_written));
  end
  runs_active = 1'b1;
  traffic = 1'b1;
  spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
  wait_status(32'h3 << STATUS_FRAMED_X, 32'h3 << STATUS_FRAMED_X,
              longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
endtask

// Cycles from an ADC word to the carrier-recovery input, from one invalid word
task automatic runs_input_delay(output int delay, output bit ok);
  longint at;
  at = cycle + 2;
  runs_gaps.push_back('{first: at, last: at});
  runs_cr_invalid = -1;
  runs_cr_from = at;
  wait_cycles(4 * LATENCY);
  runs_cr_from = -1;
  ok = runs_cr_invalid >= 0;
  delay = int'(runs_cr_invalid - at);
  if (!ok) fail("an invalid ADC word never reached the carrier-recovery input");
endtask

// Bit errors near the gaps and away from them, rotations and counters
task automatic runs_finish(string what);
  logic [31:0] slips;
  fec.disarm();
  apb.read(ADDR_SLIPS, slips);
  $display(
      "%0d invalid words, SLIPS 0x%08h, %0d bit errors away from %s, %0d near them, %0d rotations",
      runs_invalid_words, slips, fec.bit_errors, what, fec.window_bit_errors, fec.onsets);
  if (runs_invalid_words == 0) fail("no invalid word");
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in valid words away from %s", fec.bit_errors, what));
  if (fec.window_bit_errors != 0)
    fail($sformatf("%0d bit errors in valid words next to %s", fec.window_bit_errors, what));
  if (fec.onsets != 0) fail($sformatf("%0d rotations of the decisions", fec.onsets));
  expect_quiet_counters(!error_free_expected());
  if (scoreboard_on) begin
    if (nco_flag_errors != 0)
      fail($sformatf("%0d words with a new-frequency flag other than the model's", nco_flag_errors
           ));
    nco_check_steps();
  end
endtask

// Gaps of 40 to 160 blocks, three frames apart, once the spread average is full
task automatic test_gap_long();
  longint spread_full, first, words, blocks;
  int unsigned count, apart, gap_min, gap_max;
  bit ok;

  count   = int'(plusarg_int("RUNS", 6));
  apart   = int'(plusarg_int("APART", 3));
  gap_min = int'(plusarg_int("GAP_MIN", 40));
  gap_max = int'(plusarg_int("GAP_MAX", 160));
  runs_start(spread_full, ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);

  for (int i = 0; i < int'(count); i++) begin
    run_symbols(longint'(apart) * FRAME_LEN, 1'b1);
    blocks = longint'(gap_min) + longint'(pattern_rng.next() % longint'(gap_max - gap_min + 1));
    words  = runs_words(blocks);
    first  = cycle + 1;
    runs_add_gap(first, words);
    $display("cycle %0d: gap %0d of %0d blocks, ADC words %0d to %0d", cycle, i, blocks, first,
             first + words - 1);
    run_symbols(words * PARALLEL, 1'b1);
  end
  run_symbols(longint'(apart) * FRAME_LEN, 1'b1);
  runs_finish("the gaps");
endtask

// Random invalid words from the framing on
task automatic test_gap_random();
  longint spread_full;
  bit ok;

  runs_start(spread_full, ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);
  runs_probability = plusarg_real("INVALID", 0.23);
  $display("cycle %0d: words invalid with probability %.2f", cycle, runs_probability);
  run_symbols(plusarg_int("CYCLES", 30000) * PARALLEL, 1'b1);
  runs_probability = 0.0;
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  runs_finish("invalid words");
endtask

// NCO_FREQ written so that the residual goes from zero to a large one and
// back, with a gap of 2 to 6 blocks right after the flagged block, or after
// the first one or two valid blocks behind it (+AFTER=-1 takes one and two in
// turn). At 128 a gap holds whole words, so AFTER must be even there.
task automatic test_gap_after_write();
  longint spread_full, call, flag_at, first, words, blocks, step, want_cr;
  longint seen[$];
  logic signed [NCO_W-1:0] values[$];
  logic signed [NCO_W-1:0] target;
  int unsigned events, settle, gap_min, gap_max;
  int input_delay, write_delay, after_arg, after;
  bit ok;

  if (!scoreboard_on) begin
    fail("the flag model runs with the bit-exact scoreboard only");
    return;
  end
  events = int'(plusarg_int("EVENTS", 8));
  settle = int'(plusarg_int("SETTLE", 3));
  gap_min = int'(plusarg_int("GAP_MIN", 2));
  gap_max = int'(plusarg_int("GAP_MAX", 6));
  after_arg = int'(plusarg_int("AFTER", 0));
  step = plusarg_int("STEP", RUNS_STEP_DEFAULT);
  if (WORD_BLOCKS > 1 && (after_arg < 0 || after_arg % 2 != 0)) begin
    fail($sformatf("AFTER %0d splits a word at %0d", after_arg, PARALLEL));
    return;
  end

  runs_start(spread_full, ok);
  if (!ok) return;
  runs_input_delay(input_delay, ok);
  if (!ok) return;
  nco_write_delay(write_delay, ok);
  if (!ok) return;
  $display("cycle %0d: ADC to carrier recovery %0d cycles, APB call to NCO %0d cycles", cycle,
           input_delay, write_delay);
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);

  for (int i = 0; i < int'(events); i++) begin
    case (i % 4)
      0: target = NCO_W'(runs_line_freq - step);
      2: target = NCO_W'(runs_line_freq + step);
      default: target = NCO_W'(runs_line_freq);
    endcase
    after = (after_arg >= 0) ? after_arg : 1 + (i / 2) % 2;
    blocks = longint'(gap_min) + longint'(pattern_rng.next() % longint'(gap_max - gap_min + 1));

    // The flagged block, and the gap behind it at the ADC input
    call = cycle + longint'(input_delay) + 16;
    flag_at = nco_flag_block(call + write_delay);
    if (WORD_BLOCKS > 1) begin
      blocks += blocks % 2;
      want_cr = flag_at + 1 + after / 2;
    end else begin
      want_cr = flag_at + longint'(1 + after) * NCO_WORDS_PER_BLOCK;
    end
    first = want_cr - input_delay;
    words = runs_words(blocks);
    if (first <= cycle + 1) begin
      fail($sformatf("event %0d: gap planned for ADC word %0d in cycle %0d", i, first, cycle));
      return;
    end
    runs_add_gap(first, words);
    runs_cr_invalid = -1;
    runs_cr_from = flag_at;

    values.delete();
    values.push_back(target);
    nco_write_at(call, values, seen);
    nco_written = target;
    wait_cycles(flag_at + 2 * LATENCY - cycle);
    runs_cr_from = -1;
    $display(
        "cycle %0d: event %0d NCO_FREQ %0d (residual %.2e), flag at %0d, %0d valid blocks, gap of %0d blocks at %0d",
        cycle, i, target, dfts - real'(target) / 16777216.0, flag_at, after, blocks,
        runs_cr_invalid);
    if (seen.size() != 1 || seen[0] != call + write_delay || nco_flag_cycle != flag_at)
      fail($sformatf(
           "event %0d: write seen in %0d, flag in %0d, planned %0d and %0d",
           i,
           (seen.size() > 0) ? seen[0] : -1,
           nco_flag_cycle,
           call + write_delay,
           flag_at
           ));
    if (runs_cr_invalid != want_cr)
      fail($sformatf(
           "event %0d: gap at the carrier-recovery input in %0d, planned %0d",
           i,
           runs_cr_invalid,
           want_cr
           ));
    run_symbols(longint'(settle) * FRAME_LEN, 1'b1);
  end
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  runs_finish("the gaps");
  if (nco_flags < events) fail($sformatf("%0d flagged blocks for %0d writes", nco_flags, events));
endtask
