// Invalid words inside repeated refills of the spread average, with noise, included in tb_mrd_top

localparam real REFILL_GAPS_MIN = 0.05;
localparam real REFILL_GAPS_MAX = 0.10;

int unsigned refill_count;
real refill_gaps_min;
real refill_gaps_max;

function automatic bit refill_test(string name);
  return name == "gap_refill";
endfunction

function automatic void setup_refill_test(string name);
  if (!refill_test(name)) return;
  snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? SLIP_SNR_16QAM : SLIP_SNR_QPSK);
  linewidth = plusarg_real("LW", 0.5e6);
  plant.snr_db = snr_db;
  plant.linewidth = linewidth;
  refill_count = int'(plusarg_int("REFILLS", 40));
  refill_gaps_min = plusarg_real("GAPS_MIN", REFILL_GAPS_MIN);
  refill_gaps_max = plusarg_real("GAPS_MAX", REFILL_GAPS_MAX);
endfunction

// The limit of one refill. 16QAM gives a spread sample in about three
// blocks of four, and an invalid head or tail word takes the sample away.
function automatic longint refill_limit_cycles(logic [3:0] avg_log2);
  return 4 * fill_cycles(avg_log2) + 2 * COMMIT_CYCLES;
endfunction

function automatic longint refill_test_cycles(string name);
  if (!refill_test(name)) return 0;
  return longint'(refill_count) * refill_limit_cycles(
      spread_setting[3:0]
  ) + longint'(ACQUIRE_FRAMES + 4) * FRAME_WORDS + 2 * fill_cycles(
      spread_setting[3:0]
  );
endfunction

task automatic read_resid_freq(output int spread_x, output int spread_y);
  logic [31:0] value;
  apb.read(ADDR_RESID_FREQ, value);
  spread_x = signed_half(value[15:0]);
  spread_y = signed_half(value[31:16]);
endtask

// Poll STATUS and RESID_FREQ until both spreads are zero (refill_done clear)
// or both nonzero (refill_done set)
task automatic refill_wait(bit refill_done, longint limit, output bit ok);
  logic [31:0] status;
  int spread_x, spread_y;
  longint start;
  bit lock_reported;

  start = cycle;
  ok = 1'b0;
  lock_reported = 1'b0;
  while (cycle - start < limit) begin
    read_status(status);
    if (!status[STATUS_FRAME_LOCK] && !lock_reported) begin
      fail($sformatf("frame lock lost (STATUS 0x%08h)", status));
      lock_reported = 1'b1;
    end
    read_resid_freq(spread_x, spread_y);
    if (refill_done ? (spread_x != 0 && spread_y != 0) : (spread_x == 0 && spread_y == 0)) begin
      ok = 1'b1;
      return;
    end
    wait_cycles(POLL_CYCLES);
  end
endtask

// One AVG_LOG2 commit and random invalid words from the cycle it reaches
// carrier recovery until RESID_FREQ shows both averages full again
task automatic refill_event(int index, logic [3:0] avg_base, output longint refill_cycles);
  logic [ 3:0] avg;
  logic [31:0] spread_next;
  longint start, invalid_before;
  bit seen, ok;

  refill_cycles = 0;
  avg = (spread_setting[3:0] == avg_base) ? avg_base - 4'd1 : avg_base;
  spread_next = {spread_setting[31:4], avg};
  apb.write(ADDR_SPREAD, spread_next);
  spread_setting = spread_next;

  start = cycle;
  seen = 1'b0;
  while (!seen && cycle - start < 2 * COMMIT_CYCLES) begin
    @(tick);
    seen = dut.cr_cfg.avg_log2 == avg;
  end
  if (!seen) begin
    fail($sformatf("refill %0d: AVG_LOG2 %0d did not reach carrier recovery", index, avg));
    return;
  end

  // Gaps over the whole refill
  start = cycle;
  invalid_before = gaps_invalid_words;
  gaps_probability = refill_gaps_min + (refill_gaps_max - refill_gaps_min) * pattern_rng.uniform();
  gaps_phase_start = cycle;
  gaps_pattern = GAPS_RANDOM;
  fill_watch_start(cycle - longint'(SPEC_LATENCY), 0);

  refill_wait(1'b0, 4 * longint'(LATENCY), ok);
  if (!ok) begin
    gaps_pattern = GAPS_OFF;
    fail($sformatf("refill %0d: RESID_FREQ not cleared by AVG_LOG2 %0d", index, avg));
    return;
  end
  refill_wait(1'b1, refill_limit_cycles(avg), ok);
  gaps_pattern  = GAPS_OFF;
  refill_cycles = cycle - start;
  if (!ok) begin
    fail($sformatf(
         "refill %0d: AVG_LOG2 %0d not full within %0d cycles", index, avg, refill_limit_cycles(avg)
         ));
    return;
  end

  // Decisions of the refill out of the pipeline
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fill_watch = 1'b0;
  $display("refill %0d: AVG_LOG2 %0d, %0d cycles, %.1f%% invalid (%0d words), turns %0d/%0d",
           index, avg, refill_cycles, 100.0 * gaps_probability,
           gaps_invalid_words - invalid_before, fill_turns[0], fill_turns[1]);
  for (int o = 0; o < 2; o++)
    if (fill_turns[o] != 0)
      fail($sformatf(
           "refill %0d: output %0d turned %0d times against the line", index, o, fill_turns[o]));
  if (fill_watched == 0) fail($sformatf("refill %0d: no decision watched", index));
endtask

// NCO manual at zero, front end off and frozen, noise at the BER 1e-3 SNR,
// then AVG_LOG2 commits back and forth. A commit keeps the advance, so every
// refill after the first one starts with four pairs.
task automatic test_gap_refill();
  logic [3:0] avg_base;
  longint spread_full, refill_cycles, refill_total;
  bit ok;

  acquire = 1'b0;
  configure(format);
  traffic = 1'b1;
  spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
  wait_frame_lock(ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  fec.arm(1'b1, 1'b0);

  avg_base = spread_setting[3:0];
  if (avg_base == 0) begin
    fail("AVG_LOG2 0 leaves no setting below it");
    return;
  end
  refill_total = 0;
  for (int i = 0; i < int'(refill_count); i++) begin
    refill_event(i, avg_base, refill_cycles);
    refill_total += refill_cycles;
  end
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fec.disarm();

  $display("%0d refills, %0d cycles with gaps (%.1f%% of the run), %0d invalid words", refill_count,
           refill_total, 100.0 * real'(refill_total) / real'(cycle), gaps_invalid_words);
  if (gaps_invalid_words == 0) fail("no invalid word");
  check_checker(1'b1);
  if (model_ber <= 0.0) fail("no +MODEL_BER, so the bit errors have no bound");
  else check_ber(0.0, 1'b0);
  expect_quiet_counters(1'b1);
endtask

task automatic run_refill_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gap_refill": test_gap_refill();
    default: handled = 1'b0;
  endcase
endtask
