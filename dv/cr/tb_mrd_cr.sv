// Carrier-recovery chain testbench against the carrier recovery model
module tb_mrd_cr;
  import mrd_pkg::*;
  import mrd_cr_model_pkg::*;
  import mrd_cr_tb_pkg::*;

  parameter int unsigned PARALLEL = 128;

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int LATENCY = int'(lat_cr(PARALLEL));
  localparam int STEP_DELAY = 2;
  localparam int MAX_REPORTS = 6;
  localparam int SOURCES = 2;
  localparam int MODEL = 0;
  localparam int RTL = 1;

  // Channel figures
  localparam real SYMBOL_RATE = 53.125e9;
  localparam real LINEWIDTH = 0.5e6;
  localparam real SNR_QPSK_DB = 9.8;
  localparam real SNR_16QAM_DB = 16.5;
  localparam real DRIFT = 1.0e-3;
  localparam real DEADZONE_RAD = 0.1;
  localparam real ZERO_FRACTION = 0.99;

  // Largest displacement of a rounded point, in LSB. ADC codes arrive as
  // multiples of four, so half a code on both axes moves a point by at most
  // 4 sqrt(0.5)/r rad.
  localparam real ROUNDING_LSB = 4.0 * 0.7071067811865476;

  // A spread beyond pi/4 is compared as the cosine of four times its
  // magnitude. Rounded noise-free points still carry fourth powers a few
  // percent off their nominal size, and near a cosine of -1 that alone moves
  // the angle by hundreds of units, so the cosine gets this much slack.
  localparam real FOLD_COS_TOLERANCE = 0.08;

  // Spread tracking: dfTs per segment, QPSK first and then 16QAM. The mean
  // spread must be within TRACK_TOLERANCE rad of the true head-to-tail phase
  // change, and at most TRACK_ZERO of the blocks may fall into the deadzone.
  // The sign may be wrong in up to TRACK_WRONG of the blocks. At dfTs = 5e-4
  // in QPSK at 9.8 dB a direction sample is wrong about 40% of the time, and
  // the vote can be wrong for a while after its start.
  localparam int TRACK_SEGMENTS = 6;
  localparam real TRACK_DFTS[3] = '{5.0e-4, -5.0e-4, 1.0e-3};
  localparam int TRACK_BLOCKS_QPSK = 960;
  localparam int TRACK_BLOCKS_16QAM = 1150;
  localparam int TRACK_MIN_MEASURED = 300;
  localparam real TRACK_TOLERANCE = 0.02;
  localparam real TRACK_ZERO = 0.01;
  localparam real TRACK_WRONG = 0.05;

  // Outliers: a QPSK and then a 16QAM segment at the offsets and drift
  // direction of the slip reports, at an SNR where nothing else goes wrong.
  // In QPSK the middle symbol of OUTLIER_VOTE_RUN blocks is turned so that
  // their head direction samples are wrong, and the window of one block in
  // that run is turned by OUTLIER_VOTE_SHIFT against the drift. Each segment
  // then has pairs of blocks whose windows are turned by OUTLIER_FIRST and
  // then by OUTLIER_SECOND the other way. Compensation may be a quadrant off
  // only in the blocks with a window turned.
  localparam int OUTLIER_BLOCKS = 420;
  localparam real OUTLIER_DFTS[2] = '{-7.15e-4, 6.66e-4};
  localparam real OUTLIER_SNR_DB[2] = '{20.0, 26.0};
  localparam int OUTLIER_VOTE_FROM = 100;
  localparam int OUTLIER_VOTE_RUN = 130;
  localparam int OUTLIER_VOTE_AT = 200;
  localparam real OUTLIER_MIDDLE_TURN = 0.4;
  localparam int OUTLIER_VOTE_SHIFT = 2800;
  localparam int OUTLIER_PAIRS = 3;
  localparam int OUTLIER_AT[2][OUTLIER_PAIRS] = '{'{260, 320, 380}, '{100, 200, 300}};
  localparam int OUTLIER_FIRST = 7000;
  localparam int OUTLIER_SECOND = -2200;

  // Blocks skipped by the true-phase check after a block predicted from a
  // cleared spread, before the offset is taken again
  localparam int TRUTH_SETTLE = 3;

  // Largest offset checked against the true phase, that of the slip target,
  // and the shortest vote whose sign is taken as settled
  localparam real TRUTH_DFTS = 1.0e-3;
  localparam int TRUTH_VOTES = 64;

  // Small spreads: exact points at zero residual, spreads inside the sine
  // region (0.175 rad of fourth-power angle) and a 16QAM fill before any
  // direction sample
  localparam int SMALL_EXACT = 0;
  localparam int SMALL_SINE = 1;
  localparam int SMALL_EMPTY = 2;
  localparam real SINE_REGION = 0.175;
  localparam real SINE_TOLERANCE = 3.0 + 0.0012 * 2608.0 + 0.5;
  localparam int NO_MIDDLE_EXTRA = 8;
  localparam int SMALL_EXACT_MIN = 100;
  localparam int SMALL_SINE_MIN = 50;
  localparam int SMALL_EMPTY_MIN = 10;
  localparam int SMALL_OWN_MIN = 20;

  // Gaps while the spread average fills: segments at 5e-4 to 1e-3 turn per
  // symbol that start with a new frequency, an AVG_LOG2 change, a restart and
  // another AVG_LOG2 change in turn. After FILL_SETTLE blocks (none after an
  // AVG_LOG2 change or a restart) runs of 1 to FILL_RUN_MAX blocks without an
  // estimate alternate with 3 to 6 blocks with one, until FILL_MARGIN blocks
  // before the average could be full.
  localparam real FILL_DFTS_LOW = 5.0e-4;
  localparam int FILL_SETTLE = 12;
  localparam int FILL_RUN_MAX = 6;
  localparam int FILL_MARGIN = 4;
  localparam int FILL_AFTER = 30;
  localparam int FILL_LONG_RUN = 4;
  localparam int FILL_NEW_FREQ = 0;
  localparam int FILL_AVG = 1;
  localparam int FILL_RESTART = 2;
  localparam real FILL_SNR_DB[2] = '{20.0, 26.0};
  localparam string FILL_KIND_NAME[3] = '{"a new frequency", "an AVG_LOG2 change", "a restart"};

  // Long gaps at zero residual: runs of GAP_LONG_MIN to GAP_LONG_MAX blocks
  // without an estimate, GAP_SPACING to twice that apart, in QPSK and then
  // 16QAM. Gaps after a new frequency: every segment starts with a new
  // frequency that turns the offset between +-GAP_FLAG_DFTS_LOW and
  // +-GAP_FLAG_DFTS_HIGH, a change of up to 1.9e-3 turn per symbol that the
  // step carries, and the flagged block and up to GAP_FLAG_RUN_MAX - 1 blocks
  // after it have no estimate. In both the quadrant offset against the true
  // phase is taken once, at the first block with an estimate from GAP_ANCHOR
  // on, and every block after it must stay within pi/4 of the true phase.
  localparam int GAP_ANCHOR = 600;
  localparam int GAP_LONG_MIN = 120;
  localparam int GAP_LONG_MAX = 160;
  localparam int GAP_SPACING = 100;
  localparam int GAP_FLAG_RUN_MAX = 4;
  localparam int GAP_FLAG_CHECKED_MIN = 20;
  localparam real GAP_FLAG_DFTS_LOW = 7.0e-4;
  localparam real GAP_FLAG_DFTS_HIGH = 9.5e-4;

  typedef enum int {
    TEST_CHAIN_RANDOM,
    TEST_WRAP_NOISE_FREE,
    TEST_DEADZONE_ZERO_RESIDUAL,
    TEST_FREQ_BETWEEN_BLOCKS,
    TEST_NO_RING_PAIR,
    TEST_SPREAD_BEYOND_PI,
    TEST_SBPS_BOUND,
    TEST_SPREAD_TRACK,
    TEST_VALID_GAP,
    TEST_OUTLIER_SLIP,
    TEST_SPREAD_SMALL,
    TEST_FILL_GAP,
    TEST_GAP_LONG_ZERO,
    TEST_GAP_AFTER_FLAG
  } test_e;

  typedef enum int {
    PAIR_FULL,
    PAIR_NO_HEAD,
    PAIR_NO_TAIL
  } pair_e;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;
  logic preset_n;
  logic restart;
  mrd_side_t side_in;
  mrd_cr_cfg_t cfg_in;
  mrd_sym_t [PARALLEL-1:0] x_in;
  mrd_sym_t [PARALLEL-1:0] y_in;
  mrd_cr_cfg_t [BPW-1:0] blk_cfg;
  logic [BPW-1:0] sbps_blk;
  logic [BPW-1:0] est_valid;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_y;
  logic [BPW-1:0] spread_blk;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_y;
  logic signed [BPW-1:0][ANGLE_W-1:0] track_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] track_y;
  mrd_side_t side_out;
  mrd_cr_sym_t [PARALLEL-1:0] x_out;
  mrd_cr_sym_t [PARALLEL-1:0] y_out;
  logic [1:0] quad_x;
  logic [1:0] quad_y;
  logic signed [BPW-1:0][1:0] step_x;
  logic signed [BPW-1:0][1:0] step_y;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mrd_cr_cfg #(
      .PARALLEL(PARALLEL)
  ) u_cfg (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_preset_n   (preset_n),
      .i_commit     (side_in.commit),
      .i_commit_slot(side_in.commit_slot),
      .i_cfg        (cfg_in),
      .o_blk_cfg    (blk_cfg)
  );

  mrd_sbps #(
      .PARALLEL(PARALLEL)
  ) u_sbps (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_side     (side_in),
      .i_blk_cfg  (blk_cfg),
      .i_x        (x_in),
      .i_y        (y_in),
      .o_blk      (sbps_blk),
      .o_est_valid(est_valid),
      .o_phi_x    (phi_x),
      .o_phi_y    (phi_y)
  );

  mrd_spread #(
      .PARALLEL(PARALLEL)
  ) u_spread (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_side   (side_in),
      .i_blk_cfg(blk_cfg),
      .i_x      (x_in),
      .i_y      (y_in),
      .i_restart(restart),
      .o_blk    (spread_blk),
      .o_theta_x(theta_x),
      .o_theta_y(theta_y),
      .o_track_x(track_x),
      .o_track_y(track_y)
  );

  mrd_unwrap #(
      .PARALLEL(PARALLEL)
  ) u_unwrap (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_side     (side_in),
      .i_blk_cfg  (blk_cfg),
      .i_x        (x_in),
      .i_y        (y_in),
      .i_restart  (restart),
      .i_blk      (sbps_blk),
      .i_est_valid(est_valid),
      .i_phi_x    (phi_x),
      .i_phi_y    (phi_y),
      .i_theta_x  (theta_x),
      .i_theta_y  (theta_y),
      .i_track_x  (track_x),
      .i_track_y  (track_y),
      .o_side     (side_out),
      .o_x        (x_out),
      .o_y        (y_out)
  );

  // Steps and counts from inside the unwrapper, the count held for a cycle
  // to line up with the word that it turned
  assign step_x = u_unwrap.u_chain_x.step_r;
  assign step_y = u_unwrap.u_chain_y.step_r;

  always_ff @(posedge clk) begin
    quad_x <= u_unwrap.u_rotate_x.quad_e5_r[BPW-1];
    quad_y <= u_unwrap.u_rotate_y.quad_e5_r[BPW-1];
  end

  // Watchdog
  int watchdog_limit = 1000000;

  initial watchdog(clk, watchdog_limit);

  // Blocks, segments and expected results
  class block_item;
    int number;
    int position;
    mrd_cr_cfg_t cfg;
    bit freq_new;
    bit partner_clear;
    pair_e pair;
    mrd_sym_t x[$];
    mrd_sym_t y[$];
    cpx_t tx[2][BLOCK_LEN];
    real middle[2];
    real span_low[2];
    real span_high[2];
    real slope;
    int direction;
    bit measure;
    bit excluded[2];
    real allowance[2];
    int segment_index;
    int span[2];
    bit all_valid;
    bit outlier;
    int small_kind;
    int fill_kind;
    bit fill_gap;
    bit restarted;
    bit flag_gap;
    mrd_cr_block_result result;
  endclass

  class segment_item;
    int index;
    mrd_cr_cfg_t cfg;
    real slope;
    real phase_noise;
    real sigma;
    bit freq_new;
    int blocks;
    int first_block;
    int small_kind;
    int fill_kind;
    int fill_settle;
    int fill_valid;
    int fill_gap_left;
    int fill_valid_left;
  endclass

  class block_entry;
    logic [BPW-1:0] mask;
    mrd_cr_block_result result[BPW];
    block_item item[BPW];

    function new();
      mask = '0;
    endfunction
  endclass

  class word_entry;
    mrd_cr_word_result word;
    int quad[2];
    block_item item[BPW];
    int offset;
  endclass

  block_entry estimates_due[int];
  block_entry steps_due[int];
  word_entry words_due[int];

  // Run state
  test_e test;
  string test_name;
  int seed = 1;
  int now = 0;
  int errors = 0;
  int cycles = 0;
  int blocks_planned = 0;
  int block_number = 0;
  mrd_cr_model model;
  mrd_cr_channel channel;

  // Comparison counts
  int cfg_checked = 0;
  int angles_checked = 0;
  int thetas_checked = 0;
  int invalid_checked = 0;
  int steps_checked = 0;
  int words_checked = 0;
  int symbols_checked = 0;

  // Coverage of the random test
  int stages_seen[SBPS_STAGES_MAX+1];
  int window_seen[3];
  int avg_seen[3];
  int ring_seen[RING_L_MAX+1];
  int sections_seen[5];
  int format_seen[2];
  int joint_seen[2];
  int nonzero_theta_avg[3];
  int freq_second = 0;
  int freq_total = 0;
  int freq_far_total = 0;
  int freq_carried = 0;
  real slope_before = 0.0;
  int restarts_done = 0;
  int resets_done = 0;
  int invalid_blocks = 0;
  int gaps_mid_block = 0;
  int steps_up = 0;
  int steps_down = 0;
  int commits_done = 0;

  // Directed-check state, per source and polarization
  int previous_theta[SOURCES][2];
  int since_clear[SOURCES][2];
  int step_sum[SOURCES][2];
  int first_wraps[2];
  int wrap_base[SOURCES][2];
  bit first_seen = 1'b0;

  // Directed-check counts
  int wrap_checks = 0;
  int wrap_steps = 0;
  int decisions_checked = 0;
  int decision_errors = 0;
  int zero_measured[SOURCES][2];
  int zero_count[SOURCES][2];
  longint zero_magnitude[SOURCES][2];
  int clear_checks = 0;
  int clear_second_checks = 0;
  int pair_checks[3];
  int pair_nonzero = 0;
  int pair_state_checks = 0;
  int fold_checks = 0;
  int fold_beyond = 0;
  real fold_worst = 0.0;
  int bound_checks[SOURCES][2];
  int bound_excluded = 0;
  int bound_failures[SOURCES][2];
  real bound_worst[SOURCES][2];
  real bound_worst_excess[SOURCES][2];
  real bound_margin[SOURCES][2];
  longint track_sum[SOURCES][TRACK_SEGMENTS] = '{default: 0};
  int track_count[SOURCES][TRACK_SEGMENTS] = '{default: 0};
  int track_zero[SOURCES][TRACK_SEGMENTS] = '{default: 0};
  int track_wrong[SOURCES][TRACK_SEGMENTS] = '{default: 0};
  longint track_span_sum[TRACK_SEGMENTS] = '{default: 0};
  int track_span_count[TRACK_SEGMENTS] = '{default: 0};
  real track_slope[TRACK_SEGMENTS];
  mrd_format_e track_format[TRACK_SEGMENTS];
  int gap_position_seen[WPB] = '{default: 0};
  int gap_held_checks = 0;
  int gap_clear_checks = 0;
  int gap_valid_checks = 0;
  int gap_predicted_steps = 0;
  int previous_track[SOURCES][2];
  int track_checked = 0;
  int track_only = 0;

  // True-phase check, per source and polarization
  int truth_offset[SOURCES][2];
  int truth_settle[SOURCES][2];
  int truth_checked[SOURCES] = '{0, 0};
  int truth_predicted[SOURCES] = '{0, 0};
  int truth_slips[SOURCES] = '{0, 0};
  int truth_skipped = 0;
  int truth_rereferenced = 0;
  real truth_worst[SOURCES] = '{0.0, 0.0};
  int outlier_blocks = 0;
  int vote_turned_blocks = 0;

  // Gaps in the fill, per source and polarization, and the coverage by kind
  // of clear, sign of the offset and format
  bit fill_anchored[SOURCES][2];
  bit fill_advance_set[SOURCES][2];
  bit fill_previous[SOURCES][2];
  int fill_offset[SOURCES][2];
  int fill_checked[SOURCES] = '{0, 0};
  int fill_predicted[SOURCES] = '{0, 0};
  int fill_from_advance[SOURCES] = '{0, 0};
  int fill_failures[SOURCES] = '{0, 0};
  real fill_worst[SOURCES] = '{0.0, 0.0};
  int fill_unchecked = 0;
  int fill_runs_planned = 0;
  int fill_cover[3][2][2] = '{default: 0};
  int fill_run = 0;
  int fill_longest[3] = '{default: 0};
  logic [WPB-1:0] fill_words = '0;

  // Gap tests
  bit gap_anchored[2] = '{1'b0, 1'b0};
  int gap_offset[2];
  int gap_checked = 0;
  int gap_predicted = 0;
  int gap_flag_checked = 0;
  int gap_failures = 0;
  real gap_worst = 0.0;
  int gap_wait = GAP_ANCHOR + GAP_SPACING;
  int gap_run_left = 0;
  int gap_runs = 0;
  int gap_run = 0;
  int gap_longest = 0;
  bit gap_now = 1'b0;

  // Small-spread counts
  int small_exact = 0;
  int small_sine = 0;
  int small_sine_theta = 0;
  real small_sine_worst = 0.0;
  int small_empty = 0;
  int small_empty_positive = 0;
  int small_empty_against = 0;
  int small_own = 0;

  // RTL turn of each block, from the sum of out * conj(in)
  class turn_sum;
    real re[2];
    real im[2];
  endclass

  turn_sum turns[int];

  // Errors are counted per area, the text before the first colon
  int area_errors[string];

  function automatic void fail(string msg);
    string area = msg;
    for (int i = 0; i < msg.len(); i++) begin
      if (msg[i] == ":") begin
        area = msg.substr(0, i - 1);
        break;
      end
    end
    errors++;
    if (!area_errors.exists(area)) area_errors[area] = 0;
    area_errors[area]++;
    if (area_errors[area] <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  function automatic string cfg_text(mrd_cr_cfg_t cfg);
    return $sformatf(
        "format %s joint %0d stages %0d window %0d avg_log2 %0d ring_l %0d sections %0d deadzone %0d",
        cfg.format.name(),
        cfg.joint_pol,
        cfg.stages,
        cfg.window,
        cfg.avg_log2,
        cfg.ring_l,
        cfg.sections,
        cfg.deadzone
    );
  endfunction

  // Block, position and settings of a spread mismatch
  function automatic string spread_where(block_item item, int position, int pol,
                                         mrd_cr_block_result r);
    return $sformatf(
        "spread: block %0d position %0d pol %0d (%s, valid %0d, freq_new %0d)",
        item.number,
        position,
        pol,
        cfg_text(
            r.cfg
        ),
        r.est_valid,
        item.freq_new
    );
  endfunction

  // Block, flags, tracking spreads and advances of an unwrap mismatch
  function automatic string unwrap_where(block_item item);
    mrd_cr_block_result r = item.result;
    return $sformatf(
        "block %0d (valid %0d, freq_new %0d, track %0d/%0d, advance %0d/%0d)",
        item.number,
        r.est_valid,
        r.freq_new,
        r.track[0],
        r.track[1],
        r.advance[0],
        r.advance[1]
    );
  endfunction

  function automatic int avg_class(logic [3:0] avg_log2);
    if (avg_log2 == 4'd0) return 0;
    if (avg_log2 == 4'(AVG_LOG2_MAX)) return 2;
    return 1;
  endfunction

  function automatic real wrap_pi(real angle);
    return angle - 2.0 * PI * $floor((angle + PI) / (2.0 * PI));
  endfunction

  // Odd multiples of pi/4 at or below the phase
  function automatic int wraps_of(real phase);
    return int'($floor((phase + PI / 4.0) / (PI / 2.0)));
  endfunction

  function automatic real noise_sigma(real snr_db);
    real es = 10.0 * real'(QAM_S) * real'(QAM_S);
    return $sqrt(es / (2.0 * (10.0 ** (snr_db / 10.0))));
  endfunction

  // Settings
  mrd_cr_cfg_t cfg_committed;
  mrd_cr_cfg_t cfg_current;
  mrd_cr_cfg_t cfg_expected  [BPW];

  function automatic mrd_cr_cfg_t random_cfg();
    mrd_cr_cfg_t cfg;
    int pick = int'($urandom_range(9));
    cfg.format = mrd_format_e'($urandom_range(1));
    cfg.joint_pol = 1'($urandom_range(1));
    cfg.stages = 3'($urandom_range(SBPS_STAGES_MAX, SBPS_STAGES_MIN));
    cfg.window = 2'($urandom_range(2));
    cfg.avg_log2 = (pick < 3) ?
        4'd0 : (pick < 5) ? 4'(AVG_LOG2_MAX) : 4'($urandom_range(AVG_LOG2_MAX - 1, 1));
    cfg.ring_l = 3'($urandom_range(RING_L_MAX, 1));
    cfg.sections = 3'($urandom_range(4));
    cfg.deadzone = ($urandom_range(1) != 0) ? CR_CFG_DEFAULT.deadzone : 13'($urandom_range(1500));
    return cfg;
  endfunction

  // Settings of a running segment with new SBPS, ring and section fields
  function automatic mrd_cr_cfg_t vary_cfg(mrd_cr_cfg_t base);
    mrd_cr_cfg_t cfg = random_cfg();
    cfg.format   = base.format;
    cfg.avg_log2 = base.avg_log2;
    if (test != TEST_CHAIN_RANDOM) cfg.deadzone = base.deadzone;

    // An eight-symbol 16QAM window can hold no qualifying symbol and then miss
    // the SBPS bound, which would fake a wrong step, so wraps use 16 or 32.
    if ((test == TEST_WRAP_NOISE_FREE || test == TEST_FILL_GAP || test == TEST_GAP_LONG_ZERO ||
         test == TEST_GAP_AFTER_FLAG) && cfg.format == FMT_16QAM && cfg.window == 2'd0)
      cfg.window = 2'd1;
    return cfg;
  endfunction

  // Channel
  real phase;
  real offset_y;
  segment_item segment;
  int segment_left = 0;
  int segments_done = 0;
  int restart_at[$];
  int reset_at[$];
  mrd_cr_gaps random_gaps;
  int gap_left = 0;
  int gap_delay = 0;
  int gap_round = 0;
  real previous_low[2];
  real previous_high[2];
  int previous_direction = 0;
  int clear_spacing = 0;

  function automatic real random_slope(real low, real high);
    real magnitude = low + (high - low) * channel.uniform();
    return ($urandom_range(1) != 0) ? magnitude : -magnitude;
  endfunction

  function automatic segment_item new_segment();
    segment_item s = new();
    s.cfg = random_cfg();
    s.freq_new = 1'b1;
    s.slope = 0.0;
    s.phase_noise = 0.0;
    s.sigma = 0.0;
    s.blocks = 40;
    s.index = segments_done;
    s.small_kind = -1;
    s.fill_kind = -1;
    case (test)
      TEST_CHAIN_RANDOM: begin
        if (segments_done == 0) begin
          s.cfg.avg_log2 = 4'(AVG_LOG2_MAX);
          s.cfg.format   = FMT_QPSK;
        end
        if (segments_done == 1) s.cfg.avg_log2 = 4'd0;
        s.blocks = (3 << s.cfg.avg_log2) / 2 + 20 + int'($urandom_range(120));
        if ($urandom_range(4) != 0) s.slope = 2.0 * PI * (channel.uniform() - 0.5) * 4.0 * DRIFT;
        else if (segments_done > 0 && $urandom_range(1) != 0) begin
          s.slope = segment.slope;
          s.freq_new = 1'b0;
        end
        s.phase_noise = $sqrt(2.0 * PI * 1.0e6 * channel.uniform() / SYMBOL_RATE);
        if ($urandom_range(4) != 0)
          s.sigma = noise_sigma(
              ((s.cfg.format == FMT_QPSK) ? 8.0 : 14.0) + 12.0 * channel.uniform()
          );
      end
      TEST_WRAP_NOISE_FREE: begin
        s.cfg.format = (segments_done < 2) ? FMT_QPSK : FMT_16QAM;
        s.cfg.avg_log2 = 4'($urandom_range(4));
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.slope = 2.0 * PI * DRIFT * ((segments_done % 2 == 0) ? 1.0 : -1.0);
        s.blocks = blocks_planned / 4;
      end
      TEST_DEADZONE_ZERO_RESIDUAL: begin
        s.cfg = CR_CFG_DEFAULT;
        s.cfg.format = (segments_done == 0) ? FMT_QPSK : FMT_16QAM;
        s.cfg.avg_log2 = 4'(AVG_LOG2_MAX);
        s.cfg.deadzone = 13'($rtoi(DEADZONE_RAD * ANGLE_PER_RAD + 0.5));
        s.phase_noise = $sqrt(2.0 * PI * LINEWIDTH / SYMBOL_RATE);
        s.sigma = noise_sigma((s.cfg.format == FMT_QPSK) ? SNR_QPSK_DB : SNR_16QAM_DB);
        s.blocks = blocks_planned / 2;
      end
      TEST_SPREAD_TRACK: begin
        s.cfg = CR_CFG_DEFAULT;
        s.cfg.format = (segments_done < TRACK_SEGMENTS / 2) ? FMT_QPSK : FMT_16QAM;
        s.cfg.deadzone = 13'($rtoi(DEADZONE_RAD * ANGLE_PER_RAD + 0.5));
        s.phase_noise = $sqrt(2.0 * PI * LINEWIDTH / SYMBOL_RATE);
        s.sigma = noise_sigma((s.cfg.format == FMT_QPSK) ? SNR_QPSK_DB : SNR_16QAM_DB);
        s.slope = 2.0 * PI * TRACK_DFTS[segments_done%3];
        s.blocks = (s.cfg.format == FMT_QPSK) ? TRACK_BLOCKS_QPSK : TRACK_BLOCKS_16QAM;
        if (segments_done >= TRACK_SEGMENTS) s.index = -1;
        else begin
          track_slope[s.index]  = s.slope;
          track_format[s.index] = s.cfg.format;
        end
      end
      TEST_OUTLIER_SLIP: begin
        s.cfg = CR_CFG_DEFAULT;
        s.cfg.format = mrd_format_e'(segments_done % 2);
        s.cfg.avg_log2 = 4'd4;
        s.sigma = noise_sigma(OUTLIER_SNR_DB[segments_done%2]);
        s.slope = 2.0 * PI * OUTLIER_DFTS[segments_done%2];
        s.blocks = OUTLIER_BLOCKS;
      end
      TEST_VALID_GAP: begin
        s.cfg.format   = mrd_format_e'((segments_done / 2) % 2);
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;

        // Even segments are checked against the true phase, so they keep a
        // longer average and an offset inside the slip target
        if (segments_done % 2 == 0) begin
          s.cfg.avg_log2 = 4'($urandom_range(6, 5));
          s.slope = 2.0 * PI * random_slope(0.2 * DRIFT, DRIFT);
        end else begin
          s.cfg.avg_log2 = 4'($urandom_range(4));
          s.slope = 2.0 * PI * random_slope(DRIFT, 1.8 * DRIFT);
        end
        s.sigma  = noise_sigma(20.0);
        s.blocks = 200 + int'($urandom_range(200));
      end
      TEST_FREQ_BETWEEN_BLOCKS: begin
        s.cfg.format = FMT_QPSK;
        s.cfg.avg_log2 = segment == null ? 4'($urandom_range(3, 1)) : segment.cfg.avg_log2;
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.slope = 2.0 * PI * random_slope(DRIFT, 1.8 * DRIFT);
        s.blocks = 1000000;
      end
      TEST_NO_RING_PAIR: begin
        s.cfg.format = FMT_16QAM;
        s.cfg.avg_log2 = 4'($urandom_range(3, 1));
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.slope = 2.0 * PI * random_slope(DRIFT, 1.5 * DRIFT);
        s.blocks = 1000000;
      end
      TEST_SPREAD_BEYOND_PI: begin
        s.cfg.format = mrd_format_e'(segments_done % 2);
        s.cfg.avg_log2 = 4'($urandom_range(3));
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.slope = random_slope(0.0125, 0.0225);
        s.blocks = 30 + int'($urandom_range(30));
      end
      TEST_SPREAD_SMALL: begin
        s.small_kind   = segments_done % 3;
        s.cfg.format   = mrd_format_e'((segments_done / 3) % 2);
        s.cfg.avg_log2 = 4'($urandom_range(4));
        s.cfg.deadzone = 13'($urandom_range(400));
        case (s.small_kind)
          SMALL_EXACT: s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
          SMALL_SINE:  s.slope = random_slope(1.0e-4, 6.4e-4);
          default: begin
            s.cfg.format = FMT_16QAM;
            s.cfg.avg_log2 = 4'($urandom_range(2));
            s.slope = 2.0 * PI * random_slope(0.5 * DRIFT, DRIFT);
          end
        endcase
        s.blocks = (2 << s.cfg.avg_log2) + 40 + int'($urandom_range(40));
      end
      TEST_FILL_GAP: begin
        int group = segments_done / 4;
        s.cfg.format = mrd_format_e'((group / 2) % 2);
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.sigma = noise_sigma(FILL_SNR_DB[s.cfg.format]);
        s.freq_new = 1'b0;
        s.fill_settle = 0;
        s.fill_valid = 0;
        s.fill_gap_left = 0;
        s.fill_valid_left = 0;
        case (segments_done % 4)
          0: begin
            s.fill_kind = FILL_NEW_FREQ;
            s.freq_new = 1'b1;
            s.fill_settle = FILL_SETTLE;
            s.cfg.avg_log2 = 4'($urandom_range(6, 5));
            s.slope = 2.0 * PI * (FILL_DFTS_LOW + (DRIFT - FILL_DFTS_LOW) * channel.uniform());
            if (group % 2 == 1) s.slope = -s.slope;
          end
          2: begin
            s.fill_kind = FILL_RESTART;
            s.cfg.avg_log2 = segment.cfg.avg_log2;
            s.slope = segment.slope;
          end
          default: begin
            s.fill_kind = FILL_AVG;
            s.slope = segment.slope;
            s.cfg.avg_log2 = segment.cfg.avg_log2;
            while (s.cfg.avg_log2 == segment.cfg.avg_log2)
            s.cfg.avg_log2 = 4'($urandom_range(7, 4));
          end
        endcase
        s.blocks = s.fill_settle + (2 << s.cfg.avg_log2) + FILL_AFTER;
      end
      TEST_GAP_LONG_ZERO: begin
        s.cfg.format = mrd_format_e'(segments_done % 2);
        s.cfg.avg_log2 = 4'($urandom_range(7, 4));
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.sigma = noise_sigma(FILL_SNR_DB[s.cfg.format]);
        s.freq_new = segments_done == 0;
        s.blocks = blocks_planned / 2;
      end
      TEST_GAP_AFTER_FLAG: begin
        s.cfg.format = mrd_format_e'((segments_done / 2) % 2);
        s.cfg.avg_log2 = 4'($urandom_range(6, 2));
        s.cfg.deadzone = CR_CFG_DEFAULT.deadzone;
        s.sigma = noise_sigma(FILL_SNR_DB[s.cfg.format]);
        s.slope = 2.0 * PI * random_slope(GAP_FLAG_DFTS_LOW, GAP_FLAG_DFTS_HIGH);
        if ((s.slope > 0.0) == (segments_done % 2 == 0)) s.slope = -s.slope;
        s.blocks = 60 + int'($urandom_range(40));
      end
      default: begin
        s.blocks = 1000000;
      end
    endcase
    if (test != TEST_CHAIN_RANDOM && test != TEST_SBPS_BOUND &&
        test != TEST_DEADZONE_ZERO_RESIDUAL && test != TEST_SPREAD_TRACK &&
        test != TEST_OUTLIER_SLIP)
      s.cfg = vary_cfg(s.cfg);
    segments_done++;
    return s;
  endfunction

  function automatic real radius(cpx_t s);
    return $sqrt(real'(s.re) * real'(s.re) + real'(s.im) * real'(s.im));
  endfunction

  // A noise-free point turned by the carrier phase and sampled by the ADC. The
  // code c reaches carrier recovery as 4c through the front end at unit gain.
  function automatic int adc_code(real value);
    int code = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    return (code > 127) ? 127 : (code < -128) ? -128 : code;
  endfunction

  function automatic mrd_sym_t adc_point(cpx_t s, real angle);
    mrd_sym_t r;
    real re = real'(s.re) * $cos(angle) - real'(s.im) * $sin(angle);
    real im = real'(s.re) * $sin(angle) + real'(s.im) * $cos(angle);
    r.re = SYM_W'(4 * adc_code(re / 4.0));
    r.im = SYM_W'(4 * adc_code(im / 4.0));
    return r;
  endfunction

  // Each stage turns by the angle of its rounded constants, not by pi/2^(m+2),
  // and the errors of the stages run add up in the reported angle
  function automatic real turn_error(int stages);
    real total = 0.0;
    for (int m = 1; m <= stages; m++) begin
      real nominal = PI / real'(1 << (m + 2));
      real c = $floor(4096.0 * $cos(nominal) + 0.5);
      real s = $floor(4096.0 * $sin(nominal) + 0.5);
      real error = $atan2(s, c) - nominal;
      total += (error < 0.0) ? -error : error;
    end
    return total * ANGLE_PER_RAD;
  endfunction

  function automatic bit point_qualifies(cpx_t s);
    longint r2 = s.re * s.re + s.im * s.im;
    return r2 < longint'(R2_MID_LO) || r2 >= longint'(R2_MID_HI);
  endfunction

  // Window and middle-symbol turns of the outlier test, in radians
  function automatic void outlier_turns(block_item blk, output real window_turn,
                                        output real middle_turn);
    int  local_block = blk.number - segment.first_block;
    int  f = int'(segment.cfg.format);
    real drift = (segment.slope > 0.0) ? 1.0 : -1.0;
    window_turn = 0.0;
    middle_turn = 0.0;
    if (f == 0 && local_block >= OUTLIER_VOTE_FROM &&
        local_block < OUTLIER_VOTE_FROM + OUTLIER_VOTE_RUN) begin
      middle_turn = -drift * OUTLIER_MIDDLE_TURN;
      vote_turned_blocks++;
    end
    if (f == 0 && local_block == OUTLIER_VOTE_AT) begin
      window_turn = drift * real'(OUTLIER_VOTE_SHIFT) / ANGLE_PER_RAD;
      blk.outlier = 1'b1;
    end
    for (int i = 0; i < OUTLIER_PAIRS; i++) begin
      real sign = (i % 2 == 0) ? 1.0 : -1.0;
      if (local_block == OUTLIER_AT[f][i]) begin
        window_turn = sign * real'(OUTLIER_FIRST) / ANGLE_PER_RAD;
        blk.outlier = 1'b1;
      end
      if (local_block == OUTLIER_AT[f][i] + 1)
        window_turn = sign * real'(OUTLIER_SECOND) / ANGLE_PER_RAD;
    end
    if (blk.outlier) outlier_blocks++;
  endfunction

  // One block of both polarizations with the channel of the running segment
  function automatic block_item make_block(int position, mrd_cr_cfg_t cfg);
    block_item blk = new();
    int window = int'(window_len(cfg.window));
    int lo = BLOCK_LEN / 2 - window / 2;
    bit all_middle[2] = '{1'b0, 1'b0};
    real low[2];
    real high[2];
    real window_turn = 0.0;
    real middle_turn = 0.0;

    blk.number = block_number++;
    blk.position = position;
    blk.cfg = cfg;
    blk.slope = segment.slope;
    blk.direction = (segment.slope > 0.0) ? 1 : (segment.slope < 0.0) ? -1 : 0;
    blk.pair = PAIR_FULL;
    blk.measure = 1'b0;
    blk.partner_clear = 1'b0;
    blk.segment_index = segment.index;
    blk.all_valid = 1'b1;
    blk.outlier = 1'b0;
    blk.small_kind = segment.small_kind;
    blk.fill_kind = segment.fill_kind;
    blk.fill_gap = 1'b0;
    blk.restarted = 1'b0;
    blk.flag_gap = 1'b0;

    // Exact constellation points from the first block of the segment on
    if (test == TEST_SPREAD_SMALL && segment.small_kind == SMALL_EXACT &&
        blk.number == segment.first_block)
      phase = PI / 2.0 * real'($urandom_range(3));

    // Independent constant phases for the bound test
    if (test == TEST_SBPS_BOUND) begin
      phase = 2.0 * PI * channel.uniform();
      offset_y = cfg.joint_pol ? 0.0 : 2.0 * PI * channel.uniform();
      if (cfg.format == FMT_16QAM && $urandom_range(19) == 0) begin
        all_middle[0] = 1'b1;
        all_middle[1] = cfg.joint_pol || $urandom_range(1) != 0;
      end
    end

    if (test == TEST_NO_RING_PAIR) begin
      int pick = int'($urandom_range(99));
      blk.pair = (pick < 30) ? PAIR_NO_HEAD : (pick < 50) ? PAIR_NO_TAIL : PAIR_FULL;
    end

    for (int p = 0; p < 2; p++) begin
      int class_index = int'($urandom_range(1));
      for (int j = 0; j < BLOCK_LEN; j++) begin
        bit in_window = j >= lo && j < lo + window;
        blk.tx[p][j] = channel.point(cfg.format);
        if (all_middle[p] && in_window)
          blk.tx[p][j] = middle_point(window == 8 ? class_index : int'($urandom_range(1)));
        if (blk.pair == PAIR_NO_HEAD && j < RING_L_MAX)
          blk.tx[p][j] = middle_point(int'($urandom_range(1)));
        if (blk.pair == PAIR_NO_TAIL && j >= BLOCK_LEN - RING_L_MAX)
          blk.tx[p][j] = middle_point(int'($urandom_range(1)));

        // No qualifying middle symbol while the average fills
        if (test == TEST_SPREAD_SMALL && segment.small_kind == SMALL_EMPTY &&
            cfg.format == FMT_16QAM &&
            blk.number - segment.first_block < (1 << cfg.avg_log2) + NO_MIDDLE_EXTRA &&
            j >= BLOCK_LEN / 2 && j < BLOCK_LEN / 2 + RING_L_MAX)
          blk.tx[p][j] = middle_point(int'($urandom_range(1)));
      end
    end

    if (test == TEST_OUTLIER_SLIP) outlier_turns(blk, window_turn, middle_turn);

    for (int j = 0; j < BLOCK_LEN; j++) begin
      for (int p = 0; p < 2; p++) begin
        real angle = phase + ((p == 0) ? 0.0 : offset_y);
        real extra = 0.0;
        mrd_sym_t r;
        if (j >= lo && j < lo + window) extra = window_turn;
        if (j == BLOCK_LEN / 2) extra += middle_turn;
        if (test == TEST_SBPS_BOUND) r = adc_point(blk.tx[p][j], angle);
        else r = channel.receive(blk.tx[p][j], angle + extra, segment.sigma);
        if (p == 0) blk.x.push_back(r);
        else blk.y.push_back(r);
        if (j == 0 || angle < low[p]) low[p] = angle;
        if (j == 0 || angle > high[p]) high[p] = angle;
        if (j == BLOCK_LEN / 2 - 1) blk.middle[p] = angle;
        if (j == BLOCK_LEN / 2) blk.middle[p] = (blk.middle[p] + angle) / 2.0;
      end
      phase += segment.slope;
      if (segment.phase_noise > 0.0) phase += segment.phase_noise * channel.gaussian();
    end

    // Head-to-tail distance by the ring rule on the received symbols
    for (int p = 0; p < 2; p++) begin
      int head = -1;
      int tail = -1;
      int ring_l = int'(cfg.ring_l);
      for (int j = BLOCK_LEN - 1; j >= 0; j--) begin
        mrd_sym_t r = (p == 0) ? blk.x[j] : blk.y[j];
        bit pick = (cfg.format == FMT_QPSK) || point_qualifies(to_cpx(r));
        if (pick && j < ring_l) head = j;
      end
      for (int j = 0; j < BLOCK_LEN; j++) begin
        mrd_sym_t r = (p == 0) ? blk.x[j] : blk.y[j];
        bit pick = (cfg.format == FMT_QPSK) || point_qualifies(to_cpx(r));
        if (pick && j >= BLOCK_LEN - ring_l) tail = j;
      end
      blk.span[p] = (head >= 0 && tail >= 0) ? tail - head : -1;
      if (test == TEST_SPREAD_TRACK && blk.segment_index >= 0 && blk.span[p] >= 0) begin
        track_span_sum[blk.segment_index] += longint'(blk.span[p]);
        track_span_count[blk.segment_index]++;
      end
    end

    // Wrap span over this block and the one before
    for (int p = 0; p < 2; p++) begin
      blk.span_low[p] = (block_number > 1 && previous_low[p] < low[p]) ? previous_low[p] : low[p];
      blk.span_high[p]  = (block_number > 1 && previous_high[p] > high[p]) ? previous_high[p] : high[p];
      previous_low[p] = low[p];
      previous_high[p] = high[p];
    end
    if (previous_direction != blk.direction) blk.direction = 0;
    previous_direction = (segment.slope > 0.0) ? 1 : (segment.slope < 0.0) ? -1 : 0;

    // Bound allowance and the known limitation
    for (int p = 0; p < 2; p++) begin
      real smallest = 1.0e9;
      for (int q = 0; q < 2; q++) begin
        if (q != p && !cfg.joint_pol) continue;
        for (int j = lo; j < lo + window; j++)
        if (radius(blk.tx[q][j]) < smallest) smallest = radius(blk.tx[q][j]);
      end
      blk.allowance[p] = ROUNDING_LSB / smallest * ANGLE_PER_RAD + turn_error(int'(cfg.stages));
      blk.excluded[p]  = 1'b0;
      if (cfg.format == FMT_16QAM) begin
        for (int q = 0; q < 2; q++) begin
          int count = 0;
          if (q != p && !cfg.joint_pol) continue;
          for (int j = lo; j < lo + window; j++) if (point_qualifies(blk.tx[q][j])) count++;
          if (count == 0) blk.excluded[p] = 1'b1;
        end
      end
    end
    return blk;
  endfunction

  // Next block of a fill-gap segment: with an estimate, or in a run without one
  function automatic bit fill_gap_next(segment_item s);
    bit gap = 1'b0;
    if (s.fill_settle > 0) begin
      s.fill_settle--;
    end else if (s.fill_gap_left > 0) begin
      s.fill_gap_left--;
      gap = 1'b1;
    end else if (s.fill_valid_left > 0) begin
      s.fill_valid_left--;
    end else if (s.fill_valid + FILL_MARGIN < (1 << s.cfg.avg_log2)) begin
      s.fill_gap_left   = int'($urandom_range(FILL_RUN_MAX, 1)) - 1;
      s.fill_valid_left = int'($urandom_range(6, 3));
      fill_runs_planned++;
      gap = 1'b1;
    end
    if (!gap) s.fill_valid++;
    return gap;
  endfunction

  // Directed checks on a spread value, from the model or the RTL
  function automatic void check_theta(int source, block_item item, int p, int theta, int votes);
    string who = (source == MODEL) ? "model" : "rtl";
    int a = int'(item.cfg.avg_log2);
    case (test)
      TEST_DEADZONE_ZERO_RESIDUAL: begin
        if (item.measure) begin
          zero_measured[source][item.cfg.format]++;
          if (theta == 0) zero_count[source][item.cfg.format]++;
          zero_magnitude[source][item.cfg.format] += longint'(theta) * ((theta < 0) ? -1 : 1);
        end
      end
      TEST_FREQ_BETWEEN_BLOCKS: begin
        bit expect_zero;
        if (item.freq_new || item.number == 0) since_clear[source][p] = 1;
        else since_clear[source][p]++;
        expect_zero = since_clear[source][p] < (1 << a);
        if (source == RTL) begin
          clear_checks++;
          if (item.partner_clear && !expect_zero) clear_second_checks++;
        end
        if ((theta == 0) != expect_zero)
          fail($sformatf(
               "%s: block %0d position %0d pol %0d: spread %0d, %0d blocks since the clear at avg_log2 %0d%s",
               who,
               item.number,
               item.position,
               p,
               theta,
               since_clear[source][p],
               a,
               item.partner_clear ? " (block 1 of this word clears)" : ""
               ));
      end
      TEST_NO_RING_PAIR: begin
        if (item.pair != PAIR_FULL) begin
          if (source == RTL) begin
            pair_checks[item.pair]++;
            if (theta != 0) pair_nonzero++;
          end
          if (theta != previous_theta[source][p])
            fail($sformatf(
                 "%s: block %0d pol %0d without %s: spread %0d, block before %0d (%s)",
                 who,
                 item.number,
                 p,
                 (item.pair == PAIR_NO_HEAD) ? "head" : "tail",
                 theta,
                 previous_theta[source][p],
                 cfg_text(
                     item.cfg
                 )
                 ));
        end else if (source == RTL) begin
          pair_checks[PAIR_FULL]++;
        end
      end
      TEST_SPREAD_BEYOND_PI: begin
        if (theta != 0) begin
          // In 16QAM the head and tail move inward by up to RING_L - 1 symbols
          // each, and the averaged cosine lies between those of the extremes.
          int shortest = (item.cfg.format == FMT_QPSK) ? BLOCK_LEN - 1 :
              BLOCK_LEN - 1 - 2 * (int'(RING_L_MAX) - 1);
          real cos_low = 1.0;
          real cos_high = -1.0;
          real measured = $cos(4.0 * real'(theta) / ANGLE_PER_RAD);
          real outside = 0.0;
          int magnitude = (theta < 0) ? -theta : theta;
          real rate = (item.slope < 0.0) ? -item.slope : item.slope;
          for (int d = shortest; d < BLOCK_LEN; d++) begin
            real c = $cos(4.0 * real'(d) * rate);
            if (c < cos_low) cos_low = c;
            if (c > cos_high) cos_high = c;
          end
          if (measured < cos_low - FOLD_COS_TOLERANCE)
            outside = cos_low - FOLD_COS_TOLERANCE - measured;
          if (measured > cos_high + FOLD_COS_TOLERANCE)
            outside = measured - cos_high - FOLD_COS_TOLERANCE;
          if (source == RTL) begin
            fold_checks++;
            if (4.0 * real'(shortest) * rate > PI) fold_beyond++;
            if (outside > fold_worst) fold_worst = outside;
          end
          if (magnitude > int'(ANGLE_EIGHTH))
            fail($sformatf(
                 "%s: block %0d pol %0d: spread %0d beyond pi/4", who, item.number, p, theta));

          // An empty vote reads as positive, which is no folding error
          if (votes > 0 && (theta > 0) != (item.slope > 0.0))
            fail($sformatf(
                 "%s: block %0d pol %0d: spread %0d has the wrong sign for %f rad per symbol",
                 who,
                 item.number,
                 p,
                 theta,
                 item.slope
                 ));
          if (outside > 0.0)
            fail($sformatf(
                 "%s: block %0d pol %0d: spread %0d, cosine of 4x %f outside %f to %f for %f rad per symbol",
                 who,
                 item.number,
                 p,
                 theta,
                 measured,
                 cos_low,
                 cos_high,
                 item.slope
                 ));
        end
      end
      TEST_CHAIN_RANDOM: begin
        if (source == RTL && theta != 0) nonzero_theta_avg[avg_class(item.cfg.avg_log2)]++;
      end
      TEST_SPREAD_TRACK: begin
        int index = item.segment_index;
        if (item.measure && index >= 0) begin
          track_sum[source][index] += longint'(theta);
          track_count[source][index]++;
          if (theta == 0) track_zero[source][index]++;
          else if ((theta > 0) != (item.slope > 0.0)) track_wrong[source][index]++;
        end
      end
      TEST_VALID_GAP: begin
        // An invalid block leaves the sums and the vote alone, but its clear acts
        if (!item.all_valid) begin
          if (source == RTL) begin
            if (item.freq_new) gap_clear_checks++;
            else gap_held_checks++;
          end
          if (item.freq_new && theta != 0)
            fail(
                $sformatf(
                "%s: invalid block %0d pol %0d with a clear: spread %0d", who, item.number, p, theta
                ));
          if (!item.freq_new && theta != previous_theta[source][p])
            fail($sformatf(
                 "%s: invalid block %0d pol %0d: spread %0d, block before %0d",
                 who,
                 item.number,
                 p,
                 theta,
                 previous_theta[source][p]
                 ));
        end else if (source == RTL) begin
          gap_valid_checks++;
        end
      end
      default: ;
    endcase
    previous_theta[source][p] = theta;
  endfunction

  // Tracking spread against the spread, from the model or the RTL
  function automatic void check_track(int source, block_item item, int p, int theta, int track,
                                      int votes);
    int magnitude = (track < 0) ? -track : track;
    int deadzoned = (magnitude < int'(item.cfg.deadzone)) ? 0 : track;

    // An empty vote gives no tracking spread and a positive spread
    if (votes == 0) begin
      deadzoned = theta;
      if (track != 0 || theta < 0 || (theta > 0 && theta < int'(item.cfg.deadzone)))
        fail($sformatf(
             "%s: block %0d pol %0d: spread %0d, tracking spread %0d with an empty vote",
             who_of(
                 source
             ),
             item.number,
             p,
             theta,
             track
             ));
    end
    if (source == RTL) begin
      track_checked++;
      if (theta == 0 && track != 0) track_only++;
    end
    if (theta != deadzoned)
      fail($sformatf(
           "%s: block %0d pol %0d: spread %0d with tracking spread %0d at deadzone %0d",
           who_of(
               source
           ),
           item.number,
           p,
           theta,
           track,
           item.cfg.deadzone
           ));
    if (test == TEST_VALID_GAP && !item.all_valid) begin
      if (item.freq_new && track != 0)
        fail($sformatf(
             "%s: invalid block %0d pol %0d with a clear: tracking spread %0d",
             who_of(
                 source
             ),
             item.number,
             p,
             track
             ));
      if (!item.freq_new && track != previous_track[source][p])
        fail($sformatf(
             "%s: invalid block %0d pol %0d: tracking spread %0d, block before %0d",
             who_of(
                 source
             ),
             item.number,
             p,
             track,
             previous_track[source][p]
             ));
    end
    previous_track[source][p] = track;
  endfunction

  // Small spreads against the exact angle of the model's sums, and the
  // history of a block with an estimate and no tracking spread
  function automatic void check_small(int source, block_item item, int p, int theta, int track);
    mrd_cr_block_result r = item.result;
    int magnitude = (track < 0) ? -track : track;
    if (test != TEST_SPREAD_SMALL || r.lead[p] == -2) return;
    if (source == MODEL && r.est_valid && track == 0) begin
      small_own++;
      if (r.history[p] != r.phi[p])
        fail($sformatf(
             "model: block %0d pol %0d: history %0d with a zero tracking spread, angle %0d",
             item.number,
             p,
             r.history[p],
             r.phi[p]
             ));
    end
    case (item.small_kind)
      SMALL_EXACT: begin
        if (source == RTL) small_exact++;
        if (track != 0 || theta != 0)
          fail($sformatf(
               "%s: block %0d pol %0d: spread %0d, tracking spread %0d on exact points at zero residual",
               who_of(
                   source
               ),
               item.number,
               p,
               theta,
               track
               ));
      end
      SMALL_SINE: begin
        real sc = real'(r.sum_c[p]);
        real ss = real'(r.sum_s[p]);
        real angle = (r.lead[p] == -1) ? 0.0 : $atan2((ss < 0.0) ? -ss : ss, sc);
        real expected = angle / 4.0 * ANGLE_PER_RAD;
        real miss = (real'(magnitude) > expected) ? real'(magnitude) - expected :
            expected - real'(magnitude);
        if (r.votes[p] == 0 || angle >= SINE_REGION) return;
        if (source == RTL) begin
          if (expected >= 1.0) small_sine++;
          if (theta != 0) small_sine_theta++;
          if (miss > small_sine_worst) small_sine_worst = miss;
        end
        if (miss > SINE_TOLERANCE)
          fail($sformatf(
               "%s: block %0d pol %0d: tracking spread %0d, exact %f from the sums (%0d, %0d)",
               who_of(
                   source
               ),
               item.number,
               p,
               track,
               expected,
               r.sum_c[p],
               r.sum_s[p]
               ));
      end
      SMALL_EMPTY: begin
        if (r.votes[p] != 0 || source != RTL) return;
        small_empty++;
        if (theta > 0) small_empty_positive++;
        if (theta > 0 && item.slope < 0.0) small_empty_against++;
      end
      default: ;
    endcase
  endfunction

  // Compensation at the block middle against the true phase. The offset in
  // quadrants is taken at the first block and must then hold. While the
  // spread average refills after a clear the tracking spread is zero, and
  // above about 0.39 rad a block the count may then step. A short vote can
  // give the prediction the wrong direction. So the offset is taken again a
  // few blocks after the fill and TRUTH_VOTES direction samples. A block
  // with a turned window is skipped.
  function automatic void check_truth(int source, block_item item, int p, real applied);
    real error = applied - item.middle[p];
    int  quadrant = int'($floor(error / (PI / 2.0) + 0.5));
    real residual = wrap_pi(error - real'(quadrant) * PI / 2.0);
    if (test != TEST_OUTLIER_SLIP && test != TEST_VALID_GAP && test != TEST_WRAP_NOISE_FREE) return;
    if (item.slope > 2.0 * PI * TRUTH_DFTS || item.slope < -2.0 * PI * TRUTH_DFTS) begin
      truth_offset[source][p] = -1;
      return;
    end
    quadrant = quadrant & 3;
    if (item.outlier) begin
      if (source == RTL) truth_skipped++;
      return;
    end
    if (item.result.lead[p] == -2 || item.result.votes[p] < TRUTH_VOTES) begin
      if (source == RTL) truth_skipped++;
      truth_settle[source][p] = TRUTH_SETTLE;
      truth_offset[source][p] = -1;
      return;
    end
    if (truth_settle[source][p] > 0) begin
      truth_settle[source][p]--;
      return;
    end
    if (residual < 0.0) residual = -residual;
    if (residual > truth_worst[source]) truth_worst[source] = residual;
    truth_checked[source]++;
    if (!item.result.est_valid) truth_predicted[source]++;
    if (truth_offset[source][p] < 0) begin
      if (source == RTL && item.number > 0) truth_rereferenced++;
      truth_offset[source][p] = quadrant;
      return;
    end
    if (quadrant != truth_offset[source][p]) begin
      truth_slips[source]++;
      fail($sformatf(
           "%s: block %0d pol %0d (valid %0d): compensation %f rad at true phase %f, %0d quadrants where it was %0d",
           who_of(
               source
           ),
           item.number,
           p,
           item.result.est_valid,
           applied,
           item.middle[p],
           quadrant,
           truth_offset[source][p]
           ));
      truth_offset[source][p] = quadrant;
    end
  endfunction

  // Compensation at the block middle against the true phase while gaps meet
  // the fill. After reset or a new frequency the advance is cleared and the
  // count may step wrongly until the first pair of consecutive blocks with
  // estimates, so the quadrant offset is taken at the second block of that
  // pair. A restart clears the history and count but keeps the advance, so
  // once a pair has set the advance the offset is taken again at the first
  // block with an estimate after the restart.
  // From there on every block must stay within pi/4 of the true phase in
  // that offset, through AVG_LOG2 changes as well.
  function automatic void check_fill(int source, block_item item, int p, real applied);
    real error;
    int  kind = (item.fill_kind < 0) ? FILL_NEW_FREQ : item.fill_kind;
    bit  advance_block;
    if (test != TEST_FILL_GAP) return;
    if (item.number == 0 || item.freq_new) begin
      fill_anchored[source][p] = 1'b0;
      fill_advance_set[source][p] = 1'b0;
      fill_previous[source][p] = 1'b0;
    end else if (item.restarted) begin
      fill_advance_set[source][p] = fill_anchored[source][p] || fill_advance_set[source][p];
      fill_anchored[source][p] = 1'b0;
    end
    if (!fill_anchored[source][p]) begin
      fill_anchored[source][p] =
          item.all_valid && (fill_advance_set[source][p] || fill_previous[source][p]);
      fill_previous[source][p] = item.all_valid;
      if (fill_anchored[source][p])
        fill_offset[source][p] = int'($floor((applied - item.middle[p]) / (PI / 2.0) + 0.5));
      else if (source == RTL) fill_unchecked++;
      return;
    end

    error = wrap_pi(applied - item.middle[p] - real'(fill_offset[source][p]) * PI / 2.0);
    if (error < 0.0) error = -error;
    advance_block = !item.all_valid && item.result.track[p] == 0;
    fill_checked[source]++;
    if (!item.all_valid) fill_predicted[source]++;
    if (advance_block) fill_from_advance[source]++;
    if (error > fill_worst[source]) fill_worst[source] = error;
    if (source == RTL && p == 0) begin
      fill_run = advance_block ? fill_run + 1 : 0;
      if (fill_run > fill_longest[kind]) fill_longest[kind] = fill_run;
      if (advance_block) fill_cover[kind][(item.slope<0.0)?1 : 0][int'(item.cfg.format)]++;
    end
    if (error >= PI / 4.0) begin
      fill_failures[source]++;
      fail($sformatf(
           "fill %s: block %0d pol %0d after %s (valid %0d, tracking spread %0d, model advance %0d, dfTs %0.2e): compensation %f rad, true phase %f, %f rad off the quadrant offset taken after the last clear",
           who_of(
               source
           ),
           item.number,
           p,
           FILL_KIND_NAME[kind],
           item.all_valid,
           item.result.track[p],
           item.result.advance[p],
           item.slope / (2.0 * PI),
           applied,
           item.middle[p],
           error
           ));
    end
  endfunction

  // Compensation at the block middle against the true phase in the gap tests
  function automatic void check_gap(block_item item, int p, real applied);
    real error;
    if (test != TEST_GAP_LONG_ZERO && test != TEST_GAP_AFTER_FLAG) return;
    if (!gap_anchored[p]) begin
      if (item.number < GAP_ANCHOR || !item.all_valid) return;
      gap_offset[p]   = int'($floor((applied - item.middle[p]) / (PI / 2.0) + 0.5));
      gap_anchored[p] = 1'b1;
      return;
    end
    error = wrap_pi(applied - item.middle[p] - real'(gap_offset[p]) * PI / 2.0);
    if (error < 0.0) error = -error;
    gap_checked++;
    if (!item.all_valid) gap_predicted++;
    if (item.flag_gap) gap_flag_checked++;
    if (p == 0) begin
      gap_run = item.all_valid ? 0 : gap_run + 1;
      if (gap_run > gap_longest) gap_longest = gap_run;
    end
    if (error > gap_worst) gap_worst = error;
    if (error >= PI / 4.0) begin
      gap_failures++;
      fail($sformatf(
           "gap: block %0d pol %0d (valid %0d, %0d blocks into a gap, new frequency %0d, model advance %0d, dfTs %0.2e): compensation %f rad, true phase %f, %f rad off the quadrant offset",
           item.number,
           p,
           item.all_valid,
           gap_run,
           item.freq_new,
           item.result.advance[p],
           item.slope / (2.0 * PI),
           applied,
           item.middle[p],
           error
           ));
    end
  endfunction

  function automatic real model_turn(mrd_cr_block_result r, int p);
    return real'(r.angle[p] + int'(ANGLE_QUARTER) * r.quad[p]) / ANGLE_PER_RAD;
  endfunction

  // Directed checks on a quadrant step
  function automatic void check_step(int source, block_item item, int p, int step);
    string who = (source == MODEL) ? "model" : "rtl";
    if (step < -1 || step > 1)
      fail($sformatf(
           "%s: block %0d pol %0d: step %0d beyond one quadrant", who, item.number, p, step));
    if (source == RTL) begin
      if (step > 0) steps_up++;
      if (step < 0) steps_down++;
    end
    if (test != TEST_WRAP_NOISE_FREE) return;

    // Steps while the spread refills are left to the true-phase check
    if (item.result.lead[p] == -2 || item.result.votes[p] < TRUTH_VOTES) begin
      step_sum[source][p]  = 0;
      wrap_base[source][p] = wraps_of(item.middle[p]);
      return;
    end
    step_sum[source][p] += step;
    if (source == RTL) begin
      wrap_checks++;
      if (step != 0) wrap_steps++;
    end
    if (step != 0 && wraps_of(item.span_high[p]) == wraps_of(item.span_low[p]))
      fail($sformatf(
           "%s: block %0d pol %0d: step %0d with no true wrap between %f and %f rad",
           who,
           item.number,
           p,
           step,
           item.span_low[p],
           item.span_high[p]
           ));
    if (step != 0 && item.direction != 0 && step != item.direction)
      fail($sformatf(
           "%s: block %0d pol %0d: step %0d against the phase drift", who, item.number, p, step));
    begin
      int truth = wraps_of(item.middle[p]) - wrap_base[source][p];
      int difference = step_sum[source][p] - truth;
      if (difference < -1 || difference > 1)
        fail($sformatf(
             "%s: block %0d pol %0d: %0d steps so far against %0d true wraps",
             who,
             item.number,
             p,
             step_sum[source][p],
             truth
             ));
    end
  endfunction

  // Directed check on an SBPS angle
  function automatic void check_phi(int source, block_item item, int p, int phi);
    real truth, error, excess;
    real bound;
    int  f = int'(item.cfg.format);
    if (test != TEST_SBPS_BOUND) return;
    if (item.excluded[p]) begin
      if (source == RTL) bound_excluded++;
      return;
    end
    truth = item.middle[p] * ANGLE_PER_RAD;
    error = real'(phi) - truth;
    error = error - 16384.0 * $floor((error + 8192.0) / 16384.0);
    if (error < 0.0) error = -error;
    bound  = real'(1 << (13 - int'(item.cfg.stages))) + item.allowance[p];
    excess = error - real'(1 << (13 - int'(item.cfg.stages)));
    bound_checks[source][f]++;
    if (error > bound_worst[source][f]) bound_worst[source][f] = error;
    if (excess > bound_worst_excess[source][f]) bound_worst_excess[source][f] = excess;
    if (bound - error < bound_margin[source][f]) bound_margin[source][f] = bound - error;
    if (error > bound) begin
      bound_failures[source][f]++;
      fail($sformatf(
           "%s: block %0d pol %0d (%s): angle %0d, true %f, error %f over %f (allowance %f)",
           who_of(
               source
           ),
           item.number,
           p,
           cfg_text(
               item.cfg
           ),
           phi,
           truth,
           error,
           bound,
           item.allowance[p]
           ));
    end
  endfunction

  function automatic string who_of(int source);
    return (source == MODEL) ? "model" : "rtl";
  endfunction

  // Compensated symbols decide to the transmitted points
  function automatic longint decide(longint v, mrd_format_e format);
    if (format == FMT_QPSK) return (v >= 0) ? longint'(QPSK_LEVEL) : -longint'(QPSK_LEVEL);
    if (v >= longint'(QAM_THRESH)) return longint'(QAM_OUTER);
    if (v >= 0) return longint'(QAM_S);
    if (v >= -longint'(QAM_THRESH)) return -longint'(QAM_S);
    return -longint'(QAM_OUTER);
  endfunction

  // Decisions are turned back by the quadrant offset of the true-phase check
  function automatic void check_decisions(int source, word_entry e, mrd_cr_sym_t x[$],
                                          mrd_cr_sym_t y[$]);
    if (test != TEST_WRAP_NOISE_FREE) return;
    for (int k = 0; k < int'(PARALLEL); k++) begin
      block_item item = e.item[k/BLOCK_LEN];
      int j = (PARALLEL >= BLOCK_LEN) ? k % BLOCK_LEN : e.offset + k;
      for (int p = 0; p < 2; p++) begin
        mrd_cr_sym_t s = (p == 0) ? x[k] : y[k];
        longint re = decide(longint'(s.re), item.cfg.format);
        longint im = decide(longint'(s.im), item.cfg.format);
        if (truth_offset[source][p] < 0) continue;
        for (int turn = 0; turn < truth_offset[source][p]; turn++) begin
          longint t = re;
          re = -im;
          im = t;
        end
        if (source == RTL) decisions_checked++;
        if (re != item.tx[p][j].re || im != item.tx[p][j].im) begin
          if (source == RTL) decision_errors++;
          fail($sformatf(
               "%s: block %0d symbol %0d pol %0d: (%0d, %0d) decides to (%0d, %0d), sent (%0d, %0d)",
               who_of(
                   source
               ),
               item.number,
               j,
               p,
               int'(s.re),
               int'(s.im),
               re,
               im,
               item.tx[p][j].re,
               item.tx[p][j].im
               ));
        end
      end
    end
  endfunction

  // Model spread state around a word, for the ring-pair test
  longint sum_c_before[2];
  longint sum_s_before[2];
  int unsigned count_before[2];
  int votes_before[2][$];

  function automatic void snapshot_spread();
    for (int p = 0; p < 2; p++) begin
      sum_c_before[p] = model.spread[p].sum_c;
      sum_s_before[p] = model.spread[p].sum_s;
      count_before[p] = model.spread[p].count;
      votes_before[p] = model.spread[p].votes;
    end
  endfunction

  // The newer vote is the older one with at most most_added entries
  // appended and the oldest dropped beyond MODEL_VOTE_LEN
  function automatic bit votes_appended(int older[$], int newer[$], int most_added);
    for (int added = 0; added <= most_added; added++) begin
      int kept = older.size() + added - int'(MODEL_VOTE_LEN);
      int dropped = (kept > 0) ? kept : 0;
      bit same = newer.size() == older.size() + added - dropped;
      for (int i = 0; same && i < older.size() - dropped; i++)
      if (newer[i] != older[i+dropped]) same = 1'b0;
      if (same) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_spread_state(block_item items[BPW]);
    bit no_sample = 1'b1;
    bit no_vote = 1'b1;
    for (int b = 0; b < int'(BPW); b++) begin
      if (items[b].pair == PAIR_FULL) no_sample = 1'b0;
      if (items[b].pair != PAIR_NO_HEAD) no_vote = 1'b0;
    end
    if (!no_sample) return;
    pair_state_checks++;
    for (int p = 0; p < 2; p++) begin
      if (model.spread[p].sum_c != sum_c_before[p] || model.spread[p].sum_s != sum_s_before[p] ||
          model.spread[p].count != count_before[p])
        fail($sformatf(
             "model: block %0d pol %0d without a ring pair changed the sums (%0d, %0d) -> (%0d, %0d) or count %0d -> %0d",
             items[0].number,
             p,
             sum_c_before[p],
             sum_s_before[p],
             model.spread[p].sum_c,
             model.spread[p].sum_s,
             count_before[p],
             model.spread[p].count
             ));
      if (no_vote && !votes_appended(votes_before[p], model.spread[p].votes, int'(BPW)))
        fail($sformatf(
             "model: block %0d pol %0d without a head took more than its tail sample into the vote",
             items[0].number,
             p
             ));
    end
  endfunction

  // Output checks
  task automatic check_outputs();
    block_entry e;
    logic [BPW-1:0] mask;

    // Per-block settings
    for (int b = 0; b < int'(BPW); b++) begin
      cfg_checked++;
      if (blk_cfg[b] !== cfg_expected[b])
        fail($sformatf(
             "cfg: o_blk_cfg[%0d] %s, expected %s",
             b,
             cfg_text(
                 blk_cfg[b]
             ),
             cfg_text(
                 cfg_expected[b]
             )
             ));
    end

    // SBPS angles and spreads
    mask = '0;
    e = null;
    if (estimates_due.exists(now)) begin
      e = estimates_due[now];
      mask = e.mask;
      estimates_due.delete(now);
    end
    if (sbps_blk !== mask || spread_blk !== mask) begin
      fail($sformatf(
           "estimates: sbps o_blk %b, spread o_blk %b, expected %b", sbps_blk, spread_blk, mask));
    end else begin
      for (int b = 0; b < int'(BPW); b++) begin
        mrd_cr_block_result r;
        int got_phi[2];
        int got_theta[2];
        int got_track[2];
        if (!mask[b]) continue;
        r = e.result[b];
        got_phi[0] = int'($signed(phi_x[b]));
        got_phi[1] = int'($signed(phi_y[b]));
        got_theta[0] = int'($signed(theta_x[b]));
        got_theta[1] = int'($signed(theta_y[b]));
        got_track[0] = int'($signed(track_x[b]));
        got_track[1] = int'($signed(track_y[b]));
        if (est_valid[b] !== r.est_valid) begin
          fail($sformatf(
               "sbps: block %0d o_est_valid %b, expected %b",
               e.item[b].number,
               est_valid[b],
               r.est_valid
               ));
        end else if (r.est_valid) begin
          for (int p = 0; p < 2; p++) begin
            angles_checked++;
            if (got_phi[p] != r.phi[p])
              fail($sformatf(
                   "sbps: block %0d position %0d pol %0d (%s): phi %0d, expected %0d",
                   e.item[b].number,
                   b,
                   p,
                   cfg_text(
                       r.cfg
                   ),
                   got_phi[p],
                   r.phi[p]
                   ));
            check_phi(RTL, e.item[b], p, got_phi[p]);
          end
        end else begin
          invalid_checked++;
        end
        for (int p = 0; p < 2; p++) begin
          thetas_checked++;
          if (got_theta[p] != r.theta[p])
            fail($sformatf(
                 "%s: theta %0d, expected %0d",
                 spread_where(
                     e.item[b], b, p, r
                 ),
                 got_theta[p],
                 r.theta[p]
                 ));
          check_theta(RTL, e.item[b], p, got_theta[p], r.votes[p]);
          if (got_track[p] != r.track[p])
            fail($sformatf(
                 "%s: track %0d, expected %0d",
                 spread_where(
                     e.item[b], b, p, r
                 ),
                 got_track[p],
                 r.track[p]
                 ));
          check_track(RTL, e.item[b], p, got_theta[p], got_track[p], r.votes[p]);
          check_small(RTL, e.item[b], p, got_theta[p], got_track[p]);
        end
      end
    end

    // Quadrant steps
    mask = '0;
    e = null;
    if (steps_due.exists(now)) begin
      e = steps_due[now];
      mask = e.mask;
      steps_due.delete(now);
    end
    for (int b = 0; b < int'(BPW); b++) begin
      int got[2];
      got[0] = int'($signed(step_x[b]));
      got[1] = int'($signed(step_y[b]));
      // Blocks without an estimate step as well, but only the steps of blocks
      // with one are compared here. The words cover them all.
      if (!mask[b]) continue;
      for (int p = 0; p < 2; p++) begin
        steps_checked++;
        if (got[p] != e.result[b].step[p])
          fail($sformatf(
               "unwrap: %s pol %0d: step %0d, expected %0d",
               unwrap_where(
                   e.item[b]
               ),
               p,
               got[p],
               e.result[b].step[p]
               ));
        check_step(RTL, e.item[b], p, got[p]);
      end
    end

    // Compensated words
    if (words_due.exists(now)) begin
      word_entry w = words_due[now];
      mrd_cr_sym_t got_x[$];
      mrd_cr_sym_t got_y[$];
      int mismatches = 0;
      words_due.delete(now);
      words_checked++;
      if (side_out !== w.word.side)
        fail($sformatf(
             "unwrap: word %0d: o_side %h, expected %h", w.word.word, side_out, w.word.side));
      if (quad_x !== 2'(w.quad[0]) || quad_y !== 2'(w.quad[1]))
        fail($sformatf(
             "unwrap: word %0d: count x %0d y %0d, expected x %0d y %0d",
             w.word.word,
             quad_x,
             quad_y,
             w.quad[0],
             w.quad[1]
             ));
      for (int k = 0; k < int'(PARALLEL); k++) begin
        block_item item = w.item[k/BLOCK_LEN];
        int j = (PARALLEL >= BLOCK_LEN) ? k % BLOCK_LEN : w.offset + k;
        got_x.push_back(x_out[k]);
        got_y.push_back(y_out[k]);
        symbols_checked += 2;
        if (test == TEST_OUTLIER_SLIP || test == TEST_VALID_GAP || test == TEST_WRAP_NOISE_FREE ||
            test == TEST_FILL_GAP || test == TEST_GAP_LONG_ZERO || test == TEST_GAP_AFTER_FLAG) begin
          if (!turns.exists(item.number)) turns[item.number] = new();
          for (int p = 0; p < 2; p++) begin
            mrd_cr_sym_t o = (p == 0) ? x_out[k] : y_out[k];
            mrd_sym_t i = (p == 0) ? item.x[j] : item.y[j];
            turns[item.number].re[p] += real'(o.re) * real'(i.re) + real'(o.im) * real'(i.im);
            turns[item.number].im[p] += real'(o.im) * real'(i.re) - real'(o.re) * real'(i.im);
          end
          if (j == BLOCK_LEN - 1) begin
            for (int p = 0; p < 2; p++) begin
              real applied = -$atan2(turns[item.number].im[p], turns[item.number].re[p]);
              check_truth(RTL, item, p, applied);
              check_fill(RTL, item, p, applied);
              check_gap(item, p, applied);
            end
            turns.delete(item.number);
          end
        end
        if (x_out[k] !== w.word.x[k] || y_out[k] !== w.word.y[k]) begin
          mismatches++;
          if (mismatches == 1)
            fail($sformatf(
                 "unwrap: word %0d slot %0d, %s: x (%0d, %0d) y (%0d, %0d), expected x (%0d, %0d) y (%0d, %0d)",
                 w.word.word,
                 k,
                 unwrap_where(
                     w.item[k/BLOCK_LEN]
                 ),
                 int'(x_out[k].re),
                 int'(x_out[k].im),
                 int'(y_out[k].re),
                 int'(y_out[k].im),
                 int'(w.word.x[k].re),
                 int'(w.word.x[k].im),
                 int'(w.word.y[k].re),
                 int'(w.word.y[k].im)
                 ));
        end
      end
      check_decisions(RTL, w, got_x, got_y);
    end else if (side_out.valid !== 1'b0) begin
      fail("unwrap: o_side.valid set with no word due");
    end
  endtask

  // Stimulus state
  block_item blocks_now[BPW];
  bit block_valid = 1'b0;

  function automatic void plan_events();
    case (test)
      TEST_CHAIN_RANDOM: begin
        for (int i = 0; i < 6; i++)
        restart_at.push_back(cycles * (2 * i + 3) / 16 + int'($urandom_range(cycles / 20)));
        for (int i = 0; i < 3; i++)
        reset_at.push_back(cycles * (4 * i + 4) / 16 + int'($urandom_range(cycles / 20)));
      end
      default: ;
    endcase
  endfunction

  // A commit inside a running segment
  function automatic bit random_commit(bit first, output logic [6:0] slot, output mrd_cr_cfg_t cfg);
    int chance = 0;
    slot = '0;
    cfg  = cfg_committed;
    case (test)
      TEST_CHAIN_RANDOM: chance = 6;
      TEST_SBPS_BOUND: chance = 60;
      TEST_WRAP_NOISE_FREE, TEST_NO_RING_PAIR, TEST_SPREAD_BEYOND_PI, TEST_FREQ_BETWEEN_BLOCKS,
          TEST_VALID_GAP:
      chance = 3;
      default: chance = 0;
    endcase
    if (int'($urandom_range(99)) >= chance) return 1'b0;
    slot = 7'($urandom_range(PARALLEL - 1));
    if (first && $urandom_range(1) != 0) slot = '0;
    cfg = (test == TEST_SBPS_BOUND) ? random_cfg() : vary_cfg(segment.cfg);
    return 1'b1;
  endfunction

  // mrd_cr_cfg takes a marker's settings from i_cfg of the cycle before, so we
  // plan each commit a cycle ahead and drive its settings then. A commit right
  // after another, or after a reset at a slot other than 0, is held off,
  // because i_cfg would then have to show two settings in one cycle.
  segment_item planned_starting;
  int planned_position;
  bit planned_commit;
  logic [6:0] planned_slot;
  mrd_cr_cfg_t planned_cfg;

  function automatic void plan_commit(bit first, bit after_commit, bit after_reset);
    planned_starting = null;
    planned_position = -1;
    planned_commit = 1'b0;
    planned_slot = '0;
    planned_cfg = cfg_committed;
    if (first) begin
      for (int b = 0; b < int'(BPW); b++) begin
        if (segment_left <= 0 && planned_starting == null && !after_commit &&
            !(after_reset && b > 0)) begin
          planned_starting = new_segment();
          planned_position = b;
          segment_left = planned_starting.blocks;
        end
        segment_left--;
      end
    end
    if (planned_starting != null) begin
      planned_commit = 1'b1;
      planned_cfg = planned_starting.cfg;
      planned_slot = (planned_position == 0) ? 7'd0 :
          7'((planned_position - 1) * int'(BLOCK_LEN) + 1 + int'($urandom_range(BLOCK_LEN - 1)));
    end else if (segment != null && !after_commit && !after_reset) begin
      planned_commit = random_commit(first, planned_slot, planned_cfg);
    end
  endfunction

  function automatic bit reset_due(int cycle);
    return reset_at.size() > 0 && cycle >= reset_at[0];
  endfunction

  initial begin
    automatic int epoch = 0;
    automatic int epoch_start = 0;
    automatic int reset_left = 0;
    automatic int blocks_override = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "chain_random";
    void'($value$plusargs("BLOCKS=%d", blocks_override));
    void'($urandom(seed));
    case (test_name)
      "chain_random": test = TEST_CHAIN_RANDOM;
      "wrap_noise_free": test = TEST_WRAP_NOISE_FREE;
      "deadzone_zero_residual": test = TEST_DEADZONE_ZERO_RESIDUAL;
      "freq_between_blocks": test = TEST_FREQ_BETWEEN_BLOCKS;
      "no_ring_pair": test = TEST_NO_RING_PAIR;
      "spread_beyond_pi": test = TEST_SPREAD_BEYOND_PI;
      "sbps_bound": test = TEST_SBPS_BOUND;
      "spread_track": test = TEST_SPREAD_TRACK;
      "valid_gap": test = TEST_VALID_GAP;
      "outlier_slip": test = TEST_OUTLIER_SLIP;
      "spread_small": test = TEST_SPREAD_SMALL;
      "fill_gap": test = TEST_FILL_GAP;
      "gap_long_zero": test = TEST_GAP_LONG_ZERO;
      "gap_after_flag": test = TEST_GAP_AFTER_FLAG;
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("tb_mrd_cr: TEST=%s PARALLEL=%0d SEED=%0d", test_name, PARALLEL, seed);

    // Run length in blocks
    case (test)
      TEST_CHAIN_RANDOM: blocks_planned = 16000;
      TEST_WRAP_NOISE_FREE: blocks_planned = 4000;
      TEST_DEADZONE_ZERO_RESIDUAL: blocks_planned = 6000;
      TEST_SBPS_BOUND: blocks_planned = 40000;
      TEST_OUTLIER_SLIP: blocks_planned = 2 * OUTLIER_BLOCKS;
      TEST_FILL_GAP: blocks_planned = 6000;
      TEST_GAP_LONG_ZERO: blocks_planned = 3000;
      TEST_GAP_AFTER_FLAG: blocks_planned = 3000;
      TEST_SPREAD_TRACK:
      blocks_planned = TRACK_SEGMENTS / 2 * (TRACK_BLOCKS_QPSK + TRACK_BLOCKS_16QAM);
      default: blocks_planned = 4000;
    endcase
    if (blocks_override > 0) blocks_planned = blocks_override;
    cycles = blocks_planned * int'(WPB) / int'(BPW) + LATENCY + 8;
    watchdog_limit = cycles + 200;

    channel = new();
    random_gaps = new(1, 4);
    model = new(PARALLEL);
    phase = (channel.uniform() - 0.5) * 0.8 - DRIFT * 2.0 * PI * 31.5;
    offset_y = (test == TEST_WRAP_NOISE_FREE || test == TEST_SPREAD_SMALL) ?
        0.0 : 0.4 * (channel.uniform() - 0.5);
    plan_events();
    for (int s = 0; s < SOURCES; s++)
    for (int p = 0; p < 2; p++) begin
      previous_theta[s][p] = 0;
      previous_track[s][p] = 0;
      truth_offset[s][p] = -1;
      truth_settle[s][p] = 0;
      since_clear[s][p] = 0;
      step_sum[s][p] = 0;
      zero_measured[s][p] = 0;
      zero_count[s][p] = 0;
      zero_magnitude[s][p] = 0;
      bound_checks[s][p] = 0;
      bound_failures[s][p] = 0;
      bound_worst[s][p] = 0.0;
      bound_worst_excess[s][p] = -1.0e9;
      bound_margin[s][p] = 1.0e9;
    end

    // Preset, then a datapath reset that adopts the committed settings
    cfg_committed = random_cfg();
    cfg_in = cfg_committed;
    side_in = '0;
    x_in = '0;
    y_in = '0;
    restart = 1'b0;
    preset_n = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    preset_n = 1'b1;
    plan_commit(1'b1, 1'b0, 1'b1);
    cfg_in = planned_commit ? planned_cfg : cfg_committed;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cfg_current = cfg_committed;

    for (int c = 0; c < cycles; c++) begin
      automatic mrd_sym_t word_x[$];
      automatic mrd_sym_t word_y[$];
      automatic mrd_cr_cfg_t word_cfg[$];
      automatic mrd_cr_block_result results[$];
      automatic mrd_cr_word_result words[$];
      automatic int word_in_block = epoch % int'(WPB);
      automatic bit first = word_in_block == 0;
      automatic mrd_side_t side = '0;
      automatic bit commit = 1'b0;
      automatic logic [6:0] slot = '0;
      automatic mrd_cr_cfg_t commit_cfg = cfg_committed;
      automatic segment_item starting = null;
      automatic int start_position = -1;
      automatic bit pulse = 1'b0;
      automatic bit filled_before;

      // Reset in mid-traffic
      if (reset_at.size() > 0 && c >= reset_at[0]) begin
        void'(reset_at.pop_front());
        reset_left = 1 + int'($urandom_range(3));
        resets_done++;
      end
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
        restart = 1'($urandom_range(1));
        side_in = mrd_side_t'($urandom);
        side_in.commit = 1'b0;
        for (int k = 0; k < int'(PARALLEL); k++) begin
          x_in[k] = mrd_sym_t'($urandom);
          y_in[k] = mrd_sym_t'($urandom);
        end
        estimates_due.delete();
        steps_due.delete();
        words_due.delete();
        model.reset();
        cfg_current = cfg_committed;
        epoch = 0;
        epoch_start = now + 1;
        if (reset_left == 0 && !reset_due(c + 1) && c + 1 < cycles) plan_commit(1'b1, 1'b0, 1'b1);
        else plan_commit(1'b0, 1'b1, 1'b1);
        cfg_in = planned_commit ? planned_cfg : cfg_committed;
        @(posedge clk);
        #1;
        now++;
        continue;
      end

      // Restart pulse, acting on the blocks whose last word is here or later
      if (restart_at.size() > 0 && c >= restart_at[0]) begin
        void'(restart_at.pop_front());
        pulse = 1'b1;
        restarts_done++;
        model.restart_spread();
        model.restart_unwrap();
      end

      // Segment starts and commits, planned in the cycle before
      starting = planned_starting;
      start_position = planned_position;
      if (starting != null) starting.first_block = block_number + start_position;
      commit = planned_commit;
      slot   = planned_slot;
      if (commit) commit_cfg = planned_cfg;
      if (!reset_due(c + 1) && c + 1 < cycles)
        plan_commit((epoch + 1) % int'(WPB) == 0, commit, 1'b0);
      else plan_commit(1'b0, 1'b1, 1'b1);
      for (int b = 0; b < int'(BPW); b++)
      cfg_expected[b] = (commit && b * int'(BLOCK_LEN) >= int'(slot)) ? commit_cfg : cfg_current;
      if (commit) begin
        cfg_committed = commit_cfg;
        cfg_current   = commit_cfg;
        commits_done++;
      end
      side.commit = commit;
      side.commit_slot = commit ? slot : 7'($urandom_range(PARALLEL - 1));

      // New blocks at the first word
      side.first = first;
      if (first) begin
        for (int b = 0; b < int'(BPW); b++) begin
          automatic bit clear = (b == start_position) && starting.freq_new;
          if (b == start_position) segment = starting;
          if (test == TEST_FREQ_BETWEEN_BLOCKS) begin
            clear_spacing--;
            if (clear_spacing <= 0 && ((BPW == 1) || (b == 1) || $urandom_range(4) == 0)) begin
              clear = 1'b1;
              clear_spacing = (1 << segment.cfg.avg_log2) + 2 + int'($urandom_range(6));
              segment.slope = 2.0 * PI * random_slope(DRIFT, 1.8 * DRIFT);
            end
          end
          blocks_now[b] = make_block(b, cfg_expected[b]);
          blocks_now[b].freq_new = clear;
          if (test == TEST_FILL_GAP) blocks_now[b].fill_gap = fill_gap_next(segment);
          if (test == TEST_VALID_GAP && segment.index % 2 == 1 && $urandom_range(9) == 0)
            blocks_now[b].freq_new = 1'b1;
          if (test == TEST_CHAIN_RANDOM && segment.cfg.avg_log2 != 4'(AVG_LOG2_MAX) &&
              $urandom_range(
                  99
              ) == 0)
            blocks_now[b].freq_new = 1'b1;
          side.freq_new[b] = blocks_now[b].freq_new;
          if (blocks_now[b].freq_new) begin
            freq_total++;
            if (b == 1) freq_second++;
          end
          stages_seen[blocks_now[b].cfg.stages]++;
          window_seen[blocks_now[b].cfg.window]++;
          avg_seen[avg_class(blocks_now[b].cfg.avg_log2)]++;
          ring_seen[blocks_now[b].cfg.ring_l]++;
          sections_seen[blocks_now[b].cfg.sections]++;
          format_seen[blocks_now[b].cfg.format]++;
          joint_seen[blocks_now[b].cfg.joint_pol]++;
        end
        if (BPW > 1 && blocks_now[BPW-1].freq_new) blocks_now[0].partner_clear = 1'b1;

        // New-frequency step as from the NCO: the change of the advance per
        // block that the new slope makes. Two flags in one word share one
        // step, so that word gets the far bit.
        begin
          automatic int flags = 0;
          automatic int change = 0;
          for (int b = 0; b < int'(BPW); b++) begin
            if (blocks_now[b].freq_new) begin
              change =
                  int'($floor(64.0 * (slope_before - blocks_now[b].slope) * ANGLE_PER_RAD + 0.5));
              flags++;
            end
            slope_before = blocks_now[b].slope;
          end
          side.freq_step = '0;
          side.freq_far  = 1'b0;
          if (flags > 0) begin
            side.freq_step = 14'(change);
            side.freq_far  = flags > 1 || change < -8192 || change > 8191;
            if (side.freq_far) freq_far_total++;
            if (side.freq_step != '0 && !side.freq_far) freq_carried++;
          end

          // Gaps of the gap tests take whole blocks
          if (test == TEST_GAP_LONG_ZERO && gap_run_left == 0) begin
            gap_wait -= int'(BPW);
            if (gap_wait <= 0) begin
              gap_run_left = GAP_LONG_MIN + int'($urandom_range(GAP_LONG_MAX - GAP_LONG_MIN));
              gap_wait = GAP_SPACING + int'($urandom_range(GAP_SPACING));
              gap_runs++;
            end
          end
          if (test == TEST_GAP_AFTER_FLAG && flags > 0) begin
            gap_run_left = 1 + int'($urandom_range(GAP_FLAG_RUN_MAX - 1));
            gap_runs++;
          end
          gap_now = gap_run_left > 0;
          if (gap_now) begin
            gap_run_left = (gap_run_left > int'(BPW)) ? gap_run_left - int'(BPW) : 0;
            for (int b = 0; b < int'(BPW); b++)
            blocks_now[b].flag_gap = test == TEST_GAP_AFTER_FLAG;
          end
        end

        // Fill gaps, and a restart that acts on every block of this word
        if (test == TEST_FILL_GAP) begin
          fill_words = '0;
          for (int b = 0; b < int'(BPW); b++) begin
            if (!blocks_now[b].fill_gap) continue;
            if (WPB == 1) fill_words = '1;
            else if ($urandom_range(2) == 0) fill_words = '1;
            else fill_words[$urandom_range(WPB-1)] = 1'b1;
          end
          if (starting != null && starting.fill_kind == FILL_RESTART) begin
            pulse = 1'b1;
            restarts_done++;
            model.restart_spread();
            model.restart_unwrap();
            blocks_now[0].restarted = 1'b1;
          end
        end
      end

      // Invalid words and gaps
      side.valid = 1'b1;
      if (test == TEST_CHAIN_RANDOM) begin
        side.valid = random_gaps.next_valid();
        if (!side.valid && !first) gaps_mid_block++;
      end

      // Gaps placed at every word of a block in turn, some running into the next block
      if (test == TEST_VALID_GAP) begin
        if (first && gap_left == 0 && gap_delay == 0 && $urandom_range(2) == 0) begin
          gap_delay = gap_round % int'(WPB);
          gap_left  = (gap_round % 5 == 4) ? int'(WPB) + 1 : 1 + int'($urandom_range(WPB - 1));
          gap_round++;
        end
        if (gap_delay > 0) gap_delay--;
        else if (gap_left > 0) begin
          side.valid = 1'b0;
          gap_left--;
          gap_position_seen[word_in_block]++;
          if (!first) gaps_mid_block++;
        end
      end
      if (test == TEST_FILL_GAP && fill_words[word_in_block]) begin
        side.valid = 1'b0;
        if (!first) gaps_mid_block++;
      end
      if ((test == TEST_GAP_LONG_ZERO || test == TEST_GAP_AFTER_FLAG) && gap_now) side.valid = 1'b0;
      if (!side.valid) for (int b = 0; b < int'(BPW); b++) blocks_now[b].all_valid = 1'b0;

      // Drive the word
      for (int k = 0; k < int'(PARALLEL); k++) begin
        automatic int b = k / int'(BLOCK_LEN);
        automatic
        int
        j = (PARALLEL >= BLOCK_LEN) ? k % int'(BLOCK_LEN) : word_in_block * int'(PARALLEL) + k;
        word_x.push_back(blocks_now[b].x[j]);
        word_y.push_back(blocks_now[b].y[j]);
      end
      for (int b = 0; b < int'(BPW); b++) word_cfg.push_back(cfg_expected[b]);
      rst_n   = 1'b1;
      restart = pulse;
      side_in = side;
      cfg_in  = planned_commit ? planned_cfg : cfg_committed;
      for (int k = 0; k < int'(PARALLEL); k++) begin
        x_in[k] = word_x[k];
        y_in[k] = word_y[k];
      end

      // Model and expected results
      filled_before = model.spread[0].count == (1 << segment.cfg.avg_log2) &&
          model.spread[1].count == (1 << segment.cfg.avg_log2);
      if (test == TEST_NO_RING_PAIR) snapshot_spread();
      model.push_word(word_x, word_y, side, word_cfg, results, words);
      if (test == TEST_NO_RING_PAIR && results.size() > 0) check_spread_state(blocks_now);
      foreach (results[i]) begin
        automatic int b = results[i].position;
        automatic int due = now + int'(LAT_SBPS);
        automatic block_item item = blocks_now[b];
        automatic block_entry entry;
        if (!estimates_due.exists(due)) estimates_due[due] = new();
        entry = estimates_due[due];
        entry.mask[b] = 1'b1;
        entry.result[b] = results[i];
        entry.item[b] = item;
        item.result = results[i];
        item.measure = filled_before && !item.freq_new;
        if (!results[i].est_valid) invalid_blocks++;
        if (results[i].est_valid != item.all_valid)
          fail($sformatf(
               "model: block %0d est_valid %0d, expected %0d",
               item.number,
               results[i].est_valid,
               item.all_valid
               ));
        if (!first_seen) begin
          first_seen = 1'b1;
          for (int p = 0; p < 2; p++) begin
            first_wraps[p] = wraps_of(item.middle[p]);
            for (int s = 0; s < SOURCES; s++) wrap_base[s][p] = first_wraps[p];
          end
        end
        if (results[i].est_valid) begin
          if (!steps_due.exists(due + STEP_DELAY)) steps_due[due+STEP_DELAY] = new();
          entry = steps_due[due+STEP_DELAY];
          entry.mask[b] = 1'b1;
          entry.result[b] = results[i];
          entry.item[b] = item;
          for (int p = 0; p < 2; p++) begin
            check_phi(MODEL, item, p, results[i].phi[p]);
            check_step(MODEL, item, p, results[i].step[p]);
          end
        end
        for (int p = 0; p < 2; p++) begin
          check_theta(MODEL, item, p, results[i].theta[p], results[i].votes[p]);
          check_track(MODEL, item, p, results[i].theta[p], results[i].track[p],
                      results[i].votes[p]);
          check_small(MODEL, item, p, results[i].theta[p], results[i].track[p]);
          check_truth(MODEL, item, p, model_turn(results[i], p));
          check_fill(MODEL, item, p, model_turn(results[i], p));
          if (!results[i].est_valid && results[i].step[p] != 0) gap_predicted_steps++;
        end
      end
      foreach (words[i]) begin
        automatic word_entry entry = new();
        entry.word = words[i];
        entry.quad = results[results.size()-1].quad;
        entry.item = blocks_now;
        entry.offset = (PARALLEL >= BLOCK_LEN) ? 0 : i * int'(PARALLEL);
        words_due[epoch_start+words[i].word+LATENCY] = entry;
        check_decisions(MODEL, entry, words[i].x, words[i].y);
      end

      @(negedge clk);
      check_outputs();
      @(posedge clk);
      #1;
      now++;
      epoch++;
    end

    // Results due after the run are not compared
    foreach (estimates_due[due])
    if (due < now) fail($sformatf("run: estimate due in cycle %0d never compared", due));
    foreach (words_due[due])
    if (due < now) fail($sformatf("run: word due in cycle %0d never compared", due));

    $display(
        "tb_mrd_cr: compared %0d settings, %0d angles, %0d spreads, %0d steps, %0d words (%0d symbols), %0d invalid blocks",
        cfg_checked, angles_checked, thetas_checked, steps_checked, words_checked, symbols_checked,
        invalid_checked);
    $display(
        "tb_mrd_cr: %0d commits, %0d frequency clears (%0d on block 1, %0d far, %0d carried by a step), %0d restarts, %0d resets",
        commits_done, freq_total, freq_second, freq_far_total, freq_carried, restarts_done,
        resets_done);
    report_test();
    if (angles_checked == 0 || thetas_checked == 0 || steps_checked == 0 || symbols_checked == 0)
      fail("run: nothing compared");
    foreach (area_errors[area]) $display("tb_mrd_cr: %0d errors in %s", area_errors[area], area);
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

  function automatic void report_truth();
    for (int s = 0; s < SOURCES; s++)
    $display(
        "tb_mrd_cr: %s: %0d block turns against the true phase (%0d predicted), %0d quadrant changes, worst residual %f rad",
        who_of(
            s
        ),
        truth_checked[s],
        truth_predicted[s],
        truth_slips[s],
        truth_worst[s]
    );
    $display("tb_mrd_cr: %0d blocks skipped, offset taken again %0d times", truth_skipped,
             truth_rereferenced);
    if (truth_checked[RTL] == 0 || truth_checked[MODEL] == 0)
      fail("coverage: no block turn checked against the true phase");
  endfunction

  // Test summaries and coverage
  function automatic void report_test();
    case (test)
      TEST_CHAIN_RANDOM: begin
        for (int s = SBPS_STAGES_MIN; s <= SBPS_STAGES_MAX; s++)
        if (stages_seen[s] == 0) fail($sformatf("coverage: STAGES %0d not exercised", s));
        for (int w = 0; w < 3; w++)
        if (window_seen[w] == 0) fail($sformatf("coverage: WINDOW %0d not exercised", w));
        for (int a = 0; a < 3; a++) begin
          if (avg_seen[a] == 0) fail($sformatf("coverage: AVG_LOG2 class %0d not exercised", a));
          if (nonzero_theta_avg[a] == 0)
            fail($sformatf("coverage: no nonzero spread in AVG_LOG2 class %0d", a));
        end
        for (int l = 1; l <= int'(RING_L_MAX); l++)
        if (ring_seen[l] == 0) fail($sformatf("coverage: RING_L %0d not exercised", l));
        for (int s = 0; s < 5; s++)
        if (sections_seen[s] == 0) fail($sformatf("coverage: SECTIONS %0d not exercised", s));
        if (format_seen[0] == 0 || format_seen[1] == 0)
          fail("coverage: both formats not exercised");
        if (joint_seen[0] == 0 || joint_seen[1] == 0)
          fail("coverage: joint and per-polarization not exercised");
        if (BPW > 1 && freq_second == 0) fail("coverage: no frequency clear on block 1 of a word");
        if (restarts_done == 0 || resets_done == 0) fail("coverage: no restart or no reset");
        if (invalid_blocks == 0) fail("coverage: no invalid block");
        if (WPB > 1 && gaps_mid_block == 0) fail("coverage: no mid-block gap");
        if (steps_up == 0 || steps_down == 0)
          fail("coverage: quadrant steps of both signs not exercised");
        if (track_only == 0) fail("coverage: no tracking spread inside the deadzone");
        $display("tb_mrd_cr: %0d invalid blocks, %0d mid-block gaps, %0d steps up, %0d down",
                 invalid_blocks, gaps_mid_block, steps_up, steps_down);
        $display("tb_mrd_cr: %0d tracking spreads compared, %0d inside the deadzone",
                 track_checked, track_only);
      end
      TEST_WRAP_NOISE_FREE: begin
        $display("tb_mrd_cr: %0d step checks (%0d steps), %0d decisions, %0d decision errors",
                 wrap_checks, wrap_steps, decisions_checked, decision_errors);
        report_truth();
        if (wrap_checks == 0 || wrap_steps == 0 || decisions_checked == 0)
          fail("coverage: no wrap or decision checked");
        if (steps_up == 0 || steps_down == 0)
          fail("coverage: wraps of both directions not exercised");
      end
      TEST_DEADZONE_ZERO_RESIDUAL: begin
        for (int f = 0; f < 2; f++) begin
          for (int s = 0; s < SOURCES; s++) begin
            real fraction = (zero_measured[s][f] == 0) ? 0.0 :
                real'(zero_count[s][f]) / real'(zero_measured[s][f]);
            $display(
                "tb_mrd_cr: %s %s: %0d of %0d spreads zero after the fill (fraction %f), mean magnitude %0.1f",
                who_of(s), (f == 0) ? "QPSK" : "16QAM", zero_count[s][f], zero_measured[s][f],
                fraction,
                (zero_measured[s][f] == 0) ? 0.0 : real'(zero_magnitude[s][f]) / real'(zero_measured[s][f]));
            if (zero_measured[s][f] < 1000)
              fail($sformatf("%s %0d: only %0d spreads measured", who_of(s), f, zero_measured[s][f]
                   ));
            else if (fraction < ZERO_FRACTION)
              fail($sformatf(
                   "%s format %0d: zero fraction %f below %f", who_of(s), f, fraction, ZERO_FRACTION
                   ));
          end
        end
      end
      TEST_FREQ_BETWEEN_BLOCKS: begin
        $display("tb_mrd_cr: %0d clear-pattern checks, %0d block-0 checks next to a block-1 clear",
                 clear_checks, clear_second_checks);
        if (clear_checks == 0 || freq_total == 0) fail("coverage: no clear checked");
        if (BPW > 1 && clear_second_checks == 0)
          fail("coverage: no block-1 clear with block 0 checked");
      end
      TEST_NO_RING_PAIR: begin
        $display(
            "tb_mrd_cr: %0d full, %0d no-head, %0d no-tail spread checks (%0d nonzero), %0d model state checks",
            pair_checks[PAIR_FULL], pair_checks[PAIR_NO_HEAD], pair_checks[PAIR_NO_TAIL],
            pair_nonzero, pair_state_checks);
        if (pair_checks[PAIR_NO_HEAD] == 0 || pair_checks[PAIR_NO_TAIL] == 0 || pair_nonzero == 0 ||
            pair_state_checks == 0)
          fail("coverage: ring-pair cases not exercised");
      end
      TEST_SPREAD_BEYOND_PI: begin
        $display(
            "tb_mrd_cr: %0d nonzero spreads checked, %0d beyond pi/4, worst cosine outside the folded range %f",
            fold_checks, fold_beyond, fold_worst);
        if (fold_checks == 0 || fold_beyond == 0) fail("coverage: no spread beyond pi/4 checked");
      end
      TEST_SPREAD_TRACK: begin
        for (int i = 0; i < TRACK_SEGMENTS; i++) begin
          real span = (track_span_count[i] == 0) ? 0.0 :
              real'(track_span_sum[i]) / real'(track_span_count[i]);
          real truth = track_slope[i] * span;
          for (int s = 0; s < SOURCES; s++) begin
            real mean = (track_count[s][i] == 0) ? 0.0 :
                real'(track_sum[s][i]) / real'(track_count[s][i]) / ANGLE_PER_RAD;
            real zero = (track_count[s][i] == 0) ? 1.0 :
                real'(track_zero[s][i]) / real'(track_count[s][i]);
            real wrong = (track_count[s][i] == 0) ? 1.0 :
                real'(track_wrong[s][i]) / real'(track_count[s][i]);
            real error = (mean > truth) ? mean - truth : truth - mean;
            $display(
                "tb_mrd_cr: %s %s dfTs %0.1e: %0d spreads, mean %f rad, true %f rad (mean span %0.2f), error %f, %0d zero, %0d of the wrong sign",
                who_of(s), track_format[i].name(), track_slope[i] / (2.0 * PI), track_count[s][i],
                mean, truth, span, error, track_zero[s][i], track_wrong[s][i]);
            if (track_count[s][i] < TRACK_MIN_MEASURED)
              fail($sformatf(
                   "%s: segment %0d: only %0d spreads measured", who_of(s), i, track_count[s][i]));
            else if (error > TRACK_TOLERANCE)
              fail($sformatf(
                   "%s: segment %0d: mean spread %f rad, true %f rad, beyond %f",
                   who_of(
                       s
                   ),
                   i,
                   mean,
                   truth,
                   TRACK_TOLERANCE
                   ));
            if (zero > TRACK_ZERO)
              fail($sformatf("%s: segment %0d: %f of the spreads zero", who_of(s), i, zero));
            if (wrong > TRACK_WRONG)
              fail($sformatf(
                   "%s: segment %0d: %f of the spreads of the wrong sign", who_of(s), i, wrong));
          end
        end
      end
      TEST_VALID_GAP: begin
        $display(
            "tb_mrd_cr: %0d invalid blocks (%0d held and %0d cleared spread checks), %0d valid, %0d mid-block gaps",
            invalid_blocks, gap_held_checks, gap_clear_checks, gap_valid_checks, gaps_mid_block);
        for (int w = 0; w < int'(WPB); w++) begin
          $display("tb_mrd_cr: %0d invalid words at word %0d of a block", gap_position_seen[w], w);
          if (gap_position_seen[w] == 0)
            fail($sformatf("coverage: no gap at word %0d of a block", w));
        end
        if (gap_held_checks == 0 || gap_clear_checks == 0 || gap_valid_checks == 0)
          fail("coverage: invalid blocks with and without a clear not checked");
        report_truth();
        $display("tb_mrd_cr: %0d steps at predicted blocks", gap_predicted_steps);
        if (gap_predicted_steps == 0) fail("coverage: no step at a predicted block");
        if (truth_predicted[RTL] == 0)
          fail("coverage: no predicted block checked against the true phase");
      end
      TEST_FILL_GAP: begin
        string format_name[2] = '{"QPSK", "16QAM"};
        string sign_name  [2] = '{"up", "down"};
        $display(
            "tb_mrd_cr: %0d planned runs without an estimate, %0d invalid blocks, %0d mid-block gaps, %0d restarts, %0d blocks before the quadrant offset is taken",
            fill_runs_planned, invalid_blocks, gaps_mid_block, restarts_done, fill_unchecked);
        for (int s = 0; s < SOURCES; s++)
        $display(
            "tb_mrd_cr: %s: %0d block turns against the true phase (%0d predicted, %0d with a zero tracking spread), %0d beyond pi/4, worst %f rad",
            who_of(
                s
            ),
            fill_checked[s],
            fill_predicted[s],
            fill_from_advance[s],
            fill_failures[s],
            fill_worst[s]
        );
        for (int k = 0; k < 3; k++) begin
          $display(
              "tb_mrd_cr: after %s: %0d/%0d/%0d/%0d predicted blocks (QPSK up, 16QAM up, QPSK down, 16QAM down), longest run %0d",
              FILL_KIND_NAME[k], fill_cover[k][0][0], fill_cover[k][0][1], fill_cover[k][1][0],
              fill_cover[k][1][1], fill_longest[k]);
          if (fill_longest[k] < FILL_LONG_RUN)
            fail($sformatf(
                 "coverage: longest run without an estimate after %s is %0d blocks",
                 FILL_KIND_NAME[k],
                 fill_longest[k]
                 ));
          for (int d = 0; d < 2; d++)
          for (int f = 0; f < 2; f++)
          if (fill_cover[k][d][f] == 0)
            fail($sformatf(
                 "coverage: no block predicted from the advance after %s, %s, offset %s",
                 FILL_KIND_NAME[k],
                 format_name[f],
                 sign_name[d]
                 ));
        end
        if (fill_checked[RTL] == 0 || fill_checked[MODEL] == 0)
          fail("coverage: no block turn checked in the fill");
      end
      TEST_OUTLIER_SLIP: begin
        $display("tb_mrd_cr: %0d blocks with a turned window, %0d with a turned middle symbol",
                 outlier_blocks, vote_turned_blocks);
        report_truth();
        if (outlier_blocks != 2 * OUTLIER_PAIRS + 1 || vote_turned_blocks != OUTLIER_VOTE_RUN)
          fail("coverage: outlier events not all placed");
      end
      TEST_SBPS_BOUND: begin
        for (int s = 0; s < SOURCES; s++)
        for (int f = 0; f < 2; f++)
        $display(
            "tb_mrd_cr: %s %s: %0d angles checked, %0d over the bound, worst error %f, worst excess over pi/(4*2^M) %f, smallest margin %f",
            who_of(
                s
            ),
            (f == 0) ? "QPSK" : "16QAM",
            bound_checks[s][f],
            bound_failures[s][f],
            bound_worst[s][f],
            bound_worst_excess[s][f],
            bound_margin[s][f]
        );
        $display("tb_mrd_cr: %0d angles excluded as windows without a qualifying symbol",
                 bound_excluded);
        if (bound_checks[RTL][0] == 0 || bound_checks[RTL][1] == 0 || bound_excluded == 0)
          fail("coverage: bound not exercised");
        for (int s = SBPS_STAGES_MIN; s <= SBPS_STAGES_MAX; s++)
        if (stages_seen[s] == 0) fail($sformatf("coverage: STAGES %0d not exercised", s));
        for (int w = 0; w < 3; w++)
        if (window_seen[w] == 0) fail($sformatf("coverage: WINDOW %0d not exercised", w));
      end
      TEST_SPREAD_SMALL: begin
        $display(
            "tb_mrd_cr: %0d spreads on exact points, %0d in the sine region (%0d outside the deadzone, worst error %f)",
            small_exact, small_sine, small_sine_theta, small_sine_worst);
        $display(
            "tb_mrd_cr: %0d filled spreads with an empty vote (%0d positive, %0d against the drift), %0d own-angle histories",
            small_empty, small_empty_positive, small_empty_against, small_own);
        if (small_exact < SMALL_EXACT_MIN || small_sine < SMALL_SINE_MIN || small_sine_theta == 0 ||
            small_empty < SMALL_EMPTY_MIN || small_empty_positive == 0 ||
            small_empty_against == 0 || small_own < SMALL_OWN_MIN)
          fail("coverage: small-spread cases not all reached");
      end
      TEST_GAP_LONG_ZERO, TEST_GAP_AFTER_FLAG: begin
        $display(
            "tb_mrd_cr: %0d planned gaps, %0d invalid blocks, %0d block turns against the true phase (%0d predicted, %0d in a gap after a new frequency), %0d beyond pi/4, worst %f rad, longest run %0d",
            gap_runs, invalid_blocks, gap_checked, gap_predicted, gap_flag_checked, gap_failures,
            gap_worst, gap_longest);
        if (gap_checked == 0 || gap_predicted == 0)
          fail("coverage: no predicted block checked against the true phase");
        if (test == TEST_GAP_LONG_ZERO && gap_longest < GAP_LONG_MIN)
          fail($sformatf("coverage: longest checked run %0d blocks", gap_longest));
        if (test == TEST_GAP_AFTER_FLAG &&
            (gap_flag_checked < GAP_FLAG_CHECKED_MIN || freq_carried == 0))
          fail($sformatf(
               "coverage: %0d blocks checked in gaps after a new frequency, %0d steps carried",
               gap_flag_checked,
               freq_carried
               ));
      end
      default: ;
    endcase
  endfunction

endmodule
