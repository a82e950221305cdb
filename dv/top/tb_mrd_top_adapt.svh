// Equalizer adaptation and timing recovery tests, included in tb_mrd_top

localparam logic [31:0] TED_CTRL_LOOP = 32'h00C6_0000;
localparam int unsigned IRQ_POL_GUARD_BIT = 4;
localparam int unsigned STATUS_SAME_POL = 5;
localparam int unsigned CODE_LOG_CYCLES = 8192;

// Sequencer states and settings of the bring-up
localparam int unsigned ADAPT_CMA = 3;
localparam int unsigned ADAPT_FILL = 6;
localparam int unsigned ADAPT_FRAME = 7;
localparam int unsigned ADAPT_ROWS = 8;
localparam int unsigned ADAPT_TRACK = 9;
localparam int unsigned ADAPT_ROTATE = 10;
localparam int unsigned ADAPT_JOINT = 11;
localparam logic [31:0] ADAPT_SBPS = 32'h0000_0026;
localparam logic [31:0] ADAPT_SPREAD = 32'h0413_0239;
localparam logic [31:0] ADAPT_FEST = 32'h0064_0012;
localparam int unsigned ADAPT_MU_RESET = 6;
// Settle, CMA, RDE, three estimates, the spread fill and 32 frames
localparam longint ADAPT_ACQUIRE_CYCLES = 4096 + 65536 + 16384 + 3 * 16384 + 4096 +
    40 * FRAME_WORDS;

// Phase lengths in cycles and step shifts S of each mode
longint adapt_cma_cycles;
longint adapt_rde_cycles;
longint adapt_dd_cycles;
longint adapt_dark_cycles;
int unsigned adapt_step_cma;
int unsigned adapt_step_rde;
int unsigned adapt_step_dd;
int unsigned adapt_step_track;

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

// The blind modes step two and one shifts ahead of MU_SHIFT
function automatic logic [31:0] eq_step_value(int unsigned mode, int unsigned step);
  return eq_ctrl_value(mode, step + ((mode == 1) ? 2 : (mode == 2) ? 1 : 0));
endfunction

function automatic bit adapt_test(string name);
  return name == "adapt" || name == "adapt_guard" || adapt_seq_test(name);
endfunction

// Tests in which the sequencer drives the modes
function automatic bit adapt_seq_test(string name);
  return name == "adapt_rows" || name == "adapt_seq_guard" || name == "adapt_joint";
endfunction

int adapt_guard_lag;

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
  plant.jones_angle = plusarg_real("JONES_ANGLE", (name == "adapt_rows") ? 1.2 : 0.6);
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
  adapt_step_cma = int'(plusarg_int("MU_CMA", 6));
  adapt_step_rde = int'(plusarg_int("MU_RDE", 7));
  adapt_step_dd = int'(plusarg_int("MU_DD", 6));
  adapt_step_track = int'(plusarg_int("MU_TRACK", 7));
  if (!$test$plusargs("SYMBOLS=")) symbols = 32 * FRAME_LEN;

  // Y launch ahead of X, and the guard channel (-1 a dark Y launch, else a
  // copy of X that many symbols late)
  plant.y_phase   = plusarg_real("Y_PHASE", (name == "adapt_joint") ? 0.5 : 0.0);
  adapt_guard_lag = int'(plusarg_int("GUARD_LAG", -1));
endfunction

// Extra cycles for the watchdog
function automatic longint adapt_test_cycles(string name);
  if (!adapt_test(name)) return 0;
  if (adapt_seq_test(name)) return 4 * ADAPT_ACQUIRE_CYCLES + 64 * FRAME_WORDS;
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
task automatic check_main_taps(int y_shift = 0);
  logic [31:0] value;
  real power[2][EQ_TAPS];
  int main[2], expected;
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
    expected = int'(EQ_MAIN) - ((o == 1) ? y_shift : 0);
    $display("main tap of output %0d at %0d, magnitude %.3f", o, main[o], $sqrt(best) / 262144.0);
    if (main[o] < expected - 1 || main[o] > expected + 1)
      fail($sformatf("main tap of output %0d at %0d, expected %0d +- 1", o, main[o], expected));
  end
endtask

