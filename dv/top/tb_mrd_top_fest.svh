// Frequency estimator tests, included in tb_mrd_top
// Register words and tags are read a field at a time.
// verilator lint_off UNUSEDSIGNAL

localparam int unsigned FEST_POLL_CYCLES = 16;
localparam int unsigned FEST_CR_INPUT_DELAY = LAT_FE + LAT_EQ + LAT_NCO;
localparam int unsigned FEST_FLOOR_EVENT = 5;
localparam logic [31:0] FEST_ACQ_DEFAULT = 32'h0020_0012;
localparam logic [31:0] FEST_TRACK_DEFAULT = 32'h0010_0011;
localparam logic [31:0] FEST_FAST_DEFAULT = 32'h0008_0010;
// Slope error allowed on a noise-free block, in turns per symbol
localparam real FEST_SLOPE_TOLERANCE = 3.0e-5;

// True offset, piecewise: a value set at a symbol, then the drift
longint fest_step_symbol[$];
real fest_step_value[$];
real fest_drift;

// FREQ_EST as read, and the cycle of every change seen
logic [31:0] fest_last;
longint fest_change_cycle[$];
logic [31:0] fest_change_value[$];
real fest_bound_bins;
bit fest_check_changes;
int unsigned fest_checked;

// Blocks around each new-frequency flag at the carrier-recovery input
typedef struct {
  longint cycle;
  int unsigned flag;
  longint start;
  real slope[2][2];
  int points[2][2];
} fest_flag_t;
fest_flag_t fest_flags[$];
fest_flag_t fest_open[$];
real fest_phase[2][longint];
bit fest_watch;
int unsigned fest_flag_errors;

// ---------------------------------------------------------------- arithmetic

function automatic int unsigned fest_points(logic [31:0] setting);
  return 256 << setting[1:0];
endfunction

