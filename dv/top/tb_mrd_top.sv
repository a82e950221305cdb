// Mardin-CR top-level testbench
// Cycle and symbol counts are longint, and the package constants they meet are 32 bits wide.
// verilator lint_off WIDTHEXPAND
module tb_mrd_top;
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_plant_pkg::*;
  import mrd_fec_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam int unsigned SLOT_W = $clog2(PARALLEL);
  localparam int unsigned LATENCY = lat_total(PARALLEL);
  // L of the interface table, the one the ports are checked against
  localparam int unsigned SPEC_LATENCY = (PARALLEL == 16) ? 61 : (PARALLEL == 32) ? 59 : 58;
  localparam int unsigned FRAME_WORDS = FRAME_LEN / PARALLEL;
  localparam int unsigned WORD_BLOCKS = blocks_per_word(PARALLEL);
  localparam int unsigned ACQUIRE_FRAMES = 24;
  localparam int unsigned LOCK_FRAMES = 96;
  localparam int unsigned POLL_CYCLES = 32;
  localparam longint DEFAULT_SYMBOLS = 262144;
  // A commit waits for a frame boundary, then its marker crosses the pipeline
  localparam longint COMMIT_CYCLES = 4 * FRAME_WORDS + 2 * LATENCY;

  // Register values
  localparam logic [31:0] FE_CTRL_OFF = 32'h0000_CC00;
  localparam logic [31:0] EQ_CTRL_FROZEN = 32'h0000_FA01;
  localparam logic [31:0] TED_CTRL_MANUAL = 32'h00C6_0001;
  localparam logic [31:0] SBPS_DEFAULT = 32'h0000_0026;
  localparam logic [31:0] SPREAD_DEFAULT = 32'h0413_0239;
  localparam logic [31:0] FEST_DEFAULT = 32'h0064_0002;
  localparam logic [31:0] FE_CTRL_DEFAULT = 32'h0000_CC07;
  localparam logic [31:0] EQ_CTRL_DEFAULT = 32'h0000_F600;
  localparam logic [31:0] TED_CTRL_DEFAULT = 32'h00C6_0000;
  localparam logic [31:0] EVM_LEN_DEFAULT = 32'h0000_0010;
  localparam logic [31:0] TAP_ONE = 32'h0004_0000;

  // STATUS fields
  localparam int unsigned STATUS_LOCK = 0;
  localparam int unsigned STATUS_FRAME_LOCK = 1;
  localparam int unsigned STATUS_FRAMED_X = 2;
  localparam int unsigned STATUS_FRAMED_Y = 3;
  localparam int unsigned STATUS_SWAP = 4;
  localparam int unsigned STATUS_COMMIT_BUSY = 6;
  localparam int unsigned STATUS_FORMAT_PENDING = 7;
  localparam int unsigned STATUS_FORMAT = 8;

  // ACTION bits
  localparam logic [31:0] ACTION_COUNTER_CLEAR = 32'h2;
  localparam logic [31:0] ACTION_TAP_LOAD = 32'h4;

  // Clock and ports
  logic clk;
  logic rst_n;
  logic preset_n;
  logic adc_valid;
  logic [ADC_W*PARALLEL-1:0] adc_xi, adc_xq, adc_yi, adc_yq;
  logic dec_valid;
  logic [8*PARALLEL-1:0] dec_data;
  logic [PARALLEL-1:0] dec_pilot;
  logic dec_sof;
  logic [SLOT_W-1:0] dec_sof_slot;
  logic [7:0] pi_code;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic pready, pslverr;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_top #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_preset_n    (preset_n),
      .i_adc_valid   (adc_valid),
      .i_adc_xi      (adc_xi),
      .i_adc_xq      (adc_xq),
      .i_adc_yi      (adc_yi),
      .i_adc_yq      (adc_yq),
      .o_dec_valid   (dec_valid),
      .o_dec_data    (dec_data),
      .o_dec_pilot   (dec_pilot),
      .o_dec_sof     (dec_sof),
      .o_dec_sof_slot(dec_sof_slot),
      .o_pi_code     (pi_code),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq)
  );

  mrd_apb_host apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // Output assertions, from the end of the first reset on
  bit out_of_reset = 1'b0;

  function automatic bit pilot_nibbles_zero(logic [PARALLEL-1:0] pilot,
                                            logic [8*PARALLEL-1:0] data);
    for (int k = 0; k < PARALLEL; k++) if (pilot[k] && data[8*k+:8] != 8'h00) return 1'b0;
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (!out_of_reset) dec_valid |-> pilot_nibbles_zero(
      dec_pilot, dec_data
  ))
  else $error("pilot slot with a nonzero nibble");

  assert property (@(posedge clk) disable iff (!out_of_reset) dec_valid && dec_sof |-> dec_pilot[dec_sof_slot])
  else $error("o_dec_sof_slot is not a pilot slot");

  assert property (@(posedge clk) disable iff (!out_of_reset) pslverr && psel && penable |-> pready)
  else $error("PSLVERR without PREADY");

  assert property (@(posedge clk) !preset_n && psel && penable |-> !pready)
  else $error("PREADY while i_preset_n is asserted");

  // Settings
  string test_name;
  longint unsigned seed;
  real dfts, drift, linewidth, snr_db, isi, skew;
  int format_arg;
  mrd_format_e format;
  longint symbols;
  int unsigned reset_cycles;
  int xy_offset;
  int unsigned start_pos;
  bit acquire;
  bit fe_estimators;
  bit scoreboard_on;
  int unsigned jump_count;
  logic [31:0] sbps_setting;
  logic [31:0] fest_setting;
  logic [31:0] spread_setting;
  longint watchdog_limit;
  int unsigned sweep_steps;
  bit sweep_gaps;
  real model_ber;

  typedef struct packed {
    logic [31:0] sbps;
    logic [31:0] spread;
    logic [31:0] mode;
  } setting_t;

  typedef mrd_fec_checker#(PARALLEL) checker_t;
  localparam int LAG_SPAN = checker_t::LAG_SPAN;

  mrd_plant plant;