// Tap window as reals, 1.0 = 2^18
task automatic read_taps(output real tap_re[4][EQ_TAPS], output real tap_im[4][EQ_TAPS]);
  logic [31:0] value;
  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      apb.read(ADDR_TAP_BASE + 12'(8 * (int'(EQ_TAPS) * f + k)), value);
      tap_re[f][k] = real'(signed'(value)) / 262144.0;
      apb.read(ADDR_TAP_BASE + 12'(8 * (int'(EQ_TAPS) * f + k) + 4), value);
      tap_im[f][k] = real'(signed'(value)) / 262144.0;
    end
  end
endtask

function automatic real wrap_quarter(real angle);
  return angle - PI / 2.0 * $floor(angle / (PI / 2.0) + 0.5);
endfunction

// Phase by which the Y output leads the X output, from the taps and the
// plant's channel.  The channel is real apart from the Y launch phase (Jones
// rotation, symmetric ISI), so the net response of output o to launch p is
// the main-lag response of each row weighted by the Jones matrix.
function automatic real output_xy_phase(real tap_re[4][EQ_TAPS], real tap_im[4][EQ_TAPS],
                                        output bit same_launch);
  real row_re[2][2], row_im[2][2], net_re, net_im, best, weight, c, s, jones[2][2];
  real phase[2];
  int main, launch[2];

  c = $cos(plant.jones_angle);
  s = $sin(plant.jones_angle);
  jones = '{'{c, -s}, '{s, c}};
  for (int o = 0; o < 2; o++) begin
    best = -1.0;
    main = 0;
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      weight = 0.0;
      for (int r = 0; r < 2; r++) weight += tap_re[2*o+r][k] ** 2 + tap_im[2*o+r][k] ** 2;
      if (weight > best) begin
        best = weight;
        main = k;
      end
    end
    for (int r = 0; r < 2; r++) begin
      row_re[o][r] = 0.0;
      row_im[o][r] = 0.0;
      for (int k = main - 1; k <= main + 1; k++) begin
        if (k < 0 || k >= int'(EQ_TAPS)) continue;
        weight = (k == main) ? 1.0 : plant.isi;
        row_re[o][r] += weight * tap_re[2*o+r][k];
        row_im[o][r] += weight * tap_im[2*o+r][k];
      end
    end

    // Strongest launch polarization of this output
    best = -1.0;
    for (int p = 0; p < 2; p++) begin
      net_re = row_re[o][0] * jones[0][p] + row_re[o][1] * jones[1][p];
      net_im = row_im[o][0] * jones[0][p] + row_im[o][1] * jones[1][p];
      if (net_re * net_re + net_im * net_im > best) begin
        best = net_re * net_re + net_im * net_im;
        launch[o] = p;
        phase[o] = $atan2(net_im, net_re) + ((p == 1) ? plant.y_phase : 0.0);
      end
    end
  end
  same_launch = launch[0] == launch[1];
  return phase[1] - phase[0];
endfunction

// Angle by which the Y rows turned from one tap set to the next
function automatic real y_row_turn(real before_re[4][EQ_TAPS], real before_im[4][EQ_TAPS],
                                   real after_re[4][EQ_TAPS], real after_im[4][EQ_TAPS]);
  real sum_re, sum_im;
  sum_re = 0.0;
  sum_im = 0.0;
  for (int f = 2; f < 4; f++) begin
    for (int k = 0; k < int'(EQ_TAPS); k++) begin
      sum_re += before_re[f][k] * after_re[f][k] + before_im[f][k] * after_im[f][k];
      sum_im += before_re[f][k] * after_im[f][k] - before_im[f][k] * after_re[f][k];
    end
  end
  return $atan2(sum_im, sum_re);
endfunction

// BER of the tracking run.  The run must also have compared at least half of
// its data symbols, because check_ber takes whatever the checker saw.
function automatic void check_adapt_ber(longint run);
  real expected;
  expected = 2.0 * real'(run) * (1.0 - 1.0 / real'(BLOCK_LEN));
  $display("checker compared %0d of %0.0f data symbols", fec.compared_symbols, expected);
  if (real'(fec.compared_symbols) < 0.5 * expected)
    fail($sformatf(
         "checker compared %0d data symbols, expected about %0.0f", fec.compared_symbols, expected
         ));
  check_ber(1.5, 1'b0);
endfunction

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
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(0, adapt_step_cma));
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

  $display("cycle %0d: CMA, step shift %0d", cycle, adapt_step_cma);
  apb.write(ADDR_EQ_CTRL, eq_step_value(1, adapt_step_cma));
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
    $display("cycle %0d: radius-directed, step shift %0d", cycle, adapt_step_rde);
    apb.write(ADDR_EQ_CTRL, eq_step_value(2, adapt_step_rde));
    wait_cycles(adapt_rde_cycles);
  end
  report_adapt_state();
  $display("cycle %0d: decision-directed, step shift %0d", cycle, adapt_step_dd);
  apb.write(ADDR_EQ_CTRL, eq_step_value(3, adapt_step_dd));
  wait_cycles(adapt_dd_cycles);
  report_adapt_state();
  $display("cycle %0d: decision-directed, step shift %0d", cycle, adapt_step_track);
  apb.write(ADDR_EQ_CTRL, eq_step_value(3, adapt_step_track));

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
  check_adapt_ber(symbols);
  if (framed) expect_quiet_counters(!error_free_expected());
  if (guard_case) begin
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_POL_GUARD_BIT]) fail("POL_GUARD event on separate outputs in tracking");
  end
