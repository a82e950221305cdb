// NCO register writes against the spread average, included in tb_mrd_top

localparam int unsigned NCO_WORDS_PER_BLOCK = words_per_block(PARALLEL);
localparam int unsigned NCO_FLAG_SPAN = 2 * LAT_NCO + NCO_WORDS_PER_BLOCK;
localparam real NCO_RESIDUAL = 6.0e-4;
localparam int unsigned NCO_PAIRS = 8;

// Flag model. A new frequency is an accepted estimate or a restart with
// MANUAL clear, or with MANUAL set a write that differs from the frequency
// last given. Its flag lands on the first block that starts after the word
// on the NCO input LAT_NCO cycles later. Writes that land on one block and
// leave it at the frequency of the block before flag nothing. The flag
// carries the change of the rotation per block, a quarter of the change of
// the frequency, rounded, wrapped to 14 bits and marked far when it does not
// fit.
bit nco_track = 1'b0;
logic signed [NCO_W-1:0] nco_given;
logic [NCO_FLAG_SPAN-1:0] nco_new_r;
logic [NCO_FLAG_SPAN-1:0] nco_manual_r;
logic signed [NCO_W-1:0] nco_given_r[NCO_FLAG_SPAN];
logic signed [NCO_W-1:0] nco_block_freq;
longint nco_words;
int unsigned nco_flags = 0;
int unsigned nco_flag_errors = 0;
int unsigned nco_step_errors = 0;
int unsigned nco_far_flags = 0;

// Cycles of register writes at the NCO, while a test logs them, and of the
// last flag the model put at the carrier-recovery input
longint nco_flag_cycle = -1;
bit nco_log_writes = 1'b0;
longint nco_write_log[$];

// RESID_FREQ readings and the frequency the test wrote last
int unsigned nco_reads = 0;
int unsigned nco_resid_errors = 0;
logic signed [NCO_W-1:0] nco_written = '0;

function automatic bit nco_test(string name);
  return name == "nco_rewrite" || name == "nco_rewrite_pair";
endfunction

function automatic void setup_nco_test(string name);
  if (!nco_test(name)) return;
  dfts = plusarg_real("DFTS", NCO_RESIDUAL);
  plant.dfts = dfts;
  nco_track = 1'b1;
endfunction