`ifdef MRD_TOP_SCOREBOARD
  mrd_top_scoreboard #(.PARALLEL(PARALLEL)) scoreboard;
`endif
  mrd_rng pattern_rng;
  checker_t fec;

  // Stimulus state, changed by the test process and applied by the driver
  longint cycle;
  int unsigned rst_hold;
  int unsigned preset_hold;
  int unsigned gap_hold;
  bit traffic;
  real valid_probability;
  event tick;

  // Result bookkeeping
  int unsigned failures = 0;
  string first_failure = "";

  function automatic void fail(string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("cycle %0d: FAIL %s", cycle, reason);
  endfunction

  // Driver and monitor, one word a cycle at the falling edge
  initial begin
    cycle = -1;
    rst_hold = 0;
    preset_hold = 0;
    gap_hold = 0;
    traffic = 1'b0;
    valid_probability = 1.0;
    rst_n = 1'b0;
    preset_n = 1'b0;
    adc_valid = 1'b0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    forever begin
      @(negedge clk);
      drive_word();
    end
  end

  task automatic drive_word();
    logic signed [7:0] xi, xq, yi, yq;
    mrd_tx_tag_t tag_x, tag_y;
    bit valid;

    cycle++;
    if (fec != null)
      fec.check_word(cycle, dec_valid, dec_data, dec_pilot, dec_sof, int'(dec_sof_slot));
`ifdef MRD_TOP_SCOREBOARD
    // Resets as the DUT sees them at the coming rising edge, which takes this word.
    // A test may give the model its own commit timeline in place of the design's.
    if (scoreboard != null) begin
      mrd_side_t side;
      mrd_cr_cfg_t [WORD_BLOCKS-1:0] blk_cfg;
      mrd_cr_cfg_t cfg;
      side = dut.cr_in_side;
      blk_cfg = dut.cr_blk_cfg;
      cfg = dut.cr_cfg;
      preset_model_settings(side, blk_cfg, cfg);
      nco_model_flags(side);
      scoreboard.sample(rst_hold == 0, preset_hold == 0, side, dut.cr_in_x, dut.cr_in_y, blk_cfg,
                        cfg, dut.cr_restart, dec_valid, dec_data, dec_pilot, dec_sof, dec_sof_slot);
    end
`endif

    rst_n = (rst_hold == 0);
    if (rst_hold > 0) rst_hold--;
    preset_n = (preset_hold == 0);
    if (preset_hold > 0) preset_hold--;

    valid = traffic && gap_hold == 0;
    if (gap_hold > 0) gap_hold--;
    if (valid && valid_probability < 1.0) valid = pattern_rng.uniform() < valid_probability;
    valid = gaps_valid(valid);
    valid = runs_valid(valid);

    if (plant != null) begin
      for (int k = 0; k < PARALLEL; k++) begin
        plant.next(int'(pi_code), xi, xq, yi, yq, tag_x, tag_y);
        adc_xi[8*k+:8] = xi;
        adc_xq[8*k+:8] = xq;
        adc_yi[8*k+:8] = yi;
        adc_yq[8*k+:8] = yq;
        fec.record_tag(cycle, k, tag_x, tag_y);
      end
      fec.record_word(cycle, valid, !rst_n);
      gaps_scramble(valid);
      runs_scramble(valid);
    end
    adc_valid = valid;
    ->tick;
  endtask

  // Watchdog
  initial begin
    forever begin
      @(tick);
      if (watchdog_limit > 0 && cycle > watchdog_limit) begin
        $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
        $finish;
      end
    end
  end

  // ---------------------------------------------------------------- helpers

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(tick);
  endtask

  task automatic read_status(output logic [31:0] status);
    apb.read(ADDR_STATUS, status);
  endtask

  function automatic int signed_half(logic [15:0] value);
    return (value[15] ? -65536 : 0) + int'(value);
  endfunction

  // Poll STATUS until (STATUS & mask) == value
  task automatic wait_status(logic [31:0] mask, logic [31:0] value, longint limit, string what,
                             output bit ok);
    logic [31:0] status;
    longint start;
    start = cycle;
    ok = 1'b0;
    while (cycle - start < limit) begin
      read_status(status);
      if ((status & mask) == value) begin
        ok = 1'b1;
        $display("cycle %0d: %s (STATUS 0x%08h)", cycle, what, status);
        return;
      end
      wait_cycles(POLL_CYCLES);
    end
    fail($sformatf("%s not reached within %0d cycles (STATUS 0x%08h)", what, limit, status));
  endtask

  task automatic wait_frame_lock(output bit ok);
    wait_status(32'h1 << STATUS_FRAME_LOCK, 32'h1 << STATUS_FRAME_LOCK,
                longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "frame lock", ok);
  endtask

  task automatic wait_commit();
    bit ok;
    wait_status(32'h1 << STATUS_COMMIT_BUSY, 32'h0, COMMIT_CYCLES, "commit done", ok);
    if (!ok) $display("cycle %0d: commit still busy", cycle);
  endtask

  // Run for a number of symbols per polarization, polling STATUS
  task automatic run_symbols(longint count, bit expect_frame_lock);
    logic [31:0] status;
    longint stop;
    bit reported;
    stop = cycle + (count + PARALLEL - 1) / PARALLEL;
    reported = 1'b0;
    while (cycle < stop) begin
      read_status(status);
      if (expect_frame_lock && !status[STATUS_FRAME_LOCK] && !reported) begin
        fail($sformatf("frame lock lost (STATUS 0x%08h)", status));
        reported = 1'b1;
      end
      wait_cycles(POLL_CYCLES);
    end
  endtask

  // Run until the decisions of an ADC symbol index have left the block
  task automatic run_past(longint symbol, bit expect_frame_lock);
    longint now;
    now = (cycle - longint'(LATENCY) - 1) * PARALLEL;
    if (symbol > now) run_symbols(symbol - now, expect_frame_lock);
  endtask

  task automatic configure(mrd_format_e target);
    bit ok;
    apb.write(ADDR_NCO_CTRL, (fest_setting != 0) ? 32'h0 : 32'h1);
    apb.write(ADDR_NCO_FREQ, 32'h0);
    if (fest_setting != 0) apb.write(ADDR_FEST, fest_setting);
    apb.write(ADDR_FE_CTRL, fe_estimators ? FE_CTRL_DEFAULT : FE_CTRL_OFF);
    apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN);
    apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL);
    if (sbps_setting != SBPS_DEFAULT) apb.write(ADDR_SBPS, sbps_setting);
    if (spread_setting != SPREAD_DEFAULT) apb.write(ADDR_SPREAD, spread_setting);
    apb.write(ADDR_MODE, 32'(target));
    wait_status(32'h1 << STATUS_FORMAT | 32'h1 << STATUS_COMMIT_BUSY, 32'(target) << STATUS_FORMAT,
                COMMIT_CYCLES, "format committed", ok);
    if (ok && acquire) apb.write(ADDR_CTRL, 32'h1);
  endtask

  task automatic start_and_lock(output bit ok);
    traffic = 1'b1;
    wait_frame_lock(ok);
    if (ok) fec.arm(1'b1, 1'b0);
  endtask

  task automatic read_counters(output int unsigned slips_x, output int unsigned slips_y,
                               output int unsigned pilot_err, output int unsigned lol);
    logic [31:0] value;
    apb.read(ADDR_SLIPS, value);
    slips_x = value[15:0];
    slips_y = value[31:16];
    apb.read(ADDR_PILOT_ERR, value);
    pilot_err = value[15:0] + value[31:16];
    apb.read(ADDR_LOL_COUNT, value);
    lol = value[15:0];
  endtask

  task automatic expect_quiet_counters(bit pilot_errors_allowed);
    int unsigned slips_x, slips_y, pilot_err, lol;
    read_counters(slips_x, slips_y, pilot_err, lol);
    if (slips_x != 0 || slips_y != 0)
      fail($sformatf("SLIPS %0d/%0d, expected none", slips_x, slips_y));
    if (lol != 0) fail($sformatf("LOL_COUNT %0d, expected 0", lol));
    if (!pilot_errors_allowed && pilot_err != 0)
      fail($sformatf("PILOT_ERR %0d, expected 0", pilot_err));
  endtask

  // Expected errors are negligible when even a 1 dB penalty gives under 0.01 errors
  function automatic bit error_free_expected();
    return awgn_ber(format == FMT_16QAM, snr_db - 1.0) * real'(fec.compared_bits) < 0.01;
  endfunction

  // Measured BER against the AWGN formula, with a penalty allowance and 4 sigma of counting noise.
  // With +MODEL_BER the upper bound is instead the floating-point model's BER at 0.2 dB less SNR
  // on the same plant, for plants whose impairments cost more than the penalty allowance.
  function automatic void check_ber(real penalty_db, bit check_lower);
    real measured, theory, upper, lower, bits;
    string source;
    bits = real'(fec.compared_bits);
    if (bits == 0.0) return;
    measured = real'(fec.bit_errors) / bits;
    theory = awgn_ber(format == FMT_16QAM, snr_db);
    upper = awgn_ber(format == FMT_16QAM, snr_db - penalty_db);
    upper += 4.0 * $sqrt(upper / bits);
    lower  = 0.9 * theory - 4.0 * $sqrt(theory / bits);
    source = "";
    if (model_ber > 0.0) begin
      upper  = model_ber + 4.0 * $sqrt(model_ber / bits);
      source = ", upper from the model";
    end
    $display("BER %.3e over %0d bits, AWGN %.3e at %.2f dB, bounds [%.3e, %.3e]%s", measured,
             fec.compared_bits, theory, snr_db, check_lower ? lower : 0.0, upper, source);
    if (snr_db >= 150.0 || error_free_expected()) begin
      if (fec.bit_errors != 0) fail($sformatf("%0d bit errors, expected none", fec.bit_errors));
    end else begin
      if (measured > upper) fail($sformatf("BER %.3e above %.3e", measured, upper));
      if (check_lower && measured < lower) fail($sformatf("BER %.3e below %.3e", measured, lower));
    end
  endfunction

  function automatic void check_checker(bit framed);
    if (fec.valid_errors != 0) fail($sformatf("%0d o_dec_valid errors", fec.valid_errors));
    if (framed && fec.sof_errors != 0) fail($sformatf("%0d o_dec_sof errors", fec.sof_errors));
    if (!framed && fec.sof_errors != 0)
      fail($sformatf("%0d frame marks without frame lock", fec.sof_errors));
    if (fec.pilot_errors != 0) fail($sformatf("%0d pilot slot errors", fec.pilot_errors));
    if (fec.shift_events != 0)
      fail($sformatf("%0d lost or duplicated symbol events", fec.shift_events));
    if (fec.unforced_onsets != 0)
      fail($sformatf("%0d unforced quadrant slips", fec.unforced_onsets));
  endfunction

  // ---------------------------------------------------------------- tests

  // Spread of the newest blocks, for the log
  task automatic report_spread();
    logic [31:0] value;
    string text;
    text = "";
    for (int i = 0; i < 8; i++) begin
      apb.read(ADDR_RESID_FREQ, value);
      text = {text, $sformatf(" %0d/%0d", signed_half(value[15:0]), signed_half(value[31:16]))};
      wait_cycles(7);
    end
    $display("cycle %0d: RESID_FREQ X/Y%s", cycle, text);
  endtask

  // The estimate in force against the plant offset now, within one FFT bin
  task automatic check_fest_estimate();
    logic [31:0] value;
    real estimate, bin;
    apb.read(ADDR_FREQ_EST, value);
    estimate = real'($signed(value[23:0])) / 16777216.0;
    bin = 1.0 / (4.0 * real'(256 << fest_setting[1:0]));
    $display("FREQ_EST %.6e turns per symbol, dfTs %.6e, FLOOR %0d", estimate, plant.dfts,
             value[31]);
    if (value[31]) fail("FREQ_EST.FLOOR set");
    if (value[30:24] != 0) fail($sformatf("FREQ_EST unlisted bits 0x%02h", value[30:24]));
    if (estimate - plant.dfts > bin || plant.dfts - estimate > bin)
      fail($sformatf("FREQ_EST %.6e more than one bin from dfTs %.6e", estimate, plant.dfts));
  endtask

  // Framed traffic with a BER check: clean, noisy, ber, dfts
  task automatic test_traffic(real penalty_db, bit check_lower);
    bit ok;
    longint spread_full;
    configure(format);
    traffic = 1'b1;
    spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
    wait_frame_lock(ok);
    if (!ok) return;

    // The spread stays zero until its average is full, and only about three 16QAM blocks in four
    // carry a spread sample, so counting waits twice the average length from the start of traffic.
    run_past(spread_full, 1'b1);
    fec.arm(1'b1, 1'b0);
    run_symbols(symbols / 2, 1'b1);
    report_spread();
    run_symbols(symbols - symbols / 2, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    check_ber(penalty_db, check_lower);
    expect_quiet_counters(!error_free_expected());
    if (fest_setting != 0) check_fest_estimate();
  endtask

  // Content lag of the decisions since the last clear of the lag counts
  function automatic void check_content_lag(string label, real min_ratio = 0.99);
    longint best_total, best_match;
    real ratio, best_ratio;
    int best;
    best = -1;
    best_ratio = -1.0;
    for (int d = 0; d < $size(fec.lag_match); d++) begin
      ratio = (fec.lag_total[d] == 0) ? 0.0 : real'(fec.lag_match[d]) / real'(fec.lag_total[d]);
      if (ratio > best_ratio) begin
        best_ratio = ratio;
        best = d;
      end
    end
    best_total = fec.lag_total[LAG_SPAN];
    best_match = fec.lag_match[LAG_SPAN];
    $display("%s: best lag %0d, %0d of %0d at L", label, int'(SPEC_LATENCY) + best - LAG_SPAN,
             best_match, best_total);
    if (best != LAG_SPAN || best_total == 0 || best_ratio < min_ratio)
      fail($sformatf(
           "%s: content latency %0d (match %.4f), expected %0d",
           label,
           int'(SPEC_LATENCY) + best - LAG_SPAN,
           best_ratio,
           SPEC_LATENCY
           ));
    for (int d = 0; d < $size(fec.lag_match); d++) begin
      ratio = (fec.lag_total[d] == 0) ? 0.0 : real'(fec.lag_match[d]) / real'(fec.lag_total[d]);
      if (d != LAG_SPAN && ratio > 0.6)
        fail($sformatf(
             "%s: lag %0d also matches (%.3f)", label, int'(SPEC_LATENCY) + d - LAG_SPAN, ratio));
    end
  endfunction

  function automatic void clear_content_lag();
    foreach (fec.lag_match[d]) begin
      fec.lag_match[d] = 0;
      fec.lag_total[d] = 0;
    end
  endfunction

  // Latency by the valid pattern and by the symbol content, under many settings
  task automatic test_latency();
    setting_t settings[$];
    logic [31:0] build;
    bit ok;
    int table_latency;

    // BUILD against the latency table
    table_latency = int'(SPEC_LATENCY);
    apb.read(ADDR_BUILD, build);
    if (build !== (32'(PARALLEL) | 32'(table_latency) << 8))
      fail($sformatf("BUILD 0x%08h, expected PARALLEL %0d and L %0d", build, PARALLEL, table_latency
           ));
    if (LATENCY != table_latency)
      fail($sformatf("lat_total %0d, table %0d", LATENCY, table_latency));

    settings.push_back('{SBPS_DEFAULT, SPREAD_DEFAULT, 32'(format)});
    settings.push_back('{32'h04, SPREAD_DEFAULT, 32'(format)});
    settings.push_back('{32'h27, SPREAD_DEFAULT, 32'(format)});
    settings.push_back('{32'h15, 32'h0000_0010, 32'(format)});
    settings.push_back('{32'h26, 32'h1FFF_0449, 32'(format)});
    settings.push_back('{32'h06, 32'h0000_0134, 32'(format) | 32'h10});
    settings.push_back('{SBPS_DEFAULT, SPREAD_DEFAULT, 32'(format)});

    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    fec.lag_scan = 1'b1;
    foreach (settings[i]) begin
      apb.write(ADDR_SBPS, settings[i].sbps);
      apb.write(ADDR_SPREAD, settings[i].spread);
      apb.write(ADDR_MODE, settings[i].mode);
      wait_cycles(FRAME_WORDS);
      wait_commit();
      run_symbols(FRAME_LEN, 1'b1);
      clear_content_lag();
      run_symbols(FRAME_LEN, 1'b1);
      check_content_lag($sformatf(
                        "setting %0d (SBPS 0x%08h SPREAD 0x%08h MODE 0x%08h)",
                        i,
                        settings[i].sbps,
                        settings[i].spread,
                        settings[i].mode
                        ));
    end
    fec.lag_scan = 1'b0;
    if (fec.shift_total == 0) fail("no symbol-shift windows were evaluated");

    // Random valid pattern: o_dec_valid must follow at L
    valid_probability = 0.85;
    run_symbols(4 * FRAME_LEN, 1'b1);
    valid_probability = 1.0;
    run_symbols(2 * FRAME_LEN, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  endtask

  // Forced quadrant slips at every pilot position
  task automatic test_slip_sweep();
    longint first_frame, at, last_end;
    int unsigned slips_x, slips_y, pilot_err, lol;
    logic [31:0] irq_status;
    int position;
    int unsigned done;
    bit ok;

    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(FRAME_LEN, 1'b1);

    first_frame = plant.frame_after(0, (cycle + 8) * PARALLEL);
    for (int i = 0; i < int'(jump_count); i++) begin
      position = i % FRAME_BLOCKS;
      // One spare frame at each wrap keeps the windows apart
      at = plant.adc_index(0, first_frame + 2 * i + i / FRAME_BLOCKS, position * BLOCK_LEN);
      plant.add_jump(at, (i % 2 == 0) ? 1 : -1);
      fec.add_window(at, at + 2 * FRAME_LEN);
      last_end = at + 2 * FRAME_LEN;
    end
    $display("%0d jumps from ADC symbol %0d, pilot positions 0 to %0d", jump_count, plant.adc_index(
             0, first_frame, 0), (jump_count > FRAME_BLOCKS) ? FRAME_BLOCKS - 1 : jump_count - 1);
    run_past(last_end + FRAME_LEN, 1'b1);
    fec.disarm();

    done = 0;
    foreach (fec.windows[i]) begin
      if (fec.windows[i].onsets > 2)
        fail($sformatf(
             "jump %0d at pilot %0d (ADC symbol %0d): %0d rotations for one jump",
             i,
             i % FRAME_BLOCKS,
             fec.windows[i].first,
             fec.windows[i].onsets
             ));
      if (fec.windows[i].onset != 2'b11 || fec.windows[i].restore != 2'b11)
        fail($sformatf(
             "jump %0d at pilot %0d (ADC symbol %0d): rotation seen %b, restored %b",
             i,
             i % FRAME_BLOCKS,
             fec.windows[i].first,
             fec.windows[i].onset,
             fec.windows[i].restore
             ));
      else done++;
    end
    $display("%0d of %0d jumps rotated the data and were restored within two frames", done,
             jump_count);
    check_checker(1'b1);
    if (fec.rotation_of(0) != 0 || fec.rotation_of(1) != 0)
      fail("decisions still rotated at the end");
    check_ber(1.0, 1'b0);

    read_counters(slips_x, slips_y, pilot_err, lol);
    if (slips_x != jump_count || slips_y != jump_count)
      fail($sformatf("SLIPS %0d/%0d, expected %0d", slips_x, slips_y, jump_count));
    if (lol != 0) fail($sformatf("LOL_COUNT %0d", lol));
    if (error_free_expected() && pilot_err != 0)
      fail($sformatf("PILOT_ERR %0d, expected 0 (confirmed runs are not errors)", pilot_err));
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_SLIP_X] || !irq_status[IRQ_SLIP_Y])
      fail($sformatf("IRQ_STATUS 0x%02h without SLIP_X and SLIP_Y", irq_status));
  endtask

  // QPSK to 16QAM and back under traffic, announced three frames ahead
  task automatic test_format_change();
    mrd_format_e target;
    longint announce, switch_at;
    logic [31:0] status, irq_status;
    bit ok;

    format = FMT_QPSK;
    configure(FMT_QPSK);
    start_and_lock(ok);
    if (!ok) return;
    apb.write(ADDR_IRQ_STATUS, 32'hFF);
    run_symbols(2 * FRAME_LEN, 1'b1);

    for (int step = 0; step < 2; step++) begin
      target = (step == 0) ? FMT_16QAM : FMT_QPSK;
      apb.write(ADDR_MODE, 32'(target));
      read_status(status);
      if (!status[STATUS_FORMAT_PENDING] || status[STATUS_FORMAT] != (target == FMT_QPSK))
        fail($sformatf("STATUS 0x%08h after writing MODE.FORMAT %0d", status, target));
      announce = longint'(plant.tx[0].request_format(target));
      if (longint'(plant.tx[1].request_format(target)) != announce)
        fail("polarizations announce in different frames");
      switch_at = plant.adc_index(0, announce + ANNOUNCE_LEAD, 0);
      // The processing block that straddles the switch keeps the old settings
      fec.add_window(switch_at - BLOCK_LEN, switch_at + BLOCK_LEN);
      $display("cycle %0d: format %0d announced in frame %0d, switch at ADC symbol %0d", cycle,
               target, announce, switch_at);
      run_past(switch_at, 1'b1);
      read_status(status);
      if (status[STATUS_FORMAT] != target || status[STATUS_FORMAT_PENDING])
        fail($sformatf("STATUS 0x%08h after the announced boundary", status));
      run_symbols(3 * FRAME_LEN, 1'b1);
    end
    fec.disarm();
    check_checker(1'b1);
    if (fec.bit_errors != 0 || fec.onsets != 0)
      fail($sformatf(
           "%0d bit errors, %0d rotations across the format changes", fec.bit_errors, fec.onsets));
    $display("%0d bit errors in the blocks that straddle a switch", fec.window_bit_errors);
    expect_quiet_counters(1'b0);
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_FORMAT])
      fail($sformatf("IRQ_STATUS 0x%02h without FORMAT_CHANGE", irq_status));
    if (irq_status[IRQ_LOSS]) fail($sformatf("IRQ_STATUS 0x%02h with LOSS_OF_LOCK", irq_status));
  endtask

  // Swapped polarizations or an X to Y offset: framed outputs without frame lock
  task automatic test_pol_status(bit swapped, int offset);
    logic [31:0] status, expect_bits, mask;
    bit ok;
    configure(format);
    traffic = 1'b1;
    mask = 32'h1 << STATUS_FRAMED_X | 32'h1 << STATUS_FRAMED_Y;
    wait_status(mask, mask, longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
    if (!ok) return;
    wait_cycles(FRAME_WORDS);

    mask = 32'h00FF_003E;
    expect_bits = 32'h1 << STATUS_FRAMED_X | 32'h1 << STATUS_FRAMED_Y |
        32'(swapped) << STATUS_SWAP | 32'(offset[7:0]) << 16;
    read_status(status);
    if ((status & mask) != expect_bits)
      fail($sformatf(
           "STATUS 0x%08h, expected 0x%08h under mask 0x%08h (swap %0d, offset %0d)",
           status,
           expect_bits,
           mask,
           swapped,
           offset
           ));
    fec.arm(1'b0, swapped);
    run_symbols(symbols, 1'b0);
    read_status(status);
    if ((status & mask) != expect_bits)
      fail($sformatf("STATUS 0x%08h at the end, expected 0x%08h", status, expect_bits));
    fec.disarm();
    check_checker(1'b0);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  endtask

  // Tap window: load the inverse of a static Jones reflection and ISI
  task automatic load_inverse_taps(real angle, real isi_tap);
    real inverse[11], term[11], next_term[11], gain[4];
    int value;
    foreach (inverse[i]) begin
      inverse[i] = 0.0;
      term[i] = 0.0;
    end
    term[EQ_MAIN] = 1.0;

    // 1 / (1 + a (z + 1/z)) as a series
    for (int n = 0; n < 8; n++) begin
      foreach (inverse[i]) inverse[i] += term[i];
      foreach (next_term[i]) begin
        next_term[i] = 0.0;
        if (i > 0) next_term[i] -= isi_tap * term[i-1];
        if (i < 10) next_term[i] -= isi_tap * term[i+1];
      end
      term = next_term;
    end
    gain = '{$cos(angle), $sin(angle), $sin(angle), -$cos(angle)};
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        value = int'($floor(gain[f] * inverse[k] * real'(1 << TAP_ACC_FRAC) + 0.5));
        apb.write(ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * f + k)), 32'(value) & 32'h000F_FFFF);
        apb.write(ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * f + k) + 4), 32'h0);
      end
    end
    if (apb.last_waits != 1)
      fail($sformatf("tap window answered with %0d wait states", apb.last_waits));
    apb.write(ADDR_ACTION, ACTION_TAP_LOAD);
  endtask

  task automatic test_jones();
    bit ok;
    configure(format);
    load_inverse_taps(0.5, isi);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(symbols, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    check_ber(1.0, 1'b0);
    expect_quiet_counters(!error_free_expected());
  endtask

  // A forced slip to leave nonzero counters and events
  task automatic force_slip();
    longint frame, at;
    frame = plant.frame_after(0, (cycle + 8) * PARALLEL);
    at = plant.adc_index(0, frame, 20 * BLOCK_LEN);
    plant.add_jump(at, 1);
    fec.add_window(at, at + 2 * FRAME_LEN);
    run_past(at + 2 * FRAME_LEN, 1'b1);
  endtask

  // i_rst_n alone in mid-traffic
  task automatic test_reset_rst();
    localparam int unsigned RESET_LEN = 64;
    logic [11:0] probe_tap;
    logic [31:0] irq_status, status;
    int unsigned slips_x, slips_y, pilot_err, lol;
    bit ok, slverr;

    configure(format);
    apb.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_SLIP_X);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(FRAME_LEN, 1'b1);
    force_slip();
    read_counters(slips_x, slips_y, pilot_err, lol);
    if (slips_x != 1 || slips_y != 1)
      fail($sformatf("SLIPS %0d/%0d before the reset", slips_x, slips_y));
    if (!irq) fail("o_irq low with SLIP_X pending and enabled");
    probe_tap = ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * FILT_XY + 0));
    apb.write(probe_tap, 32'h0000_1234);
    apb.expect_read(probe_tap, 32'h0000_1234, "tap before reset");

    // Reset, with accesses inside it
    fec.disarm();
    rst_hold = RESET_LEN;
    @(tick);
    @(tick);
    if (rst_n !== 1'b0) fail("i_rst_n not asserted");
    apb.read_error(ADDR_STATUS);
    apb.read_error(ADDR_ID);
    apb.read_error(ADDR_SLIPS);
    apb.read_error(ADDR_IRQ_STATUS);
    apb.write_error(ADDR_IRQ_STATUS, 32'hFF);
    apb.write_error(ADDR_ACTION, ACTION_COUNTER_CLEAR);
    apb.read_error(probe_tap);
    apb.write_error(probe_tap, 32'h0);
    apb.expect_read(ADDR_MODE, 32'(format), "MODE during i_rst_n");
    apb.write(ADDR_EVM_LEN, 32'h0000_000C);
    apb.expect_read(ADDR_EVM_LEN, 32'h0000_000C, "EVM_LEN during i_rst_n");
    if (irq) fail("o_irq set during i_rst_n");

    // Setup phase in the last reset cycle: the access counts as made during the reset
    while (rst_hold != 0) @(tick);
    if (rst_n !== 1'b0) fail("i_rst_n ended before the last planned access");
    apb.transfer(1'b0, ADDR_STATUS, '0, 4'h0, status, slverr);
    if (!slverr || status != '0 || apb.last_waits != 0)
      fail($sformatf(
           "STATUS read with its setup phase in the last cycle of i_rst_n: PSLVERR %0d, data 0x%08h, %0d waits",
           slverr,
           status,
           apb.last_waits
           ));

    // First access wholly after the reset
    apb.transfer(1'b0, ADDR_STATUS, '0, 4'h0, status, slverr);
    if (slverr || apb.last_waits != 0)
      fail($sformatf(
           "STATUS read in the first cycle after i_rst_n: PSLVERR %0d, %0d waits",
           slverr,
           apb.last_waits
           ));
    read_status(status);
    if (status[STATUS_FORMAT] != format)
      fail($sformatf("committed format lost: STATUS 0x%08h", status));

    // What the reset cleared and what it kept
    read_counters(slips_x, slips_y, pilot_err, lol);
    if (slips_x != 0 || slips_y != 0 || pilot_err != 0 || lol != 0)
      fail($sformatf(
           "counters after i_rst_n: SLIPS %0d/%0d PILOT_ERR %0d LOL %0d",
           slips_x,
           slips_y,
           pilot_err,
           lol
           ));
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_SLIP_X] || irq_status[IRQ_SLIP_Y])
      fail($sformatf("IRQ_STATUS 0x%02h after i_rst_n", irq_status));
    apb.expect_read(probe_tap, 32'h0, "tap xy after i_rst_n");
    apb.expect_read(ADDR_TAP_BASE + 12'(8 * EQ_MAIN), TAP_ONE, "tap xx main after i_rst_n");
    apb.expect_read(ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * FILT_YY + EQ_MAIN)), TAP_ONE,
                    "tap yy main after i_rst_n");
    apb.expect_read(ADDR_MODE, 32'(format), "MODE after i_rst_n");
    apb.expect_read(ADDR_NCO_CTRL, 32'h1, "NCO_CTRL after i_rst_n");
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h1 << IRQ_SLIP_X, "IRQ_ENABLE after i_rst_n");
    apb.expect_read(ADDR_EVM_LEN, 32'h0000_000C, "EVM_LEN after i_rst_n");

    // Traffic comes back
    wait_frame_lock(ok);
    if (!ok) return;
    fec.arm(1'b1, 1'b0);
    run_symbols(symbols, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  endtask

  // i_preset_n alone in mid-traffic
  task automatic test_reset_preset();
    localparam int unsigned RESET_LEN = 40;
    logic [31:0] value, irq_status;
    int unsigned slips_x, slips_y, pilot_err, lol, expect_waits;
    bit ok, slverr;

    format = FMT_QPSK;
    configure(FMT_QPSK);
    apb.write(ADDR_SBPS, 32'h0000_0017);
    apb.write(ADDR_SPREAD, 32'h01F4_0239);
    apb.write(ADDR_EVM_LEN, 32'h0000_000C);
    apb.write(ADDR_FEST, 32'h00C8_0001);
    apb.write(ADDR_FE_SKEW, 32'h0000_0000);
    apb.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_COMMIT);
    wait_commit();
    start_and_lock(ok);
    if (!ok) return;
    force_slip();
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_COMMIT] || !irq)
      fail($sformatf("IRQ_STATUS 0x%02h, o_irq %0b before the reset", irq_status, irq));

    // A read started during the reset completes in the first cycle after it
    preset_hold = RESET_LEN;
    @(tick);
    @(tick);
    if (preset_n !== 1'b0) fail("i_preset_n not asserted");
    wait_cycles(4);
    expect_waits = preset_hold;
    apb.transfer(1'b0, ADDR_ID, '0, 4'h0, value, slverr);
    if (slverr || value != ID_VALUE || apb.last_waits != expect_waits)
      fail($sformatf(
           "ID read across i_preset_n: 0x%08h PSLVERR %0d after %0d waits, expected %0d",
           value,
           slverr,
           apb.last_waits,
           expect_waits
           ));

    // Defaults after the reset, datapath state kept
    apb.expect_read(ADDR_CTRL, 32'h0, "CTRL");
    apb.expect_read(ADDR_MODE, 32'h0, "MODE");
    apb.expect_read(ADDR_SBPS, SBPS_DEFAULT, "SBPS");
    apb.expect_read(ADDR_SPREAD, SPREAD_DEFAULT, "SPREAD");
    apb.expect_read(ADDR_FEST, FEST_DEFAULT, "FEST");
    apb.expect_read(ADDR_NCO_CTRL, 32'h0, "NCO_CTRL");
    apb.expect_read(ADDR_NCO_FREQ, 32'h0, "NCO_FREQ");
    apb.expect_read(ADDR_FE_CTRL, FE_CTRL_DEFAULT, "FE_CTRL");
    apb.expect_read(ADDR_FE_SKEW, 32'h0, "FE_SKEW");
    apb.expect_read(ADDR_EQ_CTRL, EQ_CTRL_DEFAULT, "EQ_CTRL");
    apb.expect_read(ADDR_TED_CTRL, TED_CTRL_DEFAULT, "TED_CTRL");
    apb.expect_read(ADDR_EVM_LEN, EVM_LEN_DEFAULT, "EVM_LEN");
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    if (irq) fail("o_irq set with IRQ_ENABLE back at zero");
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_SLIP_X])
      fail($sformatf("IRQ_STATUS 0x%02h lost SLIP_X across i_preset_n", irq_status));
    read_counters(slips_x, slips_y, pilot_err, lol);
    if (slips_x != 1 || slips_y != 1 || pilot_err != 0 || lol != 0)
      fail($sformatf(
           "after i_preset_n: SLIPS %0d/%0d, PILOT_ERR %0d, LOL %0d, expected 1/1, 0, 0",
           slips_x,
           slips_y,
           pilot_err,
           lol
           ));
    if (pi_code !== 8'h00) fail($sformatf("o_pi_code 0x%02h after i_preset_n", pi_code));

    // The second reset: setup phase in the first cycle after it
    preset_hold = 8;
    @(tick);
    while (preset_hold != 0) @(tick);
    if (preset_n !== 1'b0) fail("i_preset_n ended early");
    @(tick);
    apb.transfer(1'b0, ADDR_STATUS, '0, 4'h0, value, slverr);
    if (slverr || apb.last_waits != 0 || !value[STATUS_FRAME_LOCK])
      fail($sformatf(
           "STATUS 0x%08h, PSLVERR %0d, %0d waits in the first cycle after i_preset_n",
           value,
           slverr,
           apb.last_waits
           ));

    run_symbols(symbols, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors across i_preset_n", fec.bit_errors));
  endtask

  // Register access rules
  task automatic test_apb();
    logic [11:0] read_only[$], unmapped[$], rst_domain[$], config_regs[$];
    logic [31:0] value, irq_status, config_values[$];
    bit slverr, ok;

    apb.expect_read(ADDR_ID, ID_VALUE, "ID");
    apb.expect_read(ADDR_ID | 12'h3, ID_VALUE, "ID with address bits [1:0] set");
    apb.expect_read(ADDR_BUILD, 32'(PARALLEL) | 32'(LATENCY) << 8, "BUILD");
    if (apb.last_waits != 0) fail($sformatf("register read with %0d wait states", apb.last_waits));
    apb.expect_read(ADDR_ACTION, 32'h0, "ACTION reads zero");

    // Defaults
    apb.expect_read(ADDR_SBPS, SBPS_DEFAULT, "SBPS");
    apb.expect_read(ADDR_SPREAD, SPREAD_DEFAULT, "SPREAD");
    apb.expect_read(ADDR_FEST, FEST_DEFAULT, "FEST");
    apb.expect_read(ADDR_FE_CTRL, FE_CTRL_DEFAULT, "FE_CTRL");
    apb.expect_read(ADDR_EQ_CTRL, EQ_CTRL_DEFAULT, "EQ_CTRL");
    apb.expect_read(ADDR_TED_CTRL, TED_CTRL_DEFAULT, "TED_CTRL");
    apb.expect_read(ADDR_EVM_LEN, EVM_LEN_DEFAULT, "EVM_LEN");
    apb.expect_read(ADDR_FE_IQ_X, 32'h0000_4000, "FE_IQ_X");
    apb.expect_read(ADDR_TAP_BASE + 12'(8 * EQ_MAIN), TAP_ONE, "tap xx main");
    if (apb.last_waits != 1) fail($sformatf("tap read with %0d wait states", apb.last_waits));

    // Unmapped addresses
    unmapped = '{
        12'h008,
        12'h00C,
        12'h01C,
        12'h02C,
        12'h058,
        12'h05C,
        12'h064,
        12'h074,
        12'h09C,
        12'h0A8,
        12'h0FC,
        12'h100,
        12'h3FC,
        12'h560,
        12'h7FC,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      apb.read_error(unmapped[i]);
      apb.write_error(unmapped[i], 32'hFFFF_FFFF);
    end

    // Read-only registers
    read_only = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_STATUS,
        ADDR_FREQ_EST,
        ADDR_FE_DC_X,
        ADDR_FE_DC_Y,
        ADDR_FE_IQ_X,
        ADDR_FE_IQ_Y,
        ADDR_RESID_FREQ,
        ADDR_EVM_X,
        ADDR_EVM_Y,
        ADDR_SLIPS,
        ADDR_PILOT_ERR,
        ADDR_LOL_COUNT
    };
    foreach (read_only[i]) apb.write_error(read_only[i], 32'h0000_0001);
    apb.expect_read(ADDR_ID, ID_VALUE, "ID after a write");
    apb.expect_read(ADDR_FE_IQ_X, 32'h0000_4000, "FE_IQ_X after a write");

    // Illegal field values change nothing
    apb.write_error(ADDR_SBPS, 32'h0000_0023);
    apb.write_error(ADDR_SBPS, 32'h0000_0020);
    apb.write_error(ADDR_SBPS, 32'h0000_0036);
    apb.expect_read(ADDR_SBPS, SBPS_DEFAULT, "SBPS after illegal writes");
    apb.write_error(ADDR_SPREAD, 32'h0413_023A);
    apb.write_error(ADDR_SPREAD, 32'h0413_0209);
    apb.write_error(ADDR_SPREAD, 32'h0413_0259);
    apb.write_error(ADDR_SPREAD, 32'h0413_0539);
    apb.expect_read(ADDR_SPREAD, SPREAD_DEFAULT, "SPREAD after illegal writes");
    apb.write_error(ADDR_FEST, 32'h0064_0003);
    apb.write_error(ADDR_FEST, 32'h001F_0002);
    apb.write_error(ADDR_FEST, 32'h000F_0001);
    apb.write_error(ADDR_FEST, 32'h0007_0000);
    apb.expect_read(ADDR_FEST, FEST_DEFAULT, "FEST after illegal writes");
    apb.write(ADDR_FEST, 32'h0008_0000);
    apb.expect_read(ADDR_FEST, 32'h0008_0000, "FEST at the minimum interval");
    apb.write_error(ADDR_FEST, 32'h0000_0002, 4'b0001);
    apb.expect_read(ADDR_FEST, 32'h0008_0000, "FEST after a partial write below the minimum");
    apb.write(ADDR_FEST, FEST_DEFAULT);
    apb.write_error(ADDR_FE_CTRL, 32'h0000_C307);
    apb.write_error(ADDR_FE_CTRL, 32'h0000_3C07);
    apb.write_error(ADDR_FE_CTRL, 32'h0000_3300, 4'b0010);
    apb.expect_read(ADDR_FE_CTRL, FE_CTRL_DEFAULT, "FE_CTRL after illegal writes");
    apb.write_error(ADDR_EVM_LEN, 32'h0000_0007);
    apb.write_error(ADDR_EVM_LEN, 32'h0000_0015);
    apb.write_error(ADDR_EVM_LEN, 32'h0000_001F);
    apb.expect_read(ADDR_EVM_LEN, EVM_LEN_DEFAULT, "EVM_LEN after illegal writes");

    // Byte strobes and unlisted bits
    apb.write(ADDR_SPREAD, 32'hFFFF_FFFF, 4'b1000);
    apb.expect_read(ADDR_SPREAD, 32'h1F13_0239, "SPREAD after a strobe on byte 3");
    apb.write(ADDR_SPREAD, SPREAD_DEFAULT);
    apb.write(ADDR_SBPS, 32'h0000_0700, 4'b0010);
    apb.write(ADDR_SBPS, 32'h0000_0005, 4'b0000);
    apb.expect_read(ADDR_SBPS, SBPS_DEFAULT, "SBPS after writes that change no field");
    apb.write(ADDR_NCO_FREQ, 32'h1234_5678, 4'b0101);
    apb.expect_read(ADDR_NCO_FREQ, 32'h0034_0078, "NCO_FREQ after a strobe on bytes 0 and 2");
    apb.write(ADDR_NCO_FREQ, 32'hFFFF_FFFF);
    apb.expect_read(ADDR_NCO_FREQ, 32'h00FF_FFFF, "NCO_FREQ unlisted bits");
    apb.write(ADDR_NCO_FREQ, 32'h0);
    apb.write(ADDR_FE_CTRL, 32'h0000_5500, 4'b0010);
    apb.expect_read(ADDR_FE_CTRL, 32'h0000_5507, "FE_CTRL after a strobe on byte 1");
    apb.write(ADDR_FE_CTRL, FE_CTRL_DEFAULT);
    apb.write(ADDR_MODE, 32'hFFFF_FFEE);
    apb.expect_read(ADDR_MODE, 32'h0000_0000, "MODE unlisted bits");
    apb.write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE unlisted bits");
    apb.write(ADDR_TAP_BASE + 12'h004, 32'hFFFF_FFFF, 4'b0111);
    apb.expect_read(ADDR_TAP_BASE + 12'h004, 32'hFFFF_FFFF,
                    "tap imaginary part, sign-extended from 20 bits");
    apb.write(ADDR_TAP_BASE + 12'h004, 32'h0000_0000, 4'b0100);
    apb.expect_read(ADDR_TAP_BASE + 12'h004, 32'h0000_FFFF, "tap after a strobe on byte 2");
    apb.write(ADDR_TAP_BASE + 12'h004, 32'h0);

    // Commit event, interrupt and write-one-to-clear
    apb.write(ADDR_IRQ_STATUS, 32'hFF);
    apb.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_COMMIT);
    apb.write(ADDR_SBPS, 32'h0000_0017);
    wait_commit();
    apb.expect_read(ADDR_SBPS, 32'h0000_0017, "SBPS after a commit");
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_COMMIT] || !irq)
      fail($sformatf("IRQ_STATUS 0x%02h, o_irq %0b after a commit", irq_status, irq));
    apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT);
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_COMMIT] || irq)
      fail($sformatf("IRQ_STATUS 0x%02h, o_irq %0b after write-one-to-clear", irq_status, irq));
    apb.write(ADDR_IRQ_ENABLE, 32'h0);
    apb.write(ADDR_SBPS, SBPS_DEFAULT);
    wait_commit();

    // i_rst_n domain during i_rst_n, configuration still open
    rst_hold = 200;
    @(tick);
    @(tick);
    rst_domain = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_STATUS,
        ADDR_FREQ_EST,
        ADDR_FE_DC_X,
        ADDR_RESID_FREQ,
        ADDR_EVM_X,
        ADDR_SLIPS,
        ADDR_PILOT_ERR,
        ADDR_LOL_COUNT,
        ADDR_IRQ_STATUS,
        ADDR_TAP_BASE,
        ADDR_TAP_LAST
    };
    foreach (rst_domain[i]) apb.read_error(rst_domain[i]);
    apb.write_error(ADDR_ACTION, ACTION_COUNTER_CLEAR);
    apb.write_error(ADDR_IRQ_STATUS, 32'hFF);
    apb.write_error(ADDR_TAP_LAST, 32'h1);
    config_regs   = '{ADDR_CTRL, ADDR_MODE, ADDR_SBPS, ADDR_IRQ_ENABLE, ADDR_EVM_LEN};
    config_values = '{32'h0, 32'h0, 32'h0000_0015, 32'h0000_0003, 32'h0000_0009};
    foreach (config_regs[i]) begin
      apb.write(config_regs[i], config_values[i]);
      apb.expect_read(config_regs[i], config_values[i], "configuration during i_rst_n");
    end
    if (rst_n !== 1'b0) fail("i_rst_n ended before the accesses");
    while (rst_hold != 0) @(tick);
    if (rst_n !== 1'b0) fail("i_rst_n ended before the last planned access");
    @(tick);
    apb.transfer(1'b0, ADDR_ID, '0, 4'h0, value, slverr);
    if (slverr || value != ID_VALUE)
      fail($sformatf(
           "ID 0x%08h, PSLVERR %0d with the setup phase in the first cycle after i_rst_n",
           value,
           slverr
           ));
    apb.expect_read(ADDR_TAP_LAST, 32'h0, "last tap after i_rst_n");

    // Traffic under the settings left behind
    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(2 * FRAME_LEN, 1'b1);
    fec.disarm();
    check_checker(1'b1);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  endtask

  // Longest time from a write of CTRL.ACQUIRE to LOCK with the taps frozen and
  // the NCO manual, so that CMA and FREQ last one cycle each. SETTLE can run
  // to 4,096 cycles from the release of i_rst_n, then come the SPREAD fill and
  // the FRAME time-out. The sequencer counts all of them in cycles, and only
  // FRAME depends on PARALLEL.
  function automatic longint lock_wait_cycles();
    longint spread_cycles;
    spread_cycles = (longint'(1) << spread_setting[3:0]) * 64 / PARALLEL;
    if (spread_cycles < 1) spread_cycles = 1;
    return 4096 + 4 + spread_cycles + 32 * longint'(FRAME_WORDS) + 2 * POLL_CYCLES;
  endfunction

  // Gaps in i_adc_valid: frame-locked without the sequencer, then locked with it
  task automatic test_valid_gap();
    logic [31:0] irq_status, status;
    int unsigned slips_x, slips_y, pilot_err, lol;
    bit ok;

    acquire = 1'b0;
    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(FRAME_LEN, 1'b1);
    gap_hold = 6;
    run_symbols(FRAME_LEN, 1'b1);
    gap_hold = 1;
    run_symbols(FRAME_LEN, 1'b1);
    gap_hold = 3 * FRAME_WORDS / 8;
    run_symbols(3 * FRAME_LEN, 1'b1);
    check_checker(1'b1);
    if (fec.bit_errors != 0)
      fail($sformatf("%0d bit errors around gaps while framed", fec.bit_errors));
    expect_quiet_counters(1'b0);

    // With the sequencer running a gap is a loss of lock. Setting ACQUIRE
    // restarts acquisition, so decisions are checked again from lock.
    fec.disarm();
    apb.write(ADDR_CTRL, 32'h1);
    wait_status(32'h1, 32'h1, lock_wait_cycles(), "sequencer lock", ok);
    if (!ok) return;
    fec.arm(1'b1, 1'b0);
    apb.write(ADDR_ACTION, ACTION_COUNTER_CLEAR);
    apb.write(ADDR_IRQ_STATUS, 32'hFF);
    run_symbols(FRAME_LEN, 1'b1);
    fec.disarm();
    gap_hold = 6;
    wait_cycles(LATENCY + 64);
    read_counters(slips_x, slips_y, pilot_err, lol);
    apb.read(ADDR_IRQ_STATUS, irq_status);
    if (lol != 1 || !irq_status[IRQ_LOSS])
      fail($sformatf("after a gap while locked: LOL_COUNT %0d, IRQ_STATUS 0x%02h", lol, irq_status
           ));
    $display("after the gap: SLIPS %0d/%0d, PILOT_ERR %0d", slips_x, slips_y, pilot_err);
    wait_status(32'h3, 32'h3, lock_wait_cycles(), "lock after the gap", ok);
    if (!ok) return;
    fec.arm(1'b1, 1'b0);
    run_symbols(2 * FRAME_LEN, 1'b1);
    fec.disarm();
    read_status(status);
    if (!status[STATUS_LOCK]) fail($sformatf("lock lost again (STATUS 0x%08h)", status));
    check_checker(1'b1);
    if (fec.bit_errors != 0) fail($sformatf("%0d bit errors", fec.bit_errors));
  endtask

  // Slip bookkeeping of the settings sweep
  int unsigned sweep_slips_read;
  int unsigned sweep_lol_read;
  int unsigned sweep_pilot_read;
  longint sweep_onsets_read;
  int unsigned sweep_known_slips;
  int unsigned sweep_known_lol;
  longint sweep_known_onsets;

  // Slips, losses of lock and unforced rotations since the last call. Next to a
  // 16QAM window of 8 they are the known false SBPS minimum, so they are counted
  // apart and printed, and anywhere else they fail the test.
  task automatic sweep_span(string label, bit known);
    int unsigned slips_x, slips_y, pilot_err, lol, slips, losses;
    longint onsets;
    read_counters(slips_x, slips_y, pilot_err, lol);
    slips = slips_x + slips_y - sweep_slips_read;
    losses = lol - sweep_lol_read;
    onsets = fec.unforced_onsets - sweep_onsets_read;
    sweep_slips_read = slips_x + slips_y;
    sweep_lol_read = lol;
    sweep_pilot_read = pilot_err;
    sweep_onsets_read = fec.unforced_onsets;
    if (slips == 0 && losses == 0 && onsets == 0) return;
    if (known) begin
      sweep_known_slips += slips;
      sweep_known_lol += losses;
      sweep_known_onsets += onsets;
      $display(
          "cycle %0d: %s: %0d slips, %0d losses of lock, %0d unforced rotations (16QAM, window of 8, known)",
          cycle, label, slips, losses, onsets);
    end else
      fail($sformatf(
           "%s: %0d slips (SLIPS %0d/%0d), %0d losses of lock, %0d unforced rotations",
           label,
           slips,
           slips_x,
           slips_y,
           losses,
           onsets
           ));
  endtask

  // Settings far from the defaults (one section, a wide deadzone, four stages)
  // cost several dB at a residual frequency, so a step is allowed the AWGN
  // errors of a 6 dB lower SNR plus four sigma
  function automatic real sweep_allowance(longint bits);
    real allowed;
    allowed = awgn_ber(format == FMT_16QAM, snr_db - 6.0) * real'(bits);
    return allowed + 4.0 * $sqrt(allowed);
  endfunction

  // Errors between two steps (the tail of one, the commit and the settling
  // frame of the next) against the same allowance, except next to a 16QAM
  // window of 8, whose decisions are held to the model only. The commit is
  // seen late through STATUS, so the switch cannot be placed more closely.
  function automatic void sweep_between(string label, longint errors, longint bits, bit known);
    real allowed;
    allowed = sweep_allowance(bits);
    if (errors != 0)
      $display(
          "%s: %0d bit errors over %0d bits%s",
          label,
          errors,
          bits,
          known ? " (next to 16QAM, window of 8)" : ""
      );
    if (!known && real'(errors) > allowed)
      fail($sformatf("%s: %0d bit errors (%.1f allowed) over %0d bits", label, errors, allowed, bits
           ));
  endfunction

  // Shadow settings changed under traffic, a lap of shuffled values per field
  task automatic test_sweep();
    localparam int FIELDS = 6;
    int values[FIELDS][$];
    int order[FIELDS][$];
    int pick[FIELDS];
    int hits[FIELDS][int];
    string names[FIELDS];
    logic [31:0] written[3];
    logic [11:0] addresses[3];
    int sequence_of[$];
    mrd_cr_cfg_t want;
    logic [12:0] deadzone;
    longint start;
    string text;
    bit ok, matched, model_only, last_model_only;
    longint errors_before, onsets_before, step_errors, step_onsets, bits_before;
    longint first_input, last_input, gapped_left, errors_after, bits_after, between_errors;
    real step_bits, allowed;
    int unsigned loose_steps;

    loose_steps = 0;
    last_model_only = 1'b0;
    errors_after = 0;
    bits_after = 0;
    between_errors = 0;
    sweep_slips_read = 0;
    sweep_lol_read = 0;
    sweep_pilot_read = 0;
    sweep_onsets_read = 0;
    sweep_known_slips = 0;
    sweep_known_lol = 0;
    sweep_known_onsets = 0;
    names = '{"STAGES", "WINDOW", "AVG_LOG2", "RING_L", "SECTIONS", "JOINT_POL"};
    values[0] = '{4, 5, 6, 7};
    values[1] = '{0, 1, 2};
    values[2] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
    values[3] = '{1, 2, 3, 4};
    values[4] = '{0, 1, 2, 3, 4};
    values[5] = '{0, 1};
    addresses = '{ADDR_SBPS, ADDR_SPREAD, ADDR_MODE};

    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(FRAME_LEN, 1'b1);

    for (int step = 0; step < int'(sweep_steps); step++) begin
      // Next value of each field, reshuffled at the end of a lap
      for (int f = 0; f < FIELDS; f++) begin
        if (order[f].size() == 0) begin
          order[f] = values[f];
          for (int i = order[f].size() - 1; i > 0; i--) begin
            int j, t;
            j = int'(pattern_rng.next() % longint'(i + 1));
            t = order[f][i];
            order[f][i] = order[f][j];
            order[f][j] = t;
          end
        end
        pick[f] = order[f].pop_front();
        if (hits[f].exists(pick[f])) hits[f][pick[f]]++;
        else hits[f][pick[f]] = 1;
      end
      case (pattern_rng.next() % 4)
        0: deadzone = 13'd0;
        1: deadzone = 13'd1043;
        2: deadzone = 13'h1FFF;
        default: deadzone = 13'(pattern_rng.next());
      endcase
      written[0] = 32'(pick[1]) << 4 | 32'(pick[0]);
      written[1] = 32'(deadzone) << 16 | 32'(pick[4]) << 8 | 32'(pick[3]) << 4 | 32'(pick[2]);
      written[2] = 32'(pick[5]) << 4 | 32'(format);
      want = '{
          format: format,
          joint_pol: pick[5][0],
          stages: 3'(pick[0]),
          window: 2'(pick[1]),
          avg_log2: 4'(pick[2]),
          ring_l: 3'(pick[3]),
          sections: 3'(pick[4]),
          deadzone: deadzone
      };

      // Writes in random order and spacing, so that at 128 some straddle a
      // frame boundary and land while the previous commit is in flight
      sequence_of = '{0, 1, 2};
      for (int i = 2; i > 0; i--) begin
        int j, t;
        j = int'(pattern_rng.next() % longint'(i + 1));
        t = sequence_of[i];
        sequence_of[i] = sequence_of[j];
        sequence_of[j] = t;
      end
      $display("cycle %0d: step %0d SBPS 0x%08h SPREAD 0x%08h MODE 0x%08h", cycle, step,
               written[0], written[1], written[2]);
      foreach (sequence_of[i]) begin
        apb.write(addresses[sequence_of[i]], written[sequence_of[i]]);
        wait_cycles(longint'(pattern_rng.next() % longint'(FRAME_WORDS + 1)));
      end
      foreach (addresses[i]) apb.expect_read(addresses[i], written[i], "shadow after the write");

      // The committed settings reach the carrier-recovery input
      start   = cycle;
      matched = 1'b0;
      while (!matched && cycle - start < 3 * COMMIT_CYCLES) begin
        wait_cycles(POLL_CYCLES);
        matched = dut.cr_cfg == want;
      end
      if (!matched) begin
        fail($sformatf("step %0d: committed settings %h, written %h", step, dut.cr_cfg, want));
        return;
      end
      wait_commit();

      // Latency by content over two frames of the new settings.  A 16QAM window
      // of 8 symbols can settle on a false minimum, a limit of the two-angle
      // search, so there the decisions are held to the model only.
      model_only = format == FMT_16QAM && pick[1] == 0;
      run_symbols(FRAME_LEN, 1'b1);
      clear_content_lag();
      fec.lag_scan = 1'b1;
      valid_probability = sweep_gaps ? 0.9 : 1.0;
      first_input = cycle + 1;

      // The step counts the decisions of its own input, from the first gapped
      // word to a frame past the last, because at 128 the gaps are barely
      // longer than L and later errors of the gaps would land between steps
      wait_cycles(first_input + longint'(SPEC_LATENCY) - 1 - cycle);
      errors_before = fec.bit_errors;
      bits_before   = fec.compared_bits;
      onsets_before = fec.unforced_onsets;
      sweep_between($sformatf("before step %0d", step), errors_before - errors_after,
                    bits_before - bits_after, model_only || last_model_only);
      between_errors += errors_before - errors_after;
      sweep_span($sformatf("before step %0d", step), model_only || last_model_only);
      gapped_left = longint'(2 * FRAME_LEN) - (cycle - first_input + 1) * longint'(PARALLEL);
      if (gapped_left > 0) run_symbols(gapped_left, 1'b1);
      valid_probability = 1.0;
      last_input = cycle;
      fec.lag_scan = 1'b0;
      check_content_lag($sformatf("step %0d", step), model_only ? 0.0 : 0.99);
      wait_cycles(last_input + longint'(SPEC_LATENCY + FRAME_WORDS) - cycle);
      errors_after = fec.bit_errors;
      bits_after   = fec.compared_bits;
      step_errors  = errors_after - errors_before;
      step_onsets  = fec.unforced_onsets - onsets_before;
      sweep_span($sformatf("step %0d", step), model_only);
      last_model_only = model_only;
      if (step_errors != 0 || step_onsets != 0)
        $display(
            "step %0d: %0d bit errors, %0d unforced rotations%s",
            step,
            step_errors,
            step_onsets,
            model_only ? " (16QAM, window of 8)" : ""
        );
      step_bits = real'(bits_after - bits_before);
      allowed   = sweep_allowance(bits_after - bits_before);
      if (model_only) loose_steps++;
      else if (real'(step_errors) > allowed)
        fail($sformatf(
             "step %0d: %0d bit errors (%.1f allowed) over %0.0f bits",
             step,
             step_errors,
             allowed,
             step_bits
             ));
    end
    run_symbols(FRAME_LEN, 1'b1);
    fec.disarm();
    sweep_span("after the last step", last_model_only);
    sweep_between("after the last step", fec.bit_errors - errors_after,
                  fec.compared_bits - bits_after, last_model_only);
    between_errors += fec.bit_errors - errors_after;
    $display(
        "%0d steps of 16QAM at a window of 8 held to the model: %0d slips, %0d losses of lock, %0d unforced rotations",
        loose_steps, sweep_known_slips, sweep_known_lol, sweep_known_onsets);
    $display("%0d bit errors outside the steps, PILOT_ERR %0d", between_errors, sweep_pilot_read);

    // Frame marks, pilots, valid and symbol order hold in every step
    if (fec.valid_errors != 0) fail($sformatf("%0d o_dec_valid errors", fec.valid_errors));
    if (fec.sof_errors != 0) fail($sformatf("%0d o_dec_sof errors", fec.sof_errors));
    if (fec.pilot_errors != 0) fail($sformatf("%0d pilot slot errors", fec.pilot_errors));
    if (fec.shift_events != 0)
      fail($sformatf("%0d lost or duplicated symbol events", fec.shift_events));

    // Values hit
    for (int f = 0; f < FIELDS; f++) begin
      text = "";
      foreach (values[f][i]) begin
        int count;
        count = hits[f].exists(values[f][i]) ? hits[f][values[f][i]] : 0;
        text  = {text, $sformatf(" %0d:%0d", values[f][i], count)};
        if (count == 0) fail($sformatf("%s = %0d never set", names[f], values[f][i]));
      end
      $display("hit %s%s", names[f], text);
    end
  endtask

  // Bit-exact comparison against the reference model at the carrier-recovery input
  task automatic test_bitexact();
    bit ok;
    if (!scoreboard_on) begin
      fail("the bit-exact scoreboard is not built into this testbench");
      return;
    end
    configure(format);
    start_and_lock(ok);
    if (!ok) return;
    run_symbols(symbols, 1'b1);
    fec.disarm();
    check_checker(1'b1);
  endtask

  function automatic void finish_scoreboard();
`ifdef MRD_TOP_SCOREBOARD
    int mismatches;
    if (scoreboard == null) return;
    mismatches = scoreboard.report();
    if (mismatches != 0) fail($sformatf("%0d scoreboard mismatches", mismatches));
    if (scoreboard.symbols == 0) fail("the scoreboard compared no symbols");
`endif
  endfunction

  // ---------------------------------------------------------------- main

  function automatic real plusarg_real(string name, real fallback);
    string text;
    if ($value$plusargs({name, "=%s"}, text)) return text.atoreal();
    return fallback;
  endfunction

  function automatic longint plusarg_int(string name, longint fallback);
    longint value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Test groups kept in files of their own
  `include "tb_mrd_top_adapt.svh"
  `include "tb_mrd_top_seq.svh"
  `include "tb_mrd_top_fest.svh"
  `include "tb_mrd_top_loops.svh"
  `include "tb_mrd_top_preset.svh"
  `include "tb_mrd_top_modes.svh"
  `include "tb_mrd_top_format.svh"
  `include "tb_mrd_top_tap.svh"
  `include "tb_mrd_top_nco.svh"
  `include "tb_mrd_top_slip.svh"
  `include "tb_mrd_top_gaps.svh"
  `include "tb_mrd_top_refill.svh"
  `include "tb_mrd_top_runs.svh"

  // Every core test and every group runs in a process of its own. Verilator
  // inlines each task into the process that calls it, and the g++ time of a
  // process grows faster than its length, so we keep them short.
  string test_running = "";
  int unsigned core_tests = 0;
  int unsigned core_declined = 0;
  bit test_finished = 1'b0;

  `define MRD_CORE_TEST(NAME, CALL) \
  initial begin \
    core_tests++; \
    wait (test_running != ""); \
    if (test_running == NAME) begin \
      CALL; \
      test_finished = 1'b1; \
    end else core_declined++; \
  end

  `MRD_CORE_TEST("clean", test_traffic(0.5, 1'b0))
  `MRD_CORE_TEST("noisy", test_traffic(1.5, 1'b1))
  `MRD_CORE_TEST("ber", test_traffic(0.5, 1'b1))
  `MRD_CORE_TEST("dfts", test_traffic(1.0, 1'b0))
  `MRD_CORE_TEST("latency", test_latency())
  `MRD_CORE_TEST("slip_sweep", test_slip_sweep())
  `MRD_CORE_TEST("format_change", test_format_change())
  `MRD_CORE_TEST("format_late", test_format_late())
  `MRD_CORE_TEST("pol_swap", test_pol_status(1'b1, 0))
  `MRD_CORE_TEST("xy_offset", test_pol_status(1'b0, xy_offset))
  `MRD_CORE_TEST("jones", test_jones())
  `MRD_CORE_TEST("reset_rst", test_reset_rst())
  `MRD_CORE_TEST("reset_preset", test_reset_preset())
  `MRD_CORE_TEST("apb", test_apb())
  `MRD_CORE_TEST("valid_gap", test_valid_gap())
  `MRD_CORE_TEST("bitexact", test_bitexact())
  `MRD_CORE_TEST("sweep", test_sweep())
  `MRD_CORE_TEST("tap_restart", test_tap_restart())
  `MRD_CORE_TEST("nco_rewrite", test_nco_rewrite())
  `MRD_CORE_TEST("slip_offsets", test_slip_offsets())
  `MRD_CORE_TEST("nco_rewrite_pair", test_nco_rewrite_pair())
  `MRD_CORE_TEST("gap_long", test_gap_long())
  `MRD_CORE_TEST("gap_random", test_gap_random())
  `MRD_CORE_TEST("gap_after_write", test_gap_after_write())

  localparam int unsigned GROUPS = 8;
  bit group_go[GROUPS];
  bit group_done[GROUPS];
  bit group_handled[GROUPS];

  initial begin
    wait (group_go[0]);
    run_adapt_test(test_name, group_handled[0]);
    group_done[0] = 1'b1;
  end

  initial begin
    wait (group_go[1]);
    run_seq_test(test_name, group_handled[1]);
    group_done[1] = 1'b1;
  end

  initial begin
    wait (group_go[2]);
    run_fest_test(test_name, group_handled[2]);
    group_done[2] = 1'b1;
  end

  initial begin
    wait (group_go[3]);
    run_loops_test(test_name, group_handled[3]);
    group_done[3] = 1'b1;
  end

  initial begin
    wait (group_go[4]);
    run_preset_test(test_name, group_handled[4]);
    group_done[4] = 1'b1;
  end

  initial begin
    wait (group_go[5]);
    run_modes_test(test_name, group_handled[5]);
    group_done[5] = 1'b1;
  end

  initial begin
    wait (group_go[6]);
    run_gaps_test(test_name, group_handled[6]);
    group_done[6] = 1'b1;
  end

  initial begin
    wait (group_go[7]);
    run_refill_test(test_name, group_handled[7]);
    group_done[7] = 1'b1;
  end

  initial begin
    real default_snr;
    bit  handled;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean";
    seed = longint'(plusarg_int("SEED", 1));
    format_arg = int'(plusarg_int("FORMAT", 0));
    format = (format_arg != 0) ? FMT_16QAM : FMT_QPSK;
    case (test_name)
      "ber": default_snr = (format == FMT_16QAM) ? 16.5 : 9.0;
      "noisy": default_snr = (format == FMT_16QAM) ? 18.0 : 11.0;
      "dfts": default_snr = (format == FMT_16QAM) ? 19.0 : 12.0;
      "slip_sweep", "sweep": default_snr = (format == FMT_16QAM) ? 26.0 : 20.0;
      default: default_snr = 200.0;
    endcase
    snr_db = plusarg_real("SNR", default_snr);
    dfts = plusarg_real("DFTS", (test_name == "noisy") ? 1.0e-4 : 0.0);
    drift = plusarg_real("DRIFT", 0.0);
    linewidth = plusarg_real(
        "LW", (test_name == "noisy" || test_name == "dfts" || test_name == "sweep") ? 0.5e6 : 0.0);
    isi = plusarg_real("ISI", (test_name == "noisy") ? 0.05 : (test_name == "jones") ? 0.1 : 0.0);
    skew = plusarg_real("SKEW", (test_name == "noisy") ? 0.02 : 0.0);
    symbols = plusarg_int("SYMBOLS", DEFAULT_SYMBOLS);
    reset_cycles = int'(plusarg_int("RESET_CYCLES", 8));
    xy_offset = int'(plusarg_int("XY_OFFSET", (test_name == "xy_offset") ? 1 : 0));
    acquire = plusarg_int("ACQUIRE", 0) != 0;
    if (!$value$plusargs("SBPS=%h", sbps_setting)) sbps_setting = SBPS_DEFAULT;
    if (!$value$plusargs("SPREAD=%h", spread_setting)) spread_setting = SPREAD_DEFAULT;
    if (!$value$plusargs("FEST=%h", fest_setting)) fest_setting = '0;
    fe_estimators = plusarg_int("FE_EST", (test_name == "noisy") ? 1 : 0) != 0;
    jump_count = int'(plusarg_int("JUMPS", $test$plusargs("SYMBOLS=") ? symbols / (2 * FRAME_LEN) :
                                  FRAME_BLOCKS));
    if (jump_count == 0) jump_count = 1;
    sweep_steps = int'(plusarg_int("STEPS", 12));
    sweep_gaps = plusarg_int("GAPS", 0) != 0;
    model_ber = plusarg_real("MODEL_BER", 0.0);

    // Pilot slot 20 of X keeps an X to Y offset inside one block
    start_pos = int'(plusarg_int(
        "START",
        (test_name == "xy_offset") ?
                                 (FRAME_LEN + ISI_DELAY - 20) % FRAME_LEN : (seed * 1237 + 517) % FRAME_LEN
    ));
    plant = new(seed, start_pos, start_pos, format);
    plant.dfts = dfts;
    plant.drift = drift;
    plant.linewidth = linewidth;
    plant.snr_db = snr_db;
    plant.isi = isi;
    plant.skew = skew;
    if (xy_offset >= 0) plant.pol_delay = '{0, xy_offset};
    else plant.pol_delay = '{-xy_offset, 0};
    if (test_name == "pol_swap") plant.jones = JONES_SWAP;
    if (test_name == "jones") begin
      plant.jones = JONES_REFLECT;
      plant.jones_angle = 0.5;
    end
    plant.jones_rate = plusarg_real("JONES_RATE", 0.0);
    plant.clock_ppm = plusarg_real("PPM", 0.0);
    plant.sample_phase = plusarg_real("SAMPLE_PHASE", 0.0);
    setup_adapt_test(test_name);
    setup_seq_test(test_name);
    setup_loops_test(test_name);
    setup_fest_test(test_name);
    setup_preset_test(test_name);
    setup_modes_test(test_name);
    setup_nco_test(test_name);
    setup_gaps_test(test_name);
    setup_refill_test(test_name);
    setup_runs_test(test_name);
    pattern_rng   = new(seed + 99);
    scoreboard_on = 1'b0;
`ifdef MRD_TOP_SCOREBOARD
    if (test_name == "bitexact" || plusarg_int("SCOREBOARD", test_name == "sweep") != 0) begin
      scoreboard = new();
      scoreboard_on = 1'b1;
    end
`endif
    fec = new(SPEC_LATENCY);

    watchdog_limit = plusarg_int("WATCHDOG", 0);
    if (watchdog_limit == 0)
      watchdog_limit = 60000 + 3 * (symbols / PARALLEL) +
          ((test_name == "slip_sweep") ? (3 * longint'(jump_count) + 8) * FRAME_WORDS : 0) +
          ((test_name == "latency") ? 20 * FRAME_WORDS : 0) +
          ((test_name == "sweep") ? longint'(sweep_steps) * (4 * COMMIT_CYCLES + 5 * FRAME_WORDS) : 0) +
          ((test_name == "valid_gap") ? 2 * lock_wait_cycles() : 0) +
          adapt_test_cycles(
          test_name
      ) + seq_test_cycles(
          test_name
      ) + fest_test_cycles(
          test_name
      ) + loops_test_cycles(
          test_name
      ) + preset_test_cycles(
          test_name
      ) + modes_test_cycles(
          test_name
      ) + nco_test_cycles(
          test_name
      ) + gaps_test_cycles(
          test_name
      ) + refill_test_cycles(
          test_name
      ) + runs_test_cycles(
          test_name
      );

    $display(
        "test %s: PARALLEL %0d, L %0d, format %0d, SNR %.2f dB, dfTs %.3e, LW %.3e Hz, seed %0d, frame start %0d",
        test_name, PARALLEL, LATENCY, format, snr_db, dfts, linewidth, seed, start_pos);

    rst_hold = reset_cycles;
    preset_hold = reset_cycles;
    do @(tick); while (!(rst_n && preset_n));
    out_of_reset = 1'b1;

    // Core tests first, then the groups in turn until one takes the name
    test_running = test_name;
    wait (test_finished || core_declined == core_tests);
    if (!test_finished) begin
      handled = 1'b0;
      for (int group = 0; group < GROUPS && !handled; group++) begin
        group_go[group] = 1'b1;
        wait (group_done[group]);
        handled = group_handled[group];
      end
      if (!handled) fail($sformatf("unknown test '%s'", test_name));
    end

    finish_scoreboard();
    if (plant.jumps_missed != 0)
      fail($sformatf("%0d laser phase jumps were added behind the plant", plant.jumps_missed));
    if (apb.failures != 0)
      fail($sformatf("%0d APB failures, first: %s", apb.failures, apb.first_failure));
    $display(
        "compared %0d symbols (%0d bits), %0d bit errors, %0d in forced-slip windows, %0d rotations, %0d restored, %0d cycles",
        fec.compared_symbols, fec.compared_bits, fec.bit_errors, fec.window_bit_errors, fec.onsets,
        fec.restores, cycle);
    if (fec.compared_symbols == 0 && failures == 0) fail("no symbols compared");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  end

endmodule