endtask

// ---------------------------------------------------------------- sequencer

// Bring-up writes with the adaptation step sizes, then CTRL.ACQUIRE
task automatic adapt_seq_start(bit joint);
  apb.write(ADDR_FE_CTRL, fe_estimators ? FE_CTRL_DEFAULT : FE_CTRL_OFF);
  apb.write(ADDR_EQ_CTRL, eq_ctrl_value(0, ADAPT_MU_RESET));
  apb.write(ADDR_TED_CTRL, TED_CTRL_LOOP);
  apb.write(ADDR_MODE, 32'(format) | 32'(joint) << 4);
  apb.write(ADDR_SBPS, ADAPT_SBPS);
  apb.write(ADDR_SPREAD, ADAPT_SPREAD);
  apb.write(ADDR_FEST, ADAPT_FEST);
  apb.write(ADDR_IRQ_STATUS, 32'hFF);

  code_unwrapped = 0;
  code_last = int'(pi_code);
  code_window = 1'b0;
  fork
    code_monitor();
  join_none
  traffic = 1'b1;
  wait_cycles(16);
  apb.write(ADDR_CTRL, 32'h1);
endtask

// States seen while polling, with the STATUS of the last FRAME poll before each ROWS
int unsigned adapt_rows_seen;
int unsigned adapt_swaps_seen;
int adapt_offsets_seen[$];
int unsigned adapt_state_last;
logic [31:0] adapt_frame_status;

function automatic void adapt_clear_states();
  adapt_rows_seen  = 0;
  adapt_swaps_seen = 0;
  adapt_offsets_seen.delete();
  adapt_state_last   = 99;
  adapt_frame_status = '0;
endfunction

task automatic adapt_poll_state(output logic [31:0] status, output int unsigned state);
  int xy;
  read_status(status);
  state = int'(status[15:12]);
  if (state != adapt_state_last) begin
    $display("cycle %0d: SEQ_STATE %0d (STATUS 0x%08h)", cycle, state, status);
    if (state == ADAPT_ROWS) begin
      adapt_rows_seen++;

      // FRAME can end in the cycle after both outputs are framed, too soon
      // to be polled.  The pilot report then still stands early in ROWS.
      if (adapt_state_last != ADAPT_FRAME) adapt_frame_status = status;
      xy = int'(signed'(adapt_frame_status[23:16]));
      if (adapt_frame_status[STATUS_SWAP]) adapt_swaps_seen++;
      else adapt_offsets_seen.push_back(xy);
      $display("cycle %0d: row request after STATUS 0x%08h", cycle, adapt_frame_status);
    end
  end
  if (state == ADAPT_FRAME) adapt_frame_status = status;
  adapt_state_last = state;
endtask

// Poll until one of two states, finely from the spread fill on so that every
// ROWS is seen early
task automatic adapt_wait_state(int unsigned first, int unsigned second, longint limit, string what,
                                output bit ok);
  logic [31:0] status;
  int unsigned state;
  longint start;
  start = cycle;
  ok = 1'b0;
  while (cycle - start < limit) begin
    adapt_poll_state(status, state);
    if (state == first || state == second) begin
      ok = 1'b1;
      return;
    end
    wait_cycles((state >= ADAPT_FILL) ? 8 : POLL_CYCLES);
  end
  fail($sformatf("%s not reached within %0d cycles (STATUS 0x%08h)", what, limit, status));
endtask

// Tracking after LOCK: the sequencer's state held, decisions, loops and counters
task automatic adapt_seq_tracking(int unsigned state, int y_shift);
  logic [31:0] status, irq_status, value;
  int unsigned now;
  longint stop;

  // No counted restart in acquisition
  apb.read(ADDR_LOL_COUNT, value);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  $display("cycle %0d: LOL_COUNT %0d, IRQ_STATUS 0x%02h at LOCK", cycle, value, irq_status);
  if (value != 0) fail($sformatf("LOL_COUNT %0d in acquisition, expected 0", value));
  if (irq_status[IRQ_LOSS]) fail("LOSS_OF_LOCK raised in acquisition");

  // Decision-directed adaptation only starts in TRACK, so let it converge
  // as long as the tests without the sequencer do before the BER is taken
  apb.write(ADDR_EQ_CTRL, eq_step_value(0, adapt_step_track));
  wait_cycles(adapt_dd_cycles);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  fec.arm(1'b1, 1'b0);
  open_code_window();
  stop = cycle + (symbols + PARALLEL - 1) / PARALLEL;
  while (cycle < stop) begin
    adapt_poll_state(status, now);
    if (now != state) begin
      fail($sformatf("SEQ_STATE %0d in tracking, expected %0d (STATUS 0x%08h)", now, state, status
           ));
      break;
    end
    if (!status[STATUS_FRAME_LOCK] || !status[STATUS_LOCK]) begin
      fail($sformatf("lock lost in tracking (STATUS 0x%08h)", status));
      break;
    end
    wait_cycles(POLL_CYCLES);
  end
  fec.disarm();
  report_adapt_state();
  check_code_rate();
  check_main_taps(y_shift);
  check_checker(1'b1);
  check_adapt_ber(symbols);
  expect_quiet_counters(!error_free_expected());
  read_status(status);
  if (status[STATUS_SWAP] || status[STATUS_SAME_POL] || status[23:16] != 0)
    fail($sformatf(
         "STATUS 0x%08h after tracking, expected no swap, one polarization each, offset 0", status
         ));
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_POL_GUARD_BIT]) fail("POL_GUARD event in tracking");
  if (irq_status[IRQ_LOSS]) fail($sformatf("IRQ_STATUS 0x%02h with LOSS_OF_LOCK", irq_status));
