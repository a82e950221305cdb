// Preset against a commit marker in flight, included in tb_mrd_top

localparam int unsigned PRESET_TO_CR = LAT_FE + LAT_EQ + LAT_NCO;
localparam int unsigned PRESET_TO_PILOT = lat_to_pilot(PARALLEL);
localparam logic [31:0] PRESET_CTRL_FORCE = 32'h2;
localparam logic [31:0] PRESET_EVENTS = 32'h1 << IRQ_COMMIT | 32'h1 << IRQ_FORMAT;
localparam longint PRESET_WRITE_SPAN = 14;

// The commit in flight at the preset, and the one written after it
localparam logic [31:0] PRESET_SBPS_FLIGHT = 32'h0000_0015;
localparam logic [31:0] PRESET_SPREAD_FLIGHT = 32'h0413_0138;
localparam logic [31:0] PRESET_SBPS_NEXT = 32'h0000_0027;
localparam logic [31:0] PRESET_SPREAD_NEXT = 32'h0413_0236;

// Commit timeline that the model takes instead of the design's settings
bit preset_track = 1'b0;
mrd_cr_cfg_t preset_committed;
mrd_cr_cfg_t preset_held;
bit preset_pending;
int unsigned preset_pending_slot;
mrd_cr_cfg_t preset_pending_cfg;
int unsigned preset_launch_slot[longint];
mrd_cr_cfg_t preset_launch_cfg[longint];

// Design against the timeline
int unsigned preset_cfg_errors = 0;
string preset_cfg_first = "";

// Where the markers landed, and the offsets whose next commit met a boundary in the trip
int preset_marker_slot = -1;
int preset_marker_symbol = -1;
bit preset_marker_moved = 1'b0;
string preset_trip_offsets = "";

function automatic bit preset_test(string name);
  return name == "preset_commit";
endfunction

function automatic void setup_preset_test(string name);
  if (!preset_test(name)) return;
  format = FMT_16QAM;
  for (int p = 0; p < 2; p++) plant.tx[p].format = FMT_16QAM;
  snr_db = plusarg_real("SNR", 24.0);
  plant.snr_db = snr_db;
  // Carrier recovery may run a few blocks in the other format around a preset,
  // and with phase noise that can cost a slip, which the model shares
  linewidth = plusarg_real("LW", 0.0);
  plant.linewidth = linewidth;
endfunction

// Offsets from 0 to one beyond the pipeline by default
function automatic int preset_first_offset();
  return int'(plusarg_int("PRESET_FIRST", 0));
endfunction

function automatic int preset_last_offset();
  return int'(plusarg_int("PRESET_LAST", LATENCY + 1));
endfunction

function automatic int preset_offset_step();
  int step;
  step = int'(plusarg_int("PRESET_STEP", 1));
  return (step < 1) ? 1 : step;
endfunction

function automatic longint preset_test_cycles(string name);
  int steps;
  if (!preset_test(name)) return 0;
  steps = (preset_last_offset() - preset_first_offset()) / preset_offset_step() + 1;
  return longint'(steps) * (8 * FRAME_WORDS + 4 * LATENCY + 200) + 16 * FRAME_WORDS;
endfunction

// Register words hold other fields and unlisted bits
// verilator lint_off UNUSEDSIGNAL
function automatic mrd_cr_cfg_t preset_cfg_of(logic [31:0] mode, logic [31:0] sbps,
                                              logic [31:0] spread);
  mrd_cr_cfg_t cfg;
  cfg.format = mrd_format_e'(mode[0]);
  cfg.joint_pol = mode[4];
  cfg.stages = sbps[2:0];
  cfg.window = sbps[5:4];
  cfg.avg_log2 = spread[3:0];
  cfg.ring_l = spread[6:4];
  cfg.sections = spread[10:8];
  cfg.deadzone = spread[28:16];
  return cfg;
endfunction
// verilator lint_on UNUSEDSIGNAL

function automatic void preset_expect_launch(longint at, int unsigned slot, mrd_cr_cfg_t cfg);
  preset_launch_slot[at] = slot;
  preset_launch_cfg[at]  = cfg;
endfunction

function automatic void preset_mismatch(string what);
  preset_cfg_errors++;
  if (preset_cfg_first == "") preset_cfg_first = $sformatf("cycle %0d: %s", cycle, what);
  if (preset_cfg_errors <= 20) $display("cycle %0d: settings mismatch, %s", cycle, what);
endfunction

// Called by the driver once a cycle, before the scoreboard takes the word at
// the carrier-recovery input. The design's marker and settings are checked
// against the timeline and then replaced by it.
function automatic void preset_model_settings(
    inout mrd_side_t side, inout mrd_cr_cfg_t [WORD_BLOCKS-1:0] blk_cfg, inout mrd_cr_cfg_t cfg);
