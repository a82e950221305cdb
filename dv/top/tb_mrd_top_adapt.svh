// Equalizer adaptation and timing recovery tests, included in tb_mrd_top

localparam logic [31:0] TED_CTRL_LOOP = 32'h00C6_0000;
localparam int unsigned IRQ_POL_GUARD_BIT = 4;
localparam int unsigned STATUS_SAME_POL = 5;
localparam int unsigned CODE_LOG_CYCLES = 8192;

// Phase lengths in cycles and step sizes
longint adapt_cma_cycles;
longint adapt_rde_cycles;
longint adapt_dd_cycles;
longint adapt_dark_cycles;
int unsigned adapt_mu_cma;
int unsigned adapt_mu_rde;
int unsigned adapt_mu_dd;
int unsigned adapt_mu_track;

// Code and sampling monitor
longint code_unwrapped;
int code_last;
bit code_window;
real code_n, code_sx, code_sy, code_sxx, code_sxy;
real timing_sum, timing_peak;
longint timing_count;

function automatic logic [31:0] eq_ctrl_value(int unsigned mode, int unsigned mu);
  return 32'hF000 | 32'(mu) << 8 | 32'(mode) << 4;
endfunction

function automatic bit adapt_test(string name);
  return name == "adapt" || name == "adapt_guard";
