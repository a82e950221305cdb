// Front-end calibration, tap leakage and freeze, timing detectors, estimate
// interval and commit placement tests, included in tb_mrd_top

localparam real LOOPS_DEGREE = PI / 180.0;
localparam int LOOPS_DC_UNIT = (1 << FE_FRAC) * 16;
localparam real LOOPS_GAIN_ONE = 16384.0;
localparam real LOOPS_ORTHO_ONE = 32768.0;
localparam real LOOPS_ORTHO_TOL = 0.05;
localparam real LOOPS_GAIN_TOL = 0.06;
localparam int unsigned LOOPS_LEAK_SHIFT = 4;
localparam int unsigned LOOPS_LEAK_MAX = 800;
localparam int unsigned LOOPS_TED_ACQUIRE = 8192;
localparam longint LOOPS_LEAK_CYCLES = 4000;
localparam longint LOOPS_LEAK_MORE = 2000;

// Sums of the ADC lanes of each polarization over valid words, the input the
// front-end estimators see: I, Q, I^2, Q^2 and IQ
bit loops_lane_watch = 1'b0;
real loops_lane_sum[2][5];
longint loops_lane_count;

initial begin
  real re, im;
  forever begin
    @(tick);
    if (loops_lane_watch && adc_valid) begin
      for (int k = 0; k < int'(PARALLEL); k++) begin
        for (int p = 0; p < 2; p++) begin
          re = real'($signed((p == 0) ? adc_xi[8*k+:8] : adc_yi[8*k+:8]));
          im = real'($signed((p == 0) ? adc_xq[8*k+:8] : adc_yq[8*k+:8]));
          loops_lane_sum[p][0] += re;
          loops_lane_sum[p][1] += im;
          loops_lane_sum[p][2] += re * re;
          loops_lane_sum[p][3] += im * im;
          loops_lane_sum[p][4] += re * im;
        end
      end
      loops_lane_count += longint'(PARALLEL);
    end
  end
end

function automatic bit loops_test(string name);
  return name == "fe_impair" || name == "fe_skew" || name == "eq_leak" || name == "ted_df" ||
      name == "ted_mm" || name == "fest_period" || name == "commit_boundary";
endfunction

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_loops_test(string name);
  if (!loops_test(name)) return;
  case (name)
    "fe_impair": begin
      snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 20.0 : 13.0);
      plant.q_gain = '{0.85, 1.12};
      plant.q_phase = '{8.0 * LOOPS_DEGREE, -6.0 * LOOPS_DEGREE};
      plant.dc = '{9.0, -6.0, -5.0, 11.0};
      fe_estimators = 1'b1;
    end
    "fe_skew": begin
      snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 18.0 : 11.0);
      plant.q_delay = plusarg_real("Q_DELAY", 0.1875);
      fe_estimators = 1'b1;
    end
    "ted_df", "ted_mm": begin
      snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 23.0 : 16.0);
      plant.clock_ppm = plusarg_real("PPM", 10.0);
      plant.sample_phase = plusarg_real("SAMPLE_PHASE", 0.25);
    end
    "fest_period": begin
      if (fest_setting == 0) fest_setting = 32'h0019_0010;
      if (!$test$plusargs("DFTS=")) dfts = 1.0e-3;
      // The same offset change per interval at every PARALLEL
      if (!$test$plusargs("DRIFT=")) drift = 2.0e-9 * 16.0 / real'(PARALLEL);
      plant.dfts  = dfts;
      plant.drift = drift;
    end
    default: ;
  endcase
  plant.snr_db = snr_db;
endfunction

// Extra cycles for the watchdog
function automatic longint loops_test_cycles(string name);
  case (name)
    "fe_impair", "fe_skew": return 40000 + 2 * symbols / PARALLEL;
    "eq_leak": return 20000;
    "ted_df", "ted_mm": return 4 * LOOPS_TED_ACQUIRE;
    "fest_period": return 8 * fest_interval_cycles(fest_setting);
    "commit_boundary": return 40 * FRAME_WORDS;
    default: return 0;
  endcase
endfunction

// ---------------------------------------------------------------- front end

