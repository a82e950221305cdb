// mrd_spread testbench against the carrier recovery model
module tb_mrd_spread;
  import mrd_pkg::*;
  import mrd_cr_model_pkg::*;
  import mrd_cr_tb_pkg::*;

  parameter int unsigned PARALLEL = 128;

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int BLOCKS = 5000;
  localparam int CYCLES = BLOCKS * int'(WPB) / int'(BPW) + int'(LAT_SBPS);
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;
  localparam int MAX_REPORTS = 10;

  // Segments 5 to COVER_SEGMENTS step AVG_LOG2 through 0 to 9
  localparam int COVER_SEGMENTS = 5 + int'(AVG_LOG2_MAX);
  localparam int COVER_OUTPUTS = 20;
  localparam int MAX_COVER_EXTRA = 3000;
  localparam int REVERSAL_AT = 560;
  localparam int REVERSAL_BLOCKS = 400;

  // The normalized cosine is within about 0.12% of the exact one
  localparam real COSINE_TOLERANCE = 0.0012 * 4096.0;

  typedef enum int {
    SEGMENT_NORMAL,
    SEGMENT_NOISY,
    SEGMENT_WIDE,
    SEGMENT_ZERO
  } segment_e;

  // Clock and DUT
  logic clk;
  logic rst_n;
  logic restart;
  mrd_side_t side_in;
  mrd_cr_cfg_t [BPW-1:0] cfg_in;
  mrd_sym_t [PARALLEL-1:0] x_in;
  mrd_sym_t [PARALLEL-1:0] y_in;
  logic [BPW-1:0] blk_out;
  logic signed [BPW-1:0][15:0] theta_x_out;
  logic signed [BPW-1:0][15:0] theta_y_out;
  logic signed [BPW-1:0][15:0] track_x_out;
  logic signed [BPW-1:0][15:0] track_y_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mrd_spread #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_restart(restart),
      .i_side   (side_in),
      .i_blk_cfg(cfg_in),
      .i_x      (x_in),
      .i_y      (y_in),
      .o_blk    (blk_out),
      .o_theta_x(theta_x_out),
      .o_theta_y(theta_y_out),
      .o_track_x(track_x_out),
      .o_track_y(track_y_out)
  );

  // Watchdog
  int watchdog_limit = WATCHDOG_CYCLES;

  initial watchdog(clk, watchdog_limit);

  // Expected results by output cycle
  class expect_entry;
    logic [BPW-1:0] mask;
    mrd_cr_block_result result[BPW];

    function new();
      mask = '0;
    endfunction
  endclass

  expect_entry pending[int];

  int now = 0;
  int errors = 0;
  int blocks_checked = 0;
  int thetas_checked = 0;
  int nonzero_checked = 0;
  int restarts_done = 0;
  int resets_done = 0;
  int freq_clears = 0;
  int freq_clears_second = 0;
  int avg_clears = 0;
  int no_pair_blocks = 0;
  int wide_checked = 0;
  int zero_checked = 0;
  int avg_seen[AVG_LOG2_MAX+1];
  int ring_seen[RING_L_MAX+1];
  int negative_seen = 0;
  int tracks_checked = 0;
  int track_only = 0;
  int tail_only_votes = 0;
  int head_only_votes = 0;
  int vote_full = 0;
  int vote_flips_full = 0;
  int reversals = 0;
  int previous_vote_sum[2] = '{0, 0};
  int nonzero_by_avg[AVG_LOG2_MAX+1];
  int filled_by_avg[AVG_LOG2_MAX+1] = '{default: 0};
  int weak_heads = 0;
  int zero_heads = 0;
  int norm_zero = 0;
  int norm_left = 0;
  int norm_none = 0;
  int norm_right = 0;
  int norm_k[2] = '{default: 0};
  int cosine_checked = 0;
  real cosine_worst = 0.0;
  int trace_block = -1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  function automatic string cfg_text(mrd_cr_cfg_t cfg);
    return $sformatf(
        "format %s avg_log2 %0d ring_l %0d deadzone %0d",
        cfg.format.name(),
        cfg.avg_log2,
        cfg.ring_l,
        cfg.deadzone
    );
  endfunction

  // Stimulus
  mrd_cr_channel channel;
  mrd_cr_model   model;

  typedef struct {
    mrd_sym_t x[BLOCK_LEN];
    mrd_sym_t y[BLOCK_LEN];
    mrd_cr_cfg_t cfg;
    bit freq_new;
    segment_e kind;
    real slope;
  } block_t;

  // Segment state: phase slope, noise, format and averaging length
  segment_e segment_kind;
  int segment_left = -1;
  int segment_need = 0;
  int segment_blocks = 0;
  int segments_done = 0;
  real segment_slope;
  real segment_sigma;
  mrd_format_e segment_format;
  logic [3:0] segment_avg;
  real phase[2];

  // Returns 1 when the phase slope changes, which the NCO flags as a new frequency
  function automatic bit new_segment();
    int pick = int'($urandom_range(99));
    int a_pick = int'($urandom_range(19));
    bit keep_slope = segment_left >= 0 && $urandom_range(2) == 0;
    segment_format = mrd_format_e'($urandom_range(1));
    if (a_pick < 6) segment_avg = 4'd0;
    else if (a_pick < 8) segment_avg = 4'(AVG_LOG2_MAX);
    else segment_avg = 4'($urandom_range(AVG_LOG2_MAX - 1, 1));
    if (segments_done <= 4) segment_avg = 4'($urandom_range(3));
    if (segments_done == 0) segment_avg = 4'(AVG_LOG2_MAX);
    if (segments_done == 3) segment_avg = 4'd0;

    // Then every AVG_LOG2 in turn, each held until it has given nonzero spreads
    segment_need = 0;
    if (segments_done > 4 && segments_done <= COVER_SEGMENTS) begin
      segment_avg  = 4'(segments_done - 5);
      segment_need = COVER_OUTPUTS;
    end
    if (segment_avg == 4'(AVG_LOG2_MAX)) segment_format = FMT_QPSK;

    // Long enough to fill the average and then give output for a while
    segment_left = (5 << segment_avg) / ((segment_format == FMT_QPSK) ? 4 : 2) + 30 +
        int'($urandom_range(90));
    if (keep_slope && segments_done > COVER_SEGMENTS) return 1'b0;

    // The first segment reverses its slope without a clear once the vote is
    // full, so the full vote has to turn over
    segment_blocks = 0;
    if (segments_done == 0) segment_left += REVERSAL_BLOCKS;

    // Every kind early on, then at random
    if (segments_done <= 4)
      pick = (segments_done == 1) ? 80 : (segments_done == 2) ? 95 : (segments_done == 4) ? 60 : 0;
    else if (segments_done <= COVER_SEGMENTS) pick = 0;
    segments_done++;
    segment_kind = (pick < 45) ? SEGMENT_NORMAL : (pick < 65) ? SEGMENT_NOISY :
        (pick < 85) ? SEGMENT_WIDE : SEGMENT_ZERO;
    case (segment_kind)
      SEGMENT_NORMAL: begin
        segment_slope = (0.0015 + 0.0035 * channel.uniform()) *
            (($urandom_range(1) != 0) ? 1.0 : -1.0);
        segment_sigma = 12.0 * channel.uniform();
      end
      SEGMENT_NOISY: begin
        segment_slope = (channel.uniform() - 0.5) * 0.004;
        segment_sigma = 15.0 + 25.0 * channel.uniform();
      end
      SEGMENT_WIDE: begin
        segment_slope = 0.0125 + 0.009 * channel.uniform();
        if ($urandom_range(1) != 0) segment_slope = -segment_slope;
        segment_sigma = 0.0;
      end
      default: begin
        segment_slope = 0.0;
        segment_sigma = 0.0;
      end
    endcase
    return 1'b1;
  endfunction

  // Middle-ring point, (192, 64) or (64, 192) in any quadrant
  function automatic cpx_t any_middle_point();
    int turn = int'($urandom_range(3));
    int class_index = int'($urandom_range(1));
    return middle_point_turned(class_index, turn);
  endfunction

  function automatic block_t make_block();
    block_t blk;
    int no_pair;
    int head_kind;
    bit new_frequency = 1'b0;

    if (segment_left <= 0 && (segment_need <= 0 || segment_left < -MAX_COVER_EXTRA))
      new_frequency = new_segment();
    segment_left--;
    segment_blocks++;
    if (segments_done == 1 && segment_blocks == REVERSAL_AT) begin
      segment_slope = -segment_slope;
      reversals++;
    end

    blk.kind = segment_kind;
    blk.slope = segment_slope;
    blk.cfg.format = ($urandom_range(9) == 0) ? mrd_format_e'(~segment_format) : segment_format;
    blk.cfg.joint_pol = 1'($urandom_range(1));
    blk.cfg.stages = 3'($urandom_range(SBPS_STAGES_MAX, SBPS_STAGES_MIN));
    blk.cfg.window = 2'($urandom_range(2));
    blk.cfg.avg_log2 = segment_avg;
    blk.cfg.ring_l = 3'($urandom_range(RING_L_MAX, 1));
    blk.cfg.sections = 3'($urandom_range(4));
    blk.cfg.deadzone = (segment_kind == SEGMENT_ZERO || $urandom_range(2) == 0) ?
        CR_CFG_DEFAULT.deadzone : 13'($urandom_range(1200));

    // Frequency steps at segment starts plus a few spare clears
    blk.freq_new = new_frequency ||
        ($urandom_range(999) < ((segment_avg <= 4) ? 20 : (segment_avg <= 6) ? 1 : 0));

    // 16QAM blocks without a head or without a tail
    no_pair = (blk.cfg.format == FMT_16QAM && $urandom_range(99) < 8) ?
        int'($urandom_range(1)) + 1 : 0;
    if (no_pair != 0) no_pair_blocks++;

    // A weak or zero head makes a short spread sample, which at small
    // AVG_LOG2 needs the left shift of the normalization or gives m = 0.
    head_kind = 0;
    if ((segment_kind == SEGMENT_NORMAL || segment_kind == SEGMENT_NOISY) && segment_avg <= 2 &&
        no_pair == 0 && $urandom_range(
            99
        ) < 10)
      head_kind = 1 + int'($urandom_range(1));
    if (head_kind == 1) weak_heads++;
    if (head_kind == 2) zero_heads++;

    for (int j = 0; j < BLOCK_LEN; j++) begin
      for (int p = 0; p < 2; p++) begin
        cpx_t s = channel.point(blk.cfg.format);
        mrd_sym_t r;
        if (no_pair == 1 && j < RING_L_MAX) s = any_middle_point();
        if (no_pair == 2 && j >= BLOCK_LEN - RING_L_MAX) s = any_middle_point();
        r = channel.receive(s, phase[p], segment_sigma);
        if (j == 0 && head_kind == 1) begin
          r.re = SYM_W'($urandom_range(40) - 20);
          r.im = SYM_W'($urandom_range(40) - 20);
        end
        if (j == 0 && head_kind == 2) r = '0;
        if (p == 0) blk.x[j] = r;
        else blk.y[j] = r;
        phase[p] += segment_slope;
      end
    end
    for (int p = 0; p < 2; p++) phase[p] = phase[p] - 2.0 * PI * $floor(phase[p] / (2.0 * PI));
    return blk;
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
      if (!mask[b]) continue;
      r = e.result[b];
      blocks_checked++;
      if (theta_x_out[b] !== 16'(r.theta[0]) || theta_y_out[b] !== 16'(r.theta[1]))
        fail($sformatf(
             "block %0d position %0d (%s, valid %0d): theta x %0d y %0d, expected x %0d y %0d",
             r.block,
             b,
             cfg_text(
                 r.cfg
             ),
             r.est_valid,
             $signed(
                 theta_x_out[b]
             ),
             $signed(
                 theta_y_out[b]
             ),
             r.theta[0],
             r.theta[1]
             ));
      thetas_checked += 2;
      if (track_x_out[b] !== 16'(r.track[0]) || track_y_out[b] !== 16'(r.track[1]))
        fail($sformatf(
             "block %0d position %0d (%s, valid %0d): track x %0d y %0d, expected x %0d y %0d",
             r.block,
             b,
             cfg_text(
                 r.cfg
             ),
             r.est_valid,
             $signed(
                 track_x_out[b]
             ),
             $signed(
                 track_y_out[b]
             ),
             r.track[0],
             r.track[1]
             ));
      tracks_checked += 2;
      if (r.theta[0] != 0 || r.theta[1] != 0) nonzero_by_avg[r.cfg.avg_log2]++;
      for (int p = 0; p < 2; p++) begin
        if (r.lead[p] >= -1) filled_by_avg[r.cfg.avg_log2]++;
        if (r.lead[p] == -1) norm_zero++;
        else if (r.lead[p] >= 0 && r.lead[p] < 11) norm_left++;
        else if (r.lead[p] == 11) norm_none++;
        else if (r.lead[p] > 11) norm_right++;
        if (r.lead[p] >= 0) norm_k[r.scale_k[p]]++;
      end
      if (r.theta[0] != 0) nonzero_checked++;
      if (r.theta[1] != 0) nonzero_checked++;
      if (r.theta[0] < 0 || r.theta[1] < 0) negative_seen++;
    end
  endtask

  // Spec properties of the model: the normalized cosine everywhere, zero and
  // sign on noise-free segments
  function automatic void check_model(block_t blk, mrd_cr_block_result r);
    for (int p = 0; p < 2; p++) begin
      int magnitude = (r.track[p] < 0) ? -r.track[p] : r.track[p];
      int deadzoned = (magnitude < int'(r.cfg.deadzone)) ? 0 : r.track[p];
      if (r.lead[p] == -2 && r.track[p] != 0)
        fail($sformatf("model: block %0d pol %0d: track %0d before the average is full", r.block,
                       p, r.track[p]));
      if (r.theta[p] != deadzoned)
        fail($sformatf(
             "model: block %0d pol %0d: spread %0d, track %0d at deadzone %0d",
             r.block,
             p,
             r.theta[p],
             r.track[p],
             r.cfg.deadzone
             ));
      if (r.theta[p] == 0 && r.track[p] != 0) track_only++;
      if (r.tail_vote[p] && !r.head_vote[p]) tail_only_votes++;
      if (r.head_vote[p] && !r.tail_vote[p]) head_only_votes++;
      if (r.votes[p] == int'(MODEL_VOTE_LEN)) begin
        vote_full++;
        if ((r.vote_sum[p] >= 0) != (previous_vote_sum[p] >= 0)) vote_flips_full++;
      end
      previous_vote_sum[p] = r.vote_sum[p];
      if (r.lead[p] >= -1) begin
        real sc = real'(r.sum_c[p]);
        real ss = real'(r.sum_s[p]);
        real exact = (r.lead[p] == -1) ? 4095.0 : 4096.0 * sc / $sqrt(sc * sc + ss * ss);
        real error = real'(r.cosine[p]) - exact;
        if (error < 0.0) error = -error;
        cosine_checked++;
        if (error > cosine_worst) cosine_worst = error;
        if (error > COSINE_TOLERANCE)
          fail($sformatf(
               "model: block %0d pol %0d: cosine %0d of sums (%0d, %0d), exact %f",
               r.block,
               p,
               r.cosine[p],
               r.sum_c[p],
               r.sum_s[p],
               exact
               ));
      end
      if (blk.kind == SEGMENT_ZERO && r.est_valid) begin
        zero_checked++;
        if (r.theta[p] != 0)
          fail($sformatf(
               "model: block %0d spread %0d at zero residual, deadzone %0d",
               r.block,
               r.theta[p],
               r.cfg.deadzone
               ));
      end
      if (blk.kind == SEGMENT_WIDE && r.track[p] != 0 && r.votes[p] != 0) begin
        wide_checked++;
        if ((r.track[p] > 0) != (blk.slope > 0.0))
          fail($sformatf(
               "model: block %0d tracking spread %0d has the wrong sign for slope %f",
               r.block,
               r.track[p],
               blk.slope
               ));
      end
    end
  endfunction

  // Stimulus state
  block_t blocks_now[BPW];
  int reset_at[2];
  int restart_at[2];
  mrd_cr_gaps gaps;
  logic [3:0] avg_before = 4'd0;

  initial begin
    automatic int seed = 1;
    automatic int epoch_cycle = 0;
    automatic int reset_left = 0;
    automatic int reset_count = 0;
    automatic int restart_count = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TRACE=%d", trace_block));
    void'($urandom(seed));
    $display("tb_mrd_spread: PARALLEL=%0d SEED=%0d", PARALLEL, seed);
    channel = new();
    gaps = new(2, 4);
    model = new(PARALLEL);
    for (int p = 0; p < 2; p++) phase[p] = 2.0 * PI * channel.uniform();
    restart_at[0] = CYCLES / 5 + int'($urandom_range(CYCLES / 10));
    reset_at[0] = 2 * CYCLES / 5 + int'($urandom_range(CYCLES / 10));
    restart_at[1] = 3 * CYCLES / 5 + int'($urandom_range(CYCLES / 10));
    reset_at[1] = 4 * CYCLES / 5 + int'($urandom_range(CYCLES / 10));

    side_in = '0;
    cfg_in = '0;
    x_in = '0;
    y_in = '0;
    restart = 1'b0;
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
      automatic int word_in_block = epoch_cycle % int'(WPB);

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
        pending.delete();
        model.reset();
        avg_before  = 4'd0;
        epoch_cycle = 0;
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
        model.restart_spread();
      end

      // New blocks at the first word of a block
      side_in = '0;
      side_in.first = word_in_block == 0;
      if (side_in.first) begin
        for (int b = 0; b < int'(BPW); b++) begin
          blocks_now[b] = make_block();
          cfg_in[b] = blocks_now[b].cfg;
          side_in.freq_new[b] = blocks_now[b].freq_new;
          if (blocks_now[b].freq_new) begin
            freq_clears++;
            if (b == 1) freq_clears_second++;
          end else if (blocks_now[b].cfg.avg_log2 != avg_before) begin
            avg_clears++;
          end
          avg_before = blocks_now[b].cfg.avg_log2;
          avg_seen[blocks_now[b].cfg.avg_log2]++;
          ring_seen[blocks_now[b].cfg.ring_l]++;
        end
      end else begin
        cfg_in = '0;
      end

      // Invalid words
      side_in.valid = gaps.next_valid();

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
        entry.mask[b]   = 1'b1;
        entry.result[b] = results[i];
        check_model(blocks_now[b], results[i]);
        if (results[i].cfg.avg_log2 == segment_avg &&
            (results[i].theta[0] != 0 || results[i].theta[1] != 0))
          segment_need--;
        if (results[i].block == trace_block) begin
          $display("trace block %0d: %s valid %0d freq_new %0d theta x %0d y %0d",
                   results[i].block, cfg_text(results[i].cfg), results[i].est_valid,
                   blocks_now[b].freq_new, results[i].theta[0], results[i].theta[1]);
          for (int j = 0; j < BLOCK_LEN; j++)
          $display(
              "trace   symbol %0d x (%0d, %0d) y (%0d, %0d)",
              j,
              int'(blocks_now[b].x[j].re),
              int'(blocks_now[b].x[j].im),
              int'(blocks_now[b].y[j].re),
              int'(blocks_now[b].y[j].im)
          );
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

    // Coverage
    for (int a = 0; a <= int'(AVG_LOG2_MAX); a++) begin
      if (filled_by_avg[a] == 0) fail($sformatf("AVG_LOG2 %0d never filled", a));
      if (nonzero_by_avg[a] == 0) fail($sformatf("no nonzero spread at AVG_LOG2 %0d", a));
    end
    if (norm_zero == 0 || norm_left == 0 || norm_none == 0 || norm_right == 0)
      fail("normalization: m = 0, left shift, no shift or right shift not exercised");
    if (norm_k[0] == 0 || norm_k[1] == 0) fail("normalization: k = 0 or k = 1 not exercised");
    for (int l = 1; l <= int'(RING_L_MAX); l++)
    if (ring_seen[l] == 0) fail($sformatf("RING_L %0d not exercised", l));
    if (BPW > 1 && freq_clears_second == 0) fail("no frequency clear on block 1 of a word");
    if (wide_checked == 0) fail("no spread beyond pi checked");
    if (zero_checked == 0) fail("no zero-residual block checked");
    if (negative_seen == 0) fail("no negative spread compared");
    if (track_only == 0) fail("no tracking spread inside the deadzone");
    if (tail_only_votes == 0 || head_only_votes == 0)
      fail("blocks with only a head or only a tail direction sample not exercised");
    if (vote_flips_full == 0) fail("no change of the vote sign while the vote is full");

    $display("tb_mrd_spread: %0d blocks, %0d spreads (%0d nonzero), %0d tracking spreads",
             blocks_checked, thetas_checked, nonzero_checked, tracks_checked);
    $display(
        "tb_mrd_spread: %0d tracking spreads inside the deadzone, %0d head-only and %0d tail-only vote blocks",
        track_only, head_only_votes, tail_only_votes);
    $display("tb_mrd_spread: %0d blocks with a full vote, %0d sign changes there, %0d reversals",
             vote_full, vote_flips_full, reversals);
    $display("tb_mrd_spread: %0d frequency clears (%0d on block 1), %0d AVG_LOG2 clears",
             freq_clears, freq_clears_second, avg_clears);
    $display("tb_mrd_spread: %0d blocks without a ring pair, %0d wide and %0d zero-residual checks",
             no_pair_blocks, wide_checked, zero_checked);
    $display("tb_mrd_spread: %0d restarts, %0d resets", restarts_done, resets_done);
    $display(
        "tb_mrd_spread: %0d weak and %0d zero heads; normalization m = 0 %0d, left %0d, none %0d, right %0d, k = 0 %0d, k = 1 %0d",
        weak_heads, zero_heads, norm_zero, norm_left, norm_none, norm_right, norm_k[0], norm_k[1]);
    $display("tb_mrd_spread: %0d model cosines checked, worst error %f of 4096", cosine_checked,
             cosine_worst);
    for (int a = 0; a <= int'(AVG_LOG2_MAX); a++)
    $display(
        "tb_mrd_spread: AVG_LOG2 %0d: %0d blocks, %0d filled spreads, %0d blocks nonzero",
        a,
        avg_seen[a],
        filled_by_avg[a],
        nonzero_by_avg[a]
    );
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (thetas_checked == 0 || nonzero_checked == 0) $display("TEST FAILED: nothing compared");
    else if (restarts_done == 0 || resets_done == 0) $display("TEST FAILED: no restart or reset");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
