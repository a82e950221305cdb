// mrd_fest testbench, whose log dv/fest/check_fest.py checks against NumPy
module tb_mrd_fest;
  import mrd_pkg::*;
  import mrd_fest_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int LOAD_LAT = 6;
  localparam int BFLY_LAT = 5;

  // Clock and DUT
  logic                       clk;
  logic                       rst_n;
  logic                       valid;
  mrd_sym_t    [PARALLEL-1:0] x_in;
  mrd_sym_t    [PARALLEL-1:0] y_in;
  logic        [         1:0] size;
  logic                       enable;
  logic        [    US_W-1:0] interval_us;
  logic                       req;
  logic                       restart;
  logic                       busy;
  logic                       est_valid;
  logic signed [   NCO_W-1:0] est_freq;
  logic                       est_floor;
  logic                       floor_event;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_fest #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_x          (x_in),
      .i_y          (y_in),
      .i_size       (size),
      .i_enable     (enable),
      .i_interval_us(interval_us),
      .i_req        (req),
      .i_restart    (restart),
      .o_valid      (est_valid),
      .o_freq       (est_freq),
      .o_floor      (est_floor),
      .o_floor_event(floor_event)
  );

  // The estimator has no busy port, so we read its state
  assign busy = dut.busy;

  // Bookkeeping
  int errors = 0;
  int estimates = 0;
  int cycle;
  int log_fd;
  string log_name;
  bit logging = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // Plant: a tone at f_true turns per symbol on random data, with AWGN
  real    f_true = 0.0;
  real    phase_x = 0.0;
  real    phase_y = 0.0;
  real    sigma = 0.0;
  int     format = 0;
  bit     zero_input = 1'b0;
  longint sym_index = 0;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int level();
    if (format == 2) return 0;
    if (format == 0) return ($urandom_range(1) == 1) ? 143 : -143;
    case ($urandom_range(
        3
    ))
      0: return -192;
      1: return -64;
      2: return 64;
      default: return 192;
    endcase
  endfunction

  function automatic int clip10(real v);
    int r;
    r = $rtoi((v >= 0.0) ? $floor(v + 0.5) : -$floor(-v + 0.5));
    if (r > 511) return 511;
    if (r < -512) return -512;
    return r;
  endfunction

  function automatic mrd_sym_t make_sym(real phase);
    real re;
    real im;
    real sr;
    real si;
    mrd_sym_t s;
    if (zero_input) return '0;
    sr   = real'(level());
    si   = real'(level());
    re   = sr * $cos(phase) - si * $sin(phase) + sigma * gauss();
    im   = sr * $sin(phase) + si * $cos(phase) + sigma * gauss();
    s.re = SYM_W'(clip10(re));
    s.im = SYM_W'(clip10(im));
    return s;
  endfunction

  function automatic void next_word(bit word_valid);
    real turn;
    valid = word_valid;
    for (int k = 0; k < PARALLEL; k++) begin
      turn = f_true * real'(sym_index);
      turn = turn - $floor(turn);
      x_in[k] = make_sym(2.0 * PI * turn + phase_x);
      y_in[k] = make_sym(2.0 * PI * turn + phase_y);
      sym_index++;
    end
  endfunction

  function automatic string word_line();
    string line;
    line = $sformatf("W %0d", valid);
    for (int k = 0; k < PARALLEL; k++)
    line = {line, $sformatf(" %0d %0d", int'($signed(x_in[k].re)), int'($signed(x_in[k].im)))};
    for (int k = 0; k < PARALLEL; k++)
    line = {line, $sformatf(" %0d %0d", int'($signed(y_in[k].re)), int'($signed(y_in[k].im)))};
    return line;
  endfunction

  function automatic string val_str(mrd_fest_val_t value);
    return $sformatf("%0d %0d", int'($signed(value.re)), int'($signed(value.im)));
  endfunction

  // Word driver, the one caller of next_word. The flow below sets
  // drive_valid and log_words just after a rising edge for the word driven at
  // the following falling edge.
  bit drive_valid = 1'b0;
  bit log_words = 1'b0;

  always @(negedge clk) begin
    next_word(drive_valid);
    if (log_words) $fdisplay(log_fd, "%s", word_line());
  end

  // Probes of the FFT input and of the last stage
  always @(negedge clk) begin
    if (logging && rst_n) begin
      if (dut.load_v_r[LOAD_LAT-1]) begin
        for (int p = 0; p < 2; p++)
        $fdisplay(
            log_fd, "P %0d %s %s", dut.wr_addr[p], val_str(dut.wr_x[p]), val_str(dut.wr_y[p])
        );
      end
      if (dut.bfly_last_r[BFLY_LAT-1]) begin
        $fdisplay(log_fd, "B %0d %s %s", dut.bfly_top_r[BFLY_LAT-1], val_str(dut.bfly_x_top),
                  val_str(dut.bfly_y_top));
        $fdisplay(log_fd, "B %0d %s %s", dut.bfly_bot_r[BFLY_LAT-1], val_str(dut.bfly_x_bot),
                  val_str(dut.bfly_y_bot));
      end
    end
  end

  // One step: just after the next rising edge, outputs of the new cycle are
  // stable and the word of this cycle is still to be driven
  task automatic step(bit word_valid);
    @(posedge clk);
    #1;
    drive_valid = word_valid;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (busy) begin
      step(1'b1);
      guard++;
      if (guard > 100000) begin
        fail("estimator never went idle");
        return;
      end
    end
  endtask

  // One requested estimate. Gaps (count of valid words before each invalid
  // word) are applied during the capture. A reset, or a restart when
  // use_restart is set, can be given after reset_after cycles, in which case
  // nothing may come out. With timer_start set we are already in the cycle in
  // which the interval timer must start the estimate, and nothing is requested.
  task automatic run_estimate(input int size_code, input string kind, input int gaps[$],
                              input int reset_after, input bit use_restart = 1'b0,
                              input bit timer_start = 1'b0);
    int words;
    int run;
    int gap_index;
    int since_gap;
    int cycles;
    bit done;
    words = (256 << size_code) / PARALLEL;
    if (!timer_start) wait_idle();
    phase_x = 2.0 * PI * real'($urandom) / 4294967296.0;
    phase_y = 2.0 * PI * real'($urandom) / 4294967296.0;
    size = 2'(size_code);

    // Request in this cycle, so the capture looks from the next word on
    if (!timer_start) begin
      step(1'b1);
      req = 1'b1;
    end
    if (reset_after < 0) begin
      logging = 1'b1;
      $fdisplay(log_fd, "E %0d %0d %0d %.12e %s %0d", estimates, 8 + size_code, PARALLEL, f_true,
                kind, gaps.size());
    end
    run = 0;
    gap_index = 0;
    since_gap = 0;
    cycles = 0;
    done = 1'b0;
    while (!done) begin
      bit word_valid;
      step(1'b1);
      req = 1'b0;
      cycles++;
      if (est_valid || floor_event) begin
        if (reset_after >= 0) fail("estimate came out of an abandoned FFT");
        $fdisplay(log_fd, "R %0d %0d %0d %0d %0d", est_valid, int'(est_freq), floor_event,
                  dut.peak_bin, cycles);
        if (est_valid == floor_event) fail("result strobes disagree");
        if (floor_event && !est_floor) fail("FLOOR status not set with the event");
        if (est_valid && est_floor) fail("FLOOR status still set after an accepted estimate");
        done = 1'b1;
      end
      if (cycles == 1 && !busy)
        fail(
            timer_start ? "interval timer did not start the estimate" :
                           "request not taken while idle");
      word_valid = 1'b1;
      if (run < words && gap_index < gaps.size() && since_gap == gaps[gap_index]) begin
        word_valid = 1'b0;
        gap_index++;
        since_gap = 0;
      end
      drive_valid = word_valid;
      log_words   = (run < words) && (reset_after < 0);
      if (run < words) begin
        run = word_valid ? run + 1 : 0;
        since_gap = word_valid ? since_gap + 1 : 0;
      end
      if (use_restart && cycles == reset_after - 1) req = 1'b1;
      if (reset_after >= 0 && cycles == reset_after && use_restart) begin
        abandon_by_restart();
        done = 1'b1;
      end
      if (reset_after >= 0 && cycles == reset_after && !use_restart) begin
        rst_n = 1'b0;
        repeat (3) begin
          step(1'b1);
          if (est_valid || floor_event) fail("result strobe while in reset");
        end
        rst_n = 1'b1;
        step(1'b1);
        if (busy) fail("busy right after reset");
        for (int i = 0; i < 8000; i++) begin
          step(1'b1);
          if (est_valid || floor_event || busy) fail("output or activity after reset");
        end
        done = 1'b1;
      end
      if (cycles > 200000) begin
        fail("estimate never finished");
        done = 1'b1;
      end
    end
    log_words = 1'b0;
    logging   = 1'b0;
    if (reset_after < 0) estimates++;
  endtask

  // Restart pulse in this cycle. The request pending from the cycle before and
  // a request in the restart cycle are both dropped, so nothing may start or
  // come out afterwards.
  task automatic abandon_by_restart();
    bit floor_before;
    floor_before = est_floor;
    restart = 1'b1;
    req = 1'b1;
    step(1'b1);
    restart = 1'b0;
    req = 1'b0;
    if (busy) fail("busy in the cycle after the restart");
    if (est_floor != floor_before) fail("FREQ_EST.FLOOR changed by the restart");
    for (int i = 0; i < 8000; i++) begin
      if (est_valid || floor_event) fail("result strobe after the restart");
      if (busy) begin
        fail("estimate started after the restart without a request");
        break;
      end
      step(1'b1);
    end
  endtask

  // One-cycle reset in cycle when of a periodic estimate, counted from its
  // first busy cycle. The reset leaves the timer run out, so with FEST.ENABLE
  // set the next estimate starts in the first cycle after the release, gives
  // the estimate of its own capture, and the one after it starts a whole
  // interval later.
  task automatic run_reset_pulse(input int size_code, input int interval, input int when);
    int guard;
    int start_cycle;
    int rise;
    int expect_period;
    int no_gaps[$];
    wait_idle();
    size = 2'(size_code);
    interval_us = US_W'(interval);
    enable = 1'b1;
    guard = 0;
    while (!busy && guard < 1000000) begin
      step(1'b1);
      guard++;
    end
    if (!busy) fail("periodic estimate did not start");
    repeat (when) begin
      step(1'b1);
      if (est_valid || floor_event) begin
        fail("estimate came out before the reset pulse");
        break;
      end
    end
    rst_n = 1'b0;
    step(1'b1);
    rst_n = 1'b1;
    if (busy) fail("busy in the first cycle after a one-cycle reset");
    start_cycle = cycle;
    run_estimate(size_code, "clean", no_gaps, -1, 1'b0, 1'b1);

    rise  = -1;
    guard = 0;
    while (rise < 0 && guard < 1000000) begin
      step(1'b1);
      guard++;
      if (est_valid || floor_event) fail("result strobe between two periodic estimates");
      if (busy) rise = cycle;
    end
    enable = 1'b0;
    expect_period = US_CYCLES * interval + interval / US_LONG_EVERY;
    if (rise - 1 - start_cycle != expect_period)
      fail($sformatf(
           "estimate after the reset pulse followed by one %0d cycles later, expected %0d",
           rise - 1 - start_cycle,
           expect_period
           ));
    wait_idle();
  endtask

  // The interval timer starts again at a restart, so the next periodic
  // estimate starts a whole interval after the restart cycle
  task automatic run_restart_timer(input logic [1:0] size_code, input int interval,
                                   input int restart_after);
    int rise;
    int restart_cycle;
    int expect_period;
    int guard;
    wait_idle();
    size = size_code;
    interval_us = US_W'(interval);
    enable = 1'b1;
    guard = 0;
    while (!busy && guard < 1000000) begin
      step(1'b1);
      guard++;
    end
    repeat (restart_after) step(1'b1);
    restart = 1'b1;
    restart_cycle = cycle;
    step(1'b1);
    restart = 1'b0;
    if (busy) fail("busy in the cycle after the restart");
    rise  = -1;
    guard = 0;
    while (rise < 0 && guard < 1000000) begin
      if (est_valid || floor_event) fail("result strobe after the restart");
      step(1'b1);
      guard++;
      if (busy) rise = cycle;
    end
    enable = 1'b0;
    expect_period = US_CYCLES * interval + interval / US_LONG_EVERY;
    if (rise - 1 - restart_cycle != expect_period)
      fail($sformatf(
           "periodic estimate started %0d cycles after the restart, expected %0d",
           rise - 1 - restart_cycle,
           expect_period
           ));
    wait_idle();
  endtask

  // Periodic estimates: start-to-start time and estimate time against the interval
  task automatic run_periodic(input int size_code, input int interval);
    int rises[$];
    bit last_busy;
    int expect_period;
    int guard;
    int busy_cycles;
    int longest;
    wait_idle();
    size = 2'(size_code);
    interval_us = US_W'(interval);
    enable = 1'b1;
    last_busy = 0;
    busy_cycles = 0;
    longest = 0;
    guard = 0;
    while (rises.size() < 4 && guard < 1000000) begin
      step(1'b1);
      guard++;
      if (busy && !last_busy) rises.push_back(cycle);
      if (busy) busy_cycles++;
      if (!busy && last_busy) begin
        longest = (busy_cycles > longest) ? busy_cycles : longest;
        busy_cycles = 0;
      end
      last_busy = busy;
    end
    enable = 1'b0;
    expect_period = US_CYCLES * interval + interval / US_LONG_EVERY;
    if (rises.size() < 4) fail("periodic estimates did not start");
    for (int i = 1; i < rises.size(); i++) begin
      if (rises[i] - rises[i-1] != expect_period)
        fail($sformatf(
             "estimate period %0d cycles, expected %0d for %0d us",
             rises[i] - rises[i-1],
             expect_period,
             interval
             ));
    end
    if (longest == 0 || longest > US_CYCLES * (8 << size_code))
      fail(
          $sformatf(
          "estimate of size %0d took %0d cycles, more than the minimum interval", size_code, longest
          ));
    $display("periodic: size %0d, interval %0d us, period %0d cycles, estimate %0d cycles",
             size_code, interval, expect_period, longest);
    wait_idle();
  endtask

  // A request during an estimate starts the next one right after it, and
  // nothing starts without a request while FEST.ENABLE is clear
  task automatic run_pending();
    int idle_cycles;
    int guard;
    wait_idle();
    size = 2'd0;
    step(1'b1);
    req = 1'b1;
    step(1'b1);
    req = 1'b0;
    repeat (100) step(1'b1);
    if (!busy) fail("requested estimate not running");
    req = 1'b1;
    step(1'b1);
    req   = 1'b0;
    guard = 0;
    while (busy && guard < 100000) begin
      step(1'b1);
      guard++;
    end
    idle_cycles = 0;
    while (!busy && idle_cycles < 10) begin
      step(1'b1);
      idle_cycles++;
    end
    if (idle_cycles != 1)
      fail($sformatf("pending request started after %0d idle cycles, expected 1", idle_cycles));
    wait_idle();
    for (int i = 0; i < 20000; i++) begin
      step(1'b1);
      if (busy) begin
        fail("estimate started without a request");
        break;
      end
    end
  endtask

  // Test selection
  string test_name;
  int seed = 1;
  int count = 8;
  int sizes = 7;
  real snr_db = -1.0;
  int python_status;
  int gaps_none[$];

  initial begin
    rst_n = 1'b0;
    req = 1'b0;
    restart = 1'b0;
    enable = 1'b0;
    size = 2'd2;
    interval_us = 16'd100;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sweep";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FORMAT=%d", format));
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("SIZES=%d", sizes));
    void'($value$plusargs("SNR=%f", snr_db));
    sigma = (snr_db < 0.0) ? 0.0 : $sqrt(10.0 * 64.0 * 64.0 / $pow(10.0, snr_db / 10.0) / 2.0);
    void'($urandom(seed));

    void'($system("mkdir -p build/fest"));
    log_name = $sformatf("build/fest/%s_p%0d_f%0d_s%0d.log", test_name, PARALLEL, format, seed);
    log_fd   = $fopen(log_name, "w");
    if (log_fd == 0) begin
      $display("TEST FAILED: cannot write %s", log_name);
      $finish;
    end

    repeat (4) begin
      step(1'b0);
      if (est_valid || floor_event) fail("result strobe while in reset");
    end
    rst_n = 1'b1;
    repeat (4) step(1'b1);

    case (test_name)
      // Offsets across the whole range at every size
      "sweep": begin
        for (int s = 0; s < 3; s++) begin
          if (sizes[s]) begin
            for (int i = 0; i < count; i++) begin
              f_true = -0.12 + 0.24 * (real'(i) + real'($urandom) / 4294967296.0) / real'(count);
              run_estimate(s, (snr_db < 0.0 && format == 0) ? "clean" : "noisy", gaps_none, -1);
            end
          end
        end
      end

      // All-zero input and noise alone
      "floor": begin
        for (int s = 0; s < 3; s++) begin
          zero_input = 1'b1;
          run_estimate(s, "floor", gaps_none, -1);
          zero_input = 1'b0;
          sigma = 200.0;
          format = 2;
          run_estimate(s, "noise", gaps_none, -1);
          sigma  = 0.0;
          format = 0;
          f_true = 0.01;
          run_estimate(s, "clean", gaps_none, -1);
          if (est_floor) fail("FREQ_EST.FLOOR still set after an accepted estimate");
        end
      end

      // Gaps during the capture
      "gap": begin
        for (int i = 0; i < count; i++) begin
          int gaps[$];
          int s;
          s = i % 3;
          gaps.delete();
          repeat (1 + $urandom_range(2)) gaps.push_back($urandom_range((256 << s) / PARALLEL - 1));
          f_true = -0.1 + 0.2 * real'($urandom) / 4294967296.0;
          run_estimate(s, "clean", gaps, -1);
        end
      end

      // Reset in the middle of the FFT or anywhere in an estimate, then a
      // clean estimate
      "reset": begin
        for (int i = 0; i < count; i++) begin
          int s;
          int total;
          int when;
          s = i % 3;
          total = (256 << s) / PARALLEL + (9 + s) * (128 << s) + 5 * (8 + s) + 81;
          if (i % 2 == 0)
            when = (256 << s) / PARALLEL + (128 << s) + 1 + $urandom_range(4 * (128 << s));
          else when = 1 + $urandom_range(total - 2);
          f_true = -0.1 + 0.2 * real'($urandom) / 4294967296.0;
          run_estimate(s, "reset", gaps_none, when);
          run_estimate(s, "clean", gaps_none, -1);
        end
      end

      // One-cycle reset with FEST.ENABLE set, first 196 cycles into an estimate
      // of 512 points (in its load phase at 16 and 128), then in the load phase,
      // the capture, anywhere, and within the last hundred cycles of an estimate
      "reset_pulse": begin
        for (int i = 0; i < count; i++) begin
          int s;
          int words;
          int total;
          int when;
          s = (i + 1) % 3;
          words = (256 << s) / PARALLEL;
          total = words + (9 + s) * (128 << s) + 5 * (8 + s) + 81;
          case (i % 6)
            1: when = $urandom_range(words - 1);
            3: when = $urandom_range(total - 3);
            5: when = total - 3 - $urandom_range(90);
            default: when = (i == 0) ? 196 : words + $urandom_range((128 << s) + LOAD_LAT - 1);
          endcase
          f_true = -0.1 + 0.2 * real'($urandom) / 4294967296.0;
          run_reset_pulse(s, 16, when);
        end
      end

      // Within half a bin of either edge of the range, at every size
      "edge": begin
        for (int s = 0; s < 3; s++) begin
          for (int i = 0; i < count; i++) begin
            real depth;
            depth = 0.5 * (real'(i) + real'($urandom) / 4294967296.0) / real'(count);
            f_true = (i % 2 == 0) ? 0.125 - depth / real'(1024 << s) : -0.125 + depth / real'(1024 << s);
            run_estimate(s, "clean", gaps_none, -1);
          end
        end
      end

      // Restart in the capture, in the FFT and in the last cycles of the
      // interpolation, then a clean estimate, and the interval timer
      "restart": begin
        for (int i = 0; i < count; i++) begin
          int s;
          int words;
          int total;
          int when;
          s = i % 3;
          words = (256 << s) / PARALLEL;
          total = words + (9 + s) * (128 << s) + 5 * (8 + s) + 81;
          case (i % 3)
            0: when = 1 + $urandom_range(words - 1);
            1: when = words + (128 << s) + 1 + $urandom_range(4 * (128 << s));
            default: when = total - 1 - $urandom_range(11);
          endcase
          // Every other restart comes with FREQ_EST.FLOOR set, which it keeps
          if (i % 2 == 1) begin
            zero_input = 1'b1;
            run_estimate(s, "floor", gaps_none, -1);
            zero_input = 1'b0;
          end
          f_true = -0.1 + 0.2 * real'($urandom) / 4294967296.0;
          run_estimate(s, "reset", gaps_none, when, 1'b1);
          run_estimate(s, "clean", gaps_none, -1);
        end
        for (int s = 0; s < 3; s++) run_restart_timer(2'(s), 8 << s, 100 + $urandom_range(1000));
      end

      // Interval timer
      "interval": begin
        for (int s = 0; s < 3; s++) run_periodic(s, 8 << s);
        run_periodic(0, 51);
        run_pending();
      end

      default: fail({"unknown test ", test_name});
    endcase

    $fclose(log_fd);
    if (estimates > 0) begin
      python_status = $system({"${PYTHON:-python3} dv/fest/check_fest.py ", log_name});
      if (python_status != 0)
        fail($sformatf("check_fest.py reported failures (%0d)", python_status));
    end
    if (errors == 0 && (estimates > 0 || test_name == "interval")) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: nothing checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