`ifdef MRD_TOP_SCOREBOARD
  mrd_cr_cfg_t shown;
  mrd_cr_cfg_t [WORD_BLOCKS-1:0] expect_blk;
  longint marked;
  bit marker_here, first_word;
  int position;

  if (!preset_track || scoreboard == null) return;

  // Committed settings, with a launch in this cycle shown at once
  shown = preset_launch_cfg.exists(cycle) ? preset_launch_cfg[cycle] : preset_committed;

  // The marker rides on the ADC word of its launch
  marked = cycle - longint'(PRESET_TO_CR);
  marker_here = preset_launch_slot.exists(marked);
  if (marker_here) begin
    preset_pending = 1'b1;
    preset_pending_slot = preset_launch_slot[marked];
    preset_pending_cfg = shown;
    position = int'((scoreboard.cr_model.word_count % int'(words_per_block(PARALLEL))) *
                    int'(PARALLEL) + int'(preset_pending_slot)) % int'(BLOCK_LEN);
    if (preset_marker_slot >= 0 && (preset_marker_slot != int'(preset_pending_slot) ||
                                    preset_marker_symbol != position))
      preset_marker_moved = 1'b1;
    preset_marker_slot   = int'(preset_pending_slot);
    preset_marker_symbol = position;
  end

  // Block settings switch at the first block that starts at or after the marker
  first_word = scoreboard.cr_model.word_count % int'(words_per_block(PARALLEL)) == 0;
  for (int b = 0; b < int'(WORD_BLOCKS); b++) begin
    if (first_word && preset_pending && (!marker_here || b * BLOCK_LEN >= preset_pending_slot)) begin
      preset_held = preset_pending_cfg;
      preset_pending = 1'b0;
    end
    expect_blk[b] = preset_held;
  end

  // Design against the timeline
  if (side.commit !== marker_here || (marker_here && side.commit_slot !== 7'(preset_pending_slot)))
    preset_mismatch($sformatf(
                    "marker at the carrier-recovery input %0b slot %0d, expected %0b slot %0d (ADC word %0d)",
                    side.commit,
                    side.commit_slot,
                    marker_here,
                    marker_here ? preset_launch_slot[marked] : 0,
                    marked
                    ));
  if (cfg !== shown) preset_mismatch($sformatf("committed settings %h, expected %h", cfg, shown));
  if (first_word)
    for (int b = 0; b < int'(WORD_BLOCKS); b++)
    if (blk_cfg[b] !== expect_blk[b])
      preset_mismatch($sformatf(
                      "block %0d settings at the carrier-recovery input %h, expected %h (ADC word %0d)",
                      b,
                      blk_cfg[b],
                      expect_blk[b],
                      marked
                      ));

  side.commit = marker_here;
  side.commit_slot = marker_here ? 7'(preset_pending_slot) : '0;
  blk_cfg = expect_blk;
  cfg = shown;

  // What the coming edge does: the preset returns every holder to the defaults
  if (preset_hold != 0) begin
    preset_committed = CR_CFG_DEFAULT;
    preset_held = CR_CFG_DEFAULT;
    preset_pending = 1'b0;
  end else if (preset_launch_cfg.exists(cycle)) begin
    preset_committed = preset_launch_cfg[cycle];
  end
`endif
endfunction

// First frame boundary at the ADC input in a word that enters at or after a cycle
function automatic longint preset_boundary_after(longint at);
  return plant.adc_index(0, plant.frame_after(0, at * PARALLEL), 0);
endfunction

function automatic longint preset_min(longint a, longint b);
  return (a < b) ? a : b;
endfunction

function automatic longint preset_max(longint a, longint b);
  return (a > b) ? a : b;
endfunction

task automatic preset_restore_direct();
  apb.write(ADDR_NCO_CTRL, (fest_setting != 0) ? 32'h0 : 32'h1);
  apb.write(ADDR_FE_CTRL, fe_estimators ? FE_CTRL_DEFAULT : FE_CTRL_OFF);
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN);
  apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL);
endtask

// One offset: a commit launched at c1, i_preset_n from c1 + offset for hold
// cycles, then 16QAM with new SBPS and SPREAD written at once
task automatic preset_step(int offset, int unsigned hold, bit to_qpsk, output bit passed);
  longint b1, c1, previous, p0, decided_qpsk, cr_defaults, window_first, window_last;
  longint start, done, gone, b2, c2, q, opening, sampled;
  logic [31:0] irq_status, status, expect_events;
  mrd_cr_cfg_t flight, next;
  int unsigned cfg_before, board_before, failures_before;
  string verdict;
  bit busy, early, in_trip;

  cfg_before = preset_cfg_errors;
  failures_before = failures;
  board_before = 0;