endfunction

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_adapt_test(string name);
  longint scale;
  if (!adapt_test(name)) return;

  // Channel defaults unless given on the command line
  if (!$test$plusargs("SNR=")) snr_db = (format == FMT_16QAM) ? 20.0 : 13.0;
  if (!$test$plusargs("DFTS=")) dfts = 1.0e-4;
  if (!$test$plusargs("LW=")) linewidth = 0.5e6;
  if (!$test$plusargs("ISI=")) isi = 0.1;
  if (!$test$plusargs("SKEW=")) skew = 0.02;
  plant.snr_db = snr_db;
  plant.dfts = dfts;
  plant.linewidth = linewidth;
  plant.isi = isi;
  plant.skew = skew;
  plant.jones = JONES_ROTATE;
  plant.jones_angle = plusarg_real("JONES_ANGLE", 0.6);
  plant.jones_rate = plusarg_real("JONES_RATE", 2.0e-8);
  plant.clock_ppm = plusarg_real("PPM", 10.0);
  plant.sample_phase = plusarg_real("SAMPLE_PHASE", real'(seed * 389 % 1000) / 1000.0 - 0.5);
  fe_estimators = plusarg_int("FE_EST", 1) != 0;

  // Phase lengths as in the adaptation loop test, in cycles
  scale = plusarg_int("ADAPT_SCALE", 100);
  adapt_cma_cycles =
      plusarg_int("CMA_CYCLES", ((format == FMT_16QAM) ? 120000 : 80000) * scale / 100);
  adapt_rde_cycles = (format == FMT_16QAM) ? plusarg_int("RDE_CYCLES", 40000 * scale / 100) : 0;
  adapt_dd_cycles = plusarg_int("DD_CYCLES", 60000 * scale / 100);
  adapt_dark_cycles = plusarg_int("DARK_CYCLES", 30000 * scale / 100);
  adapt_mu_cma = int'(plusarg_int("MU_CMA", 6));
  adapt_mu_rde = int'(plusarg_int("MU_RDE", 7));
  adapt_mu_dd = int'(plusarg_int("MU_DD", 6));
  adapt_mu_track = int'(plusarg_int("MU_TRACK", 7));
  if (!$test$plusargs("SYMBOLS=")) symbols = 32 * FRAME_LEN;
endfunction

// Extra cycles for the watchdog
function automatic longint adapt_test_cycles(string name);
  if (!adapt_test(name)) return 0;
  return adapt_cma_cycles + adapt_rde_cycles + adapt_dd_cycles + adapt_dark_cycles +
      2 * longint'(LOCK_FRAMES) * FRAME_WORDS;
endfunction

// Unwrapped o_pi_code and the sampling error of the plant, once a word
task automatic code_monitor();
  int step;
  real x, error;
  forever begin
    @(tick);
    step = (int'(pi_code) - code_last) & 255;
    if (step >= 128) step -= 256;
    code_unwrapped += longint'(step);
    code_last = int'(pi_code);
    if (cycle % CODE_LOG_CYCLES == 0)
      $display(
          "cycle %0d: code %0d (unwrapped %0d), sampling error %.3f symbol",
          cycle,
          pi_code,
          code_unwrapped,
          plant.timing_error()
      );
    if (code_window) begin
      x = real'(cycle);
      code_n += 1.0;
      code_sx += x;
      code_sy += real'(code_unwrapped);
      code_sxx += x * x;
      code_sxy += x * real'(code_unwrapped);
      error = plant.timing_error();
      timing_sum += error;
      if (error > timing_peak) timing_peak = error;
      if (-error > timing_peak) timing_peak = -error;
      timing_count++;
    end
  end
endtask

function automatic void open_code_window();
  code_n = 0.0;
  code_sx = 0.0;
  code_sy = 0.0;
  code_sxx = 0.0;
  code_sxy = 0.0;
  timing_sum = 0.0;
  timing_peak = 0.0;
  timing_count = 0;
  code_window = 1'b1;
endfunction

// Code rate against the clock offset, and the sampling point
function automatic void check_code_rate();
  real rate, expected, tolerance, mean_error, mid_x;
  code_window = 1'b0;
  if (code_n < 1000.0) begin
    fail($sformatf("code rate measured over %0.0f cycles only", code_n));
    return;
  end
  mid_x = code_sx / code_n;
  rate = (code_sxy - code_sx * code_sy / code_n) / (code_sxx - code_sx * mid_x);

  // The plant samples at n (1 + ppm) + code / 256 line symbols
  expected = -256.0 * real'(PARALLEL) * plant.clock_ppm * 1.0e-6;
  tolerance = 0.1 * ((expected < 0.0) ? -expected : expected) + 1.0e-3;
  mean_error = timing_sum / real'(timing_count);
  $display(
      "code rate %.5f codes per cycle, expected %.5f for %.1f ppm; sampling error mean %.3f, peak %.3f symbol",
      rate, expected, plant.clock_ppm, mean_error, timing_peak);
  if (rate - expected > tolerance || expected - rate > tolerance)
    fail($sformatf("code rate %.5f, expected %.5f +- %.5f", rate, expected, tolerance));
  if (mean_error > 0.25 || mean_error < -0.25)
    fail($sformatf("mean sampling error %.3f symbol, expected within 0.25", mean_error));
endfunction

// Main tap of the X and Y rows from the tap window, within one of the centre
task automatic check_main_taps();
  logic [31:0] value;
  real power[2][EQ_TAPS];
  int main[2];
  real best;
  foreach (power[o, k]) power[o][k] = 0.0;
  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      for (int part = 0; part < 2; part++) begin
        apb.read(ADDR_TAP_BASE + 12'(8 * (int'(EQ_TAPS) * f + k) + 4 * part), value);
        power[f/2][k] += real'(signed'(value)) * real'(signed'(value));
      end
    end
  end
  for (int o = 0; o < 2; o++) begin
    best = -1.0;
    main[o] = -1;
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      if (power[o][k] > best) begin
        best = power[o][k];
        main[o] = k;
      end
    end
    $display("main tap of output %0d at %0d, magnitude %.3f", o, main[o], $sqrt(best) / 262144.0);
    if (main[o] < int'(EQ_MAIN) - 1 || main[o] > int'(EQ_MAIN) + 1)
      fail($sformatf("main tap of output %0d at %0d, expected %0d +- 1", o, main[o], EQ_MAIN));
  end
endtask

