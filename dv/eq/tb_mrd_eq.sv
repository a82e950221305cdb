// Unit testbench for mrd_eq
module tb_mrd_eq;
  import mrd_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam int unsigned FILTER_LEN = 11;
  localparam int unsigned CENTRE = 5;
  localparam longint OUT_MAX = 511;
  localparam longint OUT_MIN = -512;
  localparam longint ROUND_OFFSET = 512;
  localparam int unsigned ROUND_SHIFT = 10;

  // Clock and DUT
  logic clk;
  logic rst_n = 1'b0;
  mrd_side_t in_side = '0;
  mrd_fe_sym_t [PARALLEL-1:0] in_x = '0;
  mrd_fe_sym_t [PARALLEL-1:0] in_y = '0;
  mrd_tap_t [EQ_TAP_COUNT-1:0] in_taps = '0;
  mrd_side_t out_side;
  mrd_sym_t [PARALLEL-1:0] out_x;
  mrd_sym_t [PARALLEL-1:0] out_y;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_eq #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_side (in_side),
      .i_x    (in_x),
      .i_y    (in_y),
      .i_taps (in_taps),
      .o_side (out_side),
      .o_x    (out_x),
      .o_y    (out_y)
  );

  // Run length, set from plusargs at time zero
  int unsigned seed = 1;
  int unsigned words = 0;
  int unsigned max_cycles = 0;

  // Watchdog
  initial begin
    #1;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  // Model state: every word since the last reset, and one record per clock edge
  longint x_re[$];
  longint x_im[$];
  longint y_re[$];
  longint y_im[$];
  mrd_tap_t [EQ_TAP_COUNT-1:0] tap_history[$];

  typedef struct {
    bit        live;
    int        epoch;
    int        word;
    mrd_side_t side;
  } edge_record_t;

  edge_record_t records[$];
  int epoch = 0;
  int word_count = 0;

  int want_x_re[PARALLEL];
  int want_x_im[PARALLEL];
  int want_y_re[PARALLEL];
  int want_y_im[PARALLEL];
  bit want_saturated[PARALLEL][4];

  // Scoreboard
  int unsigned errors = 0;
  int unsigned live_checks = 0;
  int unsigned zero_checks = 0;
  int unsigned after_reset_checks = 0;
  int unsigned saturated_outputs = 0;
  int unsigned linear_outputs = 0;
  int unsigned mid_resets = 0;

  function automatic int clamp_output(longint value, output bit saturated);
    saturated = 1'b0;
    if (value > OUT_MAX) begin
      saturated = 1'b1;
      return int'(OUT_MAX);
    end
    if (value < OUT_MIN) begin
      saturated = 1'b1;
      return int'(OUT_MIN);
    end
    return int'(value);
  endfunction

  function automatic longint sample_at(int pol, bit imag, longint n);
    if (n < 0) begin
      errors++;
      $display("testbench needs sample %0d before the first word", n);
      return 0;
    end
    if (pol == 0) return imag ? x_im[n] : x_re[n];
    return imag ? y_im[n] : y_re[n];
  endfunction

  // X = hxx*x + hxy*y and Y = hyx*x + hyy*y, tap k on sample n + 5 - k
  task automatic model_word(int w);
    for (int k = 0; k < int'(PARALLEL); k++) begin
      longint n = longint'(w) * longint'(PARALLEL) + longint'(k);
      for (int out_pol = 0; out_pol < 2; out_pol++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        bit saturated_re;
        bit saturated_im;
        int result_re;
        int result_im;
        for (int in_pol = 0; in_pol < 2; in_pol++) begin
          int filter = 2 * out_pol + in_pol;
          for (int j = 0; j < FILTER_LEN; j++) begin
            longint m = n + longint'(CENTRE) - longint'(j);
            longint h_re = longint'(tap_history[w][filter*FILTER_LEN+j].re);
            longint h_im = longint'(tap_history[w][filter*FILTER_LEN+j].im);
            longint s_re = sample_at(in_pol, 1'b0, m);
            longint s_im = sample_at(in_pol, 1'b1, m);
            acc_re += h_re * s_re - h_im * s_im;
            acc_im += h_re * s_im + h_im * s_re;
          end
        end
        result_re = clamp_output((acc_re + ROUND_OFFSET) >>> ROUND_SHIFT, saturated_re);
        result_im = clamp_output((acc_im + ROUND_OFFSET) >>> ROUND_SHIFT, saturated_im);
        if (out_pol == 0) begin
          want_x_re[k] = result_re;
          want_x_im[k] = result_im;
        end else begin
          want_y_re[k] = result_re;
          want_y_im[k] = result_im;
        end
        want_saturated[k][2*out_pol]   = saturated_re;
        want_saturated[k][2*out_pol+1] = saturated_im;
      end
    end
  endtask

  task automatic clear_expected();
    for (int k = 0; k < int'(PARALLEL); k++) begin
      want_x_re[k] = 0;
      want_x_im[k] = 0;
      want_y_re[k] = 0;
      want_y_im[k] = 0;
      want_saturated[k] = '{default: 1'b0};
    end
  endtask

  task automatic mismatch(string what, int slot, int got, int want);
    errors++;
    if (errors <= 10) begin
      $display("cycle %0d slot %0d %s: got %0d, expected %0d", cycle, slot, what, got, want);
    end
  endtask

  // Compare the outputs of this edge with the word that entered LAT_EQ edges ago
  task automatic check_outputs();
    edge_record_t record;
    mrd_side_t want_side;
    bit live;
    if (records.size() < LAT_EQ) return;
    record = records[0];
    live   = record.live && record.epoch == epoch;
    if (live) begin
      model_word(record.word);
      want_side = record.side;
      live_checks++;
      if (mid_resets > 0) after_reset_checks++;
    end else begin
      clear_expected();
      want_side = '0;
      zero_checks++;
    end

    if (out_side !== want_side) begin
      mismatch("side", 0, int'(out_side), int'(want_side));
    end
    if (!live) return;
    for (int k = 0; k < int'(PARALLEL); k++) begin
      if (int'(out_x[k].re) != want_x_re[k]) mismatch("x.re", k, int'(out_x[k].re), want_x_re[k]);
      if (int'(out_x[k].im) != want_x_im[k]) mismatch("x.im", k, int'(out_x[k].im), want_x_im[k]);
      if (int'(out_y[k].re) != want_y_re[k]) mismatch("y.re", k, int'(out_y[k].re), want_y_re[k]);
      if (int'(out_y[k].im) != want_y_im[k]) mismatch("y.im", k, int'(out_y[k].im), want_y_im[k]);
      if (live) begin
        for (int c = 0; c < 4; c++) begin
          if (want_saturated[k][c]) saturated_outputs++;
          else linear_outputs++;
        end
      end
    end
  endtask

  // Record what the DUT samples at this edge
  task automatic capture_inputs();
    edge_record_t record;
    // The datapath has no reset, so words taken during a reset still fill
    // the window of the words after it
    for (int k = 0; k < int'(PARALLEL); k++) begin
      x_re.push_back(longint'(in_x[k].re));
      x_im.push_back(longint'(in_x[k].im));
      y_re.push_back(longint'(in_y[k].re));
      y_im.push_back(longint'(in_y[k].im));
    end
    tap_history.push_back(in_taps);
    if (!rst_n) begin
      epoch++;
      record = '{live: 1'b0, epoch: epoch, word: word_count, side: '0};
    end else begin
      record = '{live: 1'b1, epoch: epoch, word: word_count, side: in_side};
    end
    word_count++;
    records.push_back(record);
    if (records.size() > LAT_EQ) void'(records.pop_front());
  endtask

  // Stimulus
  function automatic logic signed [FE_W-1:0] random_sample(bit quiet);
    int unsigned pick = $urandom_range(15);
    if (pick == 0) return FE_W'(OUT_MIN);
    if (pick == 1) return FE_W'(OUT_MAX);
    if (quiet) return FE_W'(int'($urandom_range(128)) - 64);
    return FE_W'($urandom);
  endfunction

  function automatic logic signed [TAP_W-1:0] small_tap(int unsigned span);
    return TAP_W'(int'($urandom_range(2 * span)) - int'(span));
  endfunction

  function automatic mrd_tap_t [EQ_TAP_COUNT-1:0] random_taps();
    mrd_tap_t [EQ_TAP_COUNT-1:0] taps;
    int unsigned mode = $urandom_range(3);
    for (int f = 0; f < 4; f++) begin
      for (int j = 0; j < FILTER_LEN; j++) begin
        int t = f * FILTER_LEN + j;
        case (mode)
          0: begin
            taps[t].re = TAP_W'($urandom);
            taps[t].im = TAP_W'($urandom);
          end
          1: begin
            taps[t].re = small_tap(48);
            taps[t].im = small_tap(48);
          end
          2: begin
            taps[t].re = small_tap(16);
            taps[t].im = small_tap(16);
            if (j == CENTRE && (f == 0 || f == 3)) begin
              taps[t].re = TAP_W'(int'($urandom_range(400)) + 800);
            end
          end
          default: begin
            taps[t] = '0;
            if ($urandom_range(7) == 0) begin
              taps[t].re = ($urandom_range(1) == 0) ? TAP_W'(-2048) : TAP_W'(2047);
              taps[t].im = ($urandom_range(1) == 0) ? TAP_W'(-2048) : TAP_W'(2047);
            end
          end
        endcase
      end
    end
    return taps;
  endfunction

  // Main loop
  int unsigned cycle = 0;
  int unsigned tap_hold = 0;
  int unsigned reset_left = 0;
  int unsigned reset_at[2];

  initial begin
    bit quiet;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = (PARALLEL >= 128) ? 300 : 2000;
    max_cycles = words + 200;
    void'($urandom(seed));
    #1;
    reset_at[0] = words / 3 + $urandom_range(20);
    reset_at[1] = 2 * words / 3 + $urandom_range(20);
    reset_left  = 3;

    for (cycle = 0; cycle < words; cycle++) begin
      @(posedge clk);
      check_outputs();
      capture_inputs();

      // Next cycle's reset
      if (reset_left > 0) reset_left--;
      if (cycle == reset_at[0] || cycle == reset_at[1]) begin
        reset_left = 1 + $urandom_range(2);
        mid_resets++;
      end
      rst_n <= (reset_left == 0);

      // Next cycle's word and taps
      begin
        mrd_side_t side;
        mrd_fe_sym_t [PARALLEL-1:0] x;
        mrd_fe_sym_t [PARALLEL-1:0] y;
        side = mrd_side_t'($urandom);
        side.valid = ($urandom_range(4) != 0);
        quiet = ($urandom_range(1) == 0);
        for (int k = 0; k < int'(PARALLEL); k++) begin
          x[k].re = side.valid ? random_sample(quiet) : '0;
          x[k].im = side.valid ? random_sample(quiet) : '0;
          y[k].re = side.valid ? random_sample(quiet) : '0;
          y[k].im = side.valid ? random_sample(quiet) : '0;
        end
        in_side <= side;
        in_x <= x;
        in_y <= y;
      end
      if (tap_hold == 0) begin
        in_taps <= random_taps();
        tap_hold = $urandom_range(4);
      end else begin
        tap_hold--;
      end
    end

    $display("checked %0d live words (%0d after a mid-run reset), %0d reset words", live_checks,
             after_reset_checks, zero_checks);
    $display("outputs saturated %0d, in range %0d", saturated_outputs, linear_outputs);
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (mid_resets < 2 || after_reset_checks < words / 4)
      $display("TEST FAILED: mid-run resets not exercised");
    else if (live_checks < words / 2) $display("TEST FAILED: too few words checked");
    else if (saturated_outputs == 0 || linear_outputs == 0)
      $display("TEST FAILED: saturation or linear range not exercised");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
