// Sequencer, loss-of-lock and monitor tests, included in tb_mrd_top

// Committed settings watched at the carrier-recovery input
bit seq_cfg_watch;
mrd_cr_cfg_t seq_cfg_old;
mrd_cr_cfg_t seq_cfg_new;
longint seq_cfg_new_cycle;
int unsigned seq_cfg_mixed;

initial begin
  seq_cfg_watch = 1'b0;
  forever begin
    @(posedge clk);
    if (!seq_cfg_watch) continue;
    if (dut.cr_cfg != seq_cfg_old && dut.cr_cfg != seq_cfg_new) begin
      if (seq_cfg_mixed == 0)
        $display(
            "cycle %0d: committed settings %h, neither %h nor %h",
            cycle,
            dut.cr_cfg,
            seq_cfg_old,
            seq_cfg_new
        );
      seq_cfg_mixed++;
    end
    if (dut.cr_cfg == seq_cfg_new && seq_cfg_new_cycle < 0) seq_cfg_new_cycle = cycle;
  end
end

// Y lanes at the ADC: a phase turned in steps, or a copy of the X lanes
real seq_y_phase;
real seq_y_step;
real seq_y_target;
bit seq_y_copy;
bit seq_mute;

function automatic logic [7:0] seq_sample(real value);
  int code;
  code = int'($floor(value + 0.5));
  if (code > 127) code = 127;
  if (code < -128) code = -128;
  return code[7:0];
endfunction

initial begin
  seq_y_phase = 0.0;
  seq_y_step = 0.0;
  seq_y_target = 0.0;
  seq_y_copy = 1'b0;
  seq_mute = 1'b0;
  forever begin
    @(tick);
    seq_lanes();
  end
end

task automatic seq_lanes();
  real c, s, re, im;
  if (seq_mute) begin
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
  end else if (seq_y_copy) begin
    adc_yi = adc_xi;
    adc_yq = adc_xq;
  end else if (seq_y_phase != 0.0 || seq_y_step != 0.0) begin
    c = $cos(seq_y_phase);
    s = $sin(seq_y_phase);
    for (int k = 0; k < PARALLEL; k++) begin
      re = real'($signed(adc_yi[8*k+:8]));
      im = real'($signed(adc_yq[8*k+:8]));
      adc_yi[8*k+:8] = seq_sample(re * c - im * s);
      adc_yq[8*k+:8] = seq_sample(re * s + im * c);
    end
    if (seq_y_step != 0.0) begin
      seq_y_phase += seq_y_step;
      if ((seq_y_step > 0.0) == (seq_y_phase >= seq_y_target)) begin
        seq_y_phase = seq_y_target;
        seq_y_step  = 0.0;
      end
    end
  end
endtask

// Last rising edge of o_irq, and the first cycle out of i_rst_n
longint seq_irq_rise;
longint seq_release_cycle;

initial begin
  bit last;
  last = 1'b0;
  seq_irq_rise = -1;
  seq_release_cycle = -1;
  forever begin
    @(tick);
    if (seq_release_cycle < 0 && rst_n === 1'b1) seq_release_cycle = cycle;
    if (irq === 1'b1 && !last) seq_irq_rise = cycle;
    last = irq === 1'b1;
  end
end

// Sequencer states
localparam int unsigned SEQ_IDLE = 0;
localparam int unsigned SEQ_RESTART = 1;
localparam int unsigned SEQ_SETTLE = 2;
localparam int unsigned SEQ_CMA = 3;
localparam int unsigned SEQ_FREQ = 5;
localparam int unsigned SEQ_SPREAD = 6;
localparam int unsigned SEQ_FRAME = 7;
localparam int unsigned SEQ_ROWS = 8;
localparam int unsigned SEQ_TRACK = 9;
localparam int unsigned SEQ_ROTATE = 10;
localparam int unsigned SEQ_JOINT = 11;

localparam int unsigned SEQ_SETTLE_CYCLES = 4096;
localparam int unsigned SEQ_CMA_CYCLES = 65536;
localparam int unsigned SEQ_RDE_CYCLES = 16384;
localparam int unsigned SEQ_PILOT_LIMIT = 16;
localparam int unsigned SEQ_MISS_LIMIT = 6;
localparam int unsigned SEQ_DD_SETTLE_CYCLES = 8192;
// One acquisition: settle, CMA, RDE, three estimates, the spread fill and 32 frames
localparam longint SEQ_ACQUIRE_CYCLES = SEQ_SETTLE_CYCLES + SEQ_CMA_CYCLES + SEQ_RDE_CYCLES +
    3 * 16384 + 4096 + 40 * FRAME_WORDS;

localparam logic [31:0] SEQ_SBPS = 32'h0000_0026;
localparam logic [31:0] SEQ_SPREAD_VALUE = 32'h0413_0239;
localparam logic [31:0] SEQ_FEST = 32'h0064_0012;

int unsigned seq_acquisitions;
longint seq_lock_cycle;
bit seq_joint;

// Plant and default changes of this group's tests, after the plant is made
function automatic void setup_seq_test(string name);
  seq_joint = plusarg_int("JOINT_POL", (name == "bringup" || name == "seq_joint") ? 1 : 0) != 0;
  if (name == "bringup") begin
    // Every impairment at once
    plant.dfts = plusarg_real("DFTS", 5.0e-4);
    plant.linewidth = plusarg_real("LW", 0.5e6);
    plant.isi = plusarg_real("ISI", 0.05);
    plant.skew = plusarg_real("SKEW", 0.02);
    plant.jones = JONES_ROTATE;
    plant.jones_angle = plusarg_real("JONES_ANGLE", 0.3);
    plant.jones_rate = plusarg_real("JONES_RATE", 1.0e-7);
    plant.clock_ppm = plusarg_real("PPM", 10.0);
    plant.sample_phase = plusarg_real("SAMPLE_PHASE", 0.3);
    snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 19.0 : 12.0);
  end else if (name == "seq_false_lock") begin
    symbols = plusarg_int("SYMBOLS", longint'(1) << 22);
    snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 16.5 : 9.8);
    plant.dfts = plusarg_real("DFTS", 1.0e-3);
    plant.linewidth = plusarg_real("LW", 0.5e6);
  end else if (name.substr(0, 3) == "seq_") begin
    snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 26.0 : 20.0);
    plant.dfts = plusarg_real("DFTS", 2.0e-4);
    plant.linewidth = plusarg_real("LW", 0.5e6);
  end
  plant.snr_db = snr_db;
  dfts = plant.dfts;
  linewidth = plant.linewidth;
endfunction

