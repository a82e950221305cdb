// mrd_ted_loop testbench against a model of the loop equations
module tb_mrd_ted_loop;
  import mrd_pkg::*;
  import mrd_ted_pkg::*;

  parameter int unsigned PARALLEL = 16;

  // Loop equations, written from doc/timing.rst
  localparam longint PHASE_MOD = 64'sd1 << 30;
  localparam longint INTEG_HI = (64'sd1 << 30) - 1;
  localparam longint INTEG_LO = -(64'sd1 << 30);
  localparam longint STEP_HI = (64'sd1 << 29) - 1;
  localparam longint STEP_LO = -(64'sd1 << 29);
  localparam int BOOST_P = 1;
  localparam int BOOST_I = 3;
  localparam int ERR_HI = (1 << 21) - 1;
  localparam int ERR_LO = -(1 << 21);
  localparam int RANDOM_CYCLES = 40000;

  logic clk;
  logic rst_n;
  logic restart = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                        valid;
  logic signed [TED_ERR_W-1:0] err;
  logic                        acquire;
  logic                        hold;
  logic                        freeze;
  logic                        manual;
  logic        [          7:0] manual_code;
  logic        [          3:0] kp_shift;
  logic        [          3:0] ki_shift;
  logic        [          7:0] code;

  mrd_ted_loop u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_restart    (restart),
      .i_valid      (valid),
      .i_err        (err),
      .i_acquire    (acquire),
      .i_hold       (hold),
      .i_freeze     (freeze),
      .i_manual     (manual),
      .i_manual_code(manual_code),
      .i_kp_shift   (kp_shift),
      .i_ki_shift   (ki_shift),
      .o_code       (code)
  );

  // Model state: two words in flight, then the update
  longint integ_m;
  longint phase_m;
  int     code_m;
  bit     valid_m [2];
  longint prop_m  [2];
  longint inc_m   [2];

  function automatic longint sat(longint v, longint lo, longint hi);
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  task automatic model_edge();
    longint phase_next;
    phase_next = phase_m;
    if (manual) begin
      phase_next = longint'(manual_code) << 22;
    end else if (valid_m[1] && !hold) begin
      phase_next = phase_m + (integ_m >>> 4);
      if (!freeze) begin
        phase_next += sat(prop_m[1], STEP_LO, STEP_HI);
        integ_m = sat(integ_m + inc_m[1], INTEG_LO, INTEG_HI);
      end
    end
    phase_m = ((phase_next % PHASE_MOD) + PHASE_MOD) % PHASE_MOD;
    if (restart && !manual) integ_m = 0;
    code_m = manual ? int'(manual_code) : int'(phase_m >>> 22);
    valid_m[1] = valid_m[0];
    prop_m[1] = prop_m[0];
    inc_m[1] = inc_m[0];
    valid_m[0] = valid;
    prop_m[0] = longint'(err) <<< (16 + (acquire ? BOOST_P : 0) - int'(kp_shift));
    inc_m[0] = longint'(err) <<< (16 + (acquire ? BOOST_I : 0) - int'(ki_shift));
    if (!rst_n) begin
      integ_m = 0;
      phase_m = 0;
      code_m  = 0;
      valid_m = '{default: 1'b0};
    end
  endtask

  int errors;
  int checks;

  // Inputs change on the falling edge, the model follows the rising edge
  task automatic cycle();
    @(posedge clk);
    model_edge();
    @(negedge clk);
    checks++;
    if (int'(code) != code_m) begin
      if (errors < 10) $display("ERROR: cycle %0d: code %0d, model %0d", checks, code, code_m);
      errors++;
    end
  endtask

  task automatic word(int e, bit v);
    valid <= v;
    err   <= TED_ERR_W'(e);
    cycle();
  endtask

  function automatic int random_err();
    case ($urandom_range(
        3
    ))
      0: return int'($urandom_range(2 * ERR_HI + 1)) + ERR_LO;
      1: return ($urandom_range(1) != 0) ? ERR_HI : ERR_LO;
      default: return int'($urandom_range(4095)) - 2048;
    endcase
  endfunction

  int seed;
  int start_code;
  longint clamp_seen;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    valid = 1'b0;
    err = '0;
    acquire = 1'b0;
    hold = 1'b0;
    freeze = 1'b0;
    manual = 1'b0;
    manual_code = '0;
    kp_shift = 4'd6;
    ki_shift = 4'd12;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    integ_m = 0;
    phase_m = 0;
    code_m = 0;
    valid_m = '{default: 1'b0};
    prop_m = '{default: 0};
    inc_m = '{default: 0};

    // Lower clamp: full negative errors at the largest integrator gain
    kp_shift = 4'd15;
    ki_shift = 4'd0;
    repeat (8) word(ERR_LO, 1'b1);
    repeat (3) word(0, 1'b0);
    clamp_seen = integ_m;
    if (clamp_seen != INTEG_LO) begin
      $display("ERROR: model integrator %0d, not at the lower clamp", clamp_seen);
      errors++;
    end

    // Held at the clamp, each valid word turns the code back by 16
    freeze <= 1'b1;
    repeat (3) word(0, 1'b0);
    start_code = int'(code);
    for (int w = 1; w <= 8; w++) begin
      word(ERR_HI, 1'b1);
      repeat (2) word(0, 1'b0);
      if (int'(code) != ((start_code - 16 * w) & 255)) begin
        $display("ERROR: code %0d after %0d frozen words from %0d, loop equations give %0d", code,
                 w, start_code, (start_code - 16 * w) & 255);
        errors++;
      end
    end
    freeze <= 1'b0;

    // One full positive error from the lower clamp saturates at the upper one
    word(ERR_HI, 1'b1);
    repeat (3) word(0, 1'b0);
    if (integ_m != INTEG_HI) begin
      $display("ERROR: model integrator %0d, not at the upper clamp", integ_m);
      errors++;
    end
    repeat (8) word(0, 1'b1);

    // A restart clears the integrator and keeps the code, so a frozen loop
    // stands still afterwards
    freeze <= 1'b1;
    repeat (3) word(0, 1'b0);
    start_code = int'(code);
    restart <= 1'b1;
    word(0, 1'b0);
    restart <= 1'b0;
    if (integ_m != 0) begin
      $display("ERROR: model integrator %0d after a restart", integ_m);
      errors++;
    end
    repeat (8) word(0, 1'b1);
    if (int'(code) != start_code) begin
      $display("ERROR: code %0d after a restart with the loop frozen, was %0d", code, start_code);
      errors++;
    end
    freeze <= 1'b0;

    // With the manual code the restart leaves the integrator alone
    repeat (4) word(ERR_HI, 1'b1);
    repeat (3) word(0, 1'b0);
    clamp_seen = integ_m;
    manual_code <= 8'd77;
    manual <= 1'b1;
    word(0, 1'b0);
    restart <= 1'b1;
    word(0, 1'b0);
    restart <= 1'b0;
    word(0, 1'b0);
    if (clamp_seen == 0 || integ_m != clamp_seen || code != 8'd77) begin
      $display("ERROR: restart under the manual code: code %0d, integrator %0d, was %0d", code,
               integ_m, clamp_seen);
      errors++;
    end
    manual <= 1'b0;
    repeat (4) word(0, 1'b1);

    // Resets of one to four cycles in r to s with words in flight. The code
    // reads 0 from r + 1 to s + 1, and from s + 2 the manual code if that is
    // set, else still 0 because the words in the filter are dropped.
    for (int n = 0; n < 16; n++) begin
      int length;
      bit with_manual;
      logic [7:0] code_set;
      length = (n % 4 == 3) ? 2 + $urandom_range(2) : 1;
      with_manual = n % 2;
      code_set = 8'($urandom_range(1, 255));
      acquire <= ($urandom_range(1) != 0);
      repeat (6) word(ERR_HI / 2, 1'b1);
      manual_code <= code_set;
      manual <= with_manual;
      word(ERR_HI / 2, 1'b1);
      rst_n <= 1'b0;
      repeat (length) begin
        word(ERR_HI / 2, 1'b1);
        if (code != 8'd0) begin
          $display("ERROR: code %0d in or just after a reset of %0d cycles", code, length);
          errors++;
        end
      end
      rst_n <= 1'b1;
      word(ERR_HI / 2, 1'b1);
      if (code != (with_manual ? code_set : 8'd0)) begin
        $display("ERROR: code %0d in the second cycle after a reset, expected %0d", code,
                 with_manual ? code_set : 8'd0);
        errors++;
      end
      manual <= 1'b0;
      repeat (4) word(0, 1'b0);
    end

    // Random words, gains, detectors, hold, freeze and manual code
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if ($urandom_range(199) == 0) begin
        kp_shift <= 4'($urandom_range(15));
        ki_shift <= 4'($urandom_range(15));
      end
      if ($urandom_range(99) == 0) hold <= ($urandom_range(3) == 0);
      if ($urandom_range(99) == 0) freeze <= ($urandom_range(3) == 0);
      if ($urandom_range(299) == 0) manual <= ($urandom_range(3) == 0);
      if ($urandom_range(49) == 0) manual_code <= 8'($urandom_range(255));
      restart <= ($urandom_range(499) == 0);
      rst_n   <= ($urandom_range(999) != 0);
      acquire <= ($urandom_range(1) != 0);
      word(random_err(), $urandom_range(3) != 0);
    end

    $display("%0d cycles checked, %0d mismatches", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
