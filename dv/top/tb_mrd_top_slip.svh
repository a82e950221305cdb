// Cycle slips across the residual offset range, included in tb_mrd_top

// SNR of BER 1e-3, at which the slip target holds
localparam real SLIP_SNR_QPSK = 9.95;
localparam real SLIP_SNR_16QAM = 16.88;
localparam string SLIP_OFFSETS_DEFAULT = "2.5e-4,-2.5e-4,5e-4,-5e-4,6.5e-4,-6.5e-4,8e-4,-8e-4,1e-3,-1e-3";

typedef struct {
  real dfts;
  longint unsigned seed;
} slip_point_t;

// +OFFSETS=dfts[:seed],... and a point without its own seed takes SEED plus its index
function automatic void slip_parse_points(string text, output slip_point_t points[$]);
  string item;
  int start, colon;
  slip_point_t point;
  points.delete();
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i < text.len() && text[i] != ",") continue;
    item  = text.substr(start, i - 1);
    start = i + 1;
    if (item.len() == 0) continue;
    colon = -1;
    for (int j = 0; j < item.len(); j++) if (item[j] == ":") colon = j;
    point.seed = seed + longint'(points.size());
    if (colon >= 0) begin
      point.seed = longint'(item.substr(colon + 1, item.len() - 1).atoi());
      item = item.substr(0, colon - 1);
    end
    point.dfts = item.atoreal();
    points.push_back(point);
  end
endfunction

// A fresh plant and both resets, so that a point runs as a whole test of its seed would
task automatic slip_restart(slip_point_t point);
  int unsigned start;
  traffic = 1'b0;
  fec.disarm();
  start = int'((point.seed * 1237 + 517) % FRAME_LEN);
  plant = new(point.seed, start, start, format);
  plant.dfts = point.dfts;
  plant.linewidth = linewidth;
  plant.snr_db = snr_db;
  rst_hold = reset_cycles;
  preset_hold = reset_cycles;
  @(tick);
  while (!(rst_n && preset_n)) @(tick);
endtask

// One offset: lock, then count slips over the run in SLIPS and against the transmitters
task automatic slip_point(slip_point_t point, output bit slipped);
  int unsigned slips_x, slips_y, pilot_err, lol;
  longint onsets, compared, bits, errors, watchdog_room;
  real ber, floor;
  bit ok;

  slipped = 1'b0;
  watchdog_room = 4 * (longint'(ACQUIRE_FRAMES) * FRAME_WORDS + COMMIT_CYCLES) + 2 * (symbols / PARALLEL);
  if (!$test$plusargs("WATCHDOG=")) watchdog_limit = cycle + watchdog_room;
  slip_restart(point);
  configure(format);
  traffic = 1'b1;
  wait_frame_lock(ok);
  if (!ok) begin
    fail($sformatf("dfTs %.3e seed %0d: no frame lock", point.dfts, point.seed));
    return;
  end

  apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
  onsets = fec.onsets;
  compared = fec.compared_symbols;
  bits = fec.compared_bits;
  errors = fec.bit_errors;
  fec.arm(1'b1, 1'b0);
  run_symbols(symbols, 1'b1);
  fec.disarm();
  read_counters(slips_x, slips_y, pilot_err, lol);

  onsets = fec.onsets - onsets;
  compared = (fec.compared_symbols - compared) / 2;
  bits = fec.compared_bits - bits;
  errors = fec.bit_errors - errors;
  ber = (bits == 0) ? 1.0 : real'(errors) / real'(bits);
  $display(
      "POINT dfts=%.4e seed=%0d symbols=%0d bits=%0d errors=%0d ber=%.4e onsets=%0d slips_x=%0d slips_y=%0d pilot_err=%0d lol=%0d cycle=%0d",
      point.dfts, point.seed, compared, bits, errors, ber, onsets, slips_x, slips_y, pilot_err,
      lol, cycle);

  if (onsets != 0 || slips_x != 0 || slips_y != 0) begin
    slipped = 1'b1;
    fail($sformatf(
         "dfTs %.3e seed %0d: %0d rotations against the transmitters, SLIPS %0d/%0d",
         point.dfts,
         point.seed,
         onsets,
         slips_x,
         slips_y
         ));
  end
  if (lol != 0) fail($sformatf("dfTs %.3e seed %0d: LOL_COUNT %0d", point.dfts, point.seed, lol));

  // Pilot slots are not compared
  if (compared < symbols / BLOCK_LEN * (BLOCK_LEN - 1) - 2 * FRAME_LEN)
    fail($sformatf("dfTs %.3e seed %0d: only %0d symbols compared", point.dfts, point.seed, compared
         ));

  // The line must carry the noise of the target SNR
  floor = 0.9 * awgn_ber(format == FMT_16QAM, snr_db) -
      4.0 * $sqrt(awgn_ber(format == FMT_16QAM, snr_db) / real'(bits + 1));
  if (ber < floor)
    fail($sformatf("dfTs %.3e seed %0d: BER %.3e below %.3e", point.dfts, point.seed, ber, floor));
endtask

task automatic test_slip_offsets();
  slip_point_t points[$];
  string text;
  int unsigned slipped_points;
  bit slipped;

  if (!$value$plusargs("OFFSETS=%s", text)) text = SLIP_OFFSETS_DEFAULT;
  slip_parse_points(text, points);
  if (points.size() == 0) begin
    fail($sformatf("no offset in '%s'", text));
    return;
  end
  if (!$test$plusargs("SNR=")) snr_db = (format == FMT_16QAM) ? SLIP_SNR_16QAM : SLIP_SNR_QPSK;
  if (!$test$plusargs("LW=")) linewidth = 0.5e6;
  $display("slip offsets: %0d points, SNR %.2f dB, LW %.3e Hz, %0d symbols a point", points.size(),
           snr_db, linewidth, symbols);
  foreach (points[i])
    if (points[i].dfts == 0.0 || points[i].dfts > 1e-3 || points[i].dfts < -1e-3)
      fail($sformatf("dfTs %.3e outside the slip target's range (0, 1e-3]", points[i].dfts));

  slipped_points = 0;
  foreach (points[i]) begin
    slip_point(points[i], slipped);
    if (slipped) slipped_points++;
  end
  $display("%0d of %0d offsets slipped, SNR %.2f dB, LW %.3e Hz, %0d symbols a point",
           slipped_points, points.size(), snr_db, linewidth, symbols);
  check_checker(1'b1);
endtask
