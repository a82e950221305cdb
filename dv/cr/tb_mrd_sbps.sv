// mrd_sbps testbench against the carrier recovery model
module tb_mrd_sbps;
  import mrd_pkg::*;
  import mrd_cr_model_pkg::*;
  import mrd_cr_tb_pkg::*;

  parameter int unsigned PARALLEL = 128;

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int BLOCKS = (PARALLEL >= 128) ? 3000 : 2400;
  localparam int CYCLES = BLOCKS * int'(WPB) / int'(BPW) + int'(LAT_SBPS);
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;
  localparam int MAX_REPORTS = 10;

  // Block kinds
  typedef enum int {
    KIND_CLEAN,
    KIND_NOISY,
    KIND_SLOPE,
    KIND_SINGLE_CLASS,
    KIND_ALL_MIDDLE,
    KIND_WILD
  } kind_e;

  // Clock and DUT
  logic clk;
  logic rst_n;
  mrd_side_t side_in;
  mrd_cr_cfg_t [BPW-1:0] cfg_in;
  mrd_sym_t [PARALLEL-1:0] x_in;
  mrd_sym_t [PARALLEL-1:0] y_in;
  logic [BPW-1:0] blk_out;
  logic [BPW-1:0] est_valid_out;
  logic signed [BPW-1:0][15:0] phi_x_out;
  logic signed [BPW-1:0][15:0] phi_y_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mrd_sbps #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_side     (side_in),
      .i_blk_cfg  (cfg_in),
      .i_x        (x_in),
      .i_y        (y_in),
      .o_blk      (blk_out),
      .o_est_valid(est_valid_out),
      .o_phi_x    (phi_x_out),
      .o_phi_y    (phi_y_out)
  );

  // Watchdog
  int watchdog_limit = WATCHDOG_CYCLES;

  initial watchdog(clk, watchdog_limit);

  // Expected results by output cycle
  class expect_entry;
    logic [BPW-1:0] mask;
    mrd_cr_block_result result[BPW];
    bit bound[BPW];
    int truth[BPW][2];
    int margin[BPW][2];

    function new();
      mask = '0;
    endfunction
  endclass

  expect_entry pending[int];

  int now = 0;
  int errors = 0;
  int blocks_checked = 0;
  int angles_checked = 0;
  int invalid_checked = 0;
  int bound_checked = 0;
  int single_class_excluded = 0;
  int all_middle_excluded = 0;
  int resets_done = 0;
  int gaps_mid_block = 0;
  int bound_hits[4][2][3][2];
  int worst_excess = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  // Block printed in full for a failure report, -1 for none
  int trace_block = -1;

  function automatic string cfg_text(mrd_cr_cfg_t cfg);
    return $sformatf(
        "format %s joint %0d stages %0d window %0d",
        cfg.format.name(),
        cfg.joint_pol,
        cfg.stages,
        cfg.window
    );
  endfunction

  // Error modulo a quarter turn
  function automatic int quarter_error(int phi, int truth);
    int e = ((phi - truth + 8192) & 16383) - 8192;
    return (e < 0) ? -e : e;
  endfunction

  // Stimulus
  mrd_cr_channel channel;
  mrd_cr_model   model;

  typedef struct {
    mrd_sym_t x[BLOCK_LEN];
    mrd_sym_t y[BLOCK_LEN];
    mrd_cr_cfg_t cfg;
    kind_e kind;
    int truth[2];
    bit bound;
    int margin[2];
    bit single_class;
    bit all_middle;
  } block_t;

  function automatic mrd_cr_cfg_t random_cfg();
    mrd_cr_cfg_t cfg;
    cfg.format = mrd_format_e'($urandom_range(1));
    cfg.joint_pol = 1'($urandom_range(1));
    cfg.stages = 3'($urandom_range(SBPS_STAGES_MAX, SBPS_STAGES_MIN));
    cfg.window = 2'($urandom_range(2));
    cfg.avg_log2 = 4'($urandom_range(AVG_LOG2_MAX));
    cfg.ring_l = 3'($urandom_range(RING_L_MAX, 1));
    cfg.sections = 3'($urandom_range(4));
    cfg.deadzone = 13'($urandom);
    return cfg;
  endfunction

  function automatic real min_real(real a, real b);
    return (a < b) ? a : b;
  endfunction

  function automatic bit is_middle(cpx_t s);
    return (abs_value(s.re) == LEVEL_OUTER) != (abs_value(s.im) == LEVEL_OUTER);
  endfunction

  function automatic int point_class(cpx_t s);
    bit re_outer = abs_value(s.re) == LEVEL_OUTER;
    return (re_outer == ((s.re > 0) == (s.im > 0))) ? 0 : 1;
  endfunction

  function automatic block_t make_block();
    block_t blk;
    int pick = int'($urandom_range(99));
    real phase[2];
    real slope;
    real sigma;
    int window;
    cpx_t tx[2][BLOCK_LEN];

    blk.cfg = random_cfg();
    if (pick < 40) blk.kind = KIND_CLEAN;
    else if (pick < 70) blk.kind = KIND_NOISY;
    else if (pick < 82) blk.kind = KIND_SLOPE;
    else if (pick < 88) blk.kind = KIND_SINGLE_CLASS;
    else if (pick < 94) blk.kind = KIND_ALL_MIDDLE;
    else blk.kind = KIND_WILD;
    if (blk.kind == KIND_SINGLE_CLASS || blk.kind == KIND_ALL_MIDDLE) begin
      blk.cfg.format = FMT_16QAM;
      blk.cfg.window = 2'd0;
    end
    window = int'(window_len(blk.cfg.window));

    for (int p = 0; p < 2; p++) phase[p] = (channel.uniform() - 0.5) * PI / 2.0;
    if (blk.cfg.joint_pol) phase[1] = phase[0];
    slope = (blk.kind == KIND_SLOPE) ? (channel.uniform() - 0.5) * 0.02 : 0.0;
    sigma = (blk.kind == KIND_NOISY || blk.kind == KIND_SLOPE) ? 2.0 + 30.0 * channel.uniform() : 0.0;

    // Transmitted points
    for (int p = 0; p < 2; p++) begin
      int class_index = int'($urandom_range(1));
      for (int j = 0; j < BLOCK_LEN; j++) begin
        bit in_window = (j >= 32 - window / 2) && (j < 32 + window / 2);
        if (blk.kind == KIND_SINGLE_CLASS && in_window) tx[p][j] = middle_point(class_index);
        else if (blk.kind == KIND_ALL_MIDDLE && in_window)
          tx[p][j] = middle_point(int'($urandom_range(1)));
        else tx[p][j] = channel.point(blk.cfg.format);
      end
    end

    // Received symbols
    for (int j = 0; j < BLOCK_LEN; j++) begin
      real offset = slope * (real'(j) - 31.5);
      if (blk.kind == KIND_WILD) begin
        blk.x[j] = mrd_sym_t'($urandom);
        blk.y[j] = mrd_sym_t'($urandom);
      end else begin
        blk.x[j] = channel.receive(tx[0][j], phase[0] + offset, sigma);
        blk.y[j] = channel.receive(tx[1][j], phase[1] + offset, sigma);
      end
    end

    // Bound check for noise-free windows, except those without a qualifying symbol
    blk.bound = (blk.kind == KIND_CLEAN || blk.kind == KIND_SINGLE_CLASS ||
                 blk.kind == KIND_ALL_MIDDLE);
    blk.single_class = 1'b0;
    blk.all_middle = 1'b0;
    if (blk.bound && blk.cfg.format == FMT_16QAM) begin
      for (int p = 0; p < 2; p++) begin
        int middle_count = 0;
        int class_count = 0;
        for (int j = 32 - window / 2; j < 32 + window / 2; j++) begin
          if (is_middle(tx[p][j])) begin
            middle_count++;
            class_count += point_class(tx[p][j]);
          end
        end
        if (middle_count == window) begin
          if (window == 8 && (class_count == 0 || class_count == window)) blk.single_class = 1'b1;
          else blk.all_middle = 1'b1;
        end
      end
      if (blk.single_class || blk.all_middle) blk.bound = 1'b0;
    end
    for (int p = 0; p < 2; p++) blk.truth[p] = int'($floor(phase[p] * ANGLE_PER_RAD + 0.5));

    // Ideal bound plus the input rounding angle, 0.71/r at the smallest radius
    for (int p = 0; p < 2; p++) begin
      real radius = 1.0e9;
      for (int q = 0; q < 2; q++) begin
        if (q != p && !blk.cfg.joint_pol) continue;
        for (int j = 32 - window / 2; j < 32 + window / 2; j++)
        radius =
            min_real(radius, $sqrt(real'(tx[q][j].re * tx[q][j].re + tx[q][j].im * tx[q][j].im)));
      end
      blk.margin[p] = (1 << (13 - int'(blk.cfg.stages))) +
          int'($floor(0.71 / radius * ANGLE_PER_RAD));
    end
    return blk;
  endfunction

  function automatic void trace(int block, block_t blk, mrd_cr_block_result r);
    int window = int'(window_len(blk.cfg.window));
    $display("trace block %0d: %s kind %s est_valid %0d phi x %0d y %0d", block, cfg_text(blk.cfg),
             blk.kind.name(), r.est_valid, r.phi[0], r.phi[1]);
    for (int j = 32 - window / 2; j < 32 + window / 2; j++)
    $display(
        "trace   symbol %0d x (%0d, %0d) y (%0d, %0d)",
        j,
        int'(blk.x[j].re),
        int'(blk.x[j].im),
        int'(blk.y[j].re),
        int'(blk.y[j].im)
    );
  endfunction

  // Checks
  task automatic check_outputs();
    expect_entry e;
    logic [BPW-1:0] mask = '0;
    if (pending.exists(now)) begin
      e = pending[now];
      mask = e.mask;
      pending.delete(now);
    end
    if (blk_out !== mask) begin
      fail($sformatf("o_blk %b, expected %b", blk_out, mask));
      return;
    end
    for (int b = 0; b < int'(BPW); b++) begin
      mrd_cr_block_result r;
      int got[2];
      if (!mask[b]) continue;
      r = e.result[b];
      blocks_checked++;
      if (est_valid_out[b] !== r.est_valid) begin
        fail($sformatf(
             "block %0d: o_est_valid %b, expected %b", r.block, est_valid_out[b], r.est_valid));
        continue;
      end
      if (!r.est_valid) begin
        invalid_checked++;
        continue;
      end
      // Angles are printed through int. On a netlist, Verilator printed
      // $signed(phi_x_out[b]) with 16 more bits of the register behind the port.
      got[0] = int'($signed(phi_x_out[b]));
      got[1] = int'($signed(phi_y_out[b]));
      if (phi_x_out[b] !== 16'(r.phi[0]) || phi_y_out[b] !== 16'(r.phi[1])) begin
        fail($sformatf(
             "block %0d position %0d (%s): phi x %0d y %0d, expected x %0d y %0d",
             r.block,
             b,
             cfg_text(
                 r.cfg
             ),
             got[0],
             got[1],
             r.phi[0],
             r.phi[1]
             ));
      end
      angles_checked += 2;
      if (e.bound[b]) begin
        for (int p = 0; p < 2; p++) begin
          automatic int error = quarter_error(got[p], e.truth[b][p]);
          if (error > e.margin[b][p])
            fail($sformatf(
                 "block %0d (%s): noise-free error %0d exceeds %0d",
                 r.block,
                 cfg_text(
                     r.cfg
                 ),
                 error,
                 e.margin[b][p]
                 ));
        end
        bound_checked++;
      end
    end
  endtask

  // Stimulus state
  block_t blocks_now[BPW];
  int word_in_block = 0;
  int reset_at[2];
  mrd_cr_gaps gaps;

  initial begin
    automatic int seed = 1;
    automatic int epoch_cycle = 0;
    automatic int reset_left = 0;
    automatic int reset_count = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TRACE=%d", trace_block));
    void'($urandom(seed));
    $display("tb_mrd_sbps: PARALLEL=%0d SEED=%0d", PARALLEL, seed);
    channel = new();
    gaps = new(3, 7);
    model = new(PARALLEL);
    reset_at[0] = CYCLES / 3 + int'($urandom_range(CYCLES / 6));
    reset_at[1] = 2 * CYCLES / 3 + int'($urandom_range(CYCLES / 6));

    // Initial reset
    side_in = '0;
    cfg_in = '0;
    x_in = '0;
    y_in = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      automatic mrd_sym_t word_x[$];
      automatic mrd_sym_t word_y[$];
      automatic mrd_cr_cfg_t word_cfg[$];
      automatic mrd_cr_block_result results[$];
      automatic mrd_cr_word_result words[$];

      // Reset in mid-traffic
      if (reset_count < 2 && c == reset_at[reset_count]) begin
        reset_left = 1 + int'($urandom_range(3));
        reset_count++;
        resets_done++;
      end
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
        side_in = mrd_side_t'($urandom);
        for (int k = 0; k < int'(PARALLEL); k++) begin
          x_in[k] = mrd_sym_t'($urandom);
          y_in[k] = mrd_sym_t'($urandom);
        end
        pending.delete();
        model.reset();
        epoch_cycle = 0;
        @(posedge clk);
        #1;
        now++;
        continue;
      end
      rst_n = 1'b1;

      // New blocks at the first word of a block
      side_in = '0;
      side_in.first = (epoch_cycle % int'(WPB)) == 0;
      if (side_in.first) begin
        for (int b = 0; b < int'(BPW); b++) begin
          blocks_now[b] = make_block();
          cfg_in[b] = blocks_now[b].cfg;
        end
      end else begin
        for (int b = 0; b < int'(BPW); b++) cfg_in[b] = random_cfg();
      end
      side_in.freq_new = 2'($urandom);

      // Invalid words and gaps
      side_in.valid = gaps.next_valid();
      if (!side_in.valid && !side_in.first) gaps_mid_block++;

      // Symbols of this word
      word_in_block = epoch_cycle % int'(WPB);
      for (int k = 0; k < int'(PARALLEL); k++) begin
        automatic int b = k / BLOCK_LEN;
        automatic
        int
        j = (PARALLEL >= BLOCK_LEN) ? k % BLOCK_LEN : word_in_block * int'(PARALLEL) + k;
        x_in[k] = blocks_now[b].x[j];
        y_in[k] = blocks_now[b].y[j];
        word_x.push_back(x_in[k]);
        word_y.push_back(y_in[k]);
      end
      for (int b = 0; b < int'(BPW); b++) word_cfg.push_back(cfg_in[b]);

      // Model and expected results
      model.push_word(word_x, word_y, side_in, word_cfg, results, words);
      foreach (results[i]) begin
        automatic int b = results[i].position;
        automatic int due = now + int'(LAT_SBPS);
        automatic expect_entry entry;
        if (pending.exists(due)) begin
          entry = pending[due];
        end else begin
          entry = new();
          pending[due] = entry;
        end
        if (results[i].block == trace_block) trace(results[i].block, blocks_now[b], results[i]);
        entry.mask[b]   = 1'b1;
        entry.result[b] = results[i];
        entry.bound[b]  = blocks_now[b].bound && results[i].est_valid;
        for (int p = 0; p < 2; p++) entry.margin[b][p] = blocks_now[b].margin[p];
        for (int p = 0; p < 2; p++) entry.truth[b][p] = blocks_now[b].truth[p];
        if (results[i].est_valid) begin
          if (blocks_now[b].single_class) single_class_excluded++;
          if (blocks_now[b].all_middle) all_middle_excluded++;
        end

        // The model must meet the noise-free bound itself
        if (entry.bound[b]) begin
          automatic int excess = 0;
          for (int p = 0; p < 2; p++) begin
            automatic int error = quarter_error(results[i].phi[p], blocks_now[b].truth[p]);
            automatic int over = error - (1 << (13 - int'(results[i].cfg.stages)));
            if (over > excess) excess = over;
            if (error > blocks_now[b].margin[p])
              fail($sformatf(
                   "model: block %0d (%s) noise-free error %0d exceeds %0d",
                   results[i].block,
                   cfg_text(
                       results[i].cfg
                   ),
                   error,
                   blocks_now[b].margin[p]
                   ));
          end
          if (excess > worst_excess) worst_excess = excess;
          bound_hits[int'(results[i].cfg.stages)-SBPS_STAGES_MIN][results[i].cfg.format]
              [results[i].cfg.window][results[i].cfg.joint_pol]++;
        end
      end

      @(negedge clk);
      check_outputs();
      @(posedge clk);
      #1;
      now++;
      epoch_cycle++;
    end

    // Results still in flight are not compared
    foreach (pending[due])
    if (due < now) fail($sformatf("result due in cycle %0d never compared", due));
    pending.delete();

    // Coverage of the bound test
    for (int s = 0; s < 4; s++)
    for (int f = 0; f < 2; f++)
    for (int w = 0; w < 3; w++)
    for (int j = 0; j < 2; j++)
    if (bound_hits[s][f][w][j] == 0)
      fail($sformatf("no bound check at stages %0d format %0d window %0d joint %0d", s + 4, f, w, j
           ));

    $display("tb_mrd_sbps: %0d blocks, %0d angles, %0d invalid blocks, %0d bound checks",
             blocks_checked, angles_checked, invalid_checked, bound_checked);
    $display("tb_mrd_sbps: excluded from the bound: %0d single-class, %0d other all-middle",
             single_class_excluded, all_middle_excluded);
    $display("tb_mrd_sbps: worst model excess %0d, %0d resets, %0d mid-block gaps", worst_excess,
             resets_done, gaps_mid_block);
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (angles_checked == 0 || invalid_checked == 0 || bound_checked == 0)
      $display("TEST FAILED: nothing compared");
    else if (single_class_excluded == 0) $display("TEST FAILED: no single-class window exercised");
    else if (resets_done == 0) $display("TEST FAILED: no reset in mid-traffic");
    else if (PARALLEL < BLOCK_LEN && gaps_mid_block == 0) $display("TEST FAILED: no mid-block gap");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