function automatic logic [31:0] loops_fe_ctrl(int unsigned dc_shift, int unsigned iq_shift,
                                              bit freeze);
  return 32'(iq_shift) << 12 | 32'(dc_shift) << 8 | 32'(freeze) << 3 | 32'h7;
endfunction

function automatic int loops_signed16(logic [15:0] value);
  return int'(signed'(value));
endfunction

// DC, Gram-Schmidt and gain estimates held with FREEZE. The pilots give the
// lanes a small mean and a correlation of their own, which turns with the
// carrier phase. DC is held to the lane mean over the slow-step run. The IQ
// loops update on eight positions of a word, which meet the pilots at another
// rate than the whole lanes, so ORTHO and GAIN are held to the plant's
// a sin(theta) and 1 / (a cos(theta)) with room for the pilots (up to 0.04
// and 4.3% seen), while the uncorrected values are 0 and 11% to 16% away.
task automatic loops_check_fe_estimates();
  logic [31:0] dc_word[2], iq_word[2];
  real n, mean[2], var_i, var_q, cov, dc, ortho, gain, rho_lanes, gain_lanes, rho_plant, gain_plant;
  apb.write(ADDR_FE_CTRL, loops_fe_ctrl(13, 14, 1'b1));
  loops_lane_watch = 1'b0;
  wait_cycles(64);
  for (int p = 0; p < 2; p++) begin
    apb.read(ADDR_FE_DC_X + 12'(4 * p), dc_word[p]);
    apb.read(ADDR_FE_IQ_X + 12'(4 * p), iq_word[p]);
  end
  wait_cycles(2048);
  for (int p = 0; p < 2; p++) begin
    apb.expect_read(ADDR_FE_DC_X + 12'(4 * p), dc_word[p], "FE_DC held by FE_CTRL.FREEZE");
    apb.expect_read(ADDR_FE_IQ_X + 12'(4 * p), iq_word[p], "FE_IQ held by FE_CTRL.FREEZE");
  end

  n = real'(loops_lane_count);
  for (int p = 0; p < 2; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      mean[lane] = loops_lane_sum[p][lane] / n;
      dc = real'(loops_signed16(dc_word[p][16*lane+:16])) / real'(LOOPS_DC_UNIT);
      $display("pol %0d lane %s: DC %0d (%.2f ADC LSB), lane mean %.2f, plant DC %.2f", p,
               (lane != 0) ? "Q" : "I", loops_signed16(dc_word[p][16*lane+:16]), dc, mean[lane],
               plant.dc[2*p+lane]);
      if (dc - mean[lane] > 0.5 || mean[lane] - dc > 0.5)
        fail($sformatf(
             "pol %0d lane %0d: DC estimate %.2f, lane mean %.2f ADC LSB", p, lane, dc, mean[lane]
             ));
      if (mean[lane] - plant.dc[2*p+lane] > 2.0 || plant.dc[2*p+lane] - mean[lane] > 2.0)
        fail($sformatf(
             "pol %0d lane %0d: lane mean %.2f, more than two LSBs off the plant DC %.2f",
             p,
             lane,
             mean[lane],
             plant.dc[2*p+lane]
             ));
    end
    var_i = loops_lane_sum[p][2] / n - mean[0] * mean[0];
    var_q = loops_lane_sum[p][3] / n - mean[1] * mean[1];
    cov = loops_lane_sum[p][4] / n - mean[0] * mean[1];
    rho_lanes = cov / var_i;
    gain_lanes = $sqrt(var_i / (var_q - cov * cov / var_i));
    rho_plant = plant.q_gain[p] * $sin(plant.q_phase[p]);
    gain_plant = 1.0 / (plant.q_gain[p] * $cos(plant.q_phase[p]));
    ortho = real'(loops_signed16(iq_word[p][31:16])) / LOOPS_ORTHO_ONE;
    gain = real'(iq_word[p][15:0]) / LOOPS_GAIN_ONE;
    $display("pol %0d: ORTHO %.4f (lanes %.4f, plant %.4f), GAIN %.4f (lanes %.4f, plant %.4f)", p,
             ortho, rho_lanes, rho_plant, gain, gain_lanes, gain_plant);
    if (ortho - rho_plant > LOOPS_ORTHO_TOL || rho_plant - ortho > LOOPS_ORTHO_TOL)
      fail($sformatf("pol %0d: ORTHO %.4f, plant %.4f", p, ortho, rho_plant));
    if (gain / gain_plant > 1.0 + LOOPS_GAIN_TOL || gain_plant / gain > 1.0 + LOOPS_GAIN_TOL)
      fail($sformatf("pol %0d: GAIN %.4f, plant %.4f", p, gain, gain_plant));
  end
endtask

// DC on every lane and IQ gain and phase imbalance on both polarizations: the
// decisions after the front end, then its estimates
task automatic test_fe_impair();
  bit ok;
  configure(format);
  apb.write(ADDR_FE_CTRL, loops_fe_ctrl(6, 8, 1'b0));
  traffic = 1'b1;
  wait_cycles(2000);
  apb.write(ADDR_FE_CTRL, loops_fe_ctrl(10, 11, 1'b0));
  wait_cycles(3000);
  apb.write(ADDR_FE_CTRL, loops_fe_ctrl(12, 12, 1'b0));
  wait_frame_lock(ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  run_symbols(symbols, 1'b1);
  apb.write(ADDR_FE_CTRL, loops_fe_ctrl(13, 14, 1'b0));
  loops_lane_sum   = '{default: 0.0};
  loops_lane_count = 0;
  loops_lane_watch = 1'b1;
  run_symbols(4096 * PARALLEL, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
  loops_check_fe_estimates();
endtask

// BER of the checker between two snapshots
function automatic real loops_ber(longint errors, longint bits);
  return (bits == 0) ? 1.0 : real'(errors) / real'(bits);
endfunction

// Q sampled late on both polarizations: FE_SKEW set to the opposite delay
// gives the AWGN BER, and the same traffic with the code at zero does worse
task automatic test_fe_skew();
  logic [5:0] code;
  longint errors[2], bits[2], errors_start, bits_start;
  real measured[2], upper;
  bit ok;

  code = 6'(-int'($floor(64.0 * plant.q_delay + 0.5)));
  configure(format);
  apb.write(ADDR_FE_SKEW, 32'(code) << 8 | 32'(code));
  apb.expect_read(ADDR_FE_SKEW, 32'(code) << 8 | 32'(code), "FE_SKEW");
  traffic = 1'b1;
  wait_frame_lock(ok);
  if (!ok) return;
  wait_cycles(4096);
  fec.arm(1'b1, 1'b0);
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      apb.write(ADDR_FE_SKEW, 32'h0);
      run_symbols(2 * FRAME_LEN, 1'b1);
    end
    errors_start = fec.bit_errors;
    bits_start   = fec.compared_bits;
    run_symbols(symbols, 1'b1);
    errors[phase] = fec.bit_errors - errors_start;
    bits[phase] = fec.compared_bits - bits_start;
    measured[phase] = loops_ber(errors[phase], bits[phase]);
    $display("cycle %0d: FE_SKEW code %0d on a Q delay of %.4f symbol: BER %.3e (%0d of %0d bits)",
             cycle, (phase == 0) ? int'(signed'(code)) : 0, plant.q_delay, measured[phase],
             errors[phase], bits[phase]);
  end
  fec.disarm();
  check_checker(1'b1);

  upper = awgn_ber(format == FMT_16QAM, snr_db - 1.0);
  upper += 4.0 * $sqrt(upper / real'(bits[0]));
  if (measured[0] > upper)
    fail($sformatf(
         "BER %.3e with the skew corrected, above %.3e (AWGN at %.2f dB less 1 dB)",
         measured[0],
         upper,
         snr_db
         ));
  if (measured[1] < 2.0 * measured[0])
    fail($sformatf(
         "BER %.3e without the correction, expected at least twice %.3e", measured[1], measured[0]
         ));
endtask

// ---------------------------------------------------------------- taps

typedef logic [19:0] loops_taps_t[2*EQ_TAP_COUNT];

function automatic logic [19:0] loops_leak(logic [19:0] tap);
  return tap - 20'(signed'(tap) >>> LOOPS_LEAK_SHIFT);
endfunction

task automatic loops_read_taps(output loops_taps_t taps);
  logic [31:0] value;
  for (int i = 0; i < 2 * EQ_TAP_COUNT; i++) begin
    apb.read(ADDR_TAP_BASE + 12'(4 * i), value);
    if (value[31:20] != {12{value[19]}})
      fail($sformatf("tap word %0d reads 0x%08h, not sign-extended", i, value));
    taps[i] = value[19:0];
  end
endtask

// Number of leak steps that turns every start tap into the tap read, or -1
function automatic int loops_leak_steps(loops_taps_t start, loops_taps_t now, int from);
  bit possible[LOOPS_LEAK_MAX+1];
  logic [19:0] tap;
  foreach (possible[n]) possible[n] = 1'b1;
  for (int i = 0; i < 2 * EQ_TAP_COUNT; i++) begin
    tap = start[i];
    for (int n = 0; n <= LOOPS_LEAK_MAX; n++) begin
      if (tap != now[i]) possible[n] = 1'b0;
      tap = loops_leak(tap);
    end
  end
  for (int n = from; n <= LOOPS_LEAK_MAX; n++) if (possible[n]) return n;
  return -1;
endfunction

// Updates expected over a number of cycles: about 108 cycles each in the
// constant-modulus modes at 16 and 105 at 128, taken within 20%
function automatic void loops_check_updates(int steps, longint cycles, string what);
  real expected;
  expected = real'(cycles) / ((PARALLEL == 16) ? 108.0 : 105.0);
  $display("%s: %0d leak steps in %0d cycles, about %.1f expected", what, steps, cycles, expected);
  if (real'(steps) < 0.8 * expected || real'(steps) > 1.2 * expected + 1.0)
    fail($sformatf(
         "%s: %0d leak steps in %0d cycles, expected about %.1f", what, steps, cycles, expected));
endfunction

// Zero input in CMA with LEAK_SHIFT 4: every tap follows h - (h >>> 4) for the
// same number of updates, FREEZE holds the taps, and they leak again after it
task automatic test_eq_leak();
  loops_taps_t start, frozen, later;
  logic [31:0] leak_mode;
  longint leak_start, leak_cycles;
  int steps, more;
  bit ok;

  configure(format);
  foreach (start[i]) begin
    start[i] = 20'(pattern_rng.next());
    apb.write(ADDR_TAP_BASE + 12'(4 * i), 32'(signed'(start[i])));
  end
  start[0] = 20'h80000;
  start[1] = 20'h7FFFF;
  apb.write(ADDR_TAP_BASE, 32'hFFF8_0000);
  apb.write(ADDR_TAP_BASE + 12'h4, 32'h0007_FFFF);
  loops_read_taps(frozen);
  if (loops_leak_steps(start, frozen, 0) != 0)
    fail("tap window does not read back the taps written");

  // Leakage alone: with the lanes at zero every gradient is zero
  seq_mute = 1'b1;
  traffic  = 1'b1;
  wait_cycles(64);
  leak_mode  = 32'(LOOPS_LEAK_SHIFT) << 12 | 32'h0000_0610;
  leak_start = cycle;
  apb.write(ADDR_EQ_CTRL, leak_mode);
  wait_cycles(LOOPS_LEAK_CYCLES);
  apb.write(ADDR_EQ_CTRL, leak_mode | 32'h1);
  leak_cycles = cycle - leak_start;
  wait_cycles(256);
  loops_read_taps(frozen);
  steps = loops_leak_steps(start, frozen, 1);
  if (steps < 0) begin
    fail("taps after leakage are not one number of leak steps from the start");
    return;
  end
  loops_check_updates(steps, leak_cycles, "leak");

  // Held while frozen, although the mode still asks for CMA
  wait_cycles(4096);
  loops_read_taps(later);
  foreach (later[i])
    if (later[i] != frozen[i]) begin
      fail($sformatf(
           "tap word %0d moved from 0x%05h to 0x%05h with FREEZE set", i, frozen[i], later[i]));
      break;
    end

  // Leaking again once FREEZE is cleared
  leak_start = cycle;
  apb.write(ADDR_EQ_CTRL, leak_mode);
  wait_cycles(LOOPS_LEAK_MORE);
  apb.write(ADDR_EQ_CTRL, leak_mode | 32'h1);
  leak_cycles = cycle - leak_start;
  wait_cycles(256);
  loops_read_taps(later);
  more = loops_leak_steps(start, later, steps + 1);
  if (more < 0) fail("taps after FREEZE was cleared are not further leak steps of the start");
  else loops_check_updates(more - steps, leak_cycles, "leak after freeze");

  // Traffic through the centre spike loaded with MODE 0
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN);
  for (int i = 0; i < 2 * EQ_TAP_COUNT; i++)
    apb.write(ADDR_TAP_BASE + 12'(4 * i),
              (i == 2 * EQ_MAIN || i == 2 * (EQ_TAPS * FILT_YY + EQ_MAIN)) ? TAP_ONE : 32'h0);
  apb.write(ADDR_ACTION, ACTION_TAP_LOAD);
  seq_mute = 1'b0;
  wait_frame_lock(ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(8 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors through the centre spike", fec.bit_errors));
endtask

// ---------------------------------------------------------------- timing

// The manual code, then one detector alone with the taps frozen at the centre
// spike: mode 1 the decision-free detector, mode 3 Mueller-Muller
task automatic test_ted_detector(int unsigned mode);
  real mean_error;
  bit  ok;

  configure(format);
  apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL | 32'h0000_5A00);
  wait_cycles(2);
  if (pi_code !== 8'h5A) fail($sformatf("o_pi_code 0x%02h with PI_CODE 0x5A in manual", pi_code));
  apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL);
  wait_cycles(2);
  if (pi_code !== 8'h00) fail($sformatf("o_pi_code 0x%02h with PI_CODE 0 in manual", pi_code));

  apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN | 32'(mode) << 4);
  code_unwrapped = 0;
  code_last = int'(pi_code);
  code_window = 1'b0;
  fork
    code_monitor();
  join_none
  traffic = 1'b1;
  apb.write(ADDR_TED_CTRL, TED_CTRL_LOOP);
  $display("cycle %0d: timing loop closed, detector of mode %0d", cycle, mode);
  wait_cycles(LOOPS_TED_ACQUIRE);
  wait_frame_lock(ok);
  if (!ok) return;
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  fec.arm(1'b1, 1'b0);
  open_code_window();
  run_symbols(symbols, 1'b1);
  fec.disarm();
  check_code_rate();
  mean_error = timing_sum / real'(timing_count);
  if (mean_error > 0.05 || mean_error < -0.05)
    fail($sformatf("mean sampling error %.3f symbol, expected within 0.05", mean_error));
  if (timing_peak > 0.2)
    fail($sformatf("peak sampling error %.3f symbol, expected within 0.2", timing_peak));
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
endtask

// ---------------------------------------------------------------- estimates

// Estimates every FEST.INTERVAL_US against a drifting offset: the spacing of
// the new values in FREQ_EST, read back to back, is the interval in cycles
task automatic test_fest_period();
  logic [31:0] value;
  longint interval, first, previous, spacing, limit, start;
  int unsigned seen;
  bit ok;

  interval = fest_interval_cycles(fest_setting);
  configure(format);
  traffic = 1'b1;
  start   = cycle;
  fest_wait_lock(ok);
  if (!ok) return;
  fest_clear_counters();
  fec.arm(1'b1, 1'b0);
  fest_check_changes = 1'b1;

  // Back-to-back reads from the next change on
  seen = 0;
  first = -1;
  previous = -1;
  limit = cycle + 6 * interval;
  while (seen < 5 && cycle < limit) begin
    int unsigned prior;
    prior = fest_change_cycle.size();
    fest_read(value);
    // The first estimate started before the traffic, which stretched its capture
    if (fest_change_cycle.size() == prior || fest_change_cycle[$] < start + interval) continue;
    if (previous >= 0) begin
      spacing = fest_change_cycle[$] - previous;
      $display("estimate %0d lands %0d cycles after the one before, interval %0d cycles", seen,
               spacing, interval);
      if (spacing > interval + 3 || spacing < interval - 3)
        fail($sformatf("estimates %0d cycles apart, FEST.INTERVAL_US gives %0d", spacing, interval
             ));
    end else first = fest_change_cycle[$];
    previous = fest_change_cycle[$];
    seen++;
  end
  $display("cycle %0d: FREQ_EST 0x%08h after %0d estimates", cycle, value, seen);
  if (seen < 5) fail($sformatf("only %0d estimates landed in %0d cycles", seen, 6 * interval));
  else if (previous - first > 4 * interval + 3 || previous - first < 4 * interval - 3)
    fail($sformatf("four intervals took %0d cycles, expected %0d", previous - first, 4 * interval));
  fest_run(FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  expect_quiet_counters(1'b0);
endtask

// ---------------------------------------------------------------- commit

// SBPS written under frame lock at random points of a frame: the settings
// reach carrier recovery at the next frame boundary at the ADC input
task automatic test_commit_boundary();
  logic [31:0] sbps;
  longint frame, boundary, after, earliest;
  bit ok, late_write;

  configure(format);
  start_and_lock(ok);
  if (!ok) return;
  run_symbols(FRAME_LEN, 1'b1);

  for (int step = 0; step < 8; step++) begin
    wait_commit();
    sbps = (step % 2 == 0) ? 32'h0000_0025 : SBPS_DEFAULT;
    late_write = step % 4 >= 2;
    frame = plant.frame_after(0, (cycle + 24) * PARALLEL);
    boundary = seq_cycle_of(plant.adc_index(0, frame, 0));
    if (late_write) begin
      // Just after a boundary: the next one takes the commit
      seq_wait_until(boundary + 2);
      boundary = seq_cycle_of(plant.adc_index(0, frame + 1, 0));
    end else begin
      // Anywhere from four cycles after the boundary before to eight before
      // this one, which at 128 is a frame of 32 cycles
      earliest = seq_cycle_of(plant.adc_index(0, frame - 1, 0)) + 4;
      if (earliest < cycle) earliest = cycle;
      seq_wait_until(earliest + longint'(pattern_rng.next() % longint'(boundary - 7 - earliest)));
    end

    seq_cfg_old = dut.cr_cfg;
    seq_cfg_new = seq_cfg_old;
    seq_cfg_new.stages = 3'(sbps[2:0]);
    seq_cfg_new_cycle = -1;
    seq_cfg_mixed = 0;
    seq_cfg_watch = 1'b1;
    after = cycle;
    apb.write(ADDR_SBPS, sbps);
    $display("cycle %0d: SBPS 0x%08h written from cycle %0d, next boundary at cycle %0d", cycle,
             sbps, after, boundary);
    seq_wait_until(boundary + longint'(FRAME_WORDS) - 1);
    seq_cfg_watch = 1'b0;
    if (seq_cfg_mixed != 0)
      fail($sformatf("step %0d: %0d cycles of other settings", step, seq_cfg_mixed));
    if (seq_cfg_new_cycle < 0)
      fail($sformatf("step %0d: settings %h not committed by cycle %0d", step, dut.cr_cfg, cycle));
    else if (seq_cfg_new_cycle != boundary)
      fail($sformatf(
           "step %0d: settings at carrier recovery in cycle %0d, boundary at cycle %0d",
           step,
           seq_cfg_new_cycle,
           boundary
           ));
    else $display("step %0d: settings at carrier recovery in cycle %0d", step, seq_cfg_new_cycle);
  end
  run_symbols(FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  expect_quiet_counters(1'b0);
endtask

task automatic run_loops_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "fe_impair": test_fe_impair();
    "fe_skew": test_fe_skew();
    "eq_leak": test_eq_leak();
    "ted_df": test_ted_detector(1);
    "ted_mm": test_ted_detector(3);
    "fest_period": test_fest_period();
    "commit_boundary": test_commit_boundary();
    default: handled = 1'b0;
  endcase
endtask
