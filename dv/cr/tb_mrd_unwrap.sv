// mrd_unwrap testbench against the carrier recovery model
module tb_mrd_unwrap;
  import mrd_pkg::*;
  import mrd_cr_model_pkg::*;
  import mrd_cr_tb_pkg::*;

  parameter int unsigned PARALLEL = 128;

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int LATENCY = int'(lat_cr(PARALLEL));
  localparam int STEP_DELAY = 2;
  localparam int BLOCKS = (PARALLEL >= 128) ? 3000 : 2400;
  localparam int CYCLES = BLOCKS * int'(WPB) / int'(BPW) + LATENCY;
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;

  // Near-flag mode (+NEAR_FLAGS=1): a near new frequency every 80 to 120
  // blocks that takes the residual back to its base, a residual whose step
  // per block grows by NEAR_RAMP angle units over a mean interval, a
  // quarter of the blocks without an estimate, and SBPS noise on the angle.
  // Too few pairs fall between two flags for a batch of 256, so the advance
  // has to carry its batch across them. Slips are counted against the true
  // phase from NEAR_SETTLE blocks after a reset on.
  localparam int NEAR_BLOCKS = 16000;
  localparam int NEAR_CYCLES = NEAR_BLOCKS * int'(WPB) / int'(BPW) + LATENCY;
  localparam int NEAR_INTERVAL_MIN = 80;
  localparam int NEAR_INTERVAL_MAX = 120;
  localparam int NEAR_INVALID_PERCENT = 25;
  localparam real NEAR_BASE = 5.0e-4;
  localparam real NEAR_RAMP = 60.0;
  localparam real NEAR_SLOPE_STEP = NEAR_RAMP / 64.0 / ANGLE_PER_RAD /
      (real'(NEAR_INTERVAL_MIN + NEAR_INTERVAL_MAX) / 2.0);
  localparam real NEAR_NOISE = 200.0;
  localparam int NEAR_SETTLE = 600;
  localparam int NEAR_FLAGS_MIN = 100;
  localparam int NEAR_CHECKED_MIN = 15000;
  localparam int MAX_REPORTS = 10;

  // Frequency offsets of the drift segments, cycles per symbol
  localparam real DRIFT = 1.0e-3;

  // Least blocks with an estimate and a zero tracking spread, in all and
  // checked against the drift
  localparam int OWN_ANGLE_MIN = 200;
  localparam int FILL_CHECKED_MIN = 50;

  // Advance segments: blocks without a planned gap after each new frequency,
  // pairs of blocks with estimates before a predicted block is checked
  // against the drift, and the least predicted blocks checked that way and
  // predicted before that many pairs
  localparam int ADVANCE_SETTLE = 16;
  localparam int ADVANCE_PAIRS_MIN = 12;
  localparam int ADVANCE_CHECKED_MIN = 40;
  localparam int ADVANCE_FRESH_MIN = 4;

  // Blocks of the first drift segment, enough for 511 pairs with gaps
  localparam int FULL_BATCH_BLOCKS = 900;

  typedef enum int {
    SEGMENT_MODEL,
    SEGMENT_DRIFT_UP,
    SEGMENT_DRIFT_DOWN,
    SEGMENT_RANDOM,
    SEGMENT_DRIFT_FILL,
    SEGMENT_DRIFT_ADVANCE,
    SEGMENT_NEAR_FLAGS
  } segment_e;

  // Kinds of the segment mix, without the near-flag mode
  localparam int SEGMENT_KINDS = 6;

  // Clock and DUT
  logic clk;
  logic rst_n;
  logic restart;
  mrd_side_t side_in;
  mrd_cr_cfg_t [BPW-1:0] cfg_in;
  mrd_sym_t [PARALLEL-1:0] x_in;
  mrd_sym_t [PARALLEL-1:0] y_in;
  logic [BPW-1:0] blk_in;
  logic [BPW-1:0] est_valid_in;
  logic signed [BPW-1:0][15:0] phi_x_in;
  logic signed [BPW-1:0][15:0] phi_y_in;
  logic signed [BPW-1:0][15:0] theta_x_in;
  logic signed [BPW-1:0][15:0] theta_y_in;
  logic signed [BPW-1:0][15:0] track_x_in;
  logic signed [BPW-1:0][15:0] track_y_in;
  mrd_side_t side_out;
  mrd_cr_sym_t [PARALLEL-1:0] x_out;
  mrd_cr_sym_t [PARALLEL-1:0] y_out;
  logic [1:0] quad_x_out;
  logic [1:0] quad_y_out;
  logic signed [BPW-1:0][1:0] step_x_out;
  logic signed [BPW-1:0][1:0] step_y_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mrd_unwrap #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_side     (side_in),
      .i_blk_cfg  (cfg_in),
      .i_x        (x_in),
      .i_y        (y_in),
      .i_restart  (restart),
      .i_blk      (blk_in),
      .i_est_valid(est_valid_in),
      .i_phi_x    (phi_x_in),
      .i_phi_y    (phi_y_in),
      .i_theta_x  (theta_x_in),
      .i_theta_y  (theta_y_in),
      .i_track_x  (track_x_in),
      .i_track_y  (track_y_in),
      .o_side     (side_out),
      .o_x        (x_out),
      .o_y        (y_out)
  );

  // Steps and counts from inside the unwrapper. The rotation turns a word by
  // the count of its last block one cycle before the word leaves, so we hold
  // that count for a cycle to line it up with x_out and y_out.
  assign step_x_out = dut.u_chain_x.step_r;
  assign step_y_out = dut.u_chain_y.step_r;

  always_ff @(posedge clk) begin
    quad_x_out <= dut.u_rotate_x.quad_e5_r[BPW-1];
    quad_y_out <= dut.u_rotate_y.quad_e5_r[BPW-1];
  end

  // Watchdog
  int watchdog_limit = WATCHDOG_CYCLES;

  initial watchdog(clk, watchdog_limit);

  // Estimates to drive and results to expect, by cycle
  class estimate_entry;
    logic [BPW-1:0] mask;
    mrd_cr_block_result result[BPW];

    function new();
      mask = '0;
    endfunction
  endclass

  class word_entry;
    mrd_cr_word_result word;
    int quad[2];
  endclass

  class step_entry;
    logic [BPW-1:0] mask;
    mrd_cr_block_result result[BPW];

    function new();
      mask = '0;
    endfunction
  endclass

  estimate_entry estimates[int];
  word_entry words_due[int];
  step_entry steps_due[int];

  int now = 0;
  int errors = 0;
  int words_checked = 0;
  int symbols_checked = 0;
  int steps_checked = 0;
  int steps_nonzero = 0;
  int steps_up = 0;
  int steps_down = 0;
  int wraps_checked = 0;
  int predicted_checked = 0;
  int predicted_steps = 0;
  int invalid_blocks = 0;
  int restarts_done = 0;
  int resets_done = 0;
  int sections_seen[5];
  int segments_seen[SEGMENT_KINDS];
  int own_angle = 0;
  int fill_checked = 0;
  int advance_coasts = 0;
  int advance_checked = 0;
  int advance_fresh = 0;
  int advance_pairs = 0;
  bit advance_last_valid = 1'b0;
  int trace_block = -1;
  int flags_seen = 0;
  int flags_far = 0;
  int batch_full = 0;
  bit near_mode = 1'b0;
  int cycles = CYCLES;
  int near_left = 0;
  int near_since_reset = 0;
  int near_checked = 0;
  int near_slips = 0;
  bit near_ref[2] = '{1'b0, 1'b0};
  int near_off[2];

  function automatic int signed_value(logic [15:0] value, int width);
    return int'(signed'(value << (16 - width))) >>> (16 - width);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  // Stimulus
  mrd_cr_channel channel;
  mrd_cr_model   model;
  mrd_cr_model   estimator;

  typedef struct {
    mrd_sym_t x[BLOCK_LEN];
    mrd_sym_t y[BLOCK_LEN];
    mrd_cr_cfg_t cfg;
    bit freq_new;
    int freq_step;
    bit freq_far;
    bit planned_valid;
    segment_e kind;
    int truth[2];
    int wraps[2];
  } block_t;

  segment_e segment_kind;
  int segment_left = 0;
  int segments_done = 0;
  int segment_block = 0;
  int segment_turn = 0;
  bit segment_turned = 1'b0;
  int since_new = 0;
  int gap_left = 0;
  int run_left = 0;
  real segment_slope;
  real segment_sigma;
  real phase[2];

  function automatic bit new_segment();
    int pick = int'($urandom_range(99));
    // Two fill and two advance segments on every seed, for their coverage minimums
    if (segments_done < 8)
      pick = (segments_done == 0) ? 35 : (segments_done == 1) ? 50 :
          (segments_done == 2) ? 0 : (segments_done == 3) ? 90 :
          (segments_done % 2 == 0) ? 60 : 70;
    segments_done++;
    segment_kind = (pick < 30) ? SEGMENT_MODEL : (pick < 42) ? SEGMENT_DRIFT_UP :
        (pick < 54) ? SEGMENT_DRIFT_DOWN : (pick < 66) ? SEGMENT_DRIFT_FILL :
        (pick < 80) ? SEGMENT_DRIFT_ADVANCE : SEGMENT_RANDOM;
    segments_seen[segment_kind]++;
    segment_left   = 20 + int'($urandom_range(60));
    segment_block  = 0;
    segment_turned = 1'b0;

    // The first drift is long enough for the advance batches to reach full size
    if (segments_done == 1) segment_left = FULL_BATCH_BLOCKS;
    case (segment_kind)
      SEGMENT_DRIFT_UP: begin
        segment_slope = 2.0 * PI * DRIFT;
        segment_sigma = 0.0;
      end
      SEGMENT_DRIFT_DOWN: begin
        segment_slope = -2.0 * PI * DRIFT;
        segment_sigma = 0.0;
      end

      // Drift while the spread average fills, so without a tracking spread
      SEGMENT_DRIFT_FILL: begin
        segment_left = 40 + int'($urandom_range(40));
        segment_slope = 2.0 * PI * DRIFT * ((segments_seen[SEGMENT_DRIFT_FILL] % 2 == 1) ? 1.0 : -1.0);
        segment_sigma = 0.0;
      end

      // Drift without a tracking spread and with planned gaps, and a new
      // frequency in the middle that turns the drift around
      SEGMENT_DRIFT_ADVANCE: begin
        segment_slope = 2.0 * PI * DRIFT * ((segments_seen[SEGMENT_DRIFT_ADVANCE] % 2 == 1) ? 1.0 : -1.0);
        segment_sigma = 0.0;
        segment_left = 3 * ADVANCE_SETTLE + 20 + int'($urandom_range(40));
        segment_turn = ADVANCE_SETTLE + 10 +
            int'($urandom_range(segment_left - 2 * ADVANCE_SETTLE - 20));
        gap_left = 0;
        run_left = 0;
      end
      default: begin
        segment_slope = (channel.uniform() - 0.5) * 0.01;
        segment_sigma = 20.0 * channel.uniform();
      end
    endcase
    return 1'b1;
  endfunction

  function automatic mrd_cr_cfg_t random_cfg();
    mrd_cr_cfg_t cfg;
    cfg.format = mrd_format_e'($urandom_range(1));
    cfg.joint_pol = 1'($urandom_range(1));
    cfg.stages = 3'($urandom_range(SBPS_STAGES_MAX, SBPS_STAGES_MIN));
    cfg.window = 2'($urandom_range(2));
    cfg.avg_log2 = 4'($urandom_range(3));
    cfg.ring_l = 3'($urandom_range(RING_L_MAX, 1));
    cfg.sections = 3'($urandom_range(4));
    cfg.deadzone = 13'($urandom_range(1200));
    return cfg;
  endfunction

  // A new frequency carries the true change of the advance per block as the
  // NCO would. The estimates of model and random segments are no drift, so a
  // flag after one is far and starts the batches again. At 128 only the
  // second block of a word is flagged, as from the NCO, so a flag due at the
  // first block waits for it.
  function automatic block_t make_block(bit may_flag);
    block_t blk;
    real slope_before = segment_slope;
    segment_e kind_before = segment_kind;
    blk.freq_new  = 1'b0;
    blk.freq_step = 0;
    blk.freq_far  = 1'b0;
    if (near_mode) begin
      segment_kind  = SEGMENT_NEAR_FLAGS;
      segment_sigma = 0.0;
      segment_slope += NEAR_SLOPE_STEP;
      if (--near_left <= 0 && may_flag) begin
        blk.freq_new = 1'b1;
        segment_slope = NEAR_BASE * 2.0 * PI;
        near_left = int'($urandom_range(NEAR_INTERVAL_MAX, NEAR_INTERVAL_MIN));
      end
    end else begin
      if (segment_left <= 0 && may_flag) blk.freq_new = new_segment();
      segment_left--;
    end
    blk.kind = segment_kind;

    // Planned gaps of an advance segment: none until the advance has settled,
    // then runs of one to three blocks without an estimate. Right after the
    // new frequency in the middle, two or three of the block with the flag
    // and the two after it go without an estimate as well.
    blk.planned_valid = 1'b1;
    if (blk.kind == SEGMENT_DRIFT_ADVANCE) begin
      if (segment_block >= segment_turn && !segment_turned && may_flag) begin
        blk.freq_new   = 1'b1;
        segment_turned = 1'b1;
        segment_slope  = ($urandom_range(1) == 0) ? -segment_slope : -0.5 * segment_slope;
      end
      since_new = blk.freq_new ? 0 : since_new + 1;
      if (segment_block > segment_turn && since_new <= 2 && gap_left > 0) begin
        blk.planned_valid = 1'b0;
        gap_left--;
      end else if (since_new == 0 && segment_block > 0) begin
        blk.planned_valid = ($urandom_range(2) != 0);
        gap_left = blk.planned_valid ? 2 : 1 + int'($urandom_range(1));
      end else if (since_new >= ADVANCE_SETTLE) begin
        if (gap_left > 0) begin
          blk.planned_valid = 1'b0;
          gap_left--;
        end else if (run_left > 0) begin
          run_left--;
        end else begin
          blk.planned_valid = 1'b0;
          gap_left = int'($urandom_range(2));
          run_left = 2 + int'($urandom_range(3));
        end
      end
    end
    if (blk.kind == SEGMENT_NEAR_FLAGS)
      blk.planned_valid = int'($urandom_range(99)) >= NEAR_INVALID_PERCENT;
    segment_block++;
    if (blk.freq_new) begin
      int change = int'($floor(64.0 * (slope_before - segment_slope) * ANGLE_PER_RAD + 0.5));
      blk.freq_far = change < -8192 || change > 8191 || kind_before == SEGMENT_MODEL ||
          kind_before == SEGMENT_RANDOM;
      if (near_mode && blk.freq_far) fail($sformatf("near-flag mode: step %0d is far", change));
      blk.freq_step = ((change + 8192) & 16383) - 8192;
    end else if (blk.kind == SEGMENT_RANDOM && may_flag && $urandom_range(9) == 0) begin
      blk.freq_new  = 1'b1;
      blk.freq_far  = 1'($urandom_range(1));
      blk.freq_step = int'($urandom_range(16383)) - 8192;
    end
    if (blk.freq_new) begin
      flags_seen++;
      if (blk.freq_far) flags_far++;
    end
    blk.cfg = random_cfg();
    sections_seen[blk.cfg.sections]++;

    // True phase at the block middle, unwrapped, and the wraps it holds
    for (int p = 0; p < 2; p++) begin
      real middle = (phase[p] + 31.5 * segment_slope) * ANGLE_PER_RAD;
      int  rounded = int'($floor(middle + 0.5));
      blk.wraps[p] = int'($floor((real'(rounded) + 8192.0) / 16384.0));
      blk.truth[p] = rounded - 16384 * blk.wraps[p];
    end

    for (int j = 0; j < BLOCK_LEN; j++) begin
      blk.x[j] = channel.receive(channel.point(blk.cfg.format), phase[0], segment_sigma);
      blk.y[j] = channel.receive(channel.point(blk.cfg.format), phase[1], segment_sigma);
      for (int p = 0; p < 2; p++) phase[p] += segment_slope;
    end
    return blk;
  endfunction

  // Estimates of one block as the SBPS and spread units would give them
  function automatic mrd_cr_block_result block_estimate(block_t blk, bit valid);
    mrd_cr_block_result r;
    mrd_sym_t bx[$];
    mrd_sym_t by[$];
    for (int j = 0; j < BLOCK_LEN; j++) begin
      bx.push_back(blk.x[j]);
      by.push_back(blk.y[j]);
    end
    r = estimator.estimate(bx, by, valid, blk.freq_new, blk.cfg);
    case (blk.kind)
      SEGMENT_DRIFT_UP, SEGMENT_DRIFT_DOWN: begin
        int spread = int'($floor(64.0 * segment_slope * ANGLE_PER_RAD + 0.5));
        for (int p = 0; p < 2; p++) begin
          r.phi[p]   = blk.truth[p];
          r.theta[p] = spread;
          r.track[p] = spread;
        end
      end
      SEGMENT_DRIFT_FILL, SEGMENT_DRIFT_ADVANCE: begin
        for (int p = 0; p < 2; p++) begin
          r.phi[p]   = blk.truth[p];
          r.theta[p] = 0;
          r.track[p] = 0;
        end
      end
      SEGMENT_NEAR_FLAGS: begin
        for (int p = 0; p < 2; p++) begin
          int noisy = blk.truth[p] + int'($floor(NEAR_NOISE * channel.gaussian() + 0.5));
          r.phi[p]   = ((noisy + 8192) & 16383) - 8192;
          r.theta[p] = 0;
          r.track[p] = 0;
        end
      end

      // A zero tracking spread with any spread, as from an empty vote
      SEGMENT_RANDOM: begin
        for (int p = 0; p < 2; p++) begin
          r.phi[p]   = int'($urandom_range(16383)) - 8192;
          r.track[p] = int'($urandom_range(16384)) - 8192;
          r.theta[p] = ($urandom_range(3) == 0) ? 0 : r.track[p];
          if ($urandom_range(3) == 0) begin
            r.track[p] = 0;
            r.theta[p] = int'($urandom_range(8192));
          end
        end
      end
      default: ;
    endcase
    return r;
  endfunction

  // Checks
  task automatic check_outputs();
    if (words_due.exists(now)) begin
      word_entry e = words_due[now];
      words_due.delete(now);
      begin
        words_checked++;
        if (side_out !== e.word.side)
          fail($sformatf("word %0d: o_side %h, expected %h", e.word.word, side_out, e.word.side));
        if (quad_x_out !== 2'(e.quad[0]) || quad_y_out !== 2'(e.quad[1]))
          fail($sformatf(
               "word %0d: count x %0d y %0d, expected x %0d y %0d",
               e.word.word,
               quad_x_out,
               quad_y_out,
               e.quad[0],
               e.quad[1]
               ));
        for (int k = 0; k < int'(PARALLEL); k++) begin
          if (x_out[k] !== e.word.x[k] || y_out[k] !== e.word.y[k]) begin
            fail($sformatf(
                 "word %0d slot %0d: x (%0d, %0d) y (%0d, %0d), expected x (%0d, %0d) y (%0d, %0d)",
                 e.word.word,
                 k,
                 signed_value(
                     16'(x_out[k].re), CR_W
                 ),
                 signed_value(
                     16'(x_out[k].im), CR_W
                 ),
                 signed_value(
                     16'(y_out[k].re), CR_W
                 ),
                 signed_value(
                     16'(y_out[k].im), CR_W
                 ),
                 signed_value(
                     16'(e.word.x[k].re), CR_W
                 ),
                 signed_value(
                     16'(e.word.x[k].im), CR_W
                 ),
                 signed_value(
                     16'(e.word.y[k].re), CR_W
                 ),
                 signed_value(
                     16'(e.word.y[k].im), CR_W
                 )
                 ));
            break;
          end
          symbols_checked += 2;
        end
      end
    end else if (side_out.valid !== 1'b0) begin
      fail("o_side.valid set with no word due");
    end

    // Quadrant steps
    begin
      logic [BPW-1:0] mask = '0;
      step_entry e;
      if (steps_due.exists(now)) begin
        e = steps_due[now];
        mask = e.mask;
        steps_due.delete(now);
      end
      for (int b = 0; b < int'(BPW); b++) begin
        // Blocks without an estimate step as well, but only the steps of
        // blocks with one are compared here. The words cover them all.
        if (!mask[b]) continue;
        steps_checked += 2;
        if (signed_value(16'(step_x_out[b]), 2) == -2 || signed_value(16'(step_y_out[b]), 2) == -2)
          fail($sformatf("block %0d: step beyond one quadrant", e.result[b].block));
        if (step_x_out[b] !== 2'(e.result[b].step[0]) || step_y_out[b] !== 2'(e.result[b].step[1]))
          fail($sformatf(
               "block %0d: step x %0d y %0d, expected x %0d y %0d",
               e.result[b].block,
               signed_value(
                   16'(step_x_out[b]), 2
               ),
               signed_value(
                   16'(step_y_out[b]), 2
               ),
               e.result[b].step[0],
               e.result[b].step[1]
               ));
      end
    end
  endtask

  // Stimulus state
  block_t blocks_now[BPW];
  int reset_at[2];
  int restart_at[2];
  mrd_cr_gaps gaps;
  int previous_block[2];
  int drift_run[2] = '{0, 0};
  bit drift_ref[2] = '{1'b0, 1'b0};
  int ref_quad[2];
  int ref_wraps[2];
  bit block_valid = 1'b0;

  initial begin
    automatic int seed = 1;
    automatic int epoch_cycle = 0;
    automatic int epoch_start = 0;
    automatic int reset_left = 0;
    automatic int reset_count = 0;
    automatic int restart_count = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TRACE=%d", trace_block));
    void'($value$plusargs("NEAR_FLAGS=%d", near_mode));
    void'($urandom(seed));
    $display("tb_mrd_unwrap: PARALLEL=%0d SEED=%0d NEAR_FLAGS=%0d", PARALLEL, seed, near_mode);
    if (near_mode) begin
      cycles = NEAR_CYCLES;
      watchdog_limit = NEAR_CYCLES + 2000;
      segment_slope = NEAR_BASE * 2.0 * PI;
      near_left = NEAR_INTERVAL_MIN;
    end
    channel = new();
    gaps = new(2, 4);
    model = new(PARALLEL);
    model.force_estimates = 1'b1;
    estimator = new(PARALLEL);
    for (int p = 0; p < 2; p++) begin
      phase[p] = 2.0 * PI * channel.uniform();
      previous_block[p] = -10;
    end
    restart_at[0] = cycles / 5 + int'($urandom_range(cycles / 10));
    reset_at[0]   = 2 * cycles / 5 + int'($urandom_range(cycles / 10));
    restart_at[1] = 3 * cycles / 5 + int'($urandom_range(cycles / 10));
    reset_at[1]   = 4 * cycles / 5 + int'($urandom_range(cycles / 10));

    // The near-flag mode resets late, so that a stale advance has time to grow
    if (near_mode) begin
      reset_at[0] = 17 * cycles / 20;
      reset_at[1] = 18 * cycles / 20 + int'($urandom_range(cycles / 40));
    end

    side_in = '0;
    cfg_in = '0;
    x_in = '0;
    y_in = '0;
    blk_in = '0;
    est_valid_in = '0;
    phi_x_in = '0;
    phi_y_in = '0;
    theta_x_in = '0;
    theta_y_in = '0;
    restart = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int c = 0; c < cycles; c++) begin
      automatic mrd_sym_t word_x[$];
      automatic mrd_sym_t word_y[$];
      automatic mrd_cr_cfg_t word_cfg[$];
      automatic mrd_cr_block_result results[$];
      automatic mrd_cr_word_result words[$];
      automatic int word_in_block = epoch_cycle % int'(WPB);
      automatic bit last_word = word_in_block == int'(WPB) - 1;

      // Reset in mid-traffic
      if (reset_count < 2 && c == reset_at[reset_count]) begin
        reset_left = 1 + int'($urandom_range(3));
        reset_count++;
        resets_done++;
      end
      if (reset_left > 0) begin
        rst_n   = 1'b0;
        restart = 1'($urandom_range(1));
        reset_left--;
        side_in = mrd_side_t'($urandom);
        blk_in  = BPW'($urandom);
        estimates.delete();
        words_due.delete();
        steps_due.delete();
        model.reset();
        model.force_estimates = 1'b1;
        estimator.reset();
        for (int p = 0; p < 2; p++) begin
          previous_block[p] = -10;
          near_ref[p] = 1'b0;
        end
        near_since_reset = 0;
        advance_pairs = 0;
        advance_last_valid = 1'b0;
        epoch_cycle = 0;
        epoch_start = now + 1;
        @(posedge clk);
        #1;
        now++;
        continue;
      end
      rst_n   = 1'b1;

      // Restart, acting on the blocks whose last word is here or later
      restart = 1'b0;
      if (restart_count < 2 && c == restart_at[restart_count]) begin
        restart = 1'b1;
        restart_count++;
        restarts_done++;
        model.restart_unwrap();
        for (int p = 0; p < 2; p++) begin
          previous_block[p] = -10;
          near_ref[p] = 1'b0;
        end
        advance_pairs = 0;
        advance_last_valid = 1'b0;
      end

      // New blocks at the first word of a block
      side_in = '0;
      side_in.first = word_in_block == 0;
      if (side_in.first) begin
        for (int b = 0; b < int'(BPW); b++) begin
          blocks_now[b] = make_block(b == int'(BPW) - 1);
          cfg_in[b] = blocks_now[b].cfg;
          side_in.freq_new[b] = blocks_now[b].freq_new;
        end
        side_in.freq_step = 14'(blocks_now[BPW-1].freq_step);
        side_in.freq_far  = blocks_now[BPW-1].freq_far;
        if (!blocks_now[BPW-1].freq_new) begin
          side_in.freq_step = 14'($urandom);
          side_in.freq_far  = 1'($urandom);
        end
      end else begin
        for (int b = 0; b < int'(BPW); b++) cfg_in[b] = random_cfg();
        side_in.freq_step = 14'($urandom);
        side_in.freq_far  = 1'($urandom);
      end

      // Invalid words, planned in advance segments
      side_in.valid = gaps.next_valid();
      for (int b = 0; b < int'(BPW); b++) begin
        if (blocks_now[b].kind == SEGMENT_DRIFT_ADVANCE) begin
          side_in.valid = 1'b1;
          for (int v = 0; v < int'(BPW); v++) side_in.valid &= blocks_now[v].planned_valid;
        end
      end

      // One draw per word at 128, so that a quarter of the blocks go without
      // an estimate at every PARALLEL
      if (near_mode) side_in.valid = blocks_now[BPW-1].planned_valid;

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

      // Estimates of the blocks this word completes
      if (word_in_block == 0) block_valid = side_in.valid;
      else block_valid &= side_in.valid;
      if (last_word)
        for (int b = 0; b < int'(BPW); b++)
        model.forced.push_back(block_estimate(blocks_now[b], block_valid));

      // Model and expected results
      model.push_word(word_x, word_y, side_in, word_cfg, results, words);
      foreach (results[i]) begin
        automatic int b = results[i].position;
        automatic int due = now + int'(LAT_SBPS);
        automatic estimate_entry entry;
        if (estimates.exists(due)) begin
          entry = estimates[due];
        end else begin
          entry = new();
          estimates[due] = entry;
        end
        entry.mask[b]   = 1'b1;
        entry.result[b] = results[i];
        if (!results[i].est_valid) invalid_blocks++;

        // Steps two cycles after the estimates, for blocks with an estimate
        if (results[i].est_valid) begin
          automatic step_entry step;
          if (steps_due.exists(due + STEP_DELAY)) begin
            step = steps_due[due+STEP_DELAY];
          end else begin
            step = new();
            steps_due[due+STEP_DELAY] = step;
          end
          step.mask[b]   = 1'b1;
          step.result[b] = results[i];
          if (results[i].step[0] != 0 || results[i].step[1] != 0) steps_nonzero++;
          if (results[i].step[0] > 0 || results[i].step[1] > 0) steps_up++;
          if (results[i].step[0] < 0 || results[i].step[1] < 0) steps_down++;
        end

        if (!results[i].est_valid) begin
          if (results[i].step[0] != 0 || results[i].step[1] != 0) predicted_steps++;
        end

        // Pairs of blocks with estimates since the advance was last cleared
        if (blocks_now[b].freq_new) begin
          advance_pairs = 0;
          advance_last_valid = 1'b0;
        end
        if (results[i].est_valid && advance_last_valid) advance_pairs++;
        advance_last_valid = results[i].est_valid;
        if (blocks_now[b].kind == SEGMENT_DRIFT_ADVANCE && !results[i].est_valid) begin
          if (results[i].track[0] == 0 && results[i].track[1] == 0) advance_coasts++;
          if (advance_pairs < ADVANCE_PAIRS_MIN) advance_fresh++;
        end

        // Near-flag mode: the quadrant offset of every block with an estimate
        // against the true phase, which must never change between two
        // restarts once the advance has settled
        if (blocks_now[b].kind == SEGMENT_NEAR_FLAGS) begin
          near_since_reset++;
          for (int p = 0; p < 2; p++) begin
            automatic int unwrapped = blocks_now[b].truth[p] + 16384 * blocks_now[b].wraps[p];
            automatic int off;
            if (!results[i].est_valid || near_since_reset < NEAR_SETTLE) continue;
            off = (int'($floor(real'(unwrapped - results[i].phi[p]) / 16384.0 + 0.5)) -
                   results[i].quad[p]) & 3;
            if (near_ref[p]) begin
              near_checked++;
              if (off != near_off[p]) begin
                near_slips++;
                fail($sformatf(
                     "model: block %0d pol %0d: quadrant slip against the true phase, offset %0d after %0d",
                     results[i].block,
                     p,
                     off,
                     near_off[p]
                     ));
              end
            end
            near_ref[p] = 1'b1;
            near_off[p] = off;
          end
        end

        // A block with an estimate and no tracking spread keeps its own angle
        for (int p = 0; p < 2; p++) begin
          if (results[i].est_valid && results[i].track[p] == 0) begin
            own_angle++;
            if (results[i].history[p] != results[i].phi[p])
              fail($sformatf(
                   "model: block %0d pol %0d: history %0d with a zero tracking spread, angle %0d",
                   results[i].block,
                   p,
                   results[i].history[p],
                   results[i].phi[p]
                   ));
          end
        end

        // Noise-free drift: from the second block with an estimate on, the
        // count follows the true wraps exactly at blocks with an estimate and
        // within one step at predicted blocks. Without a tracking spread a
        // predicted block may step wrongly until the advance has settled, so
        // a fill segment starts over after each, and an advance segment
        // after each before ADVANCE_PAIRS_MIN pairs.
        for (int p = 0; p < 2; p++) begin
          automatic bit fill = blocks_now[b].kind == SEGMENT_DRIFT_FILL;
          automatic bit advance = blocks_now[b].kind == SEGMENT_DRIFT_ADVANCE;
          automatic
          bit
          drift = blocks_now[b].kind == SEGMENT_DRIFT_UP ||
              blocks_now[b].kind == SEGMENT_DRIFT_DOWN || fill || advance;
          if (!drift || blocks_now[b].freq_new || previous_block[p] != results[i].block - 1 ||
              (fill && !results[i].est_valid) ||
              (advance && !results[i].est_valid && advance_pairs < ADVANCE_PAIRS_MIN)) begin
            drift_run[p] = 0;
            drift_ref[p] = 1'b0;
          end
          if (drift && drift_ref[p]) begin
            automatic int counted = (results[i].quad[p] - ref_quad[p]) & 3;
            automatic int truth = (blocks_now[b].wraps[p] - ref_wraps[p]) & 3;
            automatic int off = (counted - truth) & 3;
            wraps_checked++;
            if (!results[i].est_valid) predicted_checked++;
            if (fill) fill_checked++;
            if (advance && !results[i].est_valid) advance_checked++;
            if (results[i].est_valid ? off != 0 : off == 2)
              fail($sformatf(
                   "model: block %0d pol %0d (valid %0d): %0d quadrants counted against %0d true wraps",
                   results[i].block,
                   p,
                   results[i].est_valid,
                   counted,
                   truth
                   ));
          end
          if (drift && results[i].est_valid && !drift_ref[p] && ++drift_run[p] >= 2) begin
            drift_ref[p] = 1'b1;
            ref_quad[p]  = results[i].quad[p];
            ref_wraps[p] = blocks_now[b].wraps[p];
          end
          previous_block[p] = results[i].block;
        end

        if (results[i].block == trace_block)
          $display(
              "trace block %0d: valid %0d phi x %0d y %0d theta x %0d y %0d step x %0d y %0d quad x %0d y %0d sections %0d",
              results[i].block,
              results[i].est_valid,
              results[i].phi[0],
              results[i].phi[1],
              results[i].theta[0],
              results[i].theta[1],
              results[i].step[0],
              results[i].step[1],
              results[i].quad[0],
              results[i].quad[1],
              results[i].cfg.sections
          );
      end
      foreach (words[i]) begin
        automatic word_entry entry = new();
        automatic int input_cycle = epoch_start + words[i].word;
        entry.word = words[i];
        entry.quad = results[results.size()-1].quad;
        words_due[input_cycle+LATENCY] = entry;
      end

      // Estimates due in this cycle, garbage elsewhere
      blk_in = '0;
      est_valid_in = BPW'($urandom);
      for (int b = 0; b < int'(BPW); b++) begin
        phi_x_in[b]   = 16'($urandom);
        phi_y_in[b]   = 16'($urandom);
        theta_x_in[b] = 16'($urandom);
        theta_y_in[b] = 16'($urandom);
        track_x_in[b] = 16'($urandom);
        track_y_in[b] = 16'($urandom);
      end
      if (estimates.exists(now)) begin
        automatic estimate_entry e = estimates[now];
        estimates.delete(now);
        for (int b = 0; b < int'(BPW); b++) begin
          if (!e.mask[b]) continue;
          blk_in[b] = 1'b1;
          est_valid_in[b] = e.result[b].est_valid;
          theta_x_in[b] = 16'(e.result[b].theta[0]);
          theta_y_in[b] = 16'(e.result[b].theta[1]);
          track_x_in[b] = 16'(e.result[b].track[0]);
          track_y_in[b] = 16'(e.result[b].track[1]);
          if (e.result[b].est_valid) begin
            phi_x_in[b] = 16'(e.result[b].phi[0]);
            phi_y_in[b] = 16'(e.result[b].phi[1]);
          end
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
    foreach (words_due[due])
    if (due < now) fail($sformatf("word due in cycle %0d never compared", due));
    foreach (steps_due[due])
    if (due < now) fail($sformatf("step due in cycle %0d never compared", due));

    // Coverage
    batch_full = model.unwrap[0].closes_full + model.unwrap[1].closes_full;
    for (int s = 0; s < 5; s++)
    if (sections_seen[s] == 0) fail($sformatf("SECTIONS %0d not exercised", s));
    if (near_mode) begin
      // A full batch needs more pairs than one interval between flags holds
      if (flags_seen < NEAR_FLAGS_MIN || flags_far != 0 || near_checked < NEAR_CHECKED_MIN ||
          batch_full == 0)
        fail($sformatf(
             "near-flag mode: %0d new frequencies (%0d far), %0d blocks checked for slips, %0d batches closed at full size",
             flags_seen,
             flags_far,
             near_checked,
             batch_full
             ));
      $display(
          "tb_mrd_unwrap: near-flag mode, %0d new frequencies, %0d batches closed at full size, %0d slips in %0d checks",
          flags_seen, batch_full, near_slips, near_checked);
    end else begin
      for (int s = 0; s < SEGMENT_KINDS; s++)
      if (segments_seen[s] == 0) fail($sformatf("segment kind %0d not exercised", s));
      if (own_angle < OWN_ANGLE_MIN || fill_checked < FILL_CHECKED_MIN)
        fail($sformatf(
             "only %0d blocks with an estimate and no tracking spread, %0d of them checked against the drift",
             own_angle,
             fill_checked
             ));
      if (advance_checked < ADVANCE_CHECKED_MIN || advance_fresh < ADVANCE_FRESH_MIN)
        fail($sformatf(
             "only %0d predicted blocks checked against the drift with the advance, %0d after a clear",
             advance_checked,
             advance_fresh
             ));
      if (steps_up == 0 || steps_down == 0) fail("quadrant steps of both signs not exercised");
      if (flags_far == 0 || flags_far == flags_seen)
        fail($sformatf(
             "%0d new frequencies, %0d of them far: both kinds needed", flags_seen, flags_far));
      if (batch_full == 0) fail("no advance batch closed at full size");
      if (wraps_checked == 0) fail("no drift wrap checked");
      if (predicted_checked == 0 || predicted_steps == 0)
        fail("no predicted block checked against the drift or no predicted step");
    end


    $display("tb_mrd_unwrap: %0d words (%0d symbols)", words_checked, symbols_checked);
    $display(
        "tb_mrd_unwrap: %0d steps (%0d blocks with a step, %0d up, %0d down), %0d drift checks",
        steps_checked, steps_nonzero, steps_up, steps_down, wraps_checked);
    $display(
        "tb_mrd_unwrap: %0d invalid blocks (%0d with a step, %0d drift checks), %0d restarts, %0d resets",
        invalid_blocks, predicted_steps, predicted_checked, restarts_done, resets_done);
    $display(
        "tb_mrd_unwrap: %0d blocks with an estimate and no tracking spread, %0d drift checks without one",
        own_angle, fill_checked);
    $display("tb_mrd_unwrap: %0d new frequencies (%0d far), %0d batches closed at full size",
             flags_seen, flags_far, batch_full);
    $display(
        "tb_mrd_unwrap: %0d advance segments, %0d predicted blocks without a tracking spread in them (%0d drift checks, %0d after a clear)",
        segments_seen[SEGMENT_DRIFT_ADVANCE], advance_coasts, advance_checked, advance_fresh);
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (symbols_checked == 0 || steps_checked == 0) $display("TEST FAILED: nothing compared");
    else if (restarts_done == 0 || resets_done == 0) $display("TEST FAILED: no restart or reset");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
