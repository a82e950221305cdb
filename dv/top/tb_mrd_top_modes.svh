// Radius-directed steps and the Mueller-Muller detector at the ports, included in tb_mrd_top

localparam int unsigned MODES_POLL = 16;
localparam real MODES_ADC_NOISE = 2.0 * 16.0 / 12.0;
localparam real MODES_EQ_ROUNDING = 2.0 / 12.0;

// Radius-directed run: main taps of 1,104 / 1,024 at the start, and the
// updates at which the tap is held to the predicted path
localparam int MODES_RDE_START = 1104;
localparam int unsigned MODES_RDE_UPDATES = 120;
localparam int unsigned MODES_RDE_CHECKS = 6;
localparam int unsigned MODES_RDE_CHECK_STEP = 10;
localparam real MODES_RDE_PACE_LOW = 0.75;
localparam real MODES_RDE_PACE_HIGH = 1.33;
localparam real MODES_RDE_END_TOL = 0.006;
localparam real MODES_EVM_TOL = 0.15;

// Timing runs: X main tap 0.5 and xy side taps of +-400 / 1,024 give e_asym
// of -+400, far above the decision-free detector's peak at that gain
localparam int MODES_TED_MAIN = 512;
localparam int MODES_TED_LEAN = 400;
localparam int unsigned MODES_TED_ACQUIRE = 6144;
localparam int unsigned MODES_TED_MEASURE = 4096;
localparam int unsigned MODES_TED_PAIRS = 16384;
localparam real MODES_TED_MEAN_TOL = 0.03;
localparam real MODES_TED_PEAK_TOL = 0.1;

typedef int modes_row_t[EQ_TAPS];

function automatic bit modes_test(string name);
  return name == "eq_rde" || name == "ted_mm_asym";
endfunction

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_modes_test(string name);
  if (!modes_test(name)) return;
  case (name)
    "eq_rde": snr_db = plusarg_real("SNR", 28.0);
    "ted_mm_asym": begin
      snr_db = plusarg_real("SNR", 30.0);
      plant.clock_ppm = plusarg_real("PPM", 10.0);
      plant.sample_phase = plusarg_real("SAMPLE_PHASE", 0.25);
    end
    default:  ;
  endcase
  plant.snr_db = snr_db;
endfunction

// Extra cycles for the watchdog
function automatic longint modes_test_cycles(string name);
  case (name)
    "eq_rde": return 40000 + 2 * longint'(MODES_RDE_UPDATES) * 124;
    "ted_mm_asym": return 40000 + 3 * longint'(MODES_TED_ACQUIRE + MODES_TED_MEASURE);
    default: return 0;
  endcase
endfunction

// ---------------------------------------------------------------- taps

function automatic logic [31:0] modes_eq_ctrl(int unsigned mode, int unsigned mu, bit freeze);
  return 32'hF000 | 32'(mu) << 8 | 32'(mode) << 4 | 32'(freeze);
endfunction

function automatic logic [11:0] modes_tap_addr(int unsigned filter, int unsigned k, bit imag);
  return ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * filter + k) + 4 * imag);
endfunction

