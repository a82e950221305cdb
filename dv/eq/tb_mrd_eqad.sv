// Unit testbench for mrd_eqad
module tb_mrd_eqad;
  import mrd_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam int TAPS = 44;
  localparam int WORDS = 2 * TAPS;
  localparam int FILTER_LEN = 11;
  localparam int CENTRE = 5;
  localparam int ACC_MAX = 524287;
  localparam int ACC_MIN = -524288;
  localparam int ONE = 262144;
  localparam int OUT_MAX = 2047;
  localparam int OUT_MIN = -2048;

  // Clock and DUT
  logic clk;
  logic rst_n = 1'b0;
  logic preset_n = 1'b1;
  logic restart = 1'b0;
  mrd_reg_pkg::mrd_eq_cfg_t cfg = mrd_reg_pkg::EQ_CFG_DEFAULT;
  logic load = 1'b0;
  logic tap_req = 1'b0;
  logic tap_we = 1'b0;
  logic [6:0] tap_addr = '0;
  logic signed [19:0] tap_wdata = '0;
  logic tap_ack;
  logic signed [19:0] tap_rdata;
  mrd_tap_t [EQ_TAP_COUNT-1:0] taps;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // No word reaches the adaptation, so only the window and LOAD move the taps
  mrd_cr_sym_t [PARALLEL-1:0] slc_zero;
  logic pol_guard;
  logic update;
  logic signed [23:0] asym;

  assign slc_zero = '0;

  mrd_eqad #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_preset_n   (preset_n),
      .i_restart    (restart),
      .i_cfg        (cfg),
      .i_format     (FMT_QPSK),
      .i_load       (load),
      .i_tap_req    (tap_req),
      .i_tap_we     (tap_we),
      .i_tap_addr   (tap_addr),
      .i_tap_wdata  (tap_wdata),
      .o_tap_ack    (tap_ack),
      .o_tap_rdata  (tap_rdata),
      .i_side       ('0),
      .i_x          ('0),
      .i_y          ('0),
      .i_eq_x       ('0),
      .i_eq_y       ('0),
      .i_slc_valid  (1'b0),
      .i_slc_level_x(slc_zero),
      .i_slc_level_y(slc_zero),
      .i_slc_err_x  (slc_zero),
      .i_slc_err_y  (slc_zero),
      .i_swap_req   (1'b0),
      .i_shift_req  (1'b0),
      .i_xy_offset  ('0),
      .i_rot_req    (1'b0),
      .i_rot_angle  ('0),
      .o_taps       (taps),
      .o_pol_guard  (pol_guard),
      .o_update     (update),
      .o_asym       (asym)
  );

  // Watchdog
  localparam int unsigned MAX_CYCLES = 20000;

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

  // Model: working words by address, handed-over taps by index and part
  int work[WORDS];
  int handed[WORDS];
  bit ack_due = 1'b0;
  bit read_due = 1'b0;
  int read_want = 0;

  int unsigned errors = 0;
  int unsigned reads_checked = 0;
  int unsigned loads_seen = 0;
  int unsigned changes_seen = 0;
  int unsigned saturated_parts = 0;
  int unsigned tie_parts = 0;
  int unsigned cycle = 0;
  mrd_tap_t [EQ_TAP_COUNT-1:0] taps_previous;
  bit previous_update = 1'b1;
  bit started = 1'b0;
  // A restart with MODE 0 puts the centre spike into the working set and the
  // taps in use at its edge, and a register write at that edge still lands
  int unsigned spikes_seen = 0;
  int unsigned restart_odds = 49;

  function automatic int round_model(int value);
    int scaled = (value + 128) >>> 8;
    if (scaled > OUT_MAX) return OUT_MAX;
    if (scaled < OUT_MIN) return OUT_MIN;
    return scaled;
  endfunction

  task automatic model_spike();
    for (int a = 0; a < WORDS; a++) work[a] = 0;
    work[2*(0*FILTER_LEN+CENTRE)] = ONE;
    work[2*(3*FILTER_LEN+CENTRE)] = ONE;
  endtask

  task automatic model_reset();
    model_spike();
    for (int a = 0; a < WORDS; a++) handed[a] = round_model(work[a]);
  endtask

  task automatic model_load();
    loads_seen++;
    for (int a = 0; a < WORDS; a++) begin
      handed[a] = round_model(work[a]);
      if ((work[a] + 128) >>> 8 > OUT_MAX) saturated_parts++;
      if ((work[a] & 255) == 128) tie_parts++;
    end
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("cycle %0d: %s", cycle, what);
  endtask

  // Check the values visible before this edge, then apply the edge to the model
  task automatic step_model();
    if (started) check_outputs();
    started = started || !rst_n;

    previous_update = !rst_n || load || (restart && cfg.mode == 2'd0);
    if (!rst_n) begin
      model_reset();
      ack_due  = 1'b0;
      read_due = 1'b0;
    end else begin
      if (load) model_load();
      ack_due  = tap_req;
      read_due = tap_req && !tap_we;
      if (tap_req && !tap_we) read_want = work[tap_addr];
      if (restart && cfg.mode == 2'd0) begin
        model_reset();
        spikes_seen++;
      end
      if (tap_req && tap_we) work[tap_addr] = int'(tap_wdata);
    end
  endtask

  task automatic check_outputs();
    if (tap_ack !== ack_due) fail($sformatf("ack %0b, expected %0b", tap_ack, ack_due));
    if (read_due && tap_ack) begin
      reads_checked++;
      if (int'(tap_rdata) != read_want) begin
        fail($sformatf("read data %0d, expected %0d", tap_rdata, read_want));
      end
    end
    for (int t = 0; t < TAPS; t++) begin
      if (int'(taps[t].re) != handed[2*t] || int'(taps[t].im) != handed[2*t+1]) begin
        fail($sformatf(
             "o_taps[%0d] = (%0d, %0d), expected (%0d, %0d)",
             t,
             int'(taps[t].re),
             int'(taps[t].im),
             handed[2*t],
             handed[2*t+1]
             ));
      end
    end
    if (pol_guard || update) fail("adaptation event without traffic");
    if ($isunknown(asym)) fail("unknown asymmetry");
    if (taps != taps_previous) begin
      changes_seen++;
      if (!previous_update) fail("o_taps changed without LOAD or reset");
    end
    taps_previous = taps;
  endtask

  // Stimulus helpers, each drives one cycle. Inputs change on the falling
  // edge with blocking assignments, so every task can overwrite the idle values.
  task automatic tick();
    @(posedge clk);
    step_model();
    cycle++;
    @(negedge clk);
    load = 1'b0;
    tap_req = 1'b0;
    tap_we = 1'b0;
    cfg = mrd_reg_pkg::mrd_eq_cfg_t'($urandom);
    restart = ($urandom_range(restart_odds) == 0);
  endtask

  task automatic write_word(int addr, int value);
    if (addr < 0 || addr >= WORDS || value < ACC_MIN || value > ACC_MAX) begin
      fail($sformatf("testbench write %0d to %0d out of range", value, addr));
    end
    tap_req = 1'b1;
    tap_we = 1'b1;
    tap_addr = 7'(addr);
    tap_wdata = 20'(value);
    tick();
  endtask

  task automatic read_word(int addr);
    if (addr < 0 || addr >= WORDS) fail($sformatf("testbench read of %0d out of range", addr));
    tap_req = 1'b1;
    tap_we = 1'b0;
    tap_addr = 7'(addr);
    tap_wdata = 20'($urandom);
    tick();
  endtask

  task automatic pulse_load();
    load = 1'b1;
    tick();
  endtask

  task automatic idle(int cycles);
    for (int c = 0; c < cycles; c++) tick();
  endtask

  function automatic int random_value();
    int unsigned pick = $urandom_range(9);
    case (pick)
      0: return ACC_MAX - int'($urandom_range(200));
      1: return ACC_MIN + int'($urandom_range(200));
      2: return (int'($urandom_range(4095)) - 2048) * 256 + 128;
      3: return (int'($urandom_range(4095)) - 2048) * 256 + 127;
      4: return int'($urandom_range(2 * ONE)) - ONE;
      default: return int'($urandom_range(ACC_MAX - ACC_MIN)) + ACC_MIN;
    endcase
  endfunction

  task automatic read_all();
    for (int a = 0; a < WORDS; a++) read_word(a);
    idle(1);
  endtask

  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    taps_previous = '0;

    // Reset state
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);
    read_all();

    // Writes stay in the working set until LOAD
    for (int a = 0; a < WORDS; a++) write_word(a, random_value());
    idle(3);
    read_all();
    pulse_load();
    idle(3);

    // Rounding edges, then LOAD
    write_word(0, ACC_MAX);
    write_word(1, ACC_MIN);
    write_word(2, 524160);
    write_word(3, 524159);
    write_word(4, -128);
    write_word(5, -129);
    write_word(6, 127);
    write_word(7, 128);
    write_word(8, 384);
    write_word(9, -384);
    pulse_load();
    idle(2);
    read_all();

    // Random traffic with back-to-back requests and occasional LOAD
    for (int n = 0; n < 4000; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 3) begin
        pulse_load();
      end else if (pick < 45) begin
        write_word($urandom_range(WORDS - 1), random_value());
      end else if (pick < 85) begin
        read_word($urandom_range(WORDS - 1));
      end else begin
        idle(1);
      end

      // Reset in mid-traffic
      if (n == 2000) begin
        rst_n = 1'b0;
        tap_req = 1'b1;
        tap_we = 1'b1;
        tap_addr = 7'(2 * CENTRE);
        tap_wdata = 20'(ONE / 2);
        tick();
        rst_n = 1'b1;
        read_all();
      end
    end

    // Full reload
    for (int a = 0; a < WORDS; a++) write_word(a, random_value());
    idle(2);
    pulse_load();
    idle(2);
    read_all();

    $display(
        "reads checked %0d, loads %0d, o_taps changes %0d, saturated parts %0d, ties %0d, spikes %0d",
        reads_checked, loads_seen, changes_seen, saturated_parts, tie_parts, spikes_seen);
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (reads_checked < 1000 || loads_seen < 50 || changes_seen < 20)
      $display("TEST FAILED: too little traffic checked");
    else if (spikes_seen < 10)
      $display("TEST FAILED: only %0d restarts to the centre spike", spikes_seen);
    else if (saturated_parts == 0 || tie_parts == 0)
      $display("TEST FAILED: rounding saturation or ties not exercised");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
