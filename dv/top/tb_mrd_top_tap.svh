// Tap window against the acquisition restart, included in tb_mrd_top

// Cycles of restarts, tap loads, FRAME entries and tap-window completions,
// taken at the rising edge that ends each cycle
longint tap_restarts[$];
longint tap_loads[$];
longint tap_frames[$];
longint tap_writes[$];
longint ctrl_writes[$];
bit tap_in_frame;

always @(posedge clk) begin
  if (out_of_reset) begin
    if (dut.restart) tap_restarts.push_back(cycle);
    if (dut.tap_load) tap_loads.push_back(cycle);
    if (dut.u_ctl.u_seq.state_r == mrd_ctl_pkg::SEQ_FRAME && !tap_in_frame)
      tap_frames.push_back(cycle);
    tap_in_frame <= dut.u_ctl.u_seq.state_r == mrd_ctl_pkg::SEQ_FRAME;
    if (psel && penable && pready && pwrite) begin
      if (paddr >= ADDR_TAP_BASE) tap_writes.push_back(cycle);
      if (paddr == ADDR_CTRL) ctrl_writes.push_back(cycle);
    end
  end
end

// Centre spike at the precision of the taps in use
function automatic bit tap_spike_in_use();
  mrd_tap_t expected;
  for (int t = 0; t < EQ_TAP_COUNT; t++) begin
    expected = '0;
    if (t == EQ_TAPS * FILT_XX + EQ_MAIN || t == EQ_TAPS * FILT_YY + EQ_MAIN)
      expected.re = TAP_W'(1 << TAP_FRAC);
    if (dut.taps[t] != expected) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic test_tap_restart();
  localparam logic [11:0] PROBE = ADDR_TAP_BASE + 12'h098;
  longint acquired, restart_at;
  logic [31:0] written;
  bit ok;

  // CTRL.ACQUIRE and then a tap write, with EQ_CTRL.MODE 0: the sequencer is
  // in RESTART in the access cycle of the write, which must land after it
  apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN);
  apb.write(ADDR_NCO_CTRL, 32'h1);
  apb.write(PROBE, 32'h0001_2345);
  written = 32'h000E_EEEE;
  tap_restarts.delete();
  ctrl_writes.delete();
  tap_writes.delete();
  apb.write(ADDR_CTRL, 32'h1);
  apb.write(PROBE, written);
  acquired = (ctrl_writes.size() == 1) ? ctrl_writes[0] : -1;
  if (tap_restarts.size() != 1 || tap_restarts[0] != acquired + 2 || tap_writes.size() != 1 ||
      tap_writes[0] != acquired + 3)
    fail($sformatf(
         "CTRL done in cycle %0d, restarts in %p, tap write done in %p, expected %0d and %0d",
         acquired,
         tap_restarts,
         tap_writes,
         acquired + 2,
         acquired + 3
         ));
  $display("cycle %0d: CTRL done in %0d, first restart in %0d, first tap write done in %0d", cycle,
           acquired, (tap_restarts.size() > 0) ? tap_restarts[0] : -1,
           (tap_writes.size() > 0) ? tap_writes[0] : -1);
  apb.expect_read(PROBE, {{12{written[19]}}, written[19:0]}, "tap written after the restart");

  // ACTION.TAP_LOAD in the cycle of a FRAME time-out: the restart wins and
  // mrd_eq keeps the centre spike
  apb.write(ADDR_TAP_BASE + 12'(8 * EQ_MAIN), 32'h0002_0000);
  apb.write(PROBE, 32'h0003_0000);
  tap_frames.delete();
  while (tap_frames.size() == 0 && cycle < acquired + lock_wait_cycles()) @(tick);
  if (tap_frames.size() == 0) begin
    fail("FRAME not reached after CTRL.ACQUIRE");
    return;
  end
  restart_at = tap_frames[0] + 32 * longint'(FRAME_WORDS);
  while (cycle < restart_at - 2) @(tick);
  tap_loads.delete();
  tap_restarts.delete();
  apb.write(ADDR_ACTION, ACTION_TAP_LOAD);
  wait_cycles(4);
  if (tap_loads.size() != 1 || tap_restarts.size() != 1 || tap_loads[0] != restart_at ||
      tap_restarts[0] != restart_at)
    fail($sformatf(
         "tap loads in %p and restarts in %p, expected both in cycle %0d",
         tap_loads,
         tap_restarts,
         restart_at
         ));
  $display("cycle %0d: first tap load in %0d, first restart in %0d, expected both in %0d", cycle,
           (tap_loads.size() > 0) ? tap_loads[0] : -1,
           (tap_restarts.size() > 0) ? tap_restarts[0] : -1, restart_at);
  if (!tap_spike_in_use()) fail("taps in use after a load in the restart cycle are not the spike");
  apb.expect_read(ADDR_TAP_BASE + 12'(8 * EQ_MAIN), TAP_ONE, "working tap xx main");
  apb.expect_read(PROBE, 32'h0, "working tap xy 8");

  // Traffic through the spike the restart left
  apb.write(ADDR_CTRL, 32'h0);
  configure(format);
  start_and_lock(ok);
  if (!ok) return;
  run_symbols(2 * FRAME_LEN, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
endtask