// Real rows in 12-bit units (1.0 = 1,024), written exactly and handed over
task automatic modes_load_taps(modes_row_t xx, modes_row_t xy, modes_row_t yx, modes_row_t yy);
  modes_row_t rows[4];
  rows = '{xx, xy, yx, yy};
  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      apb.write(modes_tap_addr(f, k, 1'b0), 32'(rows[f][k] * 256) & 32'h000F_FFFF);
      apb.write(modes_tap_addr(f, k, 1'b1), 32'h0);
    end
  end
  apb.write(ADDR_ACTION, ACTION_TAP_LOAD);
endtask

function automatic modes_row_t modes_spike(int main);
  modes_row_t row;
  foreach (row[k]) row[k] = (k == int'(EQ_MAIN)) ? main : 0;
  return row;
endfunction

task automatic modes_read_tap(int unsigned filter, int unsigned k, output real re, output real im);
  logic [31:0] value;
  apb.read(modes_tap_addr(filter, k, 1'b0), value);
  re = real'(signed'(value)) / 262144.0;
  apb.read(modes_tap_addr(filter, k, 1'b1), value);
  im = real'(signed'(value)) / 262144.0;
endtask

// ---------------------------------------------------------------- radius-directed

// A window of 1,024 cycles at every PARALLEL
function automatic int unsigned modes_evm_log2();
  return 10 + $clog2(PARALLEL);
endfunction

// EVM of a whole window under the taps in use
task automatic modes_read_evm(output real evm[2]);
  logic [31:0] value;
  wait_cycles(2 * 1024 + LATENCY + 64);
  for (int p = 0; p < 2; p++) begin
    apb.read((p == 0) ? ADDR_EVM_X : ADDR_EVM_Y, value);
    evm[p] = real'(value & 32'h00FF_FFFF);
  end
endtask

// Fraction of the captured positions that hold a pilot.  The plant fills
// every slot of every cycle, so ADC symbol i sits in slot i % PARALLEL.
function automatic real modes_pilot_share();
  longint phase;
  int unsigned positions, slot;
  real share;
  positions = PARALLEL / 4;
  phase = plant.adc_index(0, 0, 0) % BLOCK_LEN;
  if (phase < 0) phase += BLOCK_LEN;
  share = 0.0;
  for (int unsigned p = 0; p < positions; p++) begin
    slot = 5 + (PARALLEL - 11) * p / (positions - 1);
    if (PARALLEL >= BLOCK_LEN) share += (slot % BLOCK_LEN == phase) ? 1.0 : 0.0;
    else if (slot % PARALLEL == phase % PARALLEL) share += real'(PARALLEL) / real'(BLOCK_LEN);
  end
  return share / real'(positions);
endfunction

// Mean power and fourth moment of the transmitted points, data and pilots
function automatic real modes_moment(real pilot_share, int unsigned order);
  real data, r2;
  data = 0.0;
  for (int i = 0; i < 4; i++) begin
    for (int q = 0; q < 4; q++) begin
      r2 = real'((2 * i - 3) * (2 * i - 3) + (2 * q - 3) * (2 * q - 3)) * real'(QAM_S * QAM_S);
      data += ((order == 4) ? r2 * r2 : r2) / 16.0;
    end
  end
  r2 = 18.0 * real'(QAM_S * QAM_S);
  return (1.0 - pilot_share) * data + pilot_share * ((order == 4) ? r2 * r2 : r2);
endfunction

// Noise per complex sample at the equalizer input, in output LSBs squared
function automatic real modes_noise();
  real n;
  n = (snr_db >= 150.0) ? 0.0 : real'(QAM_S * QAM_S) * 10.0 / (10.0 ** (snr_db / 10.0));
  return n + MODES_ADC_NOISE;
endfunction

// Mean step of a main tap g on x = s + n: each position adds
// g |x|^2 (g^2 |x|^2 - R) / 2^16 to the gradient, and the tap (1.0 = 2^18)
// moves by the sum shifted down by S
function automatic real modes_rde_step(real gain, real fourth_x, real ring_x, int unsigned shift);
  return -real'(PARALLEL / 4) * gain * (gain * gain * fourth_x - ring_x) / (2.0 ** (34 + shift));
endfunction

// Updates the mean path takes from the start gain down to a gain
function automatic int modes_rde_updates_to(real target, real start, real fourth_x, real ring_x,
                                            int unsigned shift, int limit);
  real gain;
  gain = start;
  for (int n = 0; n < limit; n++) begin
    if (gain <= target) return n;
    gain += modes_rde_step(gain, fourth_x, ring_x, shift);
  end
  return limit;
endfunction

// Main taps at 1.078 with FREEZE, then radius-directed steps in 16QAM.  The
// mean path of the main tap follows from the RDE error and the plant's
// moments, and EVM from the gain error and the noise.
task automatic test_eq_rde();
  logic [31:0] value, last;
  real trace[$];
  real share, power_cap, fourth_cap, power, noise, fourth_x, ring_x, fixed, start, gain;
  real evm_start[2], evm_end[2], expect_start, expect_end, drop, re, im, cycles_per_update;
  int unsigned mu, shift;
  int checkpoint, n_eff, n_sum, eff_sum, limit;
  real pace;
  longint rde_start, rde_cycles;
  bit ok;

  if (format != FMT_16QAM) begin
    fail("eq_rde needs FORMAT=1, because MODE 2 is CMA in QPSK");
    return;
  end

  // Same mean step per update at every PARALLEL: S = 5 at 16 and 8 at 128
  mu = int'(plusarg_int("MU_SHIFT", 6 + $clog2(PARALLEL / 16)));
  shift = mu - 1;
  share = modes_pilot_share();
  power_cap = modes_moment(share, 2);
  fourth_cap = modes_moment(share, 4);
  power = modes_moment(1.0 / real'(BLOCK_LEN), 2);
  noise = modes_noise();
  fourth_x = fourth_cap + 4.0 * power_cap * noise + 2.0 * noise * noise;
  ring_x = fourth_cap + power_cap * noise;
  fixed = $sqrt(ring_x / fourth_x);
  start = real'(MODES_RDE_START) / 1024.0;
  $display("RDE at S = %0d, pilots at %.4f of the captured positions, fixed point %.5f", shift,
           share, fixed);

  configure(format);
  apb.write(ADDR_EVM_LEN, 32'(modes_evm_log2()));
  modes_load_taps(modes_spike(MODES_RDE_START), modes_spike(0), modes_spike(0), modes_spike(
                  MODES_RDE_START));
  apb.write(ADDR_EQ_CTRL, modes_eq_ctrl(2, mu, 1'b1));
  start_and_lock(ok);
  if (!ok) return;

  // EVM of the gain error with the taps held
  modes_read_evm(evm_start);
  expect_start = (start - 1.0) ** 2 * power + start * start * noise + MODES_EQ_ROUNDING;
  $display("cycle %0d: EVM X %.0f, Y %.0f with the taps held at %.4f, expected %.0f", cycle,
           evm_start[0], evm_start[1], start, expect_start);
  for (int p = 0; p < 2; p++)
    if (evm_start[p] > (1.0 + MODES_EVM_TOL) * expect_start ||
        evm_start[p] < (1.0 - MODES_EVM_TOL) * expect_start)
      fail($sformatf(
           "EVM of output %0d %.0f with the taps held, expected %.0f", p, evm_start[p], expect_start
           ));

  // Radius-directed steps, counted as changes of the X main tap
  cycles_per_update = (PARALLEL == 16) ? 108.0 : 105.0;
  rde_cycles = longint'(real'(MODES_RDE_UPDATES) * cycles_per_update);
  apb.read(modes_tap_addr(0, EQ_MAIN, 1'b0), last);
  rde_start = cycle;
  apb.write(ADDR_EQ_CTRL, modes_eq_ctrl(2, mu, 1'b0));
  while (cycle - rde_start < rde_cycles) begin
    wait_cycles(MODES_POLL);
    apb.read(modes_tap_addr(0, EQ_MAIN, 1'b0), value);
    if (value != last) trace.push_back(real'(signed'(value)) / 262144.0);
    last = value;
  end
  apb.write(ADDR_EQ_CTRL, modes_eq_ctrl(2, mu, 1'b1));
  rde_cycles = cycle - rde_start;
  $display("cycle %0d: %0d updates of the X main tap in %0d cycles of RDE, about %.0f expected",
           cycle, trace.size(), rde_cycles, real'(rde_cycles) / cycles_per_update);
  if (real'(trace.size()) < 0.8 * real'(rde_cycles) / cycles_per_update ||
      real'(trace.size()) > 1.2 * real'(rde_cycles) / cycles_per_update + 1.0)
    fail($sformatf(
         "%0d updates of the X main tap in %0d cycles of RDE, expected about %.0f",
         trace.size(),
         rde_cycles,
         real'(rde_cycles) / cycles_per_update
         ));

  // The path against the mean path, as the updates that the mean path needs
  // to come as far
  n_sum   = 0;
  eff_sum = 0;
  for (int c = 1; c <= int'(MODES_RDE_CHECKS); c++) begin
    checkpoint = c * int'(MODES_RDE_CHECK_STEP);
    if (checkpoint > trace.size()) break;
    gain = trace[checkpoint-1];
    limit = 4 * checkpoint;
    n_eff = (gain <= fixed) ? limit :
        modes_rde_updates_to(gain, start, fourth_x, ring_x, shift, limit);
    $display("update %0d: X main tap %.5f, where the mean path is after %0d updates", checkpoint,
             gain, n_eff);
    n_sum += checkpoint;
    eff_sum += n_eff;
  end
  if (n_sum == 0) fail("no update of the X main tap to hold to the mean path");
  else begin
    pace = real'(eff_sum) / real'(n_sum);
    $display("RDE pace %.3f of the mean path", pace);
    if (pace < MODES_RDE_PACE_LOW || pace > MODES_RDE_PACE_HIGH)
      fail($sformatf("RDE moved the X main tap at %.3f of the pace of its mean path", pace));
  end

  // Both main taps at the fixed point, and EVM down to the noise
  wait_cycles(256);
  for (int p = 0; p < 2; p++) begin
    modes_read_tap((p == 0) ? 0 : 3, EQ_MAIN, re, im);
    gain = $sqrt(re * re + im * im);
    $display("main tap of output %0d after RDE: %.5f, %.5fj, magnitude %.5f, fixed point %.5f", p,
             re, im, gain, fixed);
    if (gain - fixed > MODES_RDE_END_TOL || fixed - gain > MODES_RDE_END_TOL)
      fail($sformatf("main tap of output %0d at %.5f after RDE, fixed point %.5f", p, gain, fixed));
  end
  // The EVM the gain error took away.  Carrier recovery and the taps off the
  // main one add the same small amount before and after, so the drop is held
  // to the model and the level only loosely.
  modes_read_evm(evm_end);
  expect_end = (fixed - 1.0) ** 2 * power + fixed * fixed * noise + MODES_EQ_ROUNDING;
  $display("cycle %0d: EVM X %.0f, Y %.0f after RDE, expected %.0f, drop expected %.0f", cycle,
           evm_end[0], evm_end[1], expect_end, expect_start - expect_end);
  for (int p = 0; p < 2; p++) begin
    drop = evm_start[p] - evm_end[p];
    if (drop > (1.0 + MODES_EVM_TOL) * (expect_start - expect_end) ||
        drop < (1.0 - MODES_EVM_TOL) * (expect_start - expect_end))
      fail(
          $sformatf(
          "EVM of output %0d fell by %.0f in RDE, expected %.0f", p, drop, expect_start - expect_end
          ));
    if (evm_end[p] > 1.5 * expect_end)
      fail($sformatf("EVM of output %0d %.0f after RDE, expected %.0f", p, evm_end[p], expect_end));
  end

  fec.disarm();
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
endtask

// ---------------------------------------------------------------- timing

// Line symbols and noise of the detector model, drawn once a run so that
// every sampling error sees the same ones
real modes_symbol_re[];
real modes_symbol_im[];
real modes_noise_x[];
real modes_noise_y[];

function automatic void modes_draw();
  mrd_rng rng;
  int unsigned count;
  count = 2 * MODES_TED_PAIRS + 64;
  rng = new(seed + 811);
  modes_symbol_re = new[count];
  modes_symbol_im = new[count];
  modes_noise_x = new[2 * count];
  modes_noise_y = new[2 * count];
  for (int i = 0; i < int'(count); i++) begin
    modes_symbol_re[i] = (rng.next() % 2 == 0) ? SQRT5 : -SQRT5;
    modes_symbol_im[i] = (rng.next() % 2 == 0) ? SQRT5 : -SQRT5;
  end
  for (int i = 0; i < int'(2 * count); i++) begin
    modes_noise_x[i] = rng.normal();
    modes_noise_y[i] = rng.normal();
  end
endfunction

// ADC code of a line value, then the front end's two fraction bits
function automatic int modes_adc(real value);
  real scaled;
  int  code;
  scaled = value * ADC_SCALE;
  code   = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
  if (code > 127) code = 127;
  if (code < -128) code = -128;
  return 4 * code;
endfunction

function automatic int modes_clamp_eq(real value);
  int rounded;
  rounded = int'($floor(value + 0.5));
  if (rounded > 511) return 511;
  if (rounded < -512) return -512;
  return rounded;
endfunction

// Mean Mueller-Muller word error with the X output sampled tau symbols late:
// the plant's pulse, ADC and noise, the taps in 12 bits, the QPSK slicer and
// the detector of the spec on four pairs.  Y is dark, so its pairs add
// nothing on average.
function automatic real modes_mm_word(real tau, modes_row_t xx, modes_row_t xy, int e_asym);
  int unsigned count;
  int lane_x_re[], lane_x_im[], lane_y_re[], lane_y_im[], out_re[], out_im[];
  real pulse[2*PULSE_HALF+1], sigma, value_re, value_im, sum;
  int level_re[2], level_im[2], error_re[2], error_im[2];
  longint pairs;

  count = modes_symbol_re.size();
  sigma = (snr_db >= 150.0) ? 0.0 : $sqrt(10.0 / (2.0 * (10.0 ** (snr_db / 10.0))));
  for (int k = -int'(PULSE_HALF); k <= int'(PULSE_HALF); k++)
  pulse[k+int'(PULSE_HALF)] = mrd_plant::pulse_at(tau + real'(k));
  lane_x_re = new[count];
  lane_x_im = new[count];
  lane_y_re = new[count];
  lane_y_im = new[count];
  out_re = new[count];
  out_im = new[count];

  // Sample n at line time n + tau
  for (int n = int'(PULSE_HALF); n < int'(count - PULSE_HALF); n++) begin
    value_re = 0.0;
    value_im = 0.0;
    for (int k = -int'(PULSE_HALF); k <= int'(PULSE_HALF); k++) begin
      value_re += modes_symbol_re[n-k] * pulse[k+int'(PULSE_HALF)];
      value_im += modes_symbol_im[n-k] * pulse[k+int'(PULSE_HALF)];
    end
    lane_x_re[n] = modes_adc(value_re + sigma * modes_noise_x[2*n]);
    lane_x_im[n] = modes_adc(value_im + sigma * modes_noise_x[2*n+1]);
    lane_y_re[n] = modes_adc(sigma * modes_noise_y[2*n]);
    lane_y_im[n] = modes_adc(sigma * modes_noise_y[2*n+1]);
  end

  // Tap k weighs sample n + 5 - k
  for (int n = int'(PULSE_HALF + EQ_TAPS); n < int'(count - PULSE_HALF - EQ_TAPS); n++) begin
    value_re = 0.0;
    value_im = 0.0;
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      value_re += real'(xx[k] * lane_x_re[n+5-k] + xy[k] * lane_y_re[n+5-k]);
      value_im += real'(xx[k] * lane_x_im[n+5-k] + xy[k] * lane_y_im[n+5-k]);
    end
    out_re[n] = modes_clamp_eq(value_re / 1024.0);
    out_im[n] = modes_clamp_eq(value_im / 1024.0);
  end

  sum   = 0.0;
  pairs = 0;
  for (int n = int'(PULSE_HALF + EQ_TAPS); n + 1 < int'(count - PULSE_HALF - EQ_TAPS); n += 2) begin
    for (int i = 0; i < 2; i++) begin
      level_re[i] = (out_re[n+i] >= 0) ? QPSK_LEVEL : -QPSK_LEVEL;
      level_im[i] = (out_im[n+i] >= 0) ? QPSK_LEVEL : -QPSK_LEVEL;
      error_re[i] = out_re[n+i] - level_re[i];
      error_im[i] = out_im[n+i] - level_im[i];
    end
    sum += real'(((level_re[0] > 0) ? 2 : -2) * error_re[1] + ((level_im[0] > 0) ? 2 : -2) *
                 error_im[1] - ((level_re[1] > 0) ? 2 : -2) * error_re[0] -
                 ((level_im[1] > 0) ? 2 : -2) * error_im[0]);
    pairs++;
  end
  return 4.0 * sum / real'(pairs) + real'(e_asym);
endfunction

// Lock point of the Mueller-Muller loop: the zero of the mean word error
// nearest the centre, where the error falls through zero as tau grows
function automatic real modes_mm_lock(modes_row_t xx, modes_row_t xy, int e_asym);
  real low, high, middle, step, at_zero;
  at_zero = modes_mm_word(0.0, xx, xy, e_asym);
  step = (at_zero > 0.0) ? 0.01 : -0.01;
  low = 0.0;
  high = step;
  while ((modes_mm_word(
      high, xx, xy, e_asym
  ) > 0.0) == (at_zero > 0.0)) begin
    low  = high;
    high = high + step;
    if (high > 0.45 || high < -0.45) return high;
  end
  repeat (12) begin
    middle = 0.5 * (low + high);
    if ((modes_mm_word(middle, xx, xy, e_asym) > 0.0) == (at_zero > 0.0)) low = middle;
    else high = middle;
  end
  return 0.5 * (low + high);
endfunction

// Largest mean word error of the decision-free detector over a symbol of
// sampling error, from the fourth cumulant of QPSK (-Es^2) and the X
// output's response r: four pairs of kappa4 sum r_d r_(d+1) (r_(d+1)^2 - r_d^2)
// shifted down by 9 + 9 + 3
function automatic real modes_df_peak(modes_row_t xx);
  real response[48], power, kappa, sum, peak, tau;
  power = real'(QAM_S * QAM_S) * 10.0;
  kappa = -power * power;
  peak  = 0.0;
  for (int step = -50; step <= 50; step++) begin
    tau = real'(step) / 100.0;
    foreach (response[d]) begin
      response[d] = 0.0;
      for (int k = 0; k < int'(EQ_TAPS); k++)
      response[d] += real'(xx[k]) / 1024.0 * mrd_plant::pulse_at(real'(d - 24 + 5 - k) + tau);
    end
    sum = 0.0;
    for (int d = 0; d + 1 < 48; d++)
    sum += response[d] * response[d+1] * (response[d+1] ** 2 - response[d] ** 2);
    sum = 4.0 * kappa * sum / (2.0 ** 21);
    if (sum > peak) peak = sum;
    if (-sum > peak) peak = -sum;
  end
  return peak;
endfunction

// e_asym of the X rows: A = (2 sum Re(conj(h[5]) (h[6] - h[4]))) >>> 4 in
// 12-bit units, then (-A) >>> 7
function automatic int modes_e_asym(modes_row_t xx, modes_row_t xy);
  longint sum;
  sum = longint'(xx[5]) * longint'(xx[6] - xx[4]) + longint'(xy[5]) * longint'(xy[6] - xy[4]);
  sum = (2 * sum) >>> 4;
  if (sum > 64'sd8388607) sum = 64'sd8388607;
  if (sum < -64'sd8388608) sum = -64'sd8388608;
  return int'((-sum) >>> 7);
endfunction

// Sampling error range while the code window is open
real modes_error_low, modes_error_high;

task automatic modes_error_monitor();
  real error;
  forever begin
    @(tick);
    if (code_window) begin
      error = plant.timing_error();
      if (error < modes_error_low) modes_error_low = error;
      if (error > modes_error_high) modes_error_high = error;
    end
  end
endtask

function automatic void modes_open_window();
  modes_error_low  = 1.0;
  modes_error_high = -1.0;
  open_code_window();
endfunction

// Code rate against the clock offset, mean and range against the lock point
function automatic void modes_check_lock(string what, real lock);
  real rate, expected, tolerance, mean_error;
  code_window = 1'b0;
  if (code_n < 1000.0 || timing_count == 0) begin
    fail($sformatf("%s: code measured over %0.0f cycles only", what, code_n));
    return;
  end
  rate = (code_sxy - code_sx * code_sy / code_n) / (code_sxx - code_sx * code_sx / code_n);
  expected = -256.0 * real'(PARALLEL) * plant.clock_ppm * 1.0e-6;
  tolerance = 0.1 * ((expected < 0.0) ? -expected : expected) + 1.0e-3;
  mean_error = timing_sum / real'(timing_count);
  $display(
      "%s: code rate %.5f (expected %.5f), sampling error mean %.4f in [%.4f, %.4f], lock point %.4f",
      what, rate, expected, mean_error, modes_error_low, modes_error_high, lock);
  if (rate - expected > tolerance || expected - rate > tolerance)
    fail($sformatf("%s: code rate %.5f, expected %.5f +- %.5f", what, rate, expected, tolerance));
  if (mean_error - lock > MODES_TED_MEAN_TOL || lock - mean_error > MODES_TED_MEAN_TOL)
    fail($sformatf(
         "%s: mean sampling error %.4f, Mueller-Muller lock point %.4f", what, mean_error, lock));
  if (modes_error_high - lock > MODES_TED_PEAK_TOL || lock - modes_error_low > MODES_TED_PEAK_TOL)
    fail($sformatf(
         "%s: sampling error from %.4f to %.4f, lock point %.4f",
         what,
         modes_error_low,
         modes_error_high,
         lock
         ));
endfunction

// Each run starts from the centre.  A start on the far side of the lock
// point would cross half a symbol, where the detector's mean over the slip is
// e_asym alone, so the integrator winds up and the code never comes back.
// The manual code keeps the integrator, which holds the clock offset.
task automatic modes_centre_code();
  int code;
  code = (int'(pi_code) - int'($floor(plant.timing_error() * 256.0 + 0.5))) & 255;
  apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL | 32'(code) << 8);
  apb.write(ADDR_TED_CTRL, TED_CTRL_LOOP);
endtask

// Mode 3 with the taps frozen and the X rows leaning through the xy row while
// the Y launch is dark.  The Mueller-Muller detector balances e_asym at a
// sampling error the model gives, and the decision-free detector could not
// balance it anywhere.  Then the centre spike with both launches.
task automatic test_ted_mm_asym();
  modes_row_t xx, xy, none;
  real lock, peak;
  int e_asym, lean;
  bit ok;

  if (format != FMT_QPSK) begin
    fail("ted_mm_asym needs FORMAT=0, the format its detector model slices");
    return;
  end
  modes_draw();
  none = modes_spike(0);
  configure(format);
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN | 32'h3 << 4);
  code_unwrapped = 0;
  code_last = int'(pi_code);
  code_window = 1'b0;
  fork
    code_monitor();
    modes_error_monitor();
  join_none
  plant.launch_gain[1] = 0.0;
  traffic = 1'b1;
  apb.write(ADDR_TED_CTRL, TED_CTRL_LOOP);

  for (int phase = 0; phase < 2; phase++) begin
    lean = (phase == 0) ? MODES_TED_LEAN : -MODES_TED_LEAN;
    xx = modes_spike(MODES_TED_MAIN);
    xy = modes_spike(MODES_TED_MAIN);
    xy[EQ_MAIN+1] = lean;
    xy[EQ_MAIN-1] = -lean;
    modes_load_taps(xx, xy, none, modes_spike(1024));
    e_asym = modes_e_asym(xx, xy);
    peak   = modes_df_peak(xx);
    lock   = modes_mm_lock(xx, xy, e_asym);
    $display("cycle %0d: xy side taps %0d, e_asym %0d, decision-free peak %.0f, lock point %.4f",
             cycle, lean, e_asym, peak, lock);
    if (real'((e_asym < 0) ? -e_asym : e_asym) < 2.0 * peak)
      fail($sformatf("e_asym %0d within twice the decision-free peak %.0f", e_asym, peak));
    modes_centre_code();
    wait_cycles(MODES_TED_ACQUIRE);
    modes_open_window();
    wait_cycles(MODES_TED_MEASURE);
    modes_check_lock($sformatf("xy side taps %0d", lean), lock);
  end

  // Centre spike and both launches: lock at the centre, decisions framed
  plant.launch_gain[1] = 1.0;
  modes_load_taps(modes_spike(1024), none, none, modes_spike(1024));
  lock = modes_mm_lock(modes_spike(1024), none, 0);
  modes_centre_code();
  wait_cycles(MODES_TED_ACQUIRE);
  wait_frame_lock(ok);
  if (!ok) return;
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  fec.arm(1'b1, 1'b0);
  modes_open_window();
  run_symbols(longint'(MODES_TED_MEASURE) * PARALLEL, 1'b1);
  fec.disarm();
  modes_check_lock("centre spike", lock);
  check_checker(1'b1);
  check_ber(1.0, 1'b0);
  expect_quiet_counters(!error_free_expected());
endtask

task automatic run_modes_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "eq_rde": test_eq_rde();
    "ted_mm_asym": test_ted_mm_asym();
    default: handled = 1'b0;
  endcase
endtask
