// NCO register writes against the spread average, included in tb_mrd_top

localparam int unsigned NCO_WORDS_PER_BLOCK = words_per_block(PARALLEL);
localparam int unsigned NCO_FLAG_SPAN = 2 * LAT_NCO + NCO_WORDS_PER_BLOCK;
localparam real NCO_RESIDUAL = 6.0e-4;

// Flag model. A new frequency is an accepted estimate or a restart with
// MANUAL clear, or with MANUAL set a write that differs from the frequency
// last given. Its flag lands on the first block that starts after the word
// on the NCO input LAT_NCO cycles later.
bit nco_track = 1'b0;
logic signed [NCO_W-1:0] nco_given;
logic [NCO_FLAG_SPAN-1:0] nco_new_r;
longint nco_words;
int unsigned nco_flags = 0;
int unsigned nco_flag_errors = 0;

// RESID_FREQ readings and the frequency the test wrote last
int unsigned nco_reads = 0;
int unsigned nco_resid_errors = 0;
logic signed [NCO_W-1:0] nco_written = '0;

function automatic bit nco_test(string name);
  return name == "nco_rewrite";
endfunction

function automatic void setup_nco_test(string name);
  if (!nco_test(name)) return;
  dfts = plusarg_real("DFTS", NCO_RESIDUAL);
  plant.dfts = dfts;
  nco_track = 1'b1;
endfunction

function automatic longint nco_test_cycles(string name);
  if (!nco_test(name)) return 0;
  return 3 * (2 * longint'(FRAME_WORDS) + COMMIT_CYCLES) + 8 * longint'(FRAME_WORDS);
endfunction

// Called by the driver once a cycle, before the scoreboard takes the word at
// the carrier-recovery input. The design's flags are checked against the
// model, and the model's go to the scoreboard.
function automatic void nco_model_flags(inout mrd_side_t side);
  mrd_nco_cfg_t cfg;
  logic [BLOCKS_MAX-1:0] flag;
  bit new_freq;

  if (!nco_track) return;
  cfg = dut.nco_cfg;

  // Reset at the coming edge
  if (rst_hold != 0) begin
    nco_given = cfg.manual ? cfg.freq : '0;
    nco_new_r = '0;
    nco_words = 0;
    return;
  end

  // Flag of the word at the carrier-recovery input
  flag = '0;
  if (WORD_BLOCKS > 1) flag[1] = nco_new_r[2*LAT_NCO-1];
  else
    flag[0] = (nco_words % NCO_WORDS_PER_BLOCK == 0) &&
        (nco_new_r[NCO_FLAG_SPAN-1:2*LAT_NCO] != '0);
  if (side.freq_new != flag) begin
    nco_flag_errors++;
    if (nco_flag_errors <= 10)
      $display(
          "cycle %0d: freq_new %b at the carrier-recovery input, expected %b",
          cycle,
          side.freq_new,
          flag
      );
  end
  if (flag != '0) nco_flags++;
  side.freq_new = flag;

  // Event at the NCO input
  new_freq = 1'b0;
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
endtask