endtask

// A swap and an X to Y offset after CMA, corrected by the sequencer's row
// requests without a restart
task automatic test_adapt_rows();
  bit ok, swap_expected;
  real angle;

  adapt_clear_states();
  angle = plant.jones_angle - PI * $floor(plant.jones_angle / PI);
  swap_expected = angle > PI / 4.0 && angle < 3.0 * PI / 4.0;
  adapt_seq_start(1'b0);
  adapt_wait_state(ADAPT_TRACK, ADAPT_TRACK, 2 * ADAPT_ACQUIRE_CYCLES, "TRACK", ok);
  if (!ok) return;
  $display("%0d row requests, %0d of them swaps", adapt_rows_seen, adapt_swaps_seen);
  if (swap_expected && adapt_swaps_seen != 1)
    fail($sformatf("%0d swap requests, expected 1", adapt_swaps_seen));
  if (!swap_expected && adapt_swaps_seen != 0)
    fail($sformatf("%0d swap requests, expected none", adapt_swaps_seen));
  foreach (adapt_offsets_seen[i])
    $display("shift request %0d after XY_OFFSET %0d", i, adapt_offsets_seen[i]);
  if (xy_offset != 0 && (adapt_offsets_seen.size() != 1 || adapt_offsets_seen[0] != xy_offset))
    fail(
        $sformatf(
        "%0d shift requests, expected one after XY_OFFSET %0d", adapt_offsets_seen.size(), xy_offset
        ));
  if (xy_offset == 0 && adapt_offsets_seen.size() != 0)
    fail($sformatf("%0d shift requests, expected none", adapt_offsets_seen.size()));

  // The Y decisions now come d symbols later on the line than the X ones
  plant.tag_lead[1] = xy_offset;
  adapt_seq_tracking(ADAPT_TRACK, xy_offset);
endtask

// Both outputs on X in CMA, from a dark or copied Y launch, then separated
// by the guard
task automatic test_adapt_seq_guard();
  logic [31:0] status, irq_status;
  int unsigned state;
  longint start;
  bit ok;

  adapt_clear_states();
  if (adapt_guard_lag < 0) plant.launch_gain[1] = 0.0;
  else plant.y_copy_lag = adapt_guard_lag;
  adapt_seq_start(1'b0);
  adapt_wait_state(ADAPT_CMA, ADAPT_CMA, 16384, "CMA", ok);
  if (!ok) return;

  // The guard must fire in CMA
  start = cycle;
  irq_status = '0;
  while (!irq_status[IRQ_POL_GUARD_BIT] && cycle - start < 32768) begin
    wait_cycles(POLL_CYCLES);
    apb.read(ADDR_IRQ_STATUS, irq_status);
  end
  adapt_poll_state(status, state);
  if (!irq_status[IRQ_POL_GUARD_BIT]) begin
    fail($sformatf(
         "no POL_GUARD event within 32768 cycles of CMA (SEQ_STATE %0d, STATUS 0x%08h)",
         state,
         status
         ));
    return;
  end
  $display("cycle %0d: POL_GUARD %0d cycles into CMA, Y launch restored", cycle, cycle - start);
  plant.launch_gain[1] = 1.0;
  plant.y_copy_lag = -1;

  adapt_wait_state(ADAPT_TRACK, ADAPT_TRACK, 2 * ADAPT_ACQUIRE_CYCLES, "TRACK", ok);
  if (!ok) return;
  adapt_seq_tracking(ADAPT_TRACK, 0);
endtask

// An X to Y carrier phase offset: TRACK, ROTATE, then joint cost
task automatic test_adapt_joint();
  real track_re[4][EQ_TAPS], track_im[4][EQ_TAPS], joint_re[4][EQ_TAPS], joint_im[4][EQ_TAPS];
  real track_phase, joint_phase, turn;
  bit ok, same_launch;

  adapt_clear_states();
  adapt_seq_start(1'b1);
  adapt_wait_state(ADAPT_TRACK, ADAPT_TRACK, 2 * ADAPT_ACQUIRE_CYCLES, "TRACK", ok);
  if (!ok) return;

  // Y to X phase of the outputs in TRACK, well before the 4,096 cycles that
  // the first measurement waits for
  read_taps(track_re, track_im);
  track_phase = output_xy_phase(track_re, track_im, same_launch);
  $display("cycle %0d: outputs %.3f rad apart in TRACK (%.3f in a quarter turn)", cycle,
           track_phase, wrap_quarter(track_phase));
  if (same_launch) fail("both outputs on one launch polarization in TRACK");
  adapt_wait_state(ADAPT_ROTATE, ADAPT_ROTATE, 16384, "ROTATE", ok);
  if (!ok) return;
  adapt_wait_state(ADAPT_JOINT, ADAPT_JOINT, 1024, "JOINT", ok);
  if (!ok) return;

  // The Y rows turned by the offset seen in TRACK, so the outputs agree
  read_taps(joint_re, joint_im);
  turn = y_row_turn(track_re, track_im, joint_re, joint_im);
  joint_phase = output_xy_phase(joint_re, joint_im, same_launch);
  $display("cycle %0d: Y rows turned %.3f rad, outputs %.3f rad apart in JOINT (%.3f)", cycle,
           turn, joint_phase, wrap_quarter(joint_phase));
  if (wrap_quarter(track_phase + turn) > 0.1 || wrap_quarter(track_phase + turn) < -0.1)
    fail($sformatf("Y rows turned %.3f rad against an offset of %.3f rad", turn, track_phase));
  if (wrap_quarter(joint_phase) > 0.1 || wrap_quarter(joint_phase) < -0.1)
    fail($sformatf("outputs %.3f rad apart in JOINT, expected within 0.1", joint_phase));

  // The commit and the fallback window of JOINT
  wait_cycles(8192);
  adapt_seq_tracking(ADAPT_JOINT, 0);
endtask

task automatic run_adapt_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "adapt": test_adapt(1'b0);
    "adapt_guard": test_adapt(1'b1);
    "adapt_rows": test_adapt_rows();
    "adapt_seq_guard": test_adapt_seq_guard();
    "adapt_joint": test_adapt_joint();
    default: handled = 1'b0;
  endcase
endtask