`ifdef MRD_TOP_SCOREBOARD
  board_before = scoreboard.errors;
`endif
  apb.write(ADDR_IRQ_STATUS, PRESET_EVENTS);

  // Commit in flight, at a boundary far enough ahead to plan the line
  b1 = preset_boundary_after(cycle + LATENCY + 8);
  c1 = b1 / PARALLEL;
  previous = (b1 - FRAME_LEN) / PARALLEL;
  p0 = c1 + offset;
  flight = preset_cfg_of(to_qpsk ? 32'h0 : 32'h1, PRESET_SBPS_FLIGHT, PRESET_SPREAD_FLIGHT);
  next = preset_cfg_of(32'h1, PRESET_SBPS_NEXT, PRESET_SPREAD_NEXT);

  // The line follows the slicer: QPSK from the first word decided after the
  // preset, or from the boundary when the marker brings QPSK first. Carrier
  // recovery may work in the other format for a few blocks around it.
  decided_qpsk = (p0 + 1 - longint'(PRESET_TO_PILOT)) * PARALLEL;
  if (to_qpsk) decided_qpsk = preset_min(decided_qpsk, b1);
  cr_defaults = (p0 + longint'(hold) + 1 - longint'(PRESET_TO_CR)) * PARALLEL;
  plant.switch_format_at(decided_qpsk, FMT_QPSK);
  window_first = preset_min(decided_qpsk, b1) - 2 * BLOCK_LEN;
  window_last  = preset_max(b1, cr_defaults) + 2 * BLOCK_LEN;
  fec.add_window(window_first, window_last);

  seq_wait_until(previous + 2);
  if (to_qpsk) apb.write(ADDR_MODE, 32'h0);
  apb.write(ADDR_SBPS, PRESET_SBPS_FLIGHT);
  apb.write(ADDR_SPREAD, PRESET_SPREAD_FLIGHT);
  if (cycle + 2 >= c1 || cycle >= p0 - 1) begin
    fail($sformatf(
         "offset %0d: writes of the first commit end at cycle %0d, launch at %0d", offset, cycle, c1
         ));
    passed = 1'b0;
    return;
  end
  preset_expect_launch(c1, int'(b1 % PARALLEL), flight);

  // The first boundary open to the next commit decides whether its SBPS write
  // can go into the preset, where it waits for PREADY and completes in cycle
  // q + 1. With a boundary inside the trip (128), this lets a design that lost
  // its count launch there at every offset that leaves a cycle for it.
  gone = c1 + longint'(LATENCY);
  q = p0 + longint'(hold) - 1;
  opening = preset_boundary_after(preset_max(q + 2, gone + 1)) / PARALLEL;
  early = opening > q + PRESET_WRITE_SPAN;

  // Preset, then STATUS
  seq_wait_until(p0 - 1);
  preset_hold = hold;
  seq_wait_until(p0);
  start = cycle;
  if (early) apb.write(ADDR_SBPS, PRESET_SBPS_NEXT);
  seq_wait_until(early ? q + 2 : q + 1);
  sampled = cycle;
  read_status(status);
  busy = sampled <= gone;
  if (status[STATUS_COMMIT_BUSY] != busy)
    fail($sformatf(
         "offset %0d: STATUS 0x%08h of cycle %0d (preset to %0d), COMMIT_BUSY should read %0b",
         offset,
         status,
         sampled,
         q,
         busy
         ));
  in_trip = early && preset_boundary_after(q + 2) / PARALLEL <= gone;
  if (in_trip) preset_trip_offsets = {preset_trip_offsets, $sformatf(" %0d", offset)};

  // The rest of the settings, with no open boundary while the writes are open
  if (!early) begin
    seq_wait_until(opening + 2);
    start = cycle;
  end
  apb.write(ADDR_CTRL, PRESET_CTRL_FORCE);
  apb.write(ADDR_MODE, 32'h1);
  if (!early) apb.write(ADDR_SBPS, PRESET_SBPS_NEXT);
  apb.write(ADDR_SPREAD, PRESET_SPREAD_NEXT);
  @(tick);
  done = cycle;
  if (preset_boundary_after(preset_max(start, gone + 1)) / PARALLEL <= done + 1)
    fail($sformatf(
         "offset %0d: an open boundary fell inside the writes of cycles %0d to %0d",
         offset,
         start,
         done
         ));

  // The next launch waits for the first boundary after the old marker has left
  b2 = preset_boundary_after(preset_max(done + 2, gone + 1));
  c2 = b2 / PARALLEL;
  preset_expect_launch(c2, int'(b2 % PARALLEL), next);
  plant.switch_format_at(b2, FMT_16QAM);
  fec.add_window(b2 - BLOCK_LEN, b2 + BLOCK_LEN);
  preset_restore_direct();

  // No event for the marker in flight at the preset
  seq_wait_until(gone + 3);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  expect_events = '0;
  if (offset > int'(LATENCY)) expect_events = 32'h1 << IRQ_COMMIT | 32'(to_qpsk) << IRQ_FORMAT;
  if ((irq_status & PRESET_EVENTS) != expect_events)
    fail($sformatf(
         "offset %0d: IRQ_STATUS 0x%02h after the first marker has left, expected events 0x%02h",
         offset,
         irq_status,
         expect_events
         ));
  if (cycle + 4 >= c2 + longint'(LATENCY))
    fail($sformatf("offset %0d: events read at cycle %0d, too late", offset, cycle));

  // The second commit completes with both events
  seq_wait_until(c2 + longint'(LATENCY) + 3);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if ((irq_status & PRESET_EVENTS) != PRESET_EVENTS)
    fail($sformatf("offset %0d: IRQ_STATUS 0x%02h after the second commit", offset, irq_status));
  apb.write(ADDR_IRQ_STATUS, PRESET_EVENTS);
  read_status(status);
  if (!status[STATUS_FORMAT] || status[STATUS_FORMAT_PENDING] || status[STATUS_COMMIT_BUSY])
    fail($sformatf("offset %0d: STATUS 0x%08h after the second commit", offset, status));

`ifdef MRD_TOP_SCOREBOARD
  board_before = scoreboard.errors - board_before;
`endif
  passed = preset_cfg_errors == cfg_before && board_before == 0 && failures == failures_before;
  verdict = passed ? "pass" : $sformatf(
      "FAIL, %0d settings mismatches, %0d decision mismatches, %0d other failures%0s",
      preset_cfg_errors - cfg_before,
      board_before,
      failures - failures_before,
      (preset_cfg_first == "") ? "" : {", first settings mismatch at ", preset_cfg_first}
  );
  $display("offset %0d (preset of %0d cycles, %0s in flight): launches at cycles %0d and %0d: %0s",
           offset, hold, to_qpsk ? "QPSK" : "16QAM", c1, c2, verdict);
  preset_cfg_first = "";
endtask

task automatic test_preset_commit();
  string failed;
  int first, last, step, hold;
  bit ok, passed;

  if (!scoreboard_on) begin
    fail("the bit-exact scoreboard is not built into this testbench");
    return;
  end
  first = preset_first_offset();
  last  = preset_last_offset();
  step  = preset_offset_step();

  configure(FMT_16QAM);
  start_and_lock(ok);
  if (!ok) return;
  run_symbols(FRAME_LEN, 1'b1);

  // Settings of the second commit in force, then the timeline takes over
  apb.write(ADDR_CTRL, PRESET_CTRL_FORCE);
  apb.write(ADDR_SBPS, PRESET_SBPS_NEXT);
  apb.write(ADDR_SPREAD, PRESET_SPREAD_NEXT);
  wait_cycles(FRAME_WORDS);
  wait_commit();
  wait_cycles(LATENCY + 4);
  preset_committed = preset_cfg_of(32'h1, PRESET_SBPS_NEXT, PRESET_SPREAD_NEXT);
  preset_held = preset_committed;
  preset_pending = 1'b0;
  preset_track = 1'b1;

  failed = "";
  for (int offset = first; offset <= last; offset += step) begin
    // Presets of one to three cycles, cut short where the longer one would
    // end on the boundary inside the trip
    hold = 1 + offset % 3;
    if (offset + 1 < int'(FRAME_WORDS) && offset + hold >= int'(FRAME_WORDS))
      hold = int'(FRAME_WORDS) - 1 - offset;
    preset_step(offset, hold, offset % 2 != 0, passed);
    if (!passed) failed = {failed, $sformatf(" %0d", offset)};
  end
  if (failed != "") fail($sformatf("offsets that failed:%s", failed));
  else
    $display(
        "offsets %0d to %0d in steps of %0d: settings and decisions as the model", first, last, step
    );
  if (preset_marker_slot < 0) fail("no commit marker reached the carrier-recovery input");
  else if (preset_marker_moved)
    $display(
        "markers at several slots, the last at slot %0d of the word, symbol %0d of its block",
        preset_marker_slot,
        preset_marker_symbol
    );
  else
    $display(
        "markers at slot %0d of the word, symbol %0d of its block",
        preset_marker_slot,
        preset_marker_symbol
    );
  if (preset_trip_offsets == "") $display("no offset let the next commit launch inside the trip");
  else $display("offsets that let the next commit launch inside the trip:%0s", preset_trip_offsets);

  run_symbols(FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors outside the switch windows", fec.bit_errors));
  $display("%0d bit errors in the switch windows", fec.window_bit_errors);
  expect_quiet_counters(1'b0);
endtask

task automatic run_preset_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preset_commit": test_preset_commit();
    default: handled = 1'b0;
  endcase
endtask