// Extra cycles for the watchdog
function automatic longint seq_test_cycles(string name);
  case (name)
    "seq_format_spread": return 16 * FRAME_WORDS + 4 * COMMIT_CYCLES;
    "bringup": return 3 * SEQ_ACQUIRE_CYCLES + 64 * FRAME_WORDS;
    "seq_false_lock": return 2 * SEQ_ACQUIRE_CYCLES + (longint'(1) << 22) / PARALLEL;
    "valid_gap", "seq_lol_gap": return 2 * SEQ_ACQUIRE_CYCLES;
    default:
    if (name.substr(0, 3) == "seq_") return 4 * SEQ_ACQUIRE_CYCLES + 64 * FRAME_WORDS;
    else return 0;
  endcase
endfunction

// ---------------------------------------------------------------- helpers

// First cycle whose ADC word holds a given ADC symbol
function automatic longint seq_cycle_of(longint symbol);
  return symbol / PARALLEL;
endfunction

task automatic seq_wait_until(longint target);
  while (cycle < target) @(tick);
endtask

// EVM reading at the slicer for an SNR, from the mean power of the slicer
// levels in squared LSBs
function automatic real seq_evm_expected(mrd_format_e fmt, real snr);
  real level_power;
  level_power = (fmt == FMT_16QAM) ? 64.0 * 64.0 + 192.0 * 192.0 : 2.0 * 143.0 * 143.0;
  return level_power / (10.0 ** (snr / 10.0));
endfunction

// A quarter turn of the laser phase over a run of pilots of one frame, on both
// polarizations, which rotates those pilots and the data between them
function automatic void seq_rotate_pilots(longint frame, int unsigned first_pilot,
                                          int unsigned pilots);
  longint from, to;
  from = plant.adc_index(0, frame, first_pilot * BLOCK_LEN);
  to   = plant.adc_index(0, frame, (first_pilot + pilots) * BLOCK_LEN);
  plant.add_jump(from, 1);
  plant.add_jump(to, -1);
  fec.add_window(from - BLOCK_LEN, to + 2 * BLOCK_LEN);
endfunction


function automatic real seq_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic int unsigned seq_state_of(logic [15:12] state_field);
  return int'(state_field);
endfunction

// Poll STATUS until SEQ_STATE is one of a set, reporting each state seen
task automatic seq_wait_states(int unsigned states[$], longint limit, string what, output bit ok,
                               input int unsigned poll = 4);
  logic [31:0] status;
  int unsigned state, last;
  longint start;
  start = cycle;
  last = 99;
  ok = 1'b0;
  while (cycle - start < limit) begin
    read_status(status);
    state = seq_state_of(status[15:12]);
    if (state != last) $display("cycle %0d: SEQ_STATE %0d (STATUS 0x%08h)", cycle, state, status);
    last = state;
    foreach (states[i]) if (state == states[i]) ok = 1'b1;
    if (ok) return;
    wait_cycles(poll);
  end
  fail($sformatf("%s not reached within %0d cycles (STATUS 0x%08h)", what, limit, status));
endtask

// Poll until STATUS.LOCK, finely once frame lock is near, and keep the cycles
// between which LOCK was set
longint seq_lock_lo;
task automatic seq_wait_lock(longint limit, output bit ok);
  logic [31:0] status;
  int unsigned state, last;
  longint start, previous;
  start = cycle;
  last = 99;
  ok = 1'b0;
  previous = cycle;
  while (cycle - start < limit) begin
    read_status(status);
    state = seq_state_of(status[15:12]);
    if (state != last) $display("cycle %0d: SEQ_STATE %0d (STATUS 0x%08h)", cycle, state, status);
    last = state;
    if (status[STATUS_LOCK]) begin
      ok = 1'b1;
      seq_lock_lo = previous;
      seq_lock_cycle = cycle;
      seq_acquisitions++;
      $display("cycle %0d: LOCK (set after cycle %0d)", cycle, previous);
      return;
    end
    previous = cycle;
    if (state < SEQ_FRAME) wait_cycles(POLL_CYCLES);
  end
  fail($sformatf("LOCK not reached within %0d cycles (STATUS 0x%08h)", limit, status));
endtask

// The bring-up writes of the firmware, in their order
task automatic seq_bringup_writes(mrd_format_e fmt, bit joint);
  apb.write(ADDR_MODE, 32'(fmt) | 32'(joint) << 4);
  apb.write(ADDR_SBPS, SEQ_SBPS);
  apb.write(ADDR_SPREAD, SEQ_SPREAD_VALUE);
  apb.write(ADDR_FEST, SEQ_FEST);
  apb.write(ADDR_CTRL, 32'h1);
endtask

task automatic seq_acquire(output bit ok);
  traffic = 1'b1;
  wait_cycles(16);
  seq_bringup_writes(format, seq_joint);
  seq_wait_lock(3 * SEQ_ACQUIRE_CYCLES, ok);
endtask

function automatic int unsigned seq_field(logic [31:0] value, bit high);
  return high ? int'(value[31:16]) : int'(value[15:0]);
endfunction

task automatic seq_expect_counters(int unsigned slips, int unsigned pilot_errors,
                                   int unsigned losses, string when);
  logic [31:0] slips_value, pilot_value, lol_value;
  apb.read(ADDR_SLIPS, slips_value);
  apb.read(ADDR_PILOT_ERR, pilot_value);
  apb.read(ADDR_LOL_COUNT, lol_value);
  if (slips_value != {16'(slips), 16'(slips)} || pilot_value != {16'(pilot_errors), 16'(pilot_errors)}
      || lol_value != 32'(losses))
    fail($sformatf(
         "%s: SLIPS 0x%08h PILOT_ERR 0x%08h LOL_COUNT 0x%08h, expected %0d, %0d and %0d on each output",
         when,
         slips_value,
         pilot_value,
         lol_value,
         slips,
         pilot_errors,
         losses
         ));
endtask

// An event already raised by its source: status bit, enable, o_irq and W1C
task automatic seq_check_event(int unsigned event_bit, string name);
  logic [31:0] irq_status;
  apb.write(ADDR_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[event_bit]) begin
    fail($sformatf("%s not raised (IRQ_STATUS 0x%02h)", name, irq_status));
    return;
  end
  if (irq) fail($sformatf("o_irq set with IRQ_ENABLE clear (%s)", name));
  apb.write(ADDR_IRQ_ENABLE, 32'h1 << event_bit);
  wait_cycles(2);
  if (!irq) fail($sformatf("o_irq clear with %s pending and enabled", name));
  apb.write(ADDR_IRQ_STATUS, 32'h0);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[event_bit]) fail($sformatf("%s cleared by a write of zero", name));
  apb.write(ADDR_IRQ_STATUS, 32'h1 << event_bit);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  wait_cycles(2);
  if (irq_status[event_bit] || irq)
    fail($sformatf(
         "%s after write-one-to-clear: IRQ_STATUS 0x%02h, o_irq %0b", name, irq_status, irq));
  apb.write(ADDR_IRQ_ENABLE, 32'h0);
  $display("cycle %0d: %s raised, enabled, cleared", cycle, name);
endtask

// Cycle at which mrd_pilot has counted a pilot of a frame
function automatic longint seq_pilot_cycle(longint frame, int unsigned pilot);
  return seq_cycle_of(plant.adc_index(0, frame, pilot * BLOCK_LEN)) +
      longint'(lat_to_pilot(PARALLEL)) + 2;
endfunction

// Poll STATUS until LOCK clears, finely, and give the cycle
task automatic seq_wait_loss(longint limit, output longint at);
  logic [31:0] status;
  longint start;
  start = cycle;
  at = -1;
  while (cycle - start < limit) begin
    read_status(status);
    if (!status[STATUS_LOCK]) begin
      at = cycle;
      $display("cycle %0d: LOCK clear (STATUS 0x%08h)", cycle, status);
      return;
    end
  end
endtask

// The frequency in force, which a restart with NCO_CTRL.MANUAL clear sets to
// zero until FREQ takes a new estimate. The zero is in force at the next block
// boundary of the look-ahead word, and that word still has the NCO pipeline to
// pass, so we allow a block and eight words
task automatic seq_expect_nco_cleared(string when);
  logic [31:0] value;
  wait_cycles(BLOCK_LEN / PARALLEL + 8);
  apb.read(ADDR_FREQ_EST, value);
  if (value[23:0] != 0)
    fail($sformatf("%s: FREQ_EST 0x%08h in CMA, expected the frequency cleared", when, value));
endtask

// The plant's offset is in the NCO, so a cleared frequency can be told apart
task automatic seq_expect_nco_set(string when);
  logic [31:0] value;
  real estimate;
  apb.read(ADDR_FREQ_EST, value);
  estimate = real'($signed(value[23:0])) / 16777216.0;
  if (seq_abs(estimate - plant.dfts) > 1.0 / 4096.0 || value[23:0] == 0)
    fail($sformatf("%s: FREQ_EST 0x%08h (%.3e), dfTs %.3e", when, value, estimate, plant.dfts));
endtask

// Tap window, real and imaginary words in address order
typedef logic [31:0] seq_tap_words_t[2*EQ_TAP_COUNT];

task automatic seq_read_taps(output seq_tap_words_t taps);
  for (int i = 0; i < 2 * EQ_TAP_COUNT; i++) apb.read(ADDR_TAP_BASE + 12'(4 * i), taps[i]);
endtask

// First word that differs from the centre spike, or -1
function automatic int seq_spike_mismatch(seq_tap_words_t taps);
  logic [31:0] expected;
  for (int i = 0; i < 2 * EQ_TAP_COUNT; i++) begin
    expected = (i == 2 * EQ_MAIN || i == 2 * (EQ_TAPS * FILT_YY + EQ_MAIN)) ? TAP_ONE : '0;
    if (taps[i] != expected) return i;
  end
  return -1;
endfunction

// ---------------------------------------------------------------- format change

// QPSK to 16QAM and back under traffic, with a SPREAD write once the announce
// word has fixed the boundary: the SPREAD commit must wait for the boundary and
// land together with the format.  Step 0 writes in the last frame before the
// boundary, step 1 as soon as the announce word can have been decoded.
task automatic test_seq_format_spread();
  mrd_format_e target;
  longint announce, switch_at, switch_cycle, write_cycle, decoded_cycle;
  logic [31:0] status, irq_status, spread_value;
  bit ok;

  format = FMT_QPSK;
  configure(FMT_QPSK);
  start_and_lock(ok);
  if (!ok) return;
  run_symbols(2 * FRAME_LEN, 1'b1);

  for (int step = 0; step < 2; step++) begin
    target = (step == 0) ? FMT_16QAM : FMT_QPSK;
    spread_value = (step == 0) ? 32'h0413_0236 : SPREAD_DEFAULT;
    wait_commit();
    apb.write(ADDR_IRQ_STATUS, 32'hFF);

    apb.write(ADDR_MODE, 32'(target));
    announce = longint'(plant.tx[0].request_format(target));
    if (longint'(plant.tx[1].request_format(target)) != announce)
      fail("polarizations announce in different frames");
    switch_at = plant.adc_index(0, announce + ANNOUNCE_LEAD, 0);
    switch_cycle = seq_cycle_of(switch_at);
    fec.add_window(switch_at - BLOCK_LEN, switch_at + BLOCK_LEN);

    // The announce word is whole at the pilot input after pilot 15 of its frame
    decoded_cycle = seq_cycle_of(plant.adc_index(0, announce, (WORD_LEN - 1) * BLOCK_LEN)) +
        longint'(lat_to_pilot(PARALLEL)) + 8;
    write_cycle = (step == 0) ? switch_cycle - 8 : decoded_cycle;
    if (write_cycle + 4 >= switch_cycle) begin
      fail($sformatf(
           "step %0d: no room for the write before the boundary at cycle %0d", step, switch_cycle));
      return;
    end
    $display(
        "cycle %0d: format %0d announced in frame %0d, boundary at cycle %0d, SPREAD 0x%08h at cycle %0d",
        cycle, target, announce, switch_cycle, spread_value, write_cycle);

    seq_cfg_old = dut.cr_cfg;
    seq_cfg_new = seq_cfg_old;
    seq_cfg_new.format = target;
    seq_cfg_new.avg_log2 = spread_value[3:0];
    seq_cfg_new_cycle = -1;
    seq_cfg_mixed = 0;
    seq_cfg_watch = 1'b1;

    // The MODE write may launch a commit of its own, so COMMIT_DONE is cleared
    // once that has left. At 128 that commit can end a few cycles before the
    // write, so STATUS is read back to back rather than every POLL_CYCLES.
    seq_wait_until(write_cycle - 12);
    do read_status(status); while (status[STATUS_COMMIT_BUSY] && cycle < write_cycle);
    if (status[STATUS_COMMIT_BUSY])
      fail($sformatf("step %0d: a commit is still in flight at cycle %0d", step, cycle));
    apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT);
    seq_wait_until(write_cycle);
    apb.write(ADDR_SPREAD, spread_value);
    apb.expect_read(ADDR_SPREAD, spread_value, "SPREAD shadow");
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_COMMIT])
      fail($sformatf("step %0d: COMMIT_DONE at cycle %0d, before the boundary", step, cycle));

    run_past(switch_at + 2 * FRAME_LEN, 1'b1);
    seq_cfg_watch = 1'b0;

    // Both settings together, at the boundary
    if (seq_cfg_mixed != 0)
      fail($sformatf("step %0d: %0d cycles with only part of the commit", step, seq_cfg_mixed));
    if (seq_cfg_new_cycle < 0)
      fail($sformatf("step %0d: committed settings %h, expected %h", step, dut.cr_cfg, seq_cfg_new
           ));
    else if (seq_cfg_new_cycle < switch_cycle ||
             seq_cfg_new_cycle > switch_cycle + longint'(LATENCY))
      fail($sformatf(
           "step %0d: new settings at the carrier recovery in cycle %0d, boundary at cycle %0d",
           step,
           seq_cfg_new_cycle,
           switch_cycle
           ));
    else
      $display(
          "step %0d: format and SPREAD reach carrier recovery together in cycle %0d",
          step,
          seq_cfg_new_cycle
      );

    read_status(status);
    if (status[STATUS_FORMAT] != target || status[STATUS_FORMAT_PENDING] ||
        status[STATUS_COMMIT_BUSY])
      fail($sformatf("step %0d: STATUS 0x%08h after the boundary", step, status));
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_FORMAT] || !irq_status[IRQ_COMMIT])
      fail($sformatf("step %0d: IRQ_STATUS 0x%02h after the boundary", step, irq_status));
    if (irq_status[IRQ_LOSS]) fail($sformatf("step %0d: LOSS_OF_LOCK raised", step));
    run_symbols(FRAME_LEN, 1'b1);
  end
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0 || fec.onsets != 0)
    fail($sformatf(
         "%0d bit errors, %0d rotations across the format changes", fec.bit_errors, fec.onsets));
  expect_quiet_counters(1'b0);
endtask

// ---------------------------------------------------------------- bring-up

// RESID_FREQ, EVM_X, EVM_Y and SLIPS against the plant
task automatic seq_check_monitors();
  logic [31:0] value, freq_before, freq_after;
  real estimate, residual, expected, tolerance, ideal, upper, lower, measured[2];
  int reading  [2];
  int deadzone;

  // Residual frequency from the estimate in force, and the spread it gives
  // from head to tail of a block (63 symbols apart)
  deadzone = int'(SEQ_SPREAD_VALUE[28:16]);
  for (int attempt = 0; attempt < 2; attempt++) begin
    apb.read(ADDR_FREQ_EST, freq_before);
    estimate  = real'($signed(freq_before[23:0])) / 16777216.0;
    residual  = plant.dfts - estimate;
    expected  = residual * 65536.0 * 63.0;
    tolerance = 250.0 + 0.1 * seq_abs(expected);
    $display("FREQ_EST %.4e, dfTs %.4e, residual %.3e, spread expected %.0f (deadzone %0d)",
             estimate, plant.dfts, residual, expected, deadzone);
    if (freq_before[31]) fail("FREQ_EST.FLOOR set while locked");
    if (estimate - plant.dfts > 1.0 / 4096.0 || plant.dfts - estimate > 1.0 / 4096.0)
      fail($sformatf("FREQ_EST %.4e more than one bin from dfTs %.4e", estimate, plant.dfts));
    for (int i = 0; i < 8; i++) begin
      apb.read(ADDR_RESID_FREQ, value);
      reading[0] = signed_half(value[15:0]);
      reading[1] = signed_half(value[31:16]);
      apb.read(ADDR_FREQ_EST, freq_after);
      if (freq_after != freq_before) break;
      for (int p = 0; p < 2; p++) begin
        real got;
        got = real'(reading[p]);
        if (seq_abs(expected) < real'(deadzone) - tolerance) begin
          if (reading[p] != 0)
            fail($sformatf(
                 "RESID_FREQ %s %0d, expected 0 under the deadzone (%.0f)",
                 (p == 1) ? "Y" : "X",
                 reading[p],
                 expected
                 ));
        end else if (seq_abs(expected) > real'(deadzone) + tolerance) begin
          if (got - expected > tolerance || expected - got > tolerance)
            fail($sformatf(
                 "RESID_FREQ %s %0d, expected %.0f within %.0f",
                 (p == 1) ? "Y" : "X",
                 reading[p],
                 expected,
                 tolerance
                 ));
        end else if (reading[p] != 0 && (got - expected > tolerance || expected - got > tolerance))
          fail($sformatf(
               "RESID_FREQ %s %0d, expected 0 or %.0f", (p == 1) ? "Y" : "X", reading[p], expected
               ));
      end
      wait_cycles(FRAME_WORDS / 2);
    end
    if (freq_after == freq_before) break;
    $display("cycle %0d: a periodic estimate came during the reads, reading again", cycle);
    wait_cycles(2 * (longint'(1) << SEQ_SPREAD_VALUE[3:0]) * BLOCK_LEN / PARALLEL + 2 * LATENCY);
  end

  // 1.5 dB of implementation penalty allowed above the noise of the plant
  ideal = seq_evm_expected(format, snr_db);
  upper = ideal * (10.0 ** (1.5 / 10.0)) + 4.0;
  lower = 0.9 * ideal - 4.0;
  apb.read(ADDR_EVM_X, value);
  measured[0] = real'(value[23:0]);
  if (value[31:24] != 0) fail($sformatf("EVM_X unlisted bits set: 0x%08h", value));
  apb.read(ADDR_EVM_Y, value);
  measured[1] = real'(value[23:0]);
  if (value[31:24] != 0) fail($sformatf("EVM_Y unlisted bits set: 0x%08h", value));
  $display("EVM_X %.0f, EVM_Y %.0f, ideal %.1f at %.2f dB, bounds [%.1f, %.1f]", measured[0],
           measured[1], ideal, snr_db, lower, upper);
  for (int p = 0; p < 2; p++)
    if (measured[p] < lower || measured[p] > upper)
      fail($sformatf(
           "EVM_%s %.0f outside [%.1f, %.1f]", (p == 1) ? "Y" : "X", measured[p], lower, upper));

  apb.read(ADDR_SLIPS, value);
  if (value != 0) fail($sformatf("SLIPS 0x%08h after lock, expected none", value));
endtask

// Poll STATUS and SLIPS every frame until a state is reached or for a time,
// reporting each change of state or count
task automatic seq_watch_slips(int unsigned until_state, longint limit, output bit reached);
  logic [31:0] status, slips, last_slips;
  int unsigned state, last_state;
  longint start;
  start = cycle;
  last_state = 99;
  last_slips = '0;
  reached = 1'b0;
  while (cycle - start < limit) begin
    read_status(status);
    apb.read(ADDR_SLIPS, slips);
    state = seq_state_of(status[15:12]);
    if (state != last_state || slips != last_slips)
      $display(
          "cycle %0d: STATUS 0x%08h, SLIPS X %0d Y %0d", cycle, status, slips[15:0], slips[31:16]
      );
    last_state = state;
    last_slips = slips;
    if (state == until_state) begin
      reached = 1'b1;
      return;
    end
    wait_cycles(FRAME_WORDS);
  end
endtask

// The firmware bring-up with every impairment of the plant on, no taps loaded
task automatic test_bringup();
  logic [31:0] status, irq_status, value;
  bit ok;

  traffic = 1'b1;
  wait_cycles(64);
  seq_bringup_writes(format, seq_joint);
  seq_wait_lock(3 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_LOCK]) fail($sformatf("IRQ_STATUS 0x%02h without LOCK", irq_status));

  // Data and slips from LOCK through ROTATE and JOINT, then 8,192 cycles
  // more. Decision-directed adaptation converges in updates, which take as
  // many cycles at every PARALLEL, so the wait is in cycles, two EVM windows
  // at 16 and sixteen at 128.
  fec.arm(1'b1, 1'b0);
  if (seq_joint) begin
    seq_watch_slips(SEQ_JOINT, 8192 + 64 * FRAME_WORDS, ok);
    if (!ok) fail("JOINT not reached after LOCK");
  end
  seq_watch_slips(99, SEQ_DD_SETTLE_CYCLES + 2 * LATENCY, ok);
  fec.disarm();
  $display("from LOCK to the monitor reads: %0d bit errors, %0d rotations, %0d restored",
           fec.bit_errors, fec.onsets, fec.restores);
  seq_check_monitors();
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 0) fail($sformatf("LOL_COUNT %0d after bring-up", value));

  fec.clear_results();
  fec.arm(1'b1, 1'b0);
  run_symbols(symbols, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  check_ber(1.5, 1'b0);
  read_status(status);
  if (!status[STATUS_LOCK] || status[STATUS_SWAP] || seq_state_of(
          status[15:12]
      ) != (seq_joint ? SEQ_JOINT : SEQ_TRACK))
    fail($sformatf(
         "STATUS 0x%08h at the end, expected LOCK in %s", status, seq_joint ? "JOINT" : "TRACK"));
  seq_check_monitors();
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 0) fail($sformatf("LOL_COUNT %0d at the end", value));
  $display("sampling error at the end %.3f symbol, o_pi_code %0d", plant.timing_error(), pi_code);
endtask

// ---------------------------------------------------------------- loss of lock

// Seven pilots of a start word turned by a quarter: a missed start word
localparam int unsigned SEQ_SPOIL_FIRST = 3;
localparam int unsigned SEQ_SPOIL_PILOTS = 7;

function automatic void seq_spoil_start_word(longint frame);
  seq_rotate_pilots(frame, SEQ_SPOIL_FIRST, SEQ_SPOIL_PILOTS);
endfunction

// Check from the plant's record of its jumps that the start words of frames
// first to first + count - 1 of X had the spoiled pilots turned on both
// polarizations, in frames that follow each other
function automatic void seq_check_spoiled(longint first, int unsigned count);
  bit on_sent, off_sent;
  logic [19:0] on_frame, off_frame, before_frame;
  logic [11:0] on_pos, off_pos;
  int found;
  longint frame;

  if (plant.jumps_missed != 0)
    fail($sformatf("%0d laser phase jumps were added too late to apply", plant.jumps_missed));
  for (int i = 0; i < int'(count); i++) begin
    frame = first + longint'(i);
    found = -1;
    for (int j = 0; j + 1 < plant.jump_done_at.size() && found < 0; j++)
    if (plant.jump_done_at[j] == plant.adc_index(0, frame, SEQ_SPOIL_FIRST * BLOCK_LEN)) found = j;
    if (found < 0) begin
      fail($sformatf(
           "start word of frame %0d: no jump applied at its pilot %0d", frame, SEQ_SPOIL_FIRST));
      continue;
    end
    for (int p = 0; p < 2; p++) begin
      on_sent = plant.jump_done_tag[p][found].sent;
      on_frame = plant.jump_done_tag[p][found].frame;
      on_pos = plant.jump_done_tag[p][found].pos;
      off_sent = plant.jump_done_tag[p][found+1].sent;
      off_frame = plant.jump_done_tag[p][found+1].frame;
      off_pos = plant.jump_done_tag[p][found+1].pos;
      before_frame = (found > 0) ? plant.jump_done_tag[p][found-1].frame : '0;
      if (plant.jump_done_quarters[found] != 1 || plant.jump_done_quarters[found+1] != -1 ||
          !on_sent || !off_sent || on_frame != off_frame ||
          on_pos > 12'(SEQ_SPOIL_FIRST * BLOCK_LEN) ||
          off_pos <= 12'((SEQ_SPOIL_FIRST + SEQ_SPOIL_PILOTS - 1) * BLOCK_LEN) ||
          (i > 0 && on_frame != before_frame + 20'd1))
        fail($sformatf(
             "start word of frame %0d, polarization %0d: turned from frame %0d position %0d to frame %0d position %0d",
             frame,
             p,
             on_frame,
             on_pos,
             off_frame,
             off_pos
             ));
    end
  end
  $display("start words of frames %0d to %0d turned on both polarizations", first,
           first + longint'(count) - 1);
endfunction

// Six missed start words in a row lose the frame, five do not
task automatic test_seq_lol_frame();
  longint first, next, loss_at, sixth;
  logic [31:0] status;
  bit ok;

  seq_acquire(ok);
  if (!ok) return;
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  seq_expect_nco_set("before the missed start words");
  fec.arm(1'b1, 1'b0);
  run_symbols(FRAME_LEN, 1'b1);

  first = plant.frame_after(0, (cycle + 8) * PARALLEL) + 1;
  for (int i = 0; i < int'(SEQ_MISS_LIMIT) - 1; i++) seq_spoil_start_word(first + i);
  run_past(plant.adc_index(0, first + SEQ_MISS_LIMIT, 0), 1'b1);
  seq_check_spoiled(first, SEQ_MISS_LIMIT - 1);
  read_status(status);
  if (!status[STATUS_LOCK] || !status[STATUS_FRAME_LOCK])
    fail($sformatf("STATUS 0x%08h after five missed start words", status));
  seq_expect_counters(0, 0, 0, "after five missed start words");

  // The plant runs ahead of the decisions by the latency, which is longer than
  // a frame at 128, so the next run starts after the frame it is making
  next  = plant.frame_after(0, (cycle + 8) * PARALLEL);
  first = (next > first + SEQ_MISS_LIMIT + 1) ? next : first + SEQ_MISS_LIMIT + 1;
  for (int i = 0; i < int'(SEQ_MISS_LIMIT); i++) seq_spoil_start_word(first + i);
  sixth = seq_pilot_cycle(first + SEQ_MISS_LIMIT - 1, WORD_LEN - 1);
  run_past(plant.adc_index(0, first + SEQ_MISS_LIMIT - 2, FRAME_LEN - BLOCK_LEN), 1'b1);
  fec.disarm();
  seq_wait_loss(sixth - cycle + 4 * FRAME_WORDS, loss_at);
  seq_check_spoiled(first, SEQ_MISS_LIMIT);
  if (loss_at < 0) fail("no loss of lock after six missed start words");
  else if (loss_at < sixth - 4 || loss_at > sixth + 32)
    fail($sformatf(
         "loss of lock at cycle %0d, the sixth start word is decided at cycle %0d", loss_at, sixth
         ));
  seq_expect_counters(0, 0, 1, "after six missed start words");
  seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");

  seq_wait_states('{SEQ_CMA}, 64, "CMA after the restart", ok, 1);
  seq_expect_nco_cleared("after the loss of frame");
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors outside the spoiled frames", fec.bit_errors));
  seq_expect_counters(0, 0, 1, "after the new lock");
endtask

// Runs of turned reference pilots in one pilot-error window of the sequencer:
// 7, 7 and extra pilots.  Windows are one frame long from the LOCK cycle,
// which lies between seq_lock_lo and seq_lock_hi.
longint seq_lock_hi;

task automatic seq_pilot_runs(int unsigned extra, output longint last_count);
  longint frame, first_count, window;
  int unsigned start;
  bit found;
  found = 1'b0;
  frame = plant.frame_after(0, (cycle + 8) * PARALLEL) + 1;
  for (int f = 0; f < 4 && !found; f++) begin
    for (start = WORD_LEN; start + 16 + extra < FRAME_BLOCKS && !found; start++) begin
      first_count = seq_pilot_cycle(frame + f, start + 7) - 4;
      last_count = seq_pilot_cycle(frame + f, start + 16 + extra) + 4;
      window = (first_count - seq_lock_hi) / longint'(FRAME_WORDS);
      if (first_count >= seq_lock_hi + window * FRAME_WORDS &&
          last_count < seq_lock_lo + (window + 1) * FRAME_WORDS) begin
        found = 1'b1;
        frame = frame + f;
        break;
      end
    end
  end
  if (!found) begin
    fail("no frame position fits one pilot-error window");
    return;
  end
  $display("cycle %0d: %0d turned pilots from pilot %0d of frame %0d, counted by cycle %0d", cycle,
           14 + extra, start, frame, last_count);
  seq_rotate_pilots(frame, start, 7);
  seq_rotate_pilots(frame, start + 8, 7);
  seq_rotate_pilots(frame, start + 16, extra);
endtask

// The LOCK cycle from the LOCK interrupt. STATUS polling brackets it only to
// a poll period, which at 128 is longer than a window. The cycles from the
// event to o_irq are not specified. A status register and an output register
// make two, and we allow three.
localparam int unsigned SEQ_IRQ_LAG = 3;

function automatic bit seq_lock_from_irq();
  if (seq_irq_rise < 0 || seq_irq_rise < seq_lock_lo - 4 ||
      seq_irq_rise > seq_lock_cycle + SEQ_IRQ_LAG) begin
    fail($sformatf(
         "o_irq rose at cycle %0d, LOCK set between cycles %0d and %0d",
         seq_irq_rise,
         seq_lock_lo,
         seq_lock_cycle
         ));
    return 1'b0;
  end
  seq_lock_lo = seq_irq_rise - SEQ_IRQ_LAG;
  seq_lock_hi = seq_irq_rise;
  $display("cycle %0d: o_irq rose at cycle %0d, LOCK set in cycles %0d to %0d", cycle,
           seq_irq_rise, seq_lock_lo, seq_lock_hi);
  return 1'b1;
endfunction

// Sixteen pilot errors of one output in a window keep lock, seventeen lose it
task automatic test_seq_lol_pilot();
  longint counted, loss_at;
  logic [31:0] status;
  bit ok;

  apb.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_LOCK);
  seq_acquire(ok);
  if (!ok) return;
  if (!seq_lock_from_irq()) return;
  apb.write(ADDR_IRQ_ENABLE, 32'h0);
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  fec.arm(1'b1, 1'b0);

  seq_pilot_runs(SEQ_PILOT_LIMIT - 14, counted);
  seq_wait_until(counted + 2 * FRAME_WORDS);
  read_status(status);
  if (!status[STATUS_LOCK])
    fail($sformatf("STATUS 0x%08h after 16 pilot errors in a window", status));
  seq_expect_counters(0, SEQ_PILOT_LIMIT, 0, "after 16 pilot errors");
  seq_expect_nco_set("after 16 pilot errors");

  seq_pilot_runs(SEQ_PILOT_LIMIT + 1 - 14, counted);
  seq_wait_until(counted - 24);
  fec.disarm();
  seq_wait_loss(64, loss_at);
  if (loss_at < 0) fail("no loss of lock after 17 pilot errors in a window");
  else if (loss_at < counted - 8)
    fail($sformatf("loss of lock at cycle %0d, before the 17th error at cycle %0d", loss_at, counted
         ));
  seq_expect_counters(0, 2 * SEQ_PILOT_LIMIT + 1, 1, "after 17 pilot errors");
  seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");
  seq_wait_states('{SEQ_CMA}, 64, "CMA after the restart", ok, 1);
  seq_expect_nco_cleared("after 17 pilot errors");

  // A slip after the new lock, then the counters cleared
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(FRAME_LEN, 1'b1);
  force_slip();
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors outside the turned pilots", fec.bit_errors));
  seq_expect_counters(1, 2 * SEQ_PILOT_LIMIT + 1, 1, "after a slip");
  seq_check_event(IRQ_SLIP_X, "SLIP_X");
  seq_check_event(IRQ_SLIP_Y, "SLIP_Y");
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  seq_expect_counters(0, 0, 0, "after COUNTER_CLEAR");
  read_status(status);
  if (!status[STATUS_LOCK]) fail($sformatf("STATUS 0x%08h after COUNTER_CLEAR", status));
endtask

// Both ADC polarizations carry X: the guard rebuilds Y and lock is lost
task automatic test_seq_lol_guard();
  logic [31:0] irq_status, status;
  longint start, loss_at;
  bit ok;

  seq_acquire(ok);
  if (!ok) return;
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  run_symbols(FRAME_LEN, 1'b1);
  seq_expect_nco_set("before the guard");

  seq_y_copy = 1'b1;
  start = cycle;
  irq_status = '0;
  loss_at = -1;
  while (!irq_status[IRQ_POL_GUARD] && cycle - start < 16384) begin
    apb.read(ADDR_IRQ_STATUS, irq_status);
    read_status(status);
    if (loss_at < 0 && !status[STATUS_LOCK]) loss_at = cycle;
    wait_cycles(8);
  end
  seq_y_copy = 1'b0;
  $display("cycle %0d: IRQ_STATUS 0x%02h, %0d cycles after Y took the X lanes", cycle, irq_status,
           cycle - start);
  if (!irq_status[IRQ_POL_GUARD]) begin
    fail("no POL_GUARD with both polarizations carrying X");
    return;
  end
  // The Y start word is missed as well, so a loss of frame can come first
  if (loss_at >= 0)
    $display(
        "LOCK cleared at cycle %0d, before POL_GUARD, after %0d cycles", loss_at, loss_at - start
    );
  seq_wait_loss(64, loss_at);
  if (loss_at < 0) fail("LOCK kept after POL_GUARD");
  seq_expect_counters(0, 0, 1, "after the guard");
  seq_check_event(IRQ_POL_GUARD, "POL_GUARD");
  seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");
  seq_wait_states('{SEQ_CMA}, 64, "CMA after the restart", ok, 1);
  seq_expect_nco_cleared("after the guard");

  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after the new lock", fec.bit_errors));
  seq_expect_counters(0, 0, 1, "after the new lock");
endtask

// No signal in FREQ: three discarded estimates are an estimator failure
task automatic test_seq_fest_fail();
  logic [31:0] status, value;
  bit ok;

  seq_mute = 1'b1;
  traffic  = 1'b1;
  wait_cycles(16);
  seq_bringup_writes(format, 1'b0);
  seq_wait_states('{SEQ_FREQ}, SEQ_ACQUIRE_CYCLES, "FREQ", ok, POLL_CYCLES);
  if (!ok) return;
  seq_wait_states('{SEQ_RESTART, SEQ_SETTLE, SEQ_CMA}, 3 * 16384 + 4096, "restart after FREQ", ok,
                  2);
  seq_mute = 1'b0;
  if (!ok) return;
  apb.read(ADDR_FREQ_EST, value);
  if (!value[31]) fail($sformatf("FREQ_EST 0x%08h without FLOOR after the failure", value));
  seq_expect_counters(0, 0, 1, "after the estimator failure");
  seq_check_event(IRQ_FEST_FLOOR, "FEST_FLOOR");
  seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");
  read_status(status);
  if (status[STATUS_LOCK]) fail($sformatf("STATUS 0x%08h", status));

  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after lock", fec.bit_errors));
  seq_expect_counters(0, 0, 1, "after lock");
endtask

// STATUS.XY_OFFSET is the pilot slot of Y minus that of X modulo 64, from
// -32 to 31. Slots are n mod 64, with n counted at the pilot input from the
// word it takes at the release of i_rst_n. The plain difference would read
// -56 for Y eight symbols late with the X slot at 61, as at 128 with seed 67.
function automatic int seq_expected_xy_offset();
  longint first;
  int slot[2];
  first = (seq_release_cycle - longint'(lat_to_pilot(PARALLEL))) * PARALLEL;
  for (int p = 0; p < 2; p++) begin
    slot[p] = int'((plant.adc_index(p[0], 0, 0) - first) % BLOCK_LEN + BLOCK_LEN) % BLOCK_LEN;
  end
  $display("pilot slots X %0d, Y %0d", slot[0], slot[1]);
  return (slot[1] - slot[0] + 96) % BLOCK_LEN - 32;
endfunction

// Y delayed by more than five symbols: each visit of FRAME ends in a counted
// restart. The visit can last a single cycle, so the test looks for the
// return to CMA and times it from the end of SPREAD.
task automatic test_seq_frame_fail();
  logic [31:0] status, value;
  longint start, spread_seen, restart_seen, limit;
  int unsigned state, last;
  int expected;
  bit ok, done, offset_seen;

  expected = seq_expected_xy_offset();
  if (expected >= -5 && expected <= 5)
    fail($sformatf("Y %0d symbols late gives slot difference %0d", xy_offset, expected));
  seq_acquire_start();
  fec.arm(1'b0, 1'b0);
  limit = longint'(1 << SEQ_SPREAD_VALUE[3:0]) * 64 / PARALLEL + 40 * FRAME_WORDS;

  for (int visit = 1; visit <= 2; visit++) begin
    seq_wait_states('{SEQ_SPREAD}, 2 * SEQ_ACQUIRE_CYCLES, "SPREAD", ok, 2);
    if (!ok) return;

    start = cycle;
    spread_seen = cycle;
    restart_seen = -1;
    last = SEQ_SPREAD;
    done = 1'b0;
    offset_seen = 1'b0;
    while (!done && cycle - start < limit) begin
      read_status(status);
      state = seq_state_of(status[15:12]);
      if (state != last)
        $display(
            "cycle %0d: SEQ_STATE %0d (STATUS 0x%08h, XY_OFFSET %0d)",
            cycle,
            state,
            status,
            $signed(
                status[23:16]
            )
        );
      last = state;
      if (status[STATUS_LOCK]) fail($sformatf("LOCK with Y %0d symbols late", xy_offset));
      if ((state == SEQ_SPREAD || state == SEQ_FRAME) && status[STATUS_FRAMED_X] &&
          status[STATUS_FRAMED_Y]) begin
        offset_seen = 1'b1;
        if ($signed(status[23:16]) != expected)
          fail($sformatf(
               "XY_OFFSET %0d with Y %0d symbols late, expected %0d",
               $signed(
                   status[23:16]
               ),
               xy_offset,
               expected
               ));
      end
      case (state)
        SEQ_SPREAD: spread_seen = cycle;
        SEQ_FRAME:  ;
        SEQ_RESTART, SEQ_SETTLE, SEQ_CMA: begin
          restart_seen = cycle;
          done = 1'b1;
        end
        default: begin
          fail($sformatf(
               "visit %0d: SEQ_STATE %0d after SPREAD with Y %0d symbols late",
               visit,
               state,
               xy_offset
               ));
          return;
        end
      endcase
      if (!done) wait_cycles(2);
    end
    if (restart_seen < 0) begin
      fail($sformatf("visit %0d: no restart within %0d cycles of SPREAD", visit, limit));
      return;
    end
    if (!offset_seen)
      fail($sformatf("visit %0d: both outputs never framed before the restart", visit));
    $display("cycle %0d: visit %0d of FRAME over, restart %0d cycles after the last SPREAD poll",
             cycle, visit, restart_seen - spread_seen);

    // The offset rule, not the time-out of 32 frames, ends FRAME
    if (restart_seen - spread_seen >= 30 * FRAME_WORDS)
      fail($sformatf(
           "visit %0d: restart %0d cycles after SPREAD, the time-out rather than the offset",
           visit,
           restart_seen - spread_seen
           ));
    apb.read(ADDR_LOL_COUNT, value);
    if (value != 32'(visit)) fail($sformatf("LOL_COUNT %0d after frame failure %0d", value, visit));
    seq_wait_states('{SEQ_CMA}, 64, "CMA after the restart", ok, 1);
    seq_expect_nco_cleared($sformatf("frame failure %0d", visit));
    seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");
  end

  fec.disarm();
  if (fec.valid_errors != 0 || fec.sof_errors != 0)
    fail($sformatf(
         "%0d o_dec_valid errors, %0d frame marks without frame lock",
         fec.valid_errors,
         fec.sof_errors
         ));
endtask

// One invalid ADC word while locked: a loss of lock, every loop cleared, lock again
task automatic test_seq_lol_gap();
  logic [31:0] value;
  longint gap_cycle, loss_at;
  bit ok;

  seq_acquire(ok);
  if (!ok) return;
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  fec.arm(1'b1, 1'b0);
  run_symbols(FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors before the gap", fec.bit_errors));
  seq_expect_nco_set("before the gap");

  gap_hold  = 1;
  gap_cycle = cycle;
  seq_wait_loss(64, loss_at);
  if (loss_at < 0) begin
    fail("LOCK kept after a gap");
    return;
  end
  // A read returns a few cycles after its access
  if (loss_at - gap_cycle > 16)
    fail($sformatf("LOCK cleared %0d cycles after the gap", loss_at - gap_cycle));
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 1) fail($sformatf("LOL_COUNT %0d after one gap", value));
  seq_wait_states('{SEQ_CMA}, 64, "CMA after the gap", ok, 1);
  seq_expect_nco_cleared("after the gap");
  seq_check_event(IRQ_LOSS, "LOSS_OF_LOCK");

  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.clear_results();
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after the new lock", fec.bit_errors));
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 1) fail($sformatf("LOL_COUNT %0d after the new lock", value));
endtask

task automatic seq_acquire_start();
  traffic = 1'b1;
  wait_cycles(16);
  seq_bringup_writes(format, seq_joint);
endtask

// Y delayed by one or two symbols: a row shift, then lock with no offset
task automatic test_seq_rows();
  logic [31:0] status, value;
  bit ok;
  seq_acquire_start();
  seq_wait_states('{SEQ_ROWS}, SEQ_ACQUIRE_CYCLES, "ROWS", ok, 2);
  if (!ok) return;
  seq_wait_lock(SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  // The shift moves Y against the line, so only o_dec_valid and the frame
  // marks of X are held to the plant
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  if (fec.valid_errors != 0 || fec.sof_errors != 0)
    fail($sformatf("%0d o_dec_valid errors, %0d o_dec_sof errors", fec.valid_errors, fec.sof_errors
         ));
  read_status(status);
  if (!status[STATUS_LOCK] || status[23:16] != 0 || status[STATUS_SWAP])
    fail($sformatf("STATUS 0x%08h after the row shift", status));
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 0) fail($sformatf("LOL_COUNT %0d", value));
endtask

// ---------------------------------------------------------------- joint polarization

// Turn of the main yy tap against the main xx tap, in rad
task automatic seq_tap_turn(output real turn);
  logic [31:0] re, im;
  int  word [2];
  real angle[2];
  word = '{2 * EQ_MAIN, 2 * (EQ_TAPS * FILT_YY + EQ_MAIN)};
  for (int f = 0; f < 2; f++) begin
    apb.read(ADDR_TAP_BASE + 12'(4 * word[f]), re);
    apb.read(ADDR_TAP_BASE + 12'(4 * word[f] + 4), im);
    angle[f] = $atan2(real'($signed(im)), real'($signed(re)));
  end
  turn = angle[1] - angle[0];
endtask

// A Y phase that grows by 0.4 rad in joint mode: back to TRACK, turned again, JOINT.
// In JOINT both outputs take one carrier angle, so decision-directed adaptation
// also turns the Y rows onto X. Its time constant is about 200,000 symbols at
// every PARALLEL (12,000 cycles at 16 and 1,600 at 128), while the X to Y
// readings take 1,024 cycles each and the fallback needs two of them. At the
// reset step the taps at 128 follow a move of 2,048 cycles before two readings
// see it, so we raise MU_SHIFT by log2(PARALLEL / 16) in JOINT, which gives the
// taps the same time constant in cycles as at 16.
task automatic test_seq_joint();
  logic [31:0] status, value;
  longint start, report;
  int unsigned state, mu_shift;
  real turn_before, turn;
  bit ok;

  seq_acquire(ok);
  if (!ok) return;
  seq_wait_states('{SEQ_JOINT}, 8192 + 64 * FRAME_WORDS, "JOINT", ok);
  if (!ok) return;
  mu_shift = int'(plusarg_int("JOINT_MU_SHIFT", 6 + $clog2(PARALLEL / 16)));
  apb.write(ADDR_EQ_CTRL, (EQ_CTRL_DEFAULT & ~32'h0000_0F00) | 32'(mu_shift) << 8);
  $display("cycle %0d: MU_SHIFT %0d in JOINT", cycle, mu_shift);
  wait_cycles(8192);
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in JOINT before the offset", fec.bit_errors));

  seq_tap_turn(turn_before);
  seq_y_target = plusarg_real("Y_PHASE", 0.4);
  seq_y_step = seq_y_target / 2048.0;
  start = cycle;
  report = cycle;
  $display("cycle %0d: Y phase moving to %.2f rad over 2048 cycles, yy against xx tap %.3f rad",
           cycle, seq_y_target, turn_before);
  ok = 1'b0;
  while (!ok && cycle - start < 2048 + 65536) begin
    read_status(status);
    state = seq_state_of(status[15:12]);
    ok = state == SEQ_TRACK || state == SEQ_ROTATE;
    if (!ok && cycle >= report) begin
      seq_tap_turn(turn);
      $display("cycle %0d: SEQ_STATE %0d, yy tap turned by %.3f rad since the move", cycle, state,
               turn - turn_before);
      report += 1024;
    end
    wait_cycles(4);
  end
  if (!ok) begin
    fail($sformatf(
         "no fallback to TRACK within %0d cycles of the move (STATUS 0x%08h)", cycle - start, status
         ));
    return;
  end
  $display("cycle %0d: SEQ_STATE %0d, fallback %0d cycles after the offset started", cycle, state,
           cycle - start);
  if (!status[STATUS_LOCK]) fail($sformatf("STATUS 0x%08h at the fallback", status));
  seq_wait_states('{SEQ_JOINT}, 65536, "JOINT again", ok);
  if (!ok) return;
  wait_cycles(8192);
  fec.clear_results();
  fec.arm(1'b1, 1'b0);
  run_symbols(4 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in JOINT after the Y rows were turned again", fec.bit_errors));
  read_status(status);
  if (!status[STATUS_LOCK] || seq_state_of(status[15:12]) != SEQ_JOINT)
    fail($sformatf("STATUS 0x%08h at the end", status));
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 0) fail($sformatf("LOL_COUNT %0d after the fallback", value));
  apb.read(ADDR_SLIPS, value);
  if (value != 0) fail($sformatf("SLIPS 0x%08h after the fallback", value));
endtask

// ---------------------------------------------------------------- control

// CTRL.ACQUIRE cleared in CMA and in TRACK, set again; ACTION.RESTART in TRACK
task automatic test_seq_acquire();
  logic [31:0] status, irq_status, value;
  seq_tap_words_t taps;
  int mismatch;
  bit ok;

  seq_acquire_start();
  seq_wait_states('{SEQ_CMA}, 8192, "CMA", ok);
  if (!ok) return;
  wait_cycles(1000);
  // IDLE in the cycle after the write, and the read answers from the cycle before its access
  apb.write(ADDR_CTRL, 32'h0);
  wait_cycles(1);
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_IDLE || status[STATUS_LOCK])
    fail($sformatf("STATUS 0x%08h after clearing ACQUIRE in CMA", status));
  wait_cycles(4096);
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_IDLE) fail($sformatf("STATUS 0x%08h while IDLE", status));
  apb.write(ADDR_CTRL, 32'h1);
  seq_wait_states('{SEQ_CMA}, 64, "CMA after setting ACQUIRE", ok, 1);
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;

  // Cleared while locked: frame lock and the data go on
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  fec.arm(1'b1, 1'b0);
  run_symbols(FRAME_LEN, 1'b1);
  apb.write(ADDR_CTRL, 32'h0);
  wait_cycles(1);
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_IDLE || status[STATUS_LOCK] || !status[STATUS_FRAME_LOCK])
    fail($sformatf("STATUS 0x%08h after clearing ACQUIRE in TRACK", status));
  run_symbols(4 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after clearing ACQUIRE", fec.bit_errors));

  // ACTION.RESTART in IDLE clears carrier recovery and the pilot logic only
  seq_expect_nco_set("IDLE before ACTION.RESTART");
  apb.write(ADDR_ACTION, 32'h1);
  wait_cycles(2 * FRAME_WORDS);
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_IDLE)
    fail($sformatf("STATUS 0x%08h after ACTION.RESTART with ACQUIRE clear", status));
  seq_expect_nco_set("IDLE after ACTION.RESTART");

  // Set again: a full sequence with every loop cleared, not counted
  apb.write(ADDR_CTRL, 32'h1);
  seq_wait_states('{SEQ_CMA}, 64, "CMA after setting ACQUIRE in TRACK", ok, 1);
  seq_expect_nco_cleared("after setting ACQUIRE");
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;

  // ACTION.RESTART with the taps frozen, so that the spike it loads stays put
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_DEFAULT | 32'h1);
  seq_read_taps(taps);
  if (seq_spike_mismatch(taps) < 0) fail("the adapted taps read as the centre spike");
  seq_expect_nco_set("TRACK before ACTION.RESTART");
  apb.write(ADDR_ACTION, 32'h1);
  seq_wait_states('{SEQ_SETTLE, SEQ_CMA, SEQ_FREQ}, 8, "restart by ACTION.RESTART", ok, 1);
  seq_expect_nco_cleared("after ACTION.RESTART");
  seq_read_taps(taps);
  mismatch = seq_spike_mismatch(taps);
  if (mismatch >= 0)
    fail($sformatf(
         "tap word %0d reads 0x%08h after the restart, expected the centre spike",
         mismatch,
         taps[mismatch]
         ));

  // ACTION.RESTART: the sequence again, not counted
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_DEFAULT);
  apb.write(ADDR_ACTION, 32'h1);
  seq_wait_states('{SEQ_SETTLE, SEQ_CMA}, 8, "restart by ACTION.RESTART", ok, 1);
  seq_expect_nco_cleared("after ACTION.RESTART");
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  apb.read(ADDR_LOL_COUNT, value);
  if (value != 0) fail($sformatf("LOL_COUNT %0d after ACQUIRE and RESTART changes", value));
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_LOSS]) fail($sformatf("IRQ_STATUS 0x%02h with LOSS_OF_LOCK", irq_status));
  seq_check_event(IRQ_LOCK, "LOCK");
endtask

// i_rst_n in CMA, an access in the first cycle after it, SETTLE timed from the release
task automatic test_seq_reset_rst();
  logic [31:0] status, value;
  longint release_cycle, cma_at;
  bit ok, slverr;

  // A counted loss first, so that LOL_COUNT and IRQ_STATUS have something to clear
  seq_acquire(ok);
  if (!ok) return;
  gap_hold = 1;
  seq_wait_states('{SEQ_CMA}, 64, "CMA after a gap", ok, 1);
  if (!ok) return;
  apb.read(ADDR_LOL_COUNT, value);
  apb.read(ADDR_IRQ_STATUS, status);
  if (value != 1 || !status[IRQ_LOSS])
    fail($sformatf("before i_rst_n: LOL_COUNT %0d, IRQ_STATUS 0x%02h", value, status));
  wait_cycles(2000);
  rst_hold = 64;
  @(tick);
  while (rst_hold != 0) @(tick);
  @(tick);
  release_cycle = cycle;
  apb.transfer(1'b0, ADDR_STATUS, '0, 4'h0, status, slverr);
  if (slverr || apb.last_waits != 0 || seq_state_of(
          status[15:12]
      ) > SEQ_RESTART || status[STATUS_LOCK])
    fail($sformatf(
         "STATUS read in the first cycle after i_rst_n: 0x%08h, PSLVERR %0d, %0d waits",
         status,
         slverr,
         apb.last_waits
         ));
  apb.expect_read(ADDR_CTRL, 32'h1, "CTRL after i_rst_n");
  apb.expect_read(ADDR_LOL_COUNT, 32'h0, "LOL_COUNT after i_rst_n");
  apb.expect_read(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after i_rst_n");
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_SETTLE)
    fail($sformatf("STATUS 0x%08h after i_rst_n, expected SETTLE", status));
  wait_cycles(SEQ_SETTLE_CYCLES - 64);
  seq_wait_states('{SEQ_CMA}, 128, "CMA after SETTLE", ok, 1);
  cma_at = cycle;
  // A read shows the state of its access cycle, a few cycles before it returns
  if (ok && (cma_at - release_cycle < SEQ_SETTLE_CYCLES - 2 ||
             cma_at - release_cycle > SEQ_SETTLE_CYCLES + 16))
    fail($sformatf(
         "CMA seen %0d cycles after the release of i_rst_n, expected %0d",
         cma_at - release_cycle,
         SEQ_SETTLE_CYCLES
         ));
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after lock", fec.bit_errors));
  apb.expect_read(ADDR_LOL_COUNT, 32'h0, "LOL_COUNT at the end");
endtask

// i_preset_n in FREQ: ACQUIRE cleared, IDLE, an access in the first cycle after it
task automatic test_seq_reset_preset();
  logic [31:0] status;
  bit ok, slverr;

  seq_acquire_start();
  seq_wait_states('{SEQ_FREQ, SEQ_SPREAD}, SEQ_ACQUIRE_CYCLES, "FREQ", ok, 2);
  if (!ok) return;
  preset_hold = 40;
  @(tick);
  while (preset_hold != 0) @(tick);
  @(tick);
  apb.transfer(1'b0, ADDR_STATUS, '0, 4'h0, status, slverr);
  if (slverr || apb.last_waits != 0 || seq_state_of(
          status[15:12]
      ) != SEQ_IDLE || status[STATUS_LOCK])
    fail($sformatf(
         "STATUS read in the first cycle after i_preset_n: 0x%08h, PSLVERR %0d, %0d waits",
         status,
         slverr,
         apb.last_waits
         ));
  apb.expect_read(ADDR_CTRL, 32'h0, "CTRL after i_preset_n");
  apb.expect_read(ADDR_MODE, 32'h0, "MODE after i_preset_n");
  apb.expect_read(ADDR_FEST, FEST_DEFAULT, "FEST after i_preset_n");
  wait_cycles(SEQ_CMA_CYCLES);
  read_status(status);
  if (seq_state_of(status[15:12]) != SEQ_IDLE) fail($sformatf("STATUS 0x%08h while IDLE", status));

  seq_bringup_writes(format, seq_joint);
  seq_wait_lock(2 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  fec.arm(1'b1, 1'b0);
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors after lock", fec.bit_errors));
  apb.expect_read(ADDR_LOL_COUNT, 32'h0, "LOL_COUNT at the end");
endtask

// LOCK, COMMIT_DONE and FORMAT_CHANGE raised by their sources
task automatic test_seq_irq();
  longint announce, switch_at;
  bit ok;

  apb.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_LOCK);
  seq_acquire(ok);
  if (!ok) return;
  wait_cycles(2);
  if (!irq) fail("o_irq clear after LOCK with LOCK enabled");
  seq_check_event(IRQ_LOCK, "LOCK");

  fec.arm(1'b1, 1'b0);
  run_symbols(FRAME_LEN, 1'b1);
  apb.write(ADDR_SBPS, 32'h0000_0025);
  wait_cycles(COMMIT_CYCLES);
  wait_commit();
  seq_check_event(IRQ_COMMIT, "COMMIT_DONE");

  apb.write(ADDR_MODE, 32'(FMT_16QAM));
  announce = longint'(plant.tx[0].request_format(FMT_16QAM));
  void'(plant.tx[1].request_format(FMT_16QAM));
  switch_at = plant.adc_index(0, announce + ANNOUNCE_LEAD, 0);
  fec.add_window(switch_at - BLOCK_LEN, switch_at + BLOCK_LEN);
  run_past(switch_at + FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors around the events", fec.bit_errors));
  seq_check_event(IRQ_FORMAT, "FORMAT_CHANGE");
  format = FMT_16QAM;
  apb.expect_read(ADDR_LOL_COUNT, 32'h0, "LOL_COUNT after the format change");
endtask

// Long run at the SNR of BER 1e-3 with the full residual: false losses and slips
task automatic test_seq_false_lock();
  logic [31:0] slips_value, pilot_value, lol_value, status;
  bit ok;

  traffic = 1'b1;
  wait_cycles(16);
  apb.write(ADDR_NCO_CTRL, 32'h1);
  apb.write(ADDR_NCO_FREQ, 32'h0);
  seq_bringup_writes(format, 1'b0);
  seq_wait_lock(3 * SEQ_ACQUIRE_CYCLES, ok);
  if (!ok) return;
  wait_cycles(2 * FRAME_WORDS);
  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  apb.write(ADDR_IRQ_STATUS, 32'hFF);
  fec.arm(1'b1, 1'b0);
  run_symbols(symbols, 1'b1);
  fec.disarm();
  apb.read(ADDR_SLIPS, slips_value);
  apb.read(ADDR_PILOT_ERR, pilot_value);
  apb.read(ADDR_LOL_COUNT, lol_value);
  read_status(status);
  $display(
      "false losses %0d, false slips X %0d Y %0d, pilot errors X %0d Y %0d, unforced rotations %0d, over %0d symbols per polarization",
      lol_value, slips_value[15:0], slips_value[31:16], pilot_value[15:0], pilot_value[31:16],
      fec.unforced_onsets, symbols);
  check_ber(1.0, 1'b0);
  if (lol_value != 0 || !status[STATUS_LOCK])
    fail($sformatf("%0d false losses of lock (STATUS 0x%08h)", lol_value, status));
  if (slips_value != 0) fail($sformatf("false slips: SLIPS 0x%08h", slips_value));
  if (fec.unforced_onsets != 0) fail($sformatf("%0d unforced rotations", fec.unforced_onsets));
endtask

// ---------------------------------------------------------------- dispatch

task automatic run_seq_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "seq_format_spread": test_seq_format_spread();
    "bringup": test_bringup();
    "seq_lol_frame": test_seq_lol_frame();
    "seq_lol_pilot": test_seq_lol_pilot();
    "seq_lol_guard": test_seq_lol_guard();
    "seq_fest_fail": test_seq_fest_fail();
    "seq_frame_fail": test_seq_frame_fail();
    "seq_lol_gap": test_seq_lol_gap();
    "seq_rows": test_seq_rows();
    "seq_joint": test_seq_joint();
    "seq_acquire": test_seq_acquire();
    "seq_reset_rst": test_seq_reset_rst();
    "seq_reset_preset": test_seq_reset_preset();
    "seq_irq": test_seq_irq();
    "seq_false_lock": test_seq_false_lock();
    default: handled = 1'b0;
  endcase
endtask
