// Late format change against an announce word, included in tb_mrd_top

localparam int unsigned LATE_TO_CR = LAT_FE + LAT_EQ + LAT_NCO;

// Markers at the carrier-recovery input and committed settings, by launch cycle
bit late_watch = 1'b0;
longint late_launches[$];
int unsigned late_slots[$];
mrd_cr_cfg_t late_cfg[longint];

initial
  forever begin
    @(tick);
    if (!late_watch) continue;
    if (dut.cr_in_side.commit) begin
      late_launches.push_back(cycle - longint'(LATE_TO_CR));
      late_slots.push_back(int'(dut.cr_in_side.commit_slot));
    end
    late_cfg[cycle] = dut.cr_cfg;
  end

task automatic late_wait_until(longint target);
  while (cycle < target) @(tick);
endtask

// One switch: the plant announces in frame F, SBPS is written to complete in
// the cycle before the start of F + 2 and MODE.FORMAT after the announce has
// reached the register file. Both must commit in one launch at the start of
// F + 3, which the plant switches at.
task automatic late_step(mrd_format_e target, logic [31:0] sbps, output bit passed);
  longint announce, f2, f3, c2, c3, heard, mode_at, gone;
  int unsigned slot3, failures_before, board_before;
  logic [31:0] status, irq_status;
  mrd_cr_cfg_t cfg_old, cfg_new;

  failures_before = failures;
  board_before = 0;
`ifdef MRD_TOP_SCOREBOARD
  board_before = scoreboard.errors;
`endif
  wait_commit();
  apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT | 32'h1 << IRQ_FORMAT);

  announce = longint'(plant.tx[0].request_format(target));
  if (longint'(plant.tx[1].request_format(target)) != announce)
    fail("polarizations announce in different frames");
  f2 = plant.adc_index(0, announce + 2, 0);
  f3 = plant.adc_index(0, announce + ANNOUNCE_LEAD, 0);
  c2 = f2 / PARALLEL;
  c3 = f3 / PARALLEL;
  slot3 = int'(f3 % PARALLEL);
  fec.add_window(f3 - BLOCK_LEN, f3 + BLOCK_LEN);

  // The announce word is whole at the pilot input after pilot 15 of F
  heard = plant.adc_index(0, announce, (WORD_LEN - 1) * BLOCK_LEN) / PARALLEL +
      longint'(lat_to_pilot(PARALLEL)) + 8;
  mode_at = (heard > c2) ? heard : c2;
  if (cycle + 8 >= c2 - 2 || mode_at + 4 >= c3) begin
    fail($sformatf(
         "format %0d: no room for the writes, cycle %0d, F + 2 at %0d, F + 3 at %0d",
         target,
         cycle,
         c2,
         c3
         ));
    passed = 1'b0;
    return;
  end
  $display(
      "cycle %0d: format %0d announced in frame %0d, F + 2 at cycle %0d, F + 3 at cycle %0d slot %0d, MODE written at %0d",
      cycle, target, announce, c2, c3, slot3, mode_at + 1);

  cfg_old = dut.cr_cfg;
  cfg_new = cfg_old;
  cfg_new.format = target;
  cfg_new.stages = sbps[2:0];
  cfg_new.window = sbps[5:4];
  late_launches.delete();
  late_slots.delete();
  late_cfg.delete();
  late_watch = 1'b1;

  // SBPS completes in the cycle before F + 2, MODE once the announce is in
  late_wait_until(c2 - 2);
  apb.write(ADDR_SBPS, sbps);
  late_wait_until(mode_at);
  apb.write(ADDR_MODE, 32'(target));
  read_status(status);
  if (!status[STATUS_FORMAT_PENDING] || status[STATUS_COMMIT_BUSY])
    fail($sformatf(
         "format %0d: STATUS 0x%08h at cycle %0d, expected the format pending and no commit in flight",
         target,
         status,
         cycle
         ));
  late_wait_until(c3 - 3);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_COMMIT])
    fail($sformatf("format %0d: COMMIT_DONE at cycle %0d, before F + 3", target, cycle));

  // One launch, at the announced start, with both settings
  gone = c3 + longint'(LATENCY);
  late_wait_until(gone + longint'(LATE_TO_CR) + 4);
  late_watch = 1'b0;
  if (late_launches.size() != 1 || late_launches[0] != c3 || late_slots[0] != slot3)
    fail($sformatf(
         "format %0d: markers launched at %p slots %p, expected one at cycle %0d slot %0d",
         target,
         late_launches,
         late_slots,
         c3,
         slot3
         ));
  foreach (late_cfg[at]) begin
    if (late_cfg[at] != ((at < c3) ? cfg_old : cfg_new)) begin
      fail($sformatf(
           "format %0d: committed settings %h at cycle %0d, expected %h",
           target,
           late_cfg[at],
           at,
           (at < c3) ? cfg_old : cfg_new
           ));
      break;
    end
  end
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_COMMIT] || !irq_status[IRQ_FORMAT])
    fail($sformatf("format %0d: IRQ_STATUS 0x%02h after the commit", target, irq_status));
  read_status(status);
  if (status[STATUS_FORMAT] != target || status[STATUS_FORMAT_PENDING] ||
      status[STATUS_COMMIT_BUSY])
    fail($sformatf("format %0d: STATUS 0x%08h after the commit", target, status));

  run_past(f3 + 2 * FRAME_LEN, 1'b1);
`ifdef MRD_TOP_SCOREBOARD
  board_before = scoreboard.errors - board_before;
`endif
  passed = failures == failures_before && board_before == 0;
  $display("format %0d with SBPS 0x%02h at F + 3 (cycle %0d): %0s, %0d decision mismatches",
           target, sbps, c3, passed ? "pass" : "FAIL", board_before);
endtask

task automatic test_format_late();
  bit ok, passed;
  logic [31:0] irq_status;
  string failed;

  if (!scoreboard_on) begin
    fail("the bit-exact scoreboard is not built into this testbench");
    return;
  end
  format = FMT_QPSK;
  configure(FMT_QPSK);
  start_and_lock(ok);
  if (!ok) return;
  run_symbols(2 * FRAME_LEN, 1'b1);

  failed = "";
  late_step(FMT_16QAM, 32'h0000_0015, passed);
  if (!passed) failed = " QPSK to 16QAM";
  late_step(FMT_QPSK, SBPS_DEFAULT, passed);
  if (!passed) failed = {failed, " 16QAM to QPSK"};
  if (failed != "") fail($sformatf("switches that failed:%s", failed));

  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0 || fec.onsets != 0)
    fail($sformatf(
         "%0d bit errors, %0d rotations outside the blocks that straddle a switch",
         fec.bit_errors,
         fec.onsets
         ));
  $display("%0d bit errors in the blocks that straddle a switch", fec.window_bit_errors);
  expect_quiet_counters(1'b0);
  apb.read(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_LOSS]) fail($sformatf("IRQ_STATUS 0x%02h with LOSS_OF_LOCK", irq_status));
endtask
