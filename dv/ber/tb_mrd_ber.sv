// Long BER and slip runs of mrd_top, with a dump of the carrier-recovery input
// Cycle and symbol counts are longint, and the package constants they meet are 32 bits wide.
// verilator lint_off WIDTHEXPAND
module tb_mrd_ber;
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_plant_pkg::*;
  import mrd_fec_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam int unsigned SLOT_W = $clog2(PARALLEL);
  localparam int unsigned LATENCY = lat_total(PARALLEL);
  localparam int unsigned CR_INPUT_DELAY = LAT_FE + LAT_EQ + LAT_NCO;
  localparam int unsigned DECISION_DELAY = lat_cr(PARALLEL) + LAT_PILOT;
  localparam int unsigned FRAME_WORDS = FRAME_LEN / PARALLEL;
  localparam int unsigned ACQUIRE_FRAMES = 24;
  localparam longint COMMIT_WAIT = 4096;
  localparam int unsigned POLL_CYCLES = 64;

  localparam logic [31:0] FE_CTRL_OFF = 32'h0000_CC00;
  localparam logic [31:0] EQ_CTRL_FROZEN = 32'h0000_FA01;
  localparam logic [31:0] TED_CTRL_MANUAL = 32'h00C6_0001;
  localparam int unsigned STATUS_FRAME_LOCK = 1;
  localparam int unsigned STATUS_COMMIT_BUSY = 6;
  localparam int unsigned STATUS_FORMAT = 8;

  // Dump line: a header per word, then per slot X, Y and the two transmitted tags
  localparam int unsigned SYM_HEX_W = 12;
  localparam int unsigned TAG_HEX_W = 20;
  localparam int unsigned SLOT_REC_W = 4 * SYM_HEX_W + 2 * TAG_HEX_W;
  localparam int unsigned HEAD_REC_W = 8 + 2 * 32;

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

  // Settings
  string run_mode;
  string dump_path;
  longint unsigned seed;
  real dfts, drift, linewidth, snr_db, isi;
  mrd_format_e format;
  bit joint_pol;
  longint symbols;
  longint commit_wait;
  longint lock_frames;
  logic [31:0] sbps_setting;
  logic [31:0] spread_setting;
  logic [31:0] fest_setting;

  typedef mrd_fec_checker#(PARALLEL) checker_t;
  mrd_plant plant;
  checker_t fec;

  longint cycle;
  bit traffic;
  int unsigned rst_hold;
  event tick;
  int dump_fd;
  longint dump_lines;
  longint dump_first;
  longint count_first;
  longint count_last;
  // Estimates seen in FREQ_EST during the counted run
  logic [31:0] fest_last;
  int unsigned fest_updates;
  int unsigned fest_floors;
  real fest_worst;

  int unsigned failures = 0;
  string first_failure = "";

  function automatic void fail(string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("cycle %0d: FAIL %s", cycle, reason);
  endfunction

  // One carrier-recovery input word and the tags of the ADC word it came from
  function automatic void dump_word();
    logic [HEAD_REC_W-1:0] head;
    logic [SLOT_REC_W-1:0] slot_rec;
    mrd_tx_tag_t tag_x, tag_y;
    longint adc_symbol;
    head = '0;
    head[HEAD_REC_W-1-:8] = {3'b0, dut.cr_in_side.valid, 2'b0, 2'(dut.cr_in_side.freq_new)};
    for (int b = 0; b < int'(blocks_per_word(PARALLEL)); b++)
    head[HEAD_REC_W-9-32*b-:32] = 32'(dut.cr_blk_cfg[b]);
    $fwrite(dump_fd, "%h", head);
    for (int k = 0; k < int'(PARALLEL); k++) begin
      adc_symbol = (cycle - longint'(CR_INPUT_DELAY)) * PARALLEL + k;
      tag_x = fec.tag_at(1'b0, adc_symbol);
      tag_y = fec.tag_at(1'b1, adc_symbol);
      slot_rec = {
        12'(signed'(dut.cr_in_x[k].re)),
        12'(signed'(dut.cr_in_x[k].im)),
        12'(signed'(dut.cr_in_y[k].re)),
        12'(signed'(dut.cr_in_y[k].im)),
        tag_x.format,
        2'b0,
        tag_x.sent,
        tag_x.pos,
        tag_x.nibble,
        tag_y.format,
        2'b0,
        tag_y.sent,
        tag_y.pos,
        tag_y.nibble
      };
      $fwrite(dump_fd, "%h", slot_rec);
    end
    $fwrite(dump_fd, "\n");
  endfunction

  // Driver and monitor, one word a cycle at the falling edge
  initial begin
    cycle = -1;
    rst_hold = 0;
    traffic = 1'b0;
    dump_fd = 0;
    dump_lines = 0;
    dump_first = 0;
    count_first = -1;
    count_last = -1;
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

    cycle++;
    if (fec != null) begin
      fec.check_word(cycle, dec_valid, dec_data, dec_pilot, dec_sof, int'(dec_sof_slot));
      if (fec.armed) begin
        if (count_first < 0) count_first = cycle;
        count_last = cycle;
      end
    end

    // Lines count from the first word after reset, as the block numbering does
    if (dump_fd != 0 && rst_n) begin
      if (dump_lines == 0) dump_first = cycle;
      dump_word();
      dump_lines++;
    end

    rst_n = (rst_hold == 0);
    preset_n = rst_n;
    if (rst_hold > 0) rst_hold--;

    if (plant != null) begin
      for (int k = 0; k < PARALLEL; k++) begin
        plant.next(int'(pi_code), xi, xq, yi, yq, tag_x, tag_y);
        adc_xi[8*k+:8] = xi;
        adc_xq[8*k+:8] = xq;
        adc_yi[8*k+:8] = yi;
        adc_yq[8*k+:8] = yq;
        fec.record_tag(cycle, k, tag_x, tag_y);
      end
      fec.record_word(cycle, traffic, !rst_n);
    end
    adc_valid = traffic;
    ->tick;
  endtask

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(tick);
  endtask

  task automatic wait_status(logic [31:0] mask, logic [31:0] value, longint limit, string what,
                             output bit ok);
    logic [31:0] status;
    longint start;
    start = cycle;
    ok = 1'b0;
    while (cycle - start < limit) begin
      apb.read(ADDR_STATUS, status);
      if ((status & mask) == value) begin
        ok = 1'b1;
        $display("cycle %0d: %s (STATUS 0x%08h)", cycle, what, status);
        return;
      end
      wait_cycles(POLL_CYCLES);
    end
    fail($sformatf("%s not reached within %0d cycles (STATUS 0x%08h)", what, limit, status));
  endtask

  // Equalizer taps: the inverse of the static symmetric ISI on xx and yy, nothing across
  task automatic load_taps(real isi_tap);
    real inverse[EQ_TAPS], term[EQ_TAPS], next_term[EQ_TAPS];
    int value;
    foreach (inverse[i]) begin
      inverse[i] = 0.0;
      term[i] = 0.0;
    end
    term[EQ_MAIN] = 1.0;
    for (int n = 0; n < 8; n++) begin
      foreach (inverse[i]) inverse[i] += term[i];
      foreach (next_term[i]) begin
        next_term[i] = 0.0;
        if (i > 0) next_term[i] -= isi_tap * term[i-1];
        if (i < EQ_TAPS - 1) next_term[i] -= isi_tap * term[i+1];
      end
      term = next_term;
    end
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        value = (f == FILT_XX || f == FILT_YY) ?
            int'($floor(inverse[k] * real'(1 << TAP_ACC_FRAC) + 0.5)) : 0;
        apb.write(ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * f + k)), 32'(value) & 32'h000F_FFFF);
        apb.write(ADDR_TAP_BASE + 12'(8 * (EQ_TAPS * f + k) + 4), 32'h0);
      end
    end
    apb.write(ADDR_ACTION, 32'h4);
  endtask

  task automatic configure(output bit ok);
    logic [31:0] mode;
    mode = 32'(format) | (joint_pol ? 32'h10 : 32'h0);
    // The estimator is enabled when the run starts, so the first estimate lands inside it
    apb.write(ADDR_NCO_CTRL, (fest_setting != 0) ? 32'h0 : 32'h1);
    if (fest_setting != 0) apb.write(ADDR_FEST, fest_setting & ~32'h10);
    apb.write(ADDR_NCO_FREQ, 32'h0);
    apb.write(ADDR_FE_CTRL, FE_CTRL_OFF);
    apb.write(ADDR_EQ_CTRL, EQ_CTRL_FROZEN);
    apb.write(ADDR_TED_CTRL, TED_CTRL_MANUAL);
    load_taps(isi);
    apb.write(ADDR_SBPS, sbps_setting);
    apb.write(ADDR_SPREAD, spread_setting);
    apb.write(ADDR_MODE, mode);
    wait_status(32'h1 << STATUS_FORMAT | 32'h1 << STATUS_COMMIT_BUSY, 32'(format) << STATUS_FORMAT,
                commit_wait, "settings committed", ok);
  endtask

  // A new FREQ_EST against the plant offset now
  task automatic fest_poll();
    logic [31:0] value;
    real estimate, error;
    apb.read(ADDR_FREQ_EST, value);
    if (value === fest_last) return;
    fest_last = value;
    if (value[31]) begin
      fest_floors++;
      $display("cycle %0d: FREQ_EST 0x%08h, FLOOR set", cycle, value);
      return;
    end
    fest_updates++;
    estimate = real'($signed(value[23:0])) / 16777216.0;
    error = estimate - plant.dfts;
    if (error < 0.0) error = -error;
    if (error > fest_worst) fest_worst = error;
    $display("cycle %0d: FREQ_EST 0x%08h, %.6e turns per symbol, plant dfTs %.6e", cycle, value,
             estimate, plant.dfts);
  endtask

  // Traffic for a number of symbols per polarization, with frame lock polled throughout
  task automatic run_symbols(longint count);
    logic [31:0] status;
    longint stop;
    longint lost;
    longint next_report;
    stop = cycle + (count + PARALLEL - 1) / PARALLEL;
    lost = 0;
    next_report = cycle + 1048576 / PARALLEL;
    while (cycle < stop) begin
      apb.read(ADDR_STATUS, status);
      if (!status[STATUS_FRAME_LOCK]) begin
        if (lost == 0) fail($sformatf("frame lock lost (STATUS 0x%08h)", status));
        lost++;
      end
      if (fest_setting != 0) fest_poll();
      if (cycle >= next_report) begin
        $display("cycle %0d: %0d symbols, %0d bit errors, %0d onsets", cycle,
                 fec.compared_symbols / 2, fec.bit_errors, fec.onsets);
        next_report += 1048576 / PARALLEL;
      end
      wait_cycles(POLL_CYCLES);
    end
    if (lost != 0) $display("frame lock missing in %0d polls", lost);
  endtask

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

  initial begin
    logic [31:0] value;
    int unsigned slips_x, slips_y, pilot_err, lol;
    real ber, awgn;
    bit ok;

    if (!$value$plusargs("MODE=%s", run_mode)) run_mode = "ber";
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "";
    seed = longint'(plusarg_int("SEED", 1));
    format = (plusarg_int("FORMAT", 0) != 0) ? FMT_16QAM : FMT_QPSK;
    joint_pol = plusarg_int("JOINT_POL", 0) != 0;
    snr_db = plusarg_real("SNR", (format == FMT_16QAM) ? 16.5 : 9.8);
    dfts = plusarg_real("DFTS", 0.0);
    drift = plusarg_real("DRIFT", 0.0);
    if (!$value$plusargs("FEST=%h", fest_setting)) fest_setting = '0;
    fest_last = '0;
    fest_updates = 0;
    fest_floors = 0;
    fest_worst = 0.0;
    linewidth = plusarg_real("LW", 0.5e6);
    isi = plusarg_real("ISI", 0.0);
    symbols = plusarg_int("SYMBOLS", 1048576);
    commit_wait = plusarg_int("COMMIT_WAIT", COMMIT_WAIT);
    lock_frames = plusarg_int("LOCK_FRAMES", ACQUIRE_FRAMES);
    if (!$value$plusargs("SBPS=%h", sbps_setting)) sbps_setting = 32'h0000_0026;
    if (!$value$plusargs("SPREAD=%h", spread_setting)) spread_setting = 32'h0413_0239;

    plant = new(seed, int'((seed * 1237 + 517) % FRAME_LEN), int'((seed * 1237 + 517) % FRAME_LEN),
                format);
    plant.dfts = dfts;
    plant.drift = drift;
    plant.linewidth = linewidth;
    plant.snr_db = snr_db;
    plant.isi = isi;
    fec = new(LATENCY);
    if (dump_path != "") begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) fail($sformatf("cannot open %s", dump_path));
    end

    $display(
        "run %s: PARALLEL %0d, format %0d, joint %0d, SNR %.3f dB, dfTs %.3e, drift %.3e, LW %.3e Hz, ISI %.3f, FEST 0x%08h, seed %0d, %0d symbols",
        run_mode, PARALLEL, format, joint_pol, snr_db, dfts, drift, linewidth, isi, fest_setting,
        seed, symbols);

    rst_hold = 8;
    do @(tick); while (!rst_n);
    configure(ok);
    if (ok) begin
      traffic = 1'b1;
      wait_status(32'h1 << STATUS_FRAME_LOCK, 32'h1 << STATUS_FRAME_LOCK, lock_frames * FRAME_WORDS,
                  "frame lock", ok);
    end
    if (ok) begin
      apb.write(ADDR_ACTION, 32'h2);
      fec.arm(1'b1, 1'b0);
      if (fest_setting != 0) begin
        apb.read(ADDR_FREQ_EST, fest_last);
        apb.write(ADDR_FEST, fest_setting);
      end
      run_symbols(symbols);
      fec.disarm();
      apb.read(ADDR_SLIPS, value);
      slips_x = value[15:0];
      slips_y = value[31:16];
      apb.read(ADDR_PILOT_ERR, value);
      pilot_err = value[15:0] + value[31:16];
      apb.read(ADDR_LOL_COUNT, value);
      lol  = value[15:0];

      ber  = (fec.compared_bits == 0) ? 1.0 : real'(fec.bit_errors) / real'(fec.compared_bits);
      awgn = awgn_ber(format == FMT_16QAM, snr_db);
      $display("BER %.4e over %0d bits (%0d errors), AWGN %.4e", ber, fec.compared_bits,
               fec.bit_errors, awgn);
      // One line for the scripts
      $display(
          "RESULT parallel=%0d format=%0d snr=%.4f dfts=%.4e dfts_end=%.4e fest_updates=%0d fest_floors=%0d fest_worst=%.4e lw=%.4e symbols=%0d bits=%0d errors=%0d onsets=%0d unforced=%0d restores=%0d slips_x=%0d slips_y=%0d pilot_err=%0d lol=%0d count_first=%0d count_last=%0d dump_lines=%0d",
          PARALLEL, format, snr_db, dfts, plant.dfts, fest_updates, fest_floors, fest_worst,
          linewidth, fec.compared_symbols / 2, fec.compared_bits, fec.bit_errors, fec.onsets,
          fec.unforced_onsets, fec.restores, slips_x, slips_y, pilot_err, lol,
          count_first - longint'(DECISION_DELAY) - dump_first,
          count_last - longint'(DECISION_DELAY) - dump_first, dump_lines);

      if (fec.valid_errors != 0) fail($sformatf("%0d o_dec_valid errors", fec.valid_errors));
      if (fec.sof_errors != 0) fail($sformatf("%0d o_dec_sof errors", fec.sof_errors));
      if (fec.pilot_errors != 0) fail($sformatf("%0d pilot slot errors", fec.pilot_errors));
      if (fec.shift_events != 0)
        fail($sformatf("%0d lost or duplicated symbol events", fec.shift_events));
      // Pilot slots are not compared
      if (fec.compared_symbols / 2 < symbols / BLOCK_LEN * (BLOCK_LEN - 1) - 2 * FRAME_LEN)
        fail($sformatf("only %0d symbols compared", fec.compared_symbols / 2));
      if (run_mode == "slip") begin
        if (fec.onsets != 0 || slips_x != 0 || slips_y != 0)
          fail($sformatf(
               "%0d quadrant slips in the data, SLIPS %0d/%0d", fec.onsets, slips_x, slips_y));
        if (lol != 0) fail($sformatf("LOL_COUNT %0d", lol));
        if (fest_setting != 0 && fest_updates == 0)
          fail("no frequency estimate landed inside the run");
      end
    end
    if (dump_fd != 0) $fclose(dump_fd);
    if (apb.failures != 0)
      fail($sformatf("%0d APB failures, first: %s", apb.failures, apb.first_failure));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  end

endmodule