function automatic longint nco_test_cycles(string name);
  longint span;
  if (!nco_test(name)) return 0;
  if (name == "nco_rewrite_pair") begin
    span = longint'(LATENCY) + 2 * ((longint'(16) * BLOCK_LEN + PARALLEL - 1) / PARALLEL) + 64;
    return 3 * (2 * longint'(FRAME_WORDS) + COMMIT_CYCLES + NCO_PAIRS * span) +
        8 * longint'(FRAME_WORDS);
  end
  return 3 * (2 * longint'(FRAME_WORDS) + COMMIT_CYCLES) + 8 * longint'(FRAME_WORDS);
endfunction

function automatic void nco_step_of(logic signed [NCO_W-1:0] freq_new,
                                    logic signed [NCO_W-1:0] freq_old,
                                    output logic signed [ANGLE_W-3:0] step, output bit far);
  longint change;
  change = (longint'(freq_new) - longint'(freq_old) + 2) >>> 2;
  far = change < -8192 || change > 8191;
  step = (ANGLE_W - 2)'(change);
endfunction

// Called by the driver once a cycle, before the scoreboard takes the word at
// the carrier-recovery input. The design's flags are checked against the
// model, and the model's go to the scoreboard.
function automatic void nco_model_flags(inout mrd_side_t side);
  mrd_nco_cfg_t cfg;
  logic [BLOCKS_MAX-1:0] flag;
  logic signed [NCO_W-1:0] freq_new, freq_old;
  logic signed [ANGLE_W-3:0] step, side_step;
  bit new_freq, forced, far;

  if (!nco_track) return;
  cfg = dut.nco_cfg;

  // Reset at the coming edge
  if (rst_hold != 0) begin
    nco_given = cfg.manual ? cfg.freq : '0;
    nco_new_r = '0;
    nco_manual_r = '0;
    foreach (nco_given_r[i]) nco_given_r[i] = nco_given;
    nco_block_freq = nco_given;
    nco_words = 0;
    return;
  end

  // Flag of the word at the carrier-recovery input. An estimate or a
  // restart flags its block whatever the frequency it gives.
  flag = '0;
  far = 1'b0;
  freq_new = nco_block_freq;
  freq_old = nco_block_freq;
  if (WORD_BLOCKS > 1) begin
    freq_new = nco_given_r[2*LAT_NCO-1];
    freq_old = nco_given_r[2*LAT_NCO];
    forced   = nco_new_r[2*LAT_NCO-1] && !nco_manual_r[2*LAT_NCO-1];
    flag[1]  = forced || freq_new != freq_old;
  end else if (nco_words % NCO_WORDS_PER_BLOCK == 0) begin
    freq_new = nco_given_r[2*LAT_NCO];
    freq_old = nco_block_freq;
    forced = (nco_new_r[NCO_FLAG_SPAN-1:2*LAT_NCO] & ~nco_manual_r[NCO_FLAG_SPAN-1:2*LAT_NCO]) != '0;
    flag[0] = forced || freq_new != freq_old;
    nco_block_freq = freq_new;
  end
  step = '0;
  if (flag != '0) nco_step_of(freq_new, freq_old, step, far);

  // The field goes through a variable of its own width, because Verilator
  // 5.052 prints a signed member of a packed struct with the bits above it
  side_step = side.freq_step;
  if (side.freq_new != flag) begin
    nco_flag_errors++;
    if (nco_flag_errors <= 10)
      $display(
          "cycle %0d: freq_new %b at the carrier-recovery input, expected %b",
          cycle,
          side.freq_new,
          flag
      );
  end else if (side_step != step || side.freq_far != far) begin
    nco_step_errors++;
    if (nco_step_errors <= 10)
      $display(
          "cycle %0d: freq_step %0d freq_far %b at the carrier-recovery input, expected %0d %b",
          cycle,
          side_step,
          side.freq_far,
          step,
          far
      );
  end
  if (flag != '0) begin
    nco_flags++;
    if (far) nco_far_flags++;
    nco_flag_cycle = cycle;
  end
  side.freq_new = flag;
  side.freq_step = step;
  side.freq_far = far;

  // Event at the NCO input
  new_freq = 1'b0;
  if (dut.nco_cfg_wr && nco_log_writes) nco_write_log.push_back(cycle);
  if (cfg.manual) begin
    new_freq = dut.nco_cfg_wr && cfg.freq != nco_given;
    if (dut.nco_cfg_wr) nco_given = cfg.freq;
  end else if (dut.restart) begin
    new_freq  = 1'b1;
    nco_given = '0;
  end else if (dut.fest_valid) begin
    new_freq  = 1'b1;
    nco_given = dut.fest_freq;
  end
  nco_new_r = {nco_new_r[NCO_FLAG_SPAN-2:0], new_freq};
  nco_manual_r = {nco_manual_r[NCO_FLAG_SPAN-2:0], cfg.manual};
  for (int i = NCO_FLAG_SPAN - 1; i > 0; i--) nco_given_r[i] = nco_given_r[i-1];
  nco_given_r[0] = nco_given;
  nco_words++;
endfunction

// RESID_FREQ read back to back for a span of cycles. The spread from head to
// tail of a block (63 symbols) follows from the residual the NCO leaves.
task automatic nco_poll_resid(string after, longint span);
  logic [31:0] value;
  real expected, tolerance;
  longint stop;
  int deadzone, reading[2];
  bit reported;

  deadzone  = int'(spread_setting[28:16]);
  expected  = (plant.dfts - real'(nco_written) / 16777216.0) * 65536.0 * 63.0;
  tolerance = 250.0 + 0.1 * ((expected < 0.0) ? -expected : expected);
  if ((expected > -real'(deadzone) - tolerance && expected < -real'(deadzone) + tolerance) ||
      (expected > real'(deadzone) - tolerance && expected < real'(deadzone) + tolerance)) begin
    fail($sformatf("%s: spread %.0f too near the deadzone to check", after, expected));
    return;
  end
  if (expected < real'(deadzone) && expected > -real'(deadzone)) expected = 0.0;

  reported = 1'b0;
  stop = cycle + span;
  while (cycle < stop) begin
    apb.read(ADDR_RESID_FREQ, value);
    reading[0] = signed_half(value[15:0]);
    reading[1] = signed_half(value[31:16]);
    nco_reads++;
    for (int p = 0; p < 2; p++) begin
      if (real'(reading[p]) - expected > tolerance || expected - real'(reading[p]) > tolerance) begin
        nco_resid_errors++;
        if (!reported)
          fail($sformatf(
               "%s: RESID_FREQ %s %0d at cycle %0d, expected %.0f within %.0f",
               after,
               (p == 1) ? "Y" : "X",
               reading[p],
               cycle,
               expected,
               tolerance
               ));
        reported = 1'b1;
      end
    end
  end
endtask

// NCO_CTRL.MANUAL set with NCO_FREQ = 0 and a residual offset, then writes
// that keep the frequency at AVG_LOG2 of 2 to 4, and one that changes it
task automatic test_nco_rewrite();
  logic [31:0] spread_base;
  longint fill, span;
  bit ok;

  if (!scoreboard_on) begin
    fail("the bit-exact scoreboard is not built into this testbench");
    return;
  end
  spread_base = SPREAD_DEFAULT & ~32'hF;
  spread_setting = spread_base | 32'd2;
  configure(format);
  start_and_lock(ok);
  if (!ok) return;

  for (int avg = 2; avg <= 4; avg++) begin
    if (avg != 2) begin
      spread_setting = spread_base | 32'(avg);
      apb.write(ADDR_SPREAD, spread_setting);
      run_symbols(2 * FRAME_LEN, 1'b1);
      wait_commit();
    end

    // The average refills in 2^AVG_LOG2 blocks, and we watch twice that
    // after the write has crossed the pipeline
    fill = ((longint'(1) << avg) * BLOCK_LEN + PARALLEL - 1) / PARALLEL;
    span = longint'(LATENCY) + 2 * fill + 16;
    run_symbols(4 * fill * PARALLEL, 1'b1);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, before the writes", avg), fill);

    apb.write(ADDR_NCO_CTRL, 32'h1);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, NCO_CTRL written again", avg), span);
    apb.write(ADDR_NCO_FREQ, 32'h0);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, NCO_FREQ written again", avg), span);
    apb.write(ADDR_NCO_FREQ, 32'h0000_2752, 4'h0);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, NCO_FREQ written with PSTRB 0", avg), span);
    apb.write(ADDR_NCO_CTRL, 32'h0);
    apb.write(ADDR_NCO_CTRL, 32'h1);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, MANUAL cleared and set again", avg), span);
  end

  // A write that takes out the residual flags one block, and the spread
  // falls under the deadzone
  nco_written = NCO_W'($rtoi(dfts * 16777216.0 + 0.5));
  apb.write(ADDR_NCO_FREQ, 32'(nco_written));
  run_symbols(span * PARALLEL, 1'b1);
  nco_poll_resid("NCO_FREQ changed", span);

  fec.disarm();
  check_checker(1'b1);
  check_ber(0.5, 1'b0);
  expect_quiet_counters(1'b0);
  $display("%0d RESID_FREQ reads, %0d off, %0d flagged blocks, %0d flag mismatches", nco_reads,
           nco_resid_errors, nco_flags, nco_flag_errors);
  if (nco_flag_errors != 0)
    fail($sformatf("%0d words with a new-frequency flag other than the model's", nco_flag_errors));
  if (nco_flags != 1)
    fail($sformatf("%0d flagged blocks in the model, expected the one of the change", nco_flags));
  nco_check_steps();
endtask

function automatic void nco_check_steps();
  $display("%0d flagged blocks, %0d far, %0d step mismatches", nco_flags, nco_far_flags,
           nco_step_errors);
  if (nco_step_errors != 0)
    fail($sformatf(
         "%0d flagged words with freq_step or freq_far other than the model's", nco_step_errors));
endfunction

// Cycles from the call of an APB write to the word where the model sees it
// at the NCO, measured with a write of the frequency in force
task automatic nco_write_delay(output int delay, output bit ok);
  longint start;
  start = cycle;
  nco_write_log.delete();
  nco_log_writes = 1'b1;
  apb.write(ADDR_NCO_FREQ, 32'(nco_written));
  wait_cycles(2 * LAT_NCO);
  nco_log_writes = 1'b0;
  ok = nco_write_log.size() == 1;
  delay = ok ? int'(nco_write_log[0] - start) : 0;
  if (!ok)
    fail($sformatf("%0d NCO configuration writes seen for one NCO_FREQ write", nco_write_log.size()
         ));
endtask

// Writes of NCO_FREQ from a planned call on, and the cycles where the
// model sees them at the NCO
task automatic nco_write_at(longint call, logic signed [NCO_W-1:0] values[$],
                            output longint seen[$]);
  if (call > cycle) wait_cycles(call - cycle);
  if (call != cycle) fail($sformatf("write planned for cycle %0d called in %0d", call, cycle));
  nco_write_log.delete();
  nco_log_writes = 1'b1;
  foreach (values[i]) apb.write(ADDR_NCO_FREQ, 32'(values[i]));
  wait_cycles(2 * LAT_NCO);
  nco_log_writes = 1'b0;
  seen = nco_write_log;
  if (seen.size() != values.size())
    fail($sformatf(
         "%0d NCO configuration writes seen for %0d NCO_FREQ writes", seen.size(), values.size()));
endtask

// Word count of the model at a cycle to come
function automatic longint nco_word_at(longint at);
  return nco_words - 1 + (at - cycle);
endfunction

function automatic bit nco_block_start(longint at);
  return nco_word_at(at) % NCO_WORDS_PER_BLOCK == 0;
endfunction

// The block start at the carrier-recovery input that takes a write seen at
// the NCO in cycle at
function automatic longint nco_flag_block(longint at);
  longint start;
  if (WORD_BLOCKS > 1) return at + 2 * LAT_NCO;
  start = at + 2 * LAT_NCO + 1;
  while (!nco_block_start(start)) start++;
  return start;
endfunction

// NCO_FREQ written with a small new value and then at once back to the
// value in force, for eight pairs at AVG_LOG2 of 2 to 4. The first write
// is placed at the first word that a block start takes, so below 32
// symbols per clock both take the same block start and nothing is flagged.
// At 32 a block start takes two words and the writes come two cycles
// apart, so there each write flags a block of its own.
task automatic test_nco_rewrite_pair();
  localparam logic signed [NCO_W-1:0] PairFreq = NCO_W'(24'h000100);
  logic [31:0] spread_base;
  longint fill, span, call, first, second;
  longint seen[$];
  logic signed [NCO_W-1:0] values[$];
  int unsigned flags_before, shared_pairs, split_pairs, reads_before, off_before;
  int delay;
  bit shared, ok;

  if (!scoreboard_on) begin
    fail("the bit-exact scoreboard is not built into this testbench");
    return;
  end
  spread_base = SPREAD_DEFAULT & ~32'hF;
  spread_setting = spread_base | 32'd2;
  configure(format);
  start_and_lock(ok);
  if (!ok) return;
  nco_write_delay(delay, ok);
  if (!ok) return;
  $display("cycle %0d: a write reaches the NCO %0d cycles after its call", cycle, delay);

  shared_pairs = 0;
  split_pairs  = 0;
  for (int avg = 2; avg <= 4; avg++) begin
    if (avg != 2) begin
      spread_setting = spread_base | 32'(avg);
      apb.write(ADDR_SPREAD, spread_setting);
      run_symbols(2 * FRAME_LEN, 1'b1);
      wait_commit();
    end
    fill = ((longint'(1) << avg) * BLOCK_LEN + PARALLEL - 1) / PARALLEL;
    span = longint'(LATENCY) + 2 * fill + 16;
    run_symbols(4 * fill * PARALLEL, 1'b1);
    nco_poll_resid($sformatf("AVG_LOG2 %0d, before the pairs", avg), fill);
    reads_before = nco_reads;
    off_before   = nco_resid_errors;

    for (int pair = 0; pair < int'(NCO_PAIRS); pair++) begin
      // First write on the first word of a block start's window
      call = cycle + 1;
      while (!nco_block_start(call + delay + 2 * LAT_NCO + NCO_WORDS_PER_BLOCK)) call++;
      flags_before = nco_flags;
      values.delete();
      values.push_back(PairFreq);
      values.push_back(nco_written);
      nco_write_at(call, values, seen);
      if (seen.size() != 2) return;
      first  = seen[0];
      second = seen[1];
      shared = nco_flag_block(first) == nco_flag_block(second);
      if (first != call + delay || second != first + 2)
        fail($sformatf(
             "pair %0d: writes at the NCO in cycles %0d and %0d, planned %0d and %0d",
             pair,
             first,
             second,
             call + delay,
             call + delay + 2
             ));
      if (shared != (WORD_BLOCKS == 1 && NCO_WORDS_PER_BLOCK >= 4))
        fail($sformatf("pair %0d: writes %sfor one block start", pair, shared ? "" : "not "));
      if (shared) begin
        shared_pairs++;
        nco_poll_resid($sformatf("AVG_LOG2 %0d, pair %0d", avg, pair), span - 2 * LAT_NCO);
      end else begin
        split_pairs++;
        run_symbols((span - 2 * LAT_NCO) * PARALLEL, 1'b1);
      end
      if (nco_flags - flags_before != (shared ? 0 : 2))
        fail($sformatf(
             "pair %0d: %0d flagged blocks in the model, expected %0d",
             pair,
             nco_flags - flags_before,
             shared ? 0 : 2
             ));
    end
    $display("AVG_LOG2 %0d: %0d RESID_FREQ reads after the pairs, %0d readings off", avg,
             nco_reads - reads_before, nco_resid_errors - off_before);
  end

  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fec.disarm();
  check_checker(1'b1);
  check_ber(0.5, 1'b0);
  expect_quiet_counters(1'b0);
  $display("%0d pairs on one block start, %0d on two", shared_pairs, split_pairs);
  $display("%0d RESID_FREQ reads, %0d off, %0d flagged blocks, %0d flag mismatches", nco_reads,
           nco_resid_errors, nco_flags, nco_flag_errors);
  if (nco_flag_errors != 0)
    fail($sformatf("%0d words with a new-frequency flag other than the model's", nco_flag_errors));
  nco_check_steps();
  if (shared_pairs + split_pairs != 3 * NCO_PAIRS) fail("pairs missing");
endtask