function automatic real fest_bin(logic [31:0] setting);
  return 1.0 / (4.0 * real'(fest_points(setting)));
endfunction

// Request to strobe without gaps
function automatic longint fest_estimate_cycles(logic [31:0] setting);
  longint points, stages;
  points = longint'(fest_points(setting));
  stages = 8 + longint'(setting[1:0]);
  return points / PARALLEL + (stages + 1) * points / 2 + 5 * stages + 81;
endfunction

// A microsecond is 415 cycles and every 25th is 416
function automatic longint fest_interval_cycles(logic [31:0] setting);
  longint us;
  us = longint'(setting[31:16]);
  return 415 * us + us / 25;
endfunction

function automatic int unsigned fest_min_interval(int unsigned size);
  return 8 << size;
endfunction

function automatic real fest_turns(logic [23:0] word);
  return real'($signed(word)) / 16777216.0;
endfunction

function automatic real fest_true_dfts(longint symbol);
  int i;
  i = fest_step_symbol.size() - 1;
  while (i > 0 && fest_step_symbol[i] > symbol) i--;
  return fest_step_value[i] + fest_drift * real'(symbol - fest_step_symbol[i]);
endfunction

// New offset from the next symbol the plant makes
function automatic void fest_step(real value);
  longint symbol;
  symbol = (cycle + 1) * PARALLEL;
  plant.dfts = value;
  fest_step_symbol.push_back(symbol);
  fest_step_value.push_back(value);
  $display("cycle %0d: plant dfTs stepped to %.6e at ADC symbol %0d", cycle, value, symbol);
endfunction

// Mean true offset over the capture behind an estimate seen at a cycle
function automatic real fest_capture_dfts(longint seen);
  longint last_word, symbol;
  int unsigned points;
  points = fest_points(fest_setting);
  last_word = seen - (fest_estimate_cycles(fest_setting) - points / PARALLEL) -
      longint'(LAT_FE + LAT_EQ);
  symbol = last_word * PARALLEL - points / 2;
  return fest_true_dfts(symbol);
endfunction

// ---------------------------------------------------------------- FREQ_EST

function automatic void fest_check_word(logic [31:0] value, longint seen, string what);
  real estimate, truth, bin;
  estimate = fest_turns(value[23:0]);
  truth = fest_capture_dfts(seen);
  bin = fest_bin(fest_setting);
  fest_checked++;
  $display("cycle %0d: %s FREQ_EST 0x%08h, %.6e turns per symbol, true %.6e, error %.3f bin",
           cycle, what, value, estimate, truth, (estimate - truth) / bin);
  if (value[30:24] != 0) fail($sformatf("FREQ_EST unlisted bits 0x%02h", value[30:24]));
  if (value[31]) fail($sformatf("%s: FREQ_EST.FLOOR set", what));
  if (estimate - truth > fest_bound_bins * bin || truth - estimate > fest_bound_bins * bin)
    fail($sformatf(
         "%s: FREQ_EST %.6e, true dfTs %.6e, more than %.2f bin (%.3e) apart",
         what,
         estimate,
         truth,
         fest_bound_bins,
         bin
         ));
endfunction

task automatic fest_read(output logic [31:0] value);
  apb.read(ADDR_FREQ_EST, value);
  if (value !== fest_last) begin
    fest_change_cycle.push_back(cycle);
    fest_change_value.push_back(value);
    $display("cycle %0d: FREQ_EST 0x%08h -> 0x%08h", cycle, fest_last, value);
    if (fest_check_changes && !value[31]) fest_check_word(value, cycle, "new estimate");
    fest_last = value;
  end
endtask

// The value seen in force at a cycle
function automatic logic [31:0] fest_value_at(longint at);
  logic [31:0] value;
  value = '0;
  foreach (fest_change_cycle[i]) if (fest_change_cycle[i] <= at) value = fest_change_value[i];
  return value;
endfunction

// Poll FREQ_EST until it changes; the cycle it was seen, or -1
task automatic fest_wait_change(longint limit, output longint seen);
  logic [31:0] value;
  int unsigned prior;
  longint start;
  prior = fest_change_cycle.size();
  start = cycle;
  seen  = -1;
  while (cycle - start < limit) begin
    fest_read(value);
    if (fest_change_cycle.size() != prior) begin
      seen = fest_change_cycle[$];
      return;
    end
    wait_cycles(FEST_POLL_CYCLES);
  end
endtask

// Traffic with STATUS and FREQ_EST polled
task automatic fest_run(longint count, bit expect_frame_lock);
  logic [31:0] status, value;
  longint stop;
  bit reported;
  stop = cycle + (count + PARALLEL - 1) / PARALLEL;
  reported = 1'b0;
  while (cycle < stop) begin
    read_status(status);
    if (expect_frame_lock && !status[STATUS_FRAME_LOCK] && !reported) begin
      fail($sformatf("frame lock lost (STATUS 0x%08h)", status));
      reported = 1'b1;
    end
    fest_read(value);
    wait_cycles(POLL_CYCLES);
  end
endtask

// ---------------------------------------------------------------- block watch

function automatic real fest_wrap(real angle);
  real value;
  value = angle;
  while (value > PI) value -= 2.0 * PI;
  while (value <= -PI) value += 2.0 * PI;
  return value;
endfunction

// Least-squares slope of the residual phase over 64 symbols, in turns per symbol
function automatic void fest_slope(bit pol, longint first, output real slope, output int points);
  real unwrapped, previous, sx, sy, sxx, sxy, n, x;
  bit started;
  started = 1'b0;
  sx = 0.0;
  sy = 0.0;
  sxx = 0.0;
  sxy = 0.0;
  n = 0.0;
  previous = 0.0;
  unwrapped = 0.0;
  for (longint s = first; s < first + BLOCK_LEN; s++) begin
    if (!fest_phase[pol].exists(s)) continue;
    if (!started) unwrapped = fest_phase[pol][s];
    else unwrapped += fest_wrap(fest_phase[pol][s] - previous);
    previous = fest_phase[pol][s];
    started = 1'b1;
    x = real'(s - first);
    sx += x;
    sy += unwrapped;
    sxx += x * x;
    sxy += x * unwrapped;
    n += 1.0;
  end
  points = int'(n);
  if (n < 8.0) slope = 0.0;
  else slope = (n * sxy - sx * sy) / (n * sxx - sx * sx) / (2.0 * PI);
endfunction

// Residual phase of every data symbol at the carrier-recovery input against the sent point
function automatic void fest_sample_word();
  longint adc_symbol, index;
  mrd_tx_tag_t sent;
  int re, im;
  real in_re, in_im;
  logic [BLOCKS_MAX-1:0] flags;
  fest_flag_t open;

  for (int k = 0; k < int'(PARALLEL); k++) begin
    adc_symbol = (cycle - longint'(FEST_CR_INPUT_DELAY)) * PARALLEL + k;
    index = cycle * PARALLEL + k;
    for (int p = 0; p < 2; p++) begin
      sent = fec.tag_at(p[0], adc_symbol);
      if (!dut.cr_in_side.valid || !sent.sent || is_pilot_pos(sent.pos)) continue;
      nibble_point(sent.nibble, sent.format, re, im);
      in_re = real'((p == 0) ? dut.cr_in_x[k].re : dut.cr_in_y[k].re);
      in_im = real'((p == 0) ? dut.cr_in_x[k].im : dut.cr_in_y[k].im);
      fest_phase[p][index] =
          $atan2(in_im * real'(re) - in_re * real'(im), in_re * real'(re) + in_im * real'(im));
    end
  end

  flags = dut.cr_in_side.freq_new;
  if (flags != '0) begin
    open.cycle = cycle;
    open.flag  = int'(flags);
    if (PARALLEL == 128) begin
      if (flags != 2'b10) begin
        fest_flag_errors++;
        fail($sformatf("new-frequency flags %b at 128, expected block 1 only", flags));
      end
      open.start = cycle * PARALLEL + BLOCK_LEN;
    end else begin
      if (flags != 2'b01) begin
        fest_flag_errors++;
        fail($sformatf("new-frequency flags %b, expected block 0 only", flags));
      end
      open.start = cycle * PARALLEL;
    end
    fest_open.push_back(open);
  end

  // A block is measured once its last word has arrived
  while (fest_open.size() != 0 && fest_open[0].start + BLOCK_LEN <= (cycle + 1) * PARALLEL) begin
    open = fest_open.pop_front();
    for (int p = 0; p < 2; p++) begin
      fest_slope(p[0], open.start - BLOCK_LEN, open.slope[p][0], open.points[p][0]);
      fest_slope(p[0], open.start, open.slope[p][1], open.points[p][1]);
    end
    fest_flags.push_back(open);
  end

  // Keep four blocks and a word
  for (int p = 0; p < 2; p++) begin
    index = cycle * PARALLEL - 4 * BLOCK_LEN - PARALLEL;
    while (fest_phase[p].first(
        adc_symbol
    ) != 0 && adc_symbol < index)
    fest_phase[p].delete(adc_symbol);
  end
endfunction

task automatic fest_watch_blocks();
  forever begin
    @(tick);
    if (fest_watch) fest_sample_word();
  end
endtask

// Both blocks of every flagged boundary against the frequencies read from FREQ_EST
function automatic void fest_check_flags();
  logic [31:0] prior, after;
  real truth, expected[2];
  longint adc_symbol;
  foreach (fest_flags[i]) begin
    prior = fest_value_at(fest_flags[i].cycle - 128);
    after = fest_value_at(fest_flags[i].cycle + 64);
    adc_symbol = (fest_flags[i].cycle - longint'(FEST_CR_INPUT_DELAY)) * PARALLEL;
    truth = fest_true_dfts(adc_symbol);
    expected[0] = truth - fest_turns(prior[23:0]);
    expected[1] = truth - fest_turns(after[23:0]);
    for (int p = 0; p < 2; p++) begin
      $display(
          "flag at cycle %0d (%b) pol %0d: residual %.3e / %.3e turns per symbol, expected %.3e / %.3e (FREQ_EST 0x%06h / 0x%06h, dfTs %.6e)",
          fest_flags[i].cycle, fest_flags[i].flag[1:0], p, fest_flags[i].slope[p][0],
          fest_flags[i].slope[p][1], expected[0], expected[1], prior[23:0], after[23:0], truth);
      for (int b = 0; b < 2; b++) begin
        if (fest_flags[i].points[p][b] < BLOCK_LEN / 2)
          fail($sformatf(
               "flag at cycle %0d: only %0d symbols in block %0d of pol %0d",
               fest_flags[i].cycle,
               fest_flags[i].points[p][b],
               b,
               p
               ));
        else if (fest_flags[i].slope[p][b] - expected[b] > FEST_SLOPE_TOLERANCE ||
                 expected[b] - fest_flags[i].slope[p][b] > FEST_SLOPE_TOLERANCE)
          fail($sformatf(
               "flag at cycle %0d pol %0d: %s block residual %.3e turns per symbol, expected %.3e",
               fest_flags[i].cycle,
               p,
               b == 0 ? "old" : "new",
               fest_flags[i].slope[p][b],
               expected[b]
               ));
      end
    end
  end
endfunction

// Counts from before lock are logged and cleared; only the tracking that follows is checked
task automatic fest_clear_counters();
  int unsigned slips_x, slips_y, pilot_err, lol;
  read_counters(slips_x, slips_y, pilot_err, lol);
  $display("cycle %0d: at lock SLIPS %0d/%0d, PILOT_ERR %0d, LOL_COUNT %0d, cleared", cycle,
           slips_x, slips_y, pilot_err, lol);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
endtask

// ---------------------------------------------------------------- tests

// Acquisition from a large offset, then traffic with estimates landing
task automatic test_fest_acquire();
  logic [31:0] value;
  longint start, seen, expected_at;
  real truth;
  bit  ok;

  configure(format);
  start = cycle + 1;
  traffic = 1'b1;

  // First estimate: the capture starts with the first valid word at the equalizer output
  expected_at = start + longint'(LAT_FE + LAT_EQ) + fest_estimate_cycles(fest_setting);
  fest_wait_change(expected_at - cycle + 400, seen);
  truth = fest_capture_dfts(expected_at);
  if (seen < 0) begin
    fest_read(value);
    if (longint'($rtoi(truth * 16777216.0)) > 1 || longint'($rtoi(truth * 16777216.0)) < -1)
      fail($sformatf("no estimate by cycle %0d, expected near %0d", cycle, expected_at));
    else fest_check_word(value, expected_at, "first estimate");
  end else begin
    fest_check_word(fest_last, seen, "first estimate");
    if (seen < expected_at - 8 || seen > expected_at + FEST_POLL_CYCLES + 80)
      fail($sformatf("first estimate seen at cycle %0d, expected from %0d", seen, expected_at));
  end

  // Frame lock can come before the new frequency reaches the pilot logic, and the quadrant
  // jump it brings is then a counted slip, so the counts start two frames later
  wait_cycles(LATENCY + 2 * FRAME_WORDS);
  wait_frame_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  fest_run(symbols, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
  fest_read(value);
  fest_check_word(value, cycle, "last estimate");
  $display("%0d estimate changes seen, %0d checked", fest_change_cycle.size(), fest_checked);
endtask

// A drifting offset followed by periodic estimates
task automatic test_fest_drift();
  logic [31:0] value, enabled;
  int unsigned changes;
  longint expected;
  bit ok, at_arm;

  // FEST_AT_ARM=1 starts the estimator with the counted run instead of before lock
  at_arm  = plusarg_int("FEST_AT_ARM", 0) != 0;
  enabled = fest_setting;
  if (at_arm) fest_setting = fest_setting & ~32'h10;
  configure(format);
  traffic = 1'b1;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  changes = fest_change_cycle.size();
  if (at_arm) begin
    apb.write(ADDR_FEST, enabled);
    fest_setting = enabled;
  end
  fest_run(symbols, 1'b1);
  changes = fest_change_cycle.size() - changes;
  fec.disarm();
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
  fest_read(value);
  $display("%0d estimate changes during %0d symbols, offset %.6e to %.6e", changes, symbols,
           fest_step_value[0], plant.dfts);
  // Estimates start every interval, since the timer restarts as one starts
  expected = symbols / PARALLEL / fest_interval_cycles(fest_setting);
  if (at_arm) expected++;
  if (expected < 2) expected = 2;
  if (changes < expected - 1)
    fail($sformatf("only %0d new estimates landed during the run, expected %0d", changes, expected
         ));
endtask

// Traffic start to frame lock when carrier recovery cannot track the offset alone. An
// estimate takes the same number of cycles at every PARALLEL while a frame gets shorter,
// so we add the first estimate to the frame-based wait (2,690 cycles is 84 frames at 128).
function automatic longint fest_lock_cycles();
  return longint'(LAT_FE + LAT_EQ) + fest_estimate_cycles(fest_setting) + longint'(LATENCY) +
      longint'(ACQUIRE_FRAMES) * FRAME_WORDS;
endfunction

// Frame lock with FREQ_EST polled, so every change is seen within a poll
task automatic fest_wait_lock(output bit ok);
  logic [31:0] status, value;
  longint start;
  start = cycle;
  ok = 1'b0;
  while (cycle - start < fest_lock_cycles()) begin
    read_status(status);
    fest_read(value);
    if (status[STATUS_FRAME_LOCK]) begin
      ok = 1'b1;
      $display("cycle %0d: frame lock (STATUS 0x%08h)", cycle, status);
      return;
    end
    wait_cycles(FEST_POLL_CYCLES);
  end
  fail("frame lock not reached");
endtask

// Frequency steps taken by the estimator, both blocks of each boundary measured
task automatic test_fest_split();
  logic [31:0] value;
  longint seen, limit;
  bit ok;

  fork
    fest_watch_blocks();
  join_none
  configure(format);
  fest_watch = 1'b1;
  traffic = 1'b1;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  limit = 3 * (fest_interval_cycles(fest_setting) + fest_estimate_cycles(fest_setting));

  // Steps inside the residual that carrier recovery tracks until the estimate lands
  fest_step(fest_step_value[0] + 5.0e-4);
  fest_wait_change(limit, seen);
  if (seen < 0) fail("no estimate landed after the first step");
  fest_run(2 * FRAME_LEN, 1'b1);
  fest_step(fest_step_value[0] - 3.0e-4);
  fest_wait_change(limit, seen);
  if (seen < 0) fail("no estimate landed after the second step");
  fest_run(4 * FRAME_LEN, 1'b1);
  fest_watch = 1'b0;
  fec.disarm();
  check_checker(1'b1);
  check_ber(0.5, 1'b0);
  expect_quiet_counters(1'b0);
  fest_read(value);
  fest_check_flags();
  if (fest_flags.size() < 3)
    fail($sformatf("only %0d new-frequency boundaries measured", fest_flags.size()));
  $display("%0d boundaries measured, %0d estimate changes seen", fest_flags.size(),
           fest_change_cycle.size());
endtask

// Poll IRQ_STATUS and FREQ_EST until FEST_FLOOR is set; o_irq high cycles counted at the polls
task automatic fest_wait_floor(longint limit, output bit raised, output logic [31:0] prior,
                               output int unsigned irq_polls);
  logic [31:0] irq_status, value;
  longint start;
  start = cycle;
  raised = 1'b0;
  irq_polls = 0;
  fest_read(prior);
  while (cycle - start < limit) begin
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq === 1'b1) irq_polls++;
    if (irq_status[FEST_FLOOR_EVENT]) begin
      raised = 1'b1;
      $display("cycle %0d: FEST_FLOOR (IRQ_STATUS 0x%08h, o_irq %b)", cycle, irq_status, irq);
      return;
    end
    fest_read(value);
    if (!value[31]) prior = value;
    wait_cycles(FEST_POLL_CYCLES);
  end
endtask

// Peak under the floor: FLOOR, FEST_FLOOR and the NCO left alone
task automatic test_fest_floor();
  logic [31:0] value, kept, prior;
  longint limit, seen;
  int unsigned irq_polls;
  bit ok, raised;

  apb.write(ADDR_IRQ_ENABLE, 32'h1 << FEST_FLOOR_EVENT);
  configure(format);
  traffic = 1'b1;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  fest_run(4 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors before the floor", fec.bit_errors));
  fest_read(kept);
  fest_check_word(kept, cycle, "estimate before the floor");
  apb.read(ADDR_IRQ_STATUS, value);
  if (value[FEST_FLOOR_EVENT]) fail($sformatf("FEST_FLOOR set before the floor (0x%08h)", value));
  if (irq !== 1'b0) fail("o_irq set before the floor");

  // Noise only, FEST_FLOOR enabled
  limit = 3 * (fest_interval_cycles(fest_setting) + fest_estimate_cycles(fest_setting));
  fest_check_changes = 1'b0;
  // Clipped noise has a fourth-power mean, so the noise stays inside the ADC range
  plant.snr_db = 0.0;
  $display("cycle %0d: plant SNR 0 dB", cycle);
  fest_wait_floor(limit, raised, prior, irq_polls);
  fest_read(value);
  if (!raised) fail("FEST_FLOOR not raised on noise");
  if (!value[31]) fail($sformatf("FREQ_EST.FLOOR clear after FEST_FLOOR (0x%08h)", value));
  if (value[23:0] !== prior[23:0])
    fail($sformatf(
         "NCO frequency 0x%06h changed to 0x%06h under the floor", prior[23:0], value[23:0]));
  if (prior[23:0] !== kept[23:0])
    $display(
        "cycle %0d: an estimate across the SNR change moved the NCO to 0x%06h", cycle, prior[23:0]
    );
  if (irq !== 1'b1) fail("o_irq not set by an enabled FEST_FLOOR");
  kept = value;

  // Disabled: the event still sets its bit, o_irq stays low
  apb.write(ADDR_IRQ_ENABLE, 32'h0);
  apb.write(ADDR_IRQ_STATUS, 32'h1 << FEST_FLOOR_EVENT);
  apb.read(ADDR_IRQ_STATUS, value);
  if (value[FEST_FLOOR_EVENT]) fail("FEST_FLOOR not cleared by a write of one");
  if (irq !== 1'b0) fail("o_irq still set with FEST_FLOOR disabled and clear");
  fest_wait_floor(limit, raised, prior, irq_polls);
  fest_read(value);
  if (!raised) fail("no second FEST_FLOOR on noise");
  if (irq_polls != 0 || irq !== 1'b0) fail("o_irq set by a disabled FEST_FLOOR");
  if (value !== kept)
    fail($sformatf("FREQ_EST 0x%08h after the second floor, expected 0x%08h", value, kept));

  // Signal back: an accepted estimate clears FLOOR
  plant.snr_db = snr_db;
  $display("cycle %0d: plant SNR back to %.1f dB", cycle, snr_db);
  wait_cycles(fest_interval_cycles(fest_setting) + fest_estimate_cycles(fest_setting));
  fest_wait_change(limit, seen);
  fest_read(value);
  if (value[31]) fail("FREQ_EST.FLOOR still set after the signal came back");
  else fest_check_word(value, cycle, "estimate after the floor");
endtask

// FEST.INTERVAL_US below one estimate refused at every size
task automatic test_fest_interval();
  logic [31:0] value, kept;
  bit ok;

  configure(format);
  traffic = 1'b1;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  for (int unsigned size = 0; size < 3; size++) begin
    for (int unsigned enable = 0; enable < 2; enable++) begin
      apb.read(ADDR_FEST, kept);
      for (int unsigned us = 0; us < fest_min_interval(size); us += (us < 2) ? 1 : 3) begin
        value = 32'(us) << 16 | 32'(enable) << 4 | 32'(size);
        apb.write_error(ADDR_FEST, value);
        apb.expect_read(ADDR_FEST, kept, $sformatf("FEST after a refused 0x%08h", value));
      end
      value = 32'(fest_min_interval(size) - 1) << 16 | 32'(enable) << 4 | 32'(size);
      apb.write_error(ADDR_FEST, value);
      apb.expect_read(ADDR_FEST, kept, $sformatf("FEST after a refused 0x%08h", value));
      value = 32'(fest_min_interval(size)) << 16 | 32'(enable) << 4 | 32'(size);
      apb.write(ADDR_FEST, value);
      apb.expect_read(ADDR_FEST, value, "FEST at the minimum interval");
      fest_setting = value;
      fest_run(FRAME_LEN, 1'b1);
    end
  end

  // A size change that would leave the interval short is refused too
  apb.write(ADDR_FEST, 32'h0008_0010);
  apb.write_error(ADDR_FEST, 32'h0008_0011);
  apb.write_error(ADDR_FEST, 32'h0010_0012);
  apb.expect_read(ADDR_FEST, 32'h0008_0010, "FEST after refused size changes");
  fest_setting = 32'h0008_0010;
  fest_run(4 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  expect_quiet_counters(1'b0);
  fest_read(value);
  fest_check_word(value, cycle, "last estimate");
endtask

// Decision latency while estimates land
task automatic test_fest_latency();
  logic [31:0] value;
  longint seen, limit;
  int unsigned landed;
  bit ok;

  configure(format);
  traffic = 1'b1;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;
  limit = 3 * (fest_interval_cycles(fest_setting) + fest_estimate_cycles(fest_setting));

  // Offset steps that carrier recovery rides until the estimate lands
  landed = 0;
  fec.lag_scan = 1'b1;
  for (int step = 0; step < 4; step++) begin
    clear_content_lag();
    fest_step(fest_step_value[0] + ((step % 2 == 0) ? 4.0e-4 : -2.0e-4));
    fest_wait_change(limit, seen);
    if (seen < 0) begin
      fail($sformatf("no estimate landed after step %0d", step));
      continue;
    end
    landed++;
    fest_run(FRAME_LEN + LATENCY * PARALLEL, 1'b1);
    check_content_lag($sformatf("estimate landed at cycle %0d", seen));
  end
  fec.lag_scan = 1'b0;

  // Gaps in the traffic, o_dec_valid checked at L
  valid_probability = 0.9;
  fest_step(fest_step_value[0] + 1.0e-4);
  fest_wait_change(limit, seen);
  if (seen < 0) fail("no estimate landed with gaps in the traffic");
  else landed++;
  fest_run(FRAME_LEN, 1'b1);
  valid_probability = 1.0;
  fest_run(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  expect_quiet_counters(1'b0);
  fest_read(value);
  $display("%0d estimates landed under the latency check", landed);
endtask

// ---------------------------------------------------------------- hooks

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_fest_test(string name);
  fest_drift = drift;
  fest_step_symbol.push_back(0);
  fest_step_value.push_back(dfts);
  fest_last = '0;
  fest_check_changes = 1'b0;
  fest_checked = 0;
  fest_watch = 1'b0;
  fest_flag_errors = 0;
  fest_bound_bins = 1.0;
  case (name)
    "fest_acquire", "fest_drift", "fest_split", "fest_floor", "fest_interval", "fest_latency": begin
      if (fest_setting == 0)
        fest_setting = (name == "fest_acquire") ? FEST_ACQ_DEFAULT :
            (name == "fest_drift" || name == "fest_split" || name == "fest_latency") ?
            FEST_TRACK_DEFAULT : FEST_FAST_DEFAULT;
      // The 0.05-bin bound is given for noise-free QPSK only
      if (format == FMT_QPSK && snr_db >= 150.0 && linewidth == 0.0 && drift == 0.0)
        fest_bound_bins = 0.05;
      if (name == "fest_drift" && !$test$plusargs("SYMBOLS="))
        symbols = 4 * fest_interval_cycles(fest_setting) * PARALLEL;
    end
    default: ;
  endcase
endfunction

// Extra cycles for the watchdog
function automatic longint fest_test_cycles(string name);
  longint interval;
  interval = fest_interval_cycles(fest_setting) + fest_estimate_cycles(fest_setting);
  case (name)
    "fest_acquire": return interval;
    "fest_drift": return 2 * interval;
    "fest_split": return 10 * interval;
    "fest_floor": return 12 * interval;
    "fest_interval": return 40 * FRAME_WORDS + fest_lock_cycles();
    "fest_latency": return 8 * interval;
    default: return 0;
  endcase
endfunction

task automatic run_fest_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "fest_acquire": test_fest_acquire();
    "fest_drift": test_fest_drift();
    "fest_split": test_fest_split();
    "fest_floor": test_fest_floor();
    "fest_interval": test_fest_interval();
    "fest_latency": test_fest_latency();
    default: handled = 1'b0;
  endcase
endtask
// verilator lint_on UNUSEDSIGNAL