// STATUS and slicer EVM, for the log
task automatic report_adapt_state();
  logic [31:0] status, evm_x, evm_y;
  read_status(status);
  apb.read(ADDR_EVM_X, evm_x);
  apb.read(ADDR_EVM_Y, evm_y);
  $display("cycle %0d: STATUS 0x%08h, EVM X %0d, Y %0d", cycle, status, evm_x & 32'hFF_FFFF,
           evm_y & 32'hFF_FFFF);
endtask

// Acquisition from the centre spike with the adaptation and timing loops,
// driven through EQ_CTRL and TED_CTRL
task automatic test_adapt(bit guard_case);
  logic [31:0] status, irq_status;
  bit ok, swapped, guard_seen, framed;
  int xy;
  longint held_code;

  apb.write(ADDR_NCO_CTRL, (fest_setting != 0) ? 32'h0 : 32'h1);
  apb.write(ADDR_NCO_FREQ, 32'h0);
  if (fest_setting != 0) apb.write(ADDR_FEST, fest_setting);
  apb.write(ADDR_FE_CTRL, fe_estimators ? FE_CTRL_DEFAULT : FE_CTRL_OFF);
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(0, adapt_mu_cma));
  apb.write(ADDR_TED_CTRL, TED_CTRL_LOOP);
  apb.write(ADDR_MODE, 32'(format));
  wait_status(32'h1 << STATUS_FORMAT | 32'h1 << STATUS_COMMIT_BUSY, 32'(format) << STATUS_FORMAT,
              COMMIT_CYCLES, "format committed", ok);
  if (!ok) return;
  apb.write(ADDR_IRQ_STATUS, 32'hFF);

  code_unwrapped = 0;
  code_last = int'(pi_code);
  code_window = 1'b0;
  fork
    code_monitor();
  join_none

  // In the guard case the Y launch is dark at first, so both outputs
  // converge on X
  if (guard_case) plant.launch_gain[1] = 0.0;
  traffic   = 1'b1;
  held_code = code_unwrapped;
  wait_cycles(256);
  if (code_unwrapped != held_code)
    fail($sformatf("o_pi_code moved by %0d in MODE 0", code_unwrapped - held_code));

  $display("cycle %0d: CMA, MU_SHIFT %0d", cycle, adapt_mu_cma);
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(1, adapt_mu_cma));
  if (guard_case) begin
    wait_cycles(adapt_dark_cycles);
    apb.read(ADDR_IRQ_STATUS, irq_status);
    guard_seen = irq_status[IRQ_POL_GUARD_BIT];
    $display("cycle %0d: Y launch lit, IRQ_STATUS 0x%02h", cycle, irq_status);
    if (!guard_seen) fail("no POL_GUARD event with both outputs on one polarization");
    plant.launch_gain[1] = 1.0;
  end
  wait_cycles(adapt_cma_cycles);
  if (format == FMT_16QAM) begin
    report_adapt_state();
    $display("cycle %0d: radius-directed, MU_SHIFT %0d", cycle, adapt_mu_rde);
    apb.write(ADDR_EQ_CTRL, eq_ctrl_value(2, adapt_mu_rde));
    wait_cycles(adapt_rde_cycles);
  end
  report_adapt_state();
  $display("cycle %0d: decision-directed, MU_SHIFT %0d", cycle, adapt_mu_dd);
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(3, adapt_mu_dd));
  wait_cycles(adapt_dd_cycles);
  report_adapt_state();
  $display("cycle %0d: decision-directed, MU_SHIFT %0d", cycle, adapt_mu_track);
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(3, adapt_mu_track));

  // Both outputs framed on two distinct polarizations.  Without the sequencer
  // a swap stays in the taps, and the pilot logic then reports it and holds
  // FRAME_LOCK low, so a swapped run is judged unframed.
  wait_status(32'h1 << STATUS_FRAMED_X | 32'h1 << STATUS_FRAMED_Y,
              32'h1 << STATUS_FRAMED_X | 32'h1 << STATUS_FRAMED_Y,
              longint'(LOCK_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
  if (!ok) begin
    report_adapt_state();
    return;
  end
  wait_cycles(FRAME_WORDS);
  read_status(status);
  swapped = status[STATUS_SWAP];
  xy = int'(signed'(status[23:16]));
  $display("cycle %0d: STATUS 0x%08h, swap %0b, X to Y offset %0d", cycle, status, swapped, xy);
  if (status[STATUS_SAME_POL]) begin
    fail($sformatf("both outputs on one polarization (STATUS 0x%08h)", status));
    return;
  end
  if (xy != 0) begin
    fail($sformatf("X to Y offset %0d after acquisition", xy));
    return;
  end
  framed = !swapped;
  if (framed) begin
    wait_frame_lock(ok);
    if (!ok) return;
  end

  // Decisions, counters and the loops in tracking
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  if (guard_case) apb.write(ADDR_IRQ_STATUS, 32'hFF);
  fec.arm(framed, swapped);
  open_code_window();
  run_symbols(symbols, framed);
  fec.disarm();
  report_adapt_state();
  check_code_rate();
  check_main_taps();
  check_checker(framed);
  check_ber(1.5, 1'b0);
  if (framed) expect_quiet_counters(!error_free_expected());
  if (guard_case) begin
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_POL_GUARD_BIT]) fail("POL_GUARD event on separate outputs in tracking");
  end
endtask

task automatic run_adapt_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "adapt": test_adapt(1'b0);
    "adapt_guard": test_adapt(1'b1);
    default: handled = 1'b0;
  endcase
endtask
