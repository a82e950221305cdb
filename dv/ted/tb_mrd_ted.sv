// mrd_ted testbench with a sampled-pulse channel driven by the phase code
module tb_mrd_ted;
  import mrd_pkg::*;
  import mrd_ted_pkg::*;

  parameter int unsigned PARALLEL = 16;

  // Channel
  localparam real ROLL_OFF = 0.2;
  localparam real ECHO_GAIN = 0.15;
  localparam real ECHO_DELAY = 0.6;
  localparam real PRE_GAIN = -0.05;
  localparam real PRE_DELAY = -1.4;
  localparam real NOISE_RMS = 3.0;
  localparam int PULSE_SPAN = 10;
  localparam int PULSE_OS = 256;
  localparam int PULSE_LEN = 2 * PULSE_SPAN * PULSE_OS + 1;
  localparam int SYM_RING = 4096;
  localparam int DELAY_RING = 128;
  localparam int DF_DELAY = LAT_FE + LAT_EQ;
  localparam int MM_DELAY = lat_total(PARALLEL);
  localparam real PI = 3.141592653589793;

  // Equalizer model: a fractional delay of CENTROID symbols, 1.0 = 2^10
  localparam int TAP_ONE = 1024;
  localparam real CENTROID_FIXED = 0.75;
  localparam real CENTROID_PUSH = 0.6;
  localparam real CENTROID_BACK = 0.3;
  localparam real EQ_TRACK_GAIN = 1.0 / 512.0;

  // Checks
  localparam real TOL_MEAN = 0.025;
  localparam real TOL_PEAK = 0.1;
  localparam real TOL_SLOPE = 0.1;
  localparam real TOL_STAY = 0.1;
  // The model leaves out the detector, which pulls back by up to about 8 %
  localparam real TOL_RANGE = 0.15;

  // Phases in cycles
  localparam int ACQ_CYCLES = (PARALLEL >= 64) ? 8000 : 6000;
  localparam int RUN_CYCLES = 4000;
  localparam int HOLD_CYCLES = 1000;
  localparam int CENTROID_CYCLES = 10000;
  localparam int IDLE_CYCLES = 40;
  localparam int IDLE_RESETS = 8;
  localparam int RANGE_CYCLES = 256;
  // Slicer word to loop update: detector, asymmetry sum, two filter stages
  localparam int LOOP_DELAY = 8;

  logic clk;
  logic rst_n;
  logic restart = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                         eq_valid;
  mrd_sym_t    [  PARALLEL-1:0] eq_x;
  mrd_sym_t    [  PARALLEL-1:0] eq_y;
  logic                         slc_valid;
  mrd_cr_sym_t [  PARALLEL-1:0] slc_level_x;
  mrd_cr_sym_t [  PARALLEL-1:0] slc_level_y;
  mrd_cr_sym_t [  PARALLEL-1:0] slc_err_x;
  mrd_cr_sym_t [  PARALLEL-1:0] slc_err_y;
  logic        [           1:0] mode;
  logic                         freeze;
  logic signed [TED_ASYM_W-1:0] asym;
  logic                         manual;
  logic        [TED_CODE_W-1:0] manual_code;
  logic        [           3:0] kp_shift;
  logic        [           3:0] ki_shift;
  logic        [TED_CODE_W-1:0] pi_code;

  mrd_ted #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_restart    (restart),
      .i_eq_valid   (eq_valid),
      .i_eq_x       (eq_x),
      .i_eq_y       (eq_y),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(slc_level_x),
      .i_slc_level_y(slc_level_y),
      .i_slc_err_x  (slc_err_x),
      .i_slc_err_y  (slc_err_y),
      .i_mode       (mode),
      .i_freeze     (freeze),
      .i_asym       (asym),
      .i_manual     (manual),
      .i_manual_code(manual_code),
      .i_kp_shift   (kp_shift),
      .i_ki_shift   (ki_shift),
      .o_pi_code    (pi_code)
  );

  // Pulse: raised cosine with a post-cursor and a pre-cursor echo
  real pulse_table[PULSE_LEN];

  function automatic real raised_cosine(real t);
    real denom;
    real sinc;
    if (t == 0.0) sinc = 1.0;
    else sinc = $sin(PI * t) / (PI * t);
    denom = 1.0 - (2.0 * ROLL_OFF * t) ** 2;
    if (denom < 1e-9 && denom > -1e-9) return sinc * PI / 4.0;
    return sinc * $cos(PI * ROLL_OFF * t) / denom;
  endfunction

  function automatic real pulse_exact(real t);
    return raised_cosine(t) + ECHO_GAIN * raised_cosine(t - ECHO_DELAY) +
        PRE_GAIN * raised_cosine(t - PRE_DELAY);
  endfunction

  // Linear interpolation on the oversampled pulse
  function automatic real pulse(real t);
    real pos;
    int  idx;
    real frac;
    pos = (t + real'(PULSE_SPAN)) * real'(PULSE_OS);
    if (pos < 0.0 || pos >= real'(PULSE_LEN - 1)) return 0.0;
    idx  = int'($floor(pos));
    frac = pos - real'(idx);
    return pulse_table[idx] * (1.0 - frac) + pulse_table[idx+1] * frac;
  endfunction

  // Lock points of the two detectors
  function automatic real mm_curve(real tau);
    return pulse_exact(tau + 1.0) - pulse_exact(tau - 1.0);
  endfunction

  // Mean of the decision-free detector, up to the negative fourth cumulant
  function automatic real df_curve(real tau);
    real total;
    real f;
    real g;
    total = 0.0;
    for (int j = -PULSE_SPAN; j <= PULSE_SPAN; j++) begin
      g = pulse_exact(tau + real'(j) - 1.0);
      f = pulse_exact(tau + real'(j));
      total += g * f * (g * g - f * f);
    end
    return total;
  endfunction

  function automatic real bisect(int curve, real lo, real hi, real offset);
    real mid;
    real f_lo;
    real f_mid;
    f_lo = ((curve == 0) ? mm_curve(lo) : df_curve(lo)) + offset;
    if (f_lo * (((curve == 0) ? mm_curve(hi) : df_curve(hi)) + offset) > 0.0)
      $fatal(1, "TEST FAILED: no lock point of curve %0d in [%f, %f]", curve, lo, hi);
    for (int i = 0; i < 50; i++) begin
      mid   = 0.5 * (lo + hi);
      f_mid = ((curve == 0) ? mm_curve(mid) : df_curve(mid)) + offset;
      if ((f_mid > 0.0) == (f_lo > 0.0)) begin
        lo   = mid;
        f_lo = f_mid;
      end else begin
        hi = mid;
      end
    end
    return 0.5 * (lo + hi);
  endfunction

  // Main-tap asymmetry of the equalizer model, as doc/adaptation.rst defines
  // it: the xx and yy filters are the same fractional delay, xy and yx are zero
  real centroid;
  bit  asym_on;

  function automatic real sinc(real t);
    if (t == 0.0) return 1.0;
    return $sin(PI * t) / (PI * t);
  endfunction

  function automatic int tap_value(int k, real c);
    return int'($floor(real'(TAP_ONE) * sinc(real'(k) - real'(EQ_MAIN) - c) + 0.5));
  endfunction

  function automatic longint taps_asym(real c);
    longint early;
    longint late;
    longint total;
    late  = longint'(tap_value(EQ_MAIN, c)) * longint'(tap_value(EQ_MAIN + 1, c));
    early = longint'(tap_value(EQ_MAIN, c)) * longint'(tap_value(EQ_MAIN - 1, c));
    total = 2 * (late - early);
    total = total >>> 4;
    if (total > 64'sd8388607) total = 64'sd8388607;
    if (total < -64'sd8388608) total = -64'sd8388608;
    return total;
  endfunction

  // Word error the asymmetry adds, from doc/timing.rst: floor(-A / 2^7)
  function automatic real asym_word(longint a);
    return $floor(-real'(a) / 128.0);
  endfunction

  // Symbols
  int format;
  int ppm;
  real delta;
  real phase0;
  int sym_x_re[SYM_RING];
  int sym_x_im[SYM_RING];
  int sym_y_re[SYM_RING];
  int sym_y_im[SYM_RING];
  longint next_sym;

  function automatic int random_level();
    if (format == 0) return ($urandom_range(1) != 0) ? QPSK_LEVEL : -QPSK_LEVEL;
    return QAM_S * (2 * int'($urandom_range(3)) - 3);
  endfunction

  function automatic void make_symbols(longint upto);
    int slot;
    while (next_sym <= upto) begin
      slot = int'((next_sym + SYM_RING) % SYM_RING);
      sym_x_re[slot] = random_level();
      sym_x_im[slot] = random_level();
      sym_y_re[slot] = random_level();
      sym_y_im[slot] = random_level();
      next_sym++;
    end
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1 << 30)) + 1.0) / real'(1 << 30);
    u2 = real'($urandom_range(1 << 30)) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int clamp(real v, int limit);
    int r;
    r = int'(v);
    if (r > limit) return limit;
    if (r < -limit) return -limit;
    return r;
  endfunction

  function automatic int slice(int v);
    if (format == 0) return (v >= 0) ? QPSK_LEVEL : -QPSK_LEVEL;
    if (v >= QAM_THRESH) return QAM_OUTER;
    if (v >= 0) return QAM_S;
    if (v >= -QAM_THRESH) return -QAM_S;
    return -QAM_OUTER;
  endfunction

  // Lock points
  real lock_df;
  real lock_mm;
  real lock_asym;

  // Instant u of equalizer output n, in transmitter symbols
  longint sample_n;
  real code_turns;
  logic [7:0] code_prev;
  real sample_u;

  // Sampled words by cycle, read back after the detector delays
  logic ring_valid[DELAY_RING];
  int ring_x_re[DELAY_RING][PARALLEL];
  int ring_x_im[DELAY_RING][PARALLEL];
  int ring_y_re[DELAY_RING][PARALLEL];
  int ring_y_im[DELAY_RING][PARALLEL];
  longint cycle;
  bit gaps;

  task automatic make_word(int w);
    real u;
    longint m0;
    real acc[4];
    int slot;
    real p;
    ring_valid[w] = gaps ? ($urandom_range(15) != 0) : 1'b1;
    if (!ring_valid[w]) return;
    for (int k = 0; k < PARALLEL; k++) begin
      u = real'(sample_n) * (1.0 - delta) + phase0 + code_turns - centroid;
      if (k == 0) sample_u = u;
      m0 = longint'($floor(u));
      make_symbols(m0 + PULSE_SPAN);
      acc = '{default: 0.0};
      for (longint m = m0 - PULSE_SPAN + 1; m <= m0 + PULSE_SPAN; m++) begin
        slot = int'((m + SYM_RING) % SYM_RING);
        p = pulse(u - real'(m));
        acc[0] += p * sym_x_re[slot];
        acc[1] += p * sym_x_im[slot];
        acc[2] += p * sym_y_re[slot];
        acc[3] += p * sym_y_im[slot];
      end
      ring_x_re[w][k] = clamp(acc[0] + NOISE_RMS * gauss(), 511);
      ring_x_im[w][k] = clamp(acc[1] + NOISE_RMS * gauss(), 511);
      ring_y_re[w][k] = clamp(acc[2] + NOISE_RMS * gauss(), 511);
      ring_y_im[w][k] = clamp(acc[3] + NOISE_RMS * gauss(), 511);
      sample_n++;
    end
  endtask

  // Drive the detector inputs from delayed words
  task automatic drive(int df, int mm);
    mrd_sym_t    [PARALLEL-1:0] df_x;
    mrd_sym_t    [PARALLEL-1:0] df_y;
    mrd_cr_sym_t [PARALLEL-1:0] level_x;
    mrd_cr_sym_t [PARALLEL-1:0] level_y;
    mrd_cr_sym_t [PARALLEL-1:0] err_x;
    mrd_cr_sym_t [PARALLEL-1:0] err_y;
    for (int k = 0; k < PARALLEL; k++) begin
      df_x[k].re = SYM_W'(ring_x_re[df][k]);
      df_x[k].im = SYM_W'(ring_x_im[df][k]);
      df_y[k].re = SYM_W'(ring_y_re[df][k]);
      df_y[k].im = SYM_W'(ring_y_im[df][k]);
      level_x[k].re = CR_W'(slice(ring_x_re[mm][k]));
      level_x[k].im = CR_W'(slice(ring_x_im[mm][k]));
      level_y[k].re = CR_W'(slice(ring_y_re[mm][k]));
      level_y[k].im = CR_W'(slice(ring_y_im[mm][k]));
      err_x[k].re = CR_W'(ring_x_re[mm][k] - slice(ring_x_re[mm][k]));
      err_x[k].im = CR_W'(ring_x_im[mm][k] - slice(ring_x_im[mm][k]));
      err_y[k].re = CR_W'(ring_y_re[mm][k] - slice(ring_y_re[mm][k]));
      err_y[k].im = CR_W'(ring_y_im[mm][k] - slice(ring_y_im[mm][k]));
    end
    eq_valid    <= ring_valid[df];
    slc_valid   <= ring_valid[mm];
    eq_x        <= df_x;
    eq_y        <= df_y;
    slc_level_x <= level_x;
    slc_level_y <= level_y;
    slc_err_x   <= err_x;
    slc_err_y   <= err_y;
  endtask

  // Sampling error against a lock point, in symbols
  function automatic real phase_error(real u, real lock);
    real e;
    e = u - lock;
    return e - $floor(e + 0.5);
  endfunction

  // One cycle of the channel: follow the code, sample, adapt, delay
  bit eq_track;
  bit asym_forced;
  longint asym_force;

  task automatic step_channel();
    code_turns += real'($signed(pi_code - code_prev)) / 256.0;
    code_prev = pi_code;
    make_word(int'(cycle % DELAY_RING));
    if (eq_track && ring_valid[int'(cycle%DELAY_RING)]) begin
      centroid += EQ_TRACK_GAIN * phase_error(sample_u, lock_mm);
    end
    if (asym_forced) asym <= TED_ASYM_W'(asym_force);
    else asym <= asym_on ? TED_ASYM_W'(taps_asym(centroid)) : '0;
    drive(int'((cycle + DELAY_RING - DF_DELAY) % DELAY_RING),
          int'((cycle + DELAY_RING - MM_DELAY) % DELAY_RING));
    cycle++;
    @(posedge clk);
  endtask

  // A word of noise on every input, marked invalid
  task automatic idle_word();
    for (int k = 0; k < PARALLEL; k++) begin
      eq_x[k] <= mrd_sym_t'($urandom);
      eq_y[k] <= mrd_sym_t'($urandom);
      slc_level_x[k] <= mrd_cr_sym_t'($urandom);
      slc_level_y[k] <= mrd_cr_sym_t'($urandom);
      slc_err_x[k] <= mrd_cr_sym_t'($urandom);
      slc_err_y[k] <= mrd_cr_sym_t'($urandom);
    end
    eq_valid  <= 1'b0;
    slc_valid <= 1'b0;
  endtask

  int errors;

  // Noise words marked invalid, in reset and for IDLE_CYCLES after it, must
  // leave the code at 0
  task automatic idle_after_reset(logic [1:0] reset_mode, logic [1:0] idle_mode);
    rst_n <= 1'b0;
    mode  <= reset_mode;
    for (int c = 0; c < 4; c++) begin
      idle_word();
      @(posedge clk);
    end
    rst_n <= 1'b1;
    mode  <= idle_mode;
    for (int c = 0; c < IDLE_CYCLES; c++) begin
      idle_word();
      @(posedge clk);
      if (pi_code != 8'd0) begin
        $display("ERROR: mode %0d: code %0d after %0d invalid words", idle_mode, pi_code, c + 1);
        errors++;
        break;
      end
    end
  endtask

  // Code motion under a forced asymmetry at the end of its range, against the
  // loop equations driven by the asymmetry alone
  real range_integ;

  task automatic run_range(longint a, int cycles);
    real e_asym;
    real expected;
    real start;
    real moved;
    int  mm;
    e_asym = asym_word(a);
    asym_force = a;
    asym_forced = 1'b1;
    start = code_turns;
    expected = 0.0;
    for (int c = 0; c < cycles; c++) begin
      mm = int'((cycle + DELAY_RING - MM_DELAY - LOOP_DELAY) % DELAY_RING);
      if (ring_valid[mm]) begin
        range_integ += e_asym / real'(1 << (ki_shift + 10));
        expected += range_integ + e_asym / real'(1 << (kp_shift + 6));
      end
      step_channel();
    end
    moved = 256.0 * (code_turns - start);
    $display("asymmetry %0d: code moved %0.1f, equations give %0.1f", a, moved, expected);
    if ((moved - expected) > TOL_RANGE * ((expected < 0.0) ? -expected : expected) ||
        (expected - moved) > TOL_RANGE * ((expected < 0.0) ? -expected : expected)) begin
      $display("ERROR: asymmetry %0d: code motion off by more than %0.0f%%", a, 100.0 * TOL_RANGE);
      errors++;
    end
  endtask

  // Run, and check the last third against a lock point
  task automatic run_check(string name, int cycles, real lock);
    real sum;
    real peak;
    int  count;
    real e;
    int  settled;
    sum     = 0.0;
    peak    = 0.0;
    count   = 0;
    settled = 0;
    for (int c = 0; c < cycles; c++) begin
      step_channel();
      if (phase_error(sample_u, lock) > TOL_PEAK || phase_error(sample_u, lock) < -TOL_PEAK) begin
        settled = c + 1;
      end
      if (c >= 2 * cycles / 3) begin
        e = phase_error(sample_u, lock);
        sum += e;
        count++;
        if (e > peak) peak = e;
        if (-e > peak) peak = -e;
      end
    end
    sum = sum / real'(count);
    $display(
        "%s: lock %0.4f, mean error %0.4f, peak error %0.4f symbol, within %0.2f after %0d cycles",
        name, lock, sum, peak, TOL_PEAK, settled);
    if (sum > TOL_MEAN || sum < -TOL_MEAN || peak > TOL_PEAK) begin
      $display("ERROR: %s: error outside %0.3f mean, %0.3f peak", name, TOL_MEAN, TOL_PEAK);
      errors++;
    end
  endtask

  // Least-squares slope of the unwrapped code over the sample count
  task automatic run_slope(string name, int cycles);
    real sx;
    real sy;
    real sxx;
    real sxy;
    real n;
    real slope;
    real expected;
    sx  = 0.0;
    sy  = 0.0;
    sxx = 0.0;
    sxy = 0.0;
    for (int c = 0; c < cycles; c++) begin
      step_channel();
      sx += real'(sample_n);
      sy += code_turns;
      sxx += real'(sample_n) * real'(sample_n);
      sxy += real'(sample_n) * code_turns;
    end
    n = real'(cycles);
    slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
    expected = delta;
    $display("%s: code moves %0.3e turns per sample, clock offset %0.3e", name, slope, expected);
    if ((slope - expected) > TOL_SLOPE * ((expected < 0.0) ? -expected : expected) ||
        (expected - slope) > TOL_SLOPE * ((expected < 0.0) ? -expected : expected)) begin
      $display("ERROR: %s: code rate off by more than %0.0f%%", name, 100.0 * TOL_SLOPE);
      errors++;
    end
  endtask

  real step_peak;
  logic [7:0] held_code;
  int seed;
  int kp;
  int ki;
  string test_name;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FORMAT=%d", format)) format = 0;
    if (!$value$plusargs("PPM=%d", ppm)) ppm = 20;
    if (!$value$plusargs("KP=%d", kp)) kp = 6;
    if (!$value$plusargs("KI=%d", ki)) ki = 12;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "track";
    void'($urandom(seed));
    errors = 0;
    for (int i = 0; i < PULSE_LEN; i++) begin
      pulse_table[i] = pulse_exact(real'(i) / real'(PULSE_OS) - real'(PULSE_SPAN));
    end

    // Expected lock points from the channel
    lock_df = bisect(1, -0.25, 0.35, 0.0);
    lock_mm = bisect(0, -0.25, 0.35, 0.0);
    // Word error of the Mueller-Muller detector: 8 pairs, 2 axes, E[index * level]
    // With the equalizer model held CENTROID_FIXED late. The word error is
    // 8 pairs, 2 axes, E[index * level] times the Mueller-Muller curve.
    lock_asym = bisect(
        0,
        -0.45,
        0.35,
        asym_word(
            taps_asym(CENTROID_FIXED)) / (16.0 * ((format == 0) ? 286.0 : 320.0))
    );
    $display("format %0d, %0d ppm, lock points: decision-free %0.6f, Mueller-Muller %0.6f", format,
             ppm, lock_df, lock_mm);
    $display("centroid %0.2f: A = %0d, word error %0.0f, lock point %0.6f", CENTROID_FIXED,
             taps_asym(CENTROID_FIXED), asym_word(taps_asym(CENTROID_FIXED)), lock_asym);

    delta = real'(ppm) * 1e-6;
    phase0 = real'($urandom_range(999)) / 1000.0;
    next_sym = -2 * PULSE_SPAN;
    sample_n = 0;
    code_turns = 0.0;
    code_prev = 8'd0;
    cycle = 0;
    gaps = 1'b1;
    centroid = 0.0;
    asym_on = 1'b1;
    eq_track = 1'b0;
    asym_forced = 1'b0;
    for (int i = 0; i < DELAY_RING; i++) ring_valid[i] = 1'b0;

    rst_n = 1'b0;
    mode = TED_MODE_HOLD;
    freeze = 1'b0;
    asym = '0;
    manual = 1'b0;
    manual_code = '0;
    kp_shift = 4'(kp);
    ki_shift = 4'(ki);
    eq_valid = 1'b0;
    slc_valid = 1'b0;

    // Reset and invalid words only, in every detector mode. Each reset meets
    // fresh noise in the unreset detector stages, which a stray valid would
    // turn into a large word error.
    if (test_name == "idle") begin
      for (int r = 0; r < IDLE_RESETS; r++) begin
        idle_after_reset(TED_MODE_DD, TED_MODE_DD);
        idle_after_reset(TED_MODE_HOLD, TED_MODE_DD);
        idle_after_reset(TED_MODE_HOLD, TED_MODE_DF);
        idle_after_reset(TED_MODE_HOLD, 2'd2);
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    idle_after_reset(TED_MODE_HOLD, TED_MODE_DF);

    // Acquisition with the decision-free detector from a random phase
    run_check("cma acquisition", ACQ_CYCLES, lock_df);

    // Hand-over to Mueller-Muller, then tracking
    mode <= TED_MODE_DD;
    run_check("decision-directed", RUN_CYCLES, lock_mm);
    run_slope("tracking", RUN_CYCLES);

    // Quarter-symbol step
    phase0 += 0.25;
    step_peak = 0.0;
    for (int c = 0; c < 4; c++) begin
      step_channel();
      if (phase_error(sample_u, lock_mm) > step_peak) step_peak = phase_error(sample_u, lock_mm);
    end
    if (step_peak < 0.2) begin
      $display("ERROR: step not seen, %0.3f", step_peak);
      errors++;
    end
    run_check("step", RUN_CYCLES, lock_mm);

    // Main-tap asymmetry of a held equalizer moves the lock point. The plant
    // and the equalizer move together, so the output does not step.
    phase0 += CENTROID_FIXED;
    centroid = CENTROID_FIXED;
    run_check("asymmetry", RUN_CYCLES, lock_asym);
    phase0 -= CENTROID_FIXED;
    centroid = 0.0;
    run_check("asymmetry removed", RUN_CYCLES, lock_mm);

    // A tracking equalizer pushed off-centre stays there without the
    // asymmetry, and is pulled back with it
    eq_track = 1'b1;
    asym_on  = 1'b0;
    phase0 += CENTROID_PUSH;
    centroid = CENTROID_PUSH;
    run_check("centroid without asymmetry", CENTROID_CYCLES, lock_mm);
    $display("centroid without asymmetry: %0.3f symbol", centroid);
    if (centroid < CENTROID_PUSH - TOL_STAY || centroid > CENTROID_PUSH + TOL_STAY) begin
      $display("ERROR: centroid moved from %0.2f to %0.3f with no asymmetry", CENTROID_PUSH,
               centroid);
      errors++;
    end
    asym_on = 1'b1;
    run_check("centroid with asymmetry", CENTROID_CYCLES, lock_mm);
    $display("centroid with asymmetry: %0.3f symbol", centroid);
    if (centroid > CENTROID_BACK || centroid < -CENTROID_BACK) begin
      $display("ERROR: centroid %0.3f not pulled back within %0.2f", centroid, CENTROID_BACK);
      errors++;
    end
    eq_track = 1'b0;
    phase0 -= centroid;
    centroid = 0.0;
    run_check("centroid reset", RUN_CYCLES, lock_mm);

    // Freeze turns the code at the integrator's rate
    freeze <= 1'b1;
    repeat (10) step_channel();
    run_slope("freeze", RUN_CYCLES);
    freeze <= 1'b0;
    run_check("freeze released", RUN_CYCLES, lock_mm);

    // Hold keeps the code
    mode <= TED_MODE_HOLD;
    repeat (3) step_channel();
    held_code = pi_code;
    for (int c = 0; c < HOLD_CYCLES; c++) begin
      step_channel();
      if (pi_code != held_code) begin
        $display("ERROR: code %0d moved from %0d during hold", pi_code, held_code);
        errors++;
        break;
      end
    end
    mode <= TED_MODE_DD;
    run_check("hold released", RUN_CYCLES, lock_mm);

    // Manual code a quarter turn away, then release
    manual_code <= pi_code + 8'd64;
    manual <= 1'b1;
    repeat (2) step_channel();
    for (int c = 0; c < HOLD_CYCLES; c++) begin
      step_channel();
      if (pi_code != manual_code) begin
        $display("ERROR: code %0d, manual code %0d", pi_code, manual_code);
        errors++;
        break;
      end
    end
    manual <= 1'b0;
    run_check("manual released", RUN_CYCLES, lock_mm);

    // Both ends of the asymmetry range
    range_integ = delta * 256.0 * real'(PARALLEL);
    run_range(-(64'sd1 <<< (TED_ASYM_W - 1)), RANGE_CYCLES);
    run_range((64'sd1 <<< (TED_ASYM_W - 1)) - 1, RANGE_CYCLES);
    asym_forced = 1'b0;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
