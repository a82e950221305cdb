// Quadrant chain of one polarization. Every block updates the history angle,
// the previous tracking spread and the quadrant count in symbol order, a block
// with an estimate by the lead/lag rule against the history and one without
// by the history moved on by the advance, the mean step of the SBPS angle over
// the last complete batch of pairs. We add up everything that does not depend
// on the history when the estimates arrive, so the next cycle holds only the
// history chain, a sum of three, a threshold and a top-bit adjust per block.
module mrd_unwrap_chain
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Restart, in the cycle of the first estimates it clears
    input  logic                                   i_restart,
    input  logic        [    BPW-1:0]              i_blk,
    input  logic        [    BPW-1:0]              i_est_valid,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_theta,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_track,
    // NCO new-frequency flag of each block, and the step and far bit of the word
    input  logic        [    BPW-1:0]              i_freq_new,
    input  logic signed [ANGLE_W-3:0]              i_freq_step,
    input  logic                                   i_freq_far,
    // Spread per block, one cycle after the estimates, held for the block
    output logic signed [    BPW-1:0][ANGLE_W-1:0] o_theta,
    // Angle per block, two cycles after the estimates, held for the block
    output logic signed [    BPW-1:0][ANGLE_W-1:0] o_phi,
    // Count per block, three cycles after the estimates, held for the block
    output logic        [    BPW-1:0][        1:0] o_quad
);

  localparam int unsigned WIDE_W = ANGLE_W + 3;
  localparam int unsigned AHEAD_W = ANGLE_W + 1;
  localparam int unsigned ADVANCE_W = ANGLE_W - 2;
  localparam int unsigned SUM_W = ADVANCE_W + ADV_LOG2_MAX;
  localparam int unsigned PAIRS_W = ADV_LOG2_MAX;
  localparam int unsigned LOG2_W = $clog2(ADV_LOG2_MAX + 1);
  localparam int unsigned INNOV_W = ADVANCE_W + 4;
  localparam int unsigned HIGH_W = SUM_W - ADVANCE_W;
  localparam logic signed [WIDE_W-1:0] STEP_LIMIT = WIDE_W'(ANGLE_QUARTER);
  localparam logic signed [AHEAD_W-1:0] PREDICT_LIMIT = AHEAD_W'(ANGLE_EIGHTH);

  typedef logic signed [ADVANCE_W-1:0] advance_t;
  typedef logic signed [ADVANCE_W:0] carry_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [PAIRS_W-1:0] pairs_t;
  typedef logic [LOG2_W-1:0] log2_t;

  // Advance, serial over the blocks of the word. Only the low 14 bits of the
  // angles matter, because the innovation and the advance wrap there.
  //   e     = (phi - phil - delta) mod 2^14, signed
  //   U     = U + e,  m = m + 1
  //   delta = (delta + ((U + 2^b/2) >>> b)) mod 2^14  when m = 2^b
  // A batch never closes in two blocks in a row, because after a close m is
  // zero and 2^b is at least two, and a flagged block has no pair. So at
  // most one close is open at a time, from block 0 or from the last block.
  // In the cycle in which the estimates arrive we only form the rounded
  // batch sum of block 0, register it, and add its mean onto the advance in
  // the next cycle: for the next word here, and in the history chain for
  // block 1. The last block registers its raw step and finishes its whole
  // update in the next cycle. The shift exponent and the close condition
  // come from registers and flags, so every select is made before the
  // angles.
  function automatic advance_t batch_mean(sum_t sum, log2_t log2);
    advance_t mean;
    mean = ADVANCE_W'(sum);
    for (int s = 1; s <= int'(ADV_LOG2_MAX); s++) begin
      if (log2 == LOG2_W'(s)) mean = ADVANCE_W'(sum >>> s);
    end
    return mean;
  endfunction

  function automatic sum_t batch_half(log2_t log2);
    return (log2 == '0) ? '0 : SUM_W'(1) << (log2 - 1'b1);
  endfunction

  function automatic pairs_t batch_last(log2_t log2);
    return PAIRS_W'((SUM_W'(1) << log2) - 1'b1);
  endfunction

  // Batch sum, rounding half and an innovation that wraps at 14 bits, with
  // one carry chain after the angle. With k the wrap count of phi - target,
  //   sum + half + ((phi - target) mod 2^14)
  //     = (sum_high + (g >>> 14) - k)*2^14 + g[13:0]
  //   g = sum_low + half - target + phi
  // and everything but phi is known before the angle.
  function automatic sum_t add_innov(sum_t sum, logic [ADV_LOG2_MAX-1:0] half, advance_t target,
                                     advance_t phi);
    logic signed [INNOV_W-1:0] base;
    logic signed [INNOV_W-1:0] g;
    carry_t diff;
    logic signed [3:0] high_carry;
    logic [HIGH_W-1:0] high;
    base = INNOV_W'({1'b0, sum[ADVANCE_W-1:0]}) + INNOV_W'(half) - INNOV_W'(target);
    g = base + INNOV_W'(phi);
    diff = carry_t'(phi) - carry_t'(target);
    high_carry = 4'(g >>> ADVANCE_W);
    if (diff >= carry_t'(ANGLE_EIGHTH)) high_carry = high_carry - 4'sd1;
    if (diff < -carry_t'(ANGLE_EIGHTH)) high_carry = high_carry + 4'sd1;
    high = sum[SUM_W-1:ADVANCE_W];
    case (high_carry)
      -4'sd2:  high = sum[SUM_W-1:ADVANCE_W] - HIGH_W'(2);
      -4'sd1:  high = sum[SUM_W-1:ADVANCE_W] - HIGH_W'(1);
      4'sd1:   high = sum[SUM_W-1:ADVANCE_W] + HIGH_W'(1);
      4'sd2:   high = sum[SUM_W-1:ADVANCE_W] + HIGH_W'(2);
      4'sd3:   high = sum[SUM_W-1:ADVANCE_W] + HIGH_W'(3);
      default: ;
    endcase
    return {high, g[ADVANCE_W-1:0]};
  endfunction

  // a + b + c + 1 in carry-save form
  function automatic logic signed [WIDE_W-1:0] add_three(
      logic signed [WIDE_W-1:0] a, logic signed [WIDE_W-1:0] b, logic signed [WIDE_W-1:0] c);
    logic [WIDE_W-2:0] carry;
    carry = (a[WIDE_W-2:0] & b[WIDE_W-2:0]) | (a[WIDE_W-2:0] & c[WIDE_W-2:0]) |
        (b[WIDE_W-2:0] & c[WIDE_W-2:0]);
    return (a ^ b ^ c) + {carry, 1'b1};
  endfunction

  function automatic log2_t log2_next(log2_t log2);
    return (log2 == LOG2_W'(ADV_LOG2_MAX)) ? log2 : log2 + 1'b1;
  endfunction

  if (BPW > 2) begin : g_blocks_check
    $error("mrd_unwrap_chain: one open close per word needs at most two blocks");
  end

  // Last block of the previous word: the advance it saw without the mean of
  // a close earlier in its word, its batch and its step
  advance_t adv_last_r;
  sum_t     sum_last_r;
  pairs_t   pairs_last_r;
  log2_t    log2_last_r;
  advance_t step_last_r;
  logic     update_last_r;
  logic     close_last_r;
  advance_t last_phi_r;
  logic     pair_r;

  // Close of an earlier block of the previous word: its rounded sum and shift
  logic     early_close_r;
  sum_t     early_sum_r;
  log2_t    early_log2_r;

  advance_t mean_early;
  advance_t adv_last_seen;
  advance_t innov_last;
  advance_t innov_last_plain;
  sum_t     sum_last_add;
  sum_t     sum_last_close;
  advance_t mean_last;

  assign mean_early = batch_mean(early_sum_r, early_log2_r);
  assign adv_last_seen = early_close_r ? adv_last_r + mean_early : adv_last_r;
  assign innov_last = step_last_r - adv_last_seen;
  assign innov_last_plain = step_last_r - adv_last_r;
  assign sum_last_add = sum_last_r + SUM_W'(innov_last);
  assign sum_last_close = sum_last_r + batch_half(log2_last_r) + SUM_W'(innov_last_plain);
  assign mean_last = batch_mean(sum_last_close, log2_last_r);

  // State into each block. Block 0 takes the advance from the registers with
  // the mean of the open close, a later block the advance without the mean
  // of a close earlier in the word, and both the batch and the last angle as
  // they are after every block before them.
  advance_t [BPW-1:0] adv_in;
  logic     [BPW-1:0] late_in;
  sum_t     [BPW-1:0] sum_in;
  pairs_t   [BPW-1:0] pairs_in;
  log2_t    [BPW-1:0] log2_in;
  advance_t [  BPW:0] last_phi_in;
  logic     [  BPW:0] pair_in;
  logic               close_open;
  advance_t           mean_open;

  // A restart keeps the advance and its batch, because the carrier runs on
  // through it
  assign close_open = early_close_r || close_last_r;
  assign mean_open = early_close_r ? mean_early : mean_last;
  assign adv_in[0] = close_open ? adv_last_r + mean_open : adv_last_r;
  assign late_in[0] = 1'b0;
  assign sum_in[0] = close_last_r ? '0 : update_last_r ? sum_last_add : sum_last_r;
  assign pairs_in[0] = close_last_r ? '0 : update_last_r ? pairs_last_r + 1'b1 : pairs_last_r;
  assign log2_in[0] = close_last_r ? log2_next(log2_last_r) : log2_last_r;
  assign last_phi_in[0] = last_phi_r;
  assign pair_in[0] = pair_r;

  // The flagged block itself takes half the step, because half of the step
  // into it runs at the old frequency
  carry_t   step_round;
  advance_t half_step;

  assign step_round = carry_t'(i_freq_step) + 1'b1;
  assign half_step  = ADVANCE_W'(step_round >>> 1);

  // Per block: the advance after the flag and the block's own advance, both
  // without the mean of a close earlier in the word
  logic     [BPW-1:0] est;
  advance_t [BPW-1:0] adv_seen;
  advance_t [BPW-1:0] adv_own;
  sum_t     [BPW-1:0] sum_seen;
  pairs_t   [BPW-1:0] pairs_seen;
  log2_t    [BPW-1:0] log2_seen;
  logic     [BPW-1:0] update;
  logic     [BPW-1:0] close;
  advance_t [BPW-1:0] step_raw;
  sum_t               close_sum;

  for (genvar b = 0; b < BPW; b++) begin : g_advance
    logic fresh;

    // New frequency
    assign est[b] = i_blk[b] && i_est_valid[b];
    assign fresh = i_blk[b] && i_freq_new[b];
    assign adv_seen[b] = fresh ? adv_in[b] - ADVANCE_W'(i_freq_step) : adv_in[b];
    assign adv_own[b] = fresh ? adv_in[b] - half_step : adv_in[b];
    assign sum_seen[b] = (fresh && i_freq_far) ? '0 : sum_in[b];
    assign pairs_seen[b] = (fresh && i_freq_far) ? '0 : pairs_in[b];
    assign log2_seen[b] = (fresh && i_freq_far) ? '0 : log2_in[b];

    // Pair
    assign update[b] = est[b] && !fresh && pair_in[b];
    assign close[b] = update[b] && (pairs_seen[b] == batch_last(log2_seen[b]));
    assign step_raw[b] = ADVANCE_W'(i_phi[b]) - last_phi_in[b];
    assign last_phi_in[b+1] = est[b] ? ADVANCE_W'(i_phi[b]) : last_phi_in[b];
    assign pair_in[b+1] = i_blk[b] ? est[b] : pair_in[b];


    // Block 0 of two: its innovation and batch sum now. Both only count
    // without a flag, so they take the batch before the flag, and the block
    // flags, which arrive with the angles, only select at the end. After a
    // close of the last block this block neither closes nor has a batch to
    // add to, so its innovation may come late. Otherwise the advance it
    // compares with is known from registers before the angle.
    if (b < BPW - 1) begin : g_next
      advance_t                    expect_phi;
      advance_t                    phi_low;
      logic     [ADV_LOG2_MAX-1:0] half;
      advance_t                    innov_slow;
      sum_t                        sum_add;

      assign expect_phi = last_phi_in[b] + adv_last_seen;
      assign phi_low = ADVANCE_W'(i_phi[b]);
      assign half = ADV_LOG2_MAX'(batch_half(log2_in[b]));
      assign innov_slow = step_raw[b] - adv_in[b];
      assign sum_add = close_last_r ? SUM_W'(innov_slow) : add_innov(
          sum_in[b], '0, expect_phi, phi_low
      );
      assign close_sum = add_innov(sum_in[b], half, expect_phi, phi_low);

      assign adv_in[b+1] = adv_seen[b];
      assign late_in[b+1] = close[b];
      assign sum_in[b+1] = close[b] ? '0 : update[b] ? sum_add : sum_seen[b];
      assign pairs_in[b+1] = close[b] ? '0 : update[b] ? pairs_seen[b] + 1'b1 : pairs_seen[b];
      assign log2_in[b+1] = close[b] ? log2_next(log2_seen[b]) : log2_seen[b];
    end
  end

  if (BPW == 1) begin : g_single
    assign close_sum = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adv_last_r    <= '0;
      sum_last_r    <= '0;
      pairs_last_r  <= '0;
      log2_last_r   <= '0;
      step_last_r   <= '0;
      update_last_r <= 1'b0;
      close_last_r  <= 1'b0;
      last_phi_r    <= '0;
      pair_r        <= 1'b0;
      early_close_r <= 1'b0;
      early_sum_r   <= '0;
      early_log2_r  <= '0;
    end else begin
      adv_last_r    <= adv_seen[BPW-1];
      sum_last_r    <= sum_seen[BPW-1];
      pairs_last_r  <= pairs_seen[BPW-1];
      log2_last_r   <= log2_seen[BPW-1];
      step_last_r   <= step_raw[BPW-1];
      update_last_r <= update[BPW-1];
      close_last_r  <= close[BPW-1];
      last_phi_r    <= last_phi_in[BPW];
      pair_r        <= pair_in[BPW];
      early_close_r <= (BPW > 1) && close[0];
      early_sum_r   <= close_sum;
      early_log2_r  <= log2_seen[0];
    end
  end

  // Advance after every block so far
  advance_t adv_state;

  assign adv_state = adv_in[0];

  // Arrival: previous tracking spread of each block and the history-free terms
  //   lead  = thp + tht - 2*phi      so that D2 = 2*phih + lead
  //   lead  = -2*phi                 when tht is zero, and the chain adds
  //                                  2*delta_b when b >= 2
  //   ahead = thp + tht + 2*phi + 2  so that the new phih = (2*phih + ahead - 32768*step) >>> 2
  logic signed [ANGLE_W-1:0]              track_prev_r;
  logic signed [      BPW:0][ANGLE_W-1:0] prev_track;
  logic        [    BPW-1:0]              own;
  logic        [    BPW-1:0]              own_adv;
  logic signed [    BPW-1:0][ WIDE_W-1:0] lead_nxt;
  logic signed [    BPW-1:0][ WIDE_W-1:0] ahead_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] theta_r;

  assign prev_track[0] = i_restart ? '0 : track_prev_r;

  for (genvar b = 0; b < BPW; b++) begin : g_arrive
    logic signed [WIDE_W-1:0] prev_wide;
    logic signed [WIDE_W-1:0] track_wide;
    logic signed [WIDE_W-1:0] twice_phi;

    assign own[b] = est[b] && (i_track[b] == '0);
    assign own_adv[b] = own[b] && (log2_seen[b] >= LOG2_W'(2));
    assign prev_track[b+1] = i_blk[b] ? i_track[b] : prev_track[b];
    assign prev_wide = WIDE_W'($signed(prev_track[b]));
    assign track_wide = WIDE_W'($signed(i_track[b]));
    assign twice_phi = WIDE_W'($signed({i_phi[b], 1'b0}));

    // The spread and the angle arrive together, so each sum of three takes
    // one carry chain. -2*phi is ~(2*phi) + 1, and 2*phi + 2 is (2*phi + 1) + 1.
    assign lead_nxt[b] = (i_track[b] == '0) ? -twice_phi : add_three(
        prev_wide, track_wide, ~twice_phi
    );
    assign ahead_nxt[b] = add_three(prev_wide, track_wide, twice_phi | WIDE_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_prev_r <= '0;
      theta_r <= '0;
    end else begin
      track_prev_r <= prev_track[BPW];
      for (int b = 0; b < BPW; b++) begin
        if (i_blk[b]) theta_r[b] <= i_theta[b];
      end
    end
  end

  // History chain. A later block of the word adds the mean of a close
  // earlier in the word here, from the registers that also carry it to the
  // next word.
  logic signed [BPW-1:0][ WIDE_W-1:0] lead_r;
  logic signed [BPW-1:0][ WIDE_W-1:0] ahead_r;
  advance_t    [BPW-1:0]              own_adv_r;
  logic        [BPW-1:0]              late_e1_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_e1_r;
  logic        [BPW-1:0]              est_e1_r;
  logic        [BPW-1:0]              own_e1_r;
  logic        [BPW-1:0]              own_adv_e1_r;
  logic        [BPW-1:0]              blk_e1_r;
  logic                               restart_e1_r;
  advance_t    [BPW-1:0]              adv_e1;
  logic signed [BPW-1:0][ WIDE_W-1:0] adv_d2;

  always_ff @(posedge i_clk) begin
    lead_r    <= lead_nxt;
    ahead_r   <= ahead_nxt;
    own_adv_r <= adv_own;
    late_e1_r <= late_in;
    phi_e1_r  <= i_phi;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_e1_r <= '0;
      own_e1_r <= '0;
      own_adv_e1_r <= '0;
      blk_e1_r <= '0;
      restart_e1_r <= 1'b0;
    end else begin
      est_e1_r <= est;
      own_e1_r <= own;
      own_adv_e1_r <= own_adv;
      blk_e1_r <= i_blk;
      restart_e1_r <= i_restart;
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_late
    assign adv_e1[b] = late_e1_r[b] ? own_adv_r[b] + mean_early : own_adv_r[b];
    assign adv_d2[b] = own_adv_e1_r[b] ? WIDE_W'($signed({adv_e1[b], 1'b0})) : '0;
  end

  logic signed [ANGLE_W-1:0]              hist_r;
  logic signed [      BPW:0][ANGLE_W-1:0] hist;
  logic signed [    BPW-1:0][        1:0] step_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] phi_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] phi_r;

  assign hist[0] = restart_e1_r ? '0 : hist_r;

  for (genvar b = 0; b < BPW; b++) begin : g_chain
    logic signed [ WIDE_W-1:0] twice_hist;
    logic signed [ WIDE_W-1:0] d2;
    logic signed [ WIDE_W-1:0] ahead;
    logic signed [AHEAD_W-1:0] predict;
    logic signed [        1:0] est_step;
    logic signed [        1:0] predict_step;
    logic signed [ANGLE_W-1:0] est_hist;
    logic signed [ANGLE_W-1:0] predict_hist;

    assign twice_hist = WIDE_W'($signed({hist[b], 1'b0}));
    assign d2 = twice_hist + lead_r[b] + adv_d2[b];
    assign ahead = twice_hist + ahead_r[b];
    assign predict = AHEAD_W'($signed(hist[b])) + AHEAD_W'($signed(adv_e1[b]));

    always_comb begin
      if (d2 > STEP_LIMIT) est_step = 2'sd1;
      else if (d2 < -STEP_LIMIT) est_step = -2'sd1;
      else est_step = 2'sd0;

      if (predict >= PREDICT_LIMIT) predict_step = 2'sd1;
      else if (predict < -PREDICT_LIMIT) predict_step = -2'sd1;
      else predict_step = 2'sd0;
    end

    // Quarter turns only touch the top bits
    assign est_hist = ANGLE_W'(ahead >>> 2) - (ANGLE_W'(est_step) <<< (ANGLE_W - 3));
    assign predict_hist = ANGLE_W'(predict) - (ANGLE_W'(predict_step) <<< (ANGLE_W - 2));

    assign step_nxt[b] = est_e1_r[b] ? est_step : blk_e1_r[b] ? predict_step : 2'sd0;
    assign hist[b+1] = own_e1_r[b] ? phi_e1_r[b] :
        est_e1_r[b] ? est_hist : blk_e1_r[b] ? predict_hist : hist[b];
    assign phi_nxt[b] = est_e1_r[b] ? phi_e1_r[b] : blk_e1_r[b] ? predict_hist : phi_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
      phi_r  <= '0;
    end else begin
      hist_r <= hist[BPW];
      phi_r  <= phi_nxt;
    end
  end

  assign o_theta = theta_r;
  assign o_phi   = phi_r;

  // Quadrant count
  logic signed [BPW-1:0][1:0] step_r;
  logic        [BPW-1:0]      blk_e2_r;
  logic                       restart_e2_r;
  logic        [    1:0]      hist_quad_r;
  logic        [  BPW:0][1:0] run_quad;
  logic        [BPW-1:0][1:0] quad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      blk_e2_r <= '0;
      restart_e2_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
      blk_e2_r <= blk_e1_r;
      restart_e2_r <= restart_e1_r;
    end
  end

  // The restart reaches the count one cycle after the history, which is
  // exactly when the steps of the blocks that saw the cleared history arrive.
  assign run_quad[0] = restart_e2_r ? '0 : hist_quad_r;

  for (genvar b = 0; b < BPW; b++) begin : g_count
    assign run_quad[b+1] = run_quad[b] + step_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_quad_r <= '0;
      quad_r <= '0;
    end else begin
      hist_quad_r <= run_quad[BPW];
      for (int b = 0; b < BPW; b++) begin
        if (blk_e2_r[b]) quad_r[b] <= run_quad[b+1];
      end
    end
  end

  assign o_quad = quad_r;

  // Assertions
`ifndef SYNTHESIS
  function automatic int sva_wrap(int value);
    return ((value + ANGLE_EIGHTH) & (2 * ANGLE_EIGHTH - 1)) - ANGLE_EIGHTH;
  endfunction

  // Advance rule with wide arithmetic, block after block from its own state
  int sva_adv_r;
  int sva_sum_r;
  int sva_pairs_r;
  int sva_log2_r;
  int sva_last_r;
  bit sva_pair_r;
  int sva_adv_next;
  int sva_sum_next;
  int sva_pairs_next;
  int sva_log2_next;
  int sva_last_next;
  bit sva_pair_next;
  int sva_adv_own[BPW];
  int sva_log2_seen[BPW];

  always_comb begin
    int adv, sum, pairs, log2, last, phi;
    bit pair;
    adv   = sva_adv_r;
    sum   = sva_sum_r;
    pairs = sva_pairs_r;
    log2  = sva_log2_r;
    last  = sva_last_r;
    pair  = sva_pair_r;
    for (int b = 0; b < BPW; b++) begin
      phi = int'($signed(i_phi[b]));
      sva_adv_own[b] = adv;
      if (i_blk[b] && i_freq_new[b]) begin
        sva_adv_own[b] = sva_wrap(adv - ((int'(i_freq_step) + 1) >>> 1));
        adv = sva_wrap(adv - int'(i_freq_step));
        pair = 1'b0;
        if (i_freq_far) begin
          sum   = 0;
          pairs = 0;
          log2  = 0;
        end
      end
      sva_log2_seen[b] = log2;
      if (i_blk[b] && i_est_valid[b]) begin
        if (pair) begin
          sum   = sum + sva_wrap(phi - last - adv);
          pairs = pairs + 1;
          if (pairs == (1 << log2)) begin
            adv   = sva_wrap(adv + ((sum + ((1 << log2) >> 1)) >>> log2));
            sum   = 0;
            pairs = 0;
            if (log2 < int'(ADV_LOG2_MAX)) log2 = log2 + 1;
          end
        end
        last = phi;
        pair = 1'b1;
      end else if (i_blk[b]) begin
        pair = 1'b0;
      end
    end
    sva_adv_next   = adv;
    sva_sum_next   = sum;
    sva_pairs_next = pairs;
    sva_log2_next  = log2;
    sva_last_next  = last;
    sva_pair_next  = pair;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_adv_r   <= 0;
      sva_sum_r   <= 0;
      sva_pairs_r <= 0;
      sva_log2_r  <= 0;
      sva_last_r  <= 0;
      sva_pair_r  <= 1'b0;
    end else begin
      sva_adv_r   <= sva_adv_next;
      sva_sum_r   <= sva_sum_next;
      sva_pairs_r <= sva_pairs_next;
      sva_log2_r  <= sva_log2_next;
      sva_last_r  <= sva_last_next;
      sva_pair_r  <= sva_pair_next;
    end
  end

  // Inputs of each block beside the history chain, for the wide shadow below
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_prev_track_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_track_r;
  int                                 sva_advance_r    [BPW];
  int                                 sva_log2_used_r  [BPW];
  logic        [BPW-1:0]              est_e2_sva_r;

  always_ff @(posedge i_clk) begin
    sva_prev_track_r <= prev_track[BPW-1:0];
    sva_track_r <= i_track;
    sva_advance_r <= sva_adv_own;
    sva_log2_used_r <= sva_log2_seen;
    est_e2_sva_r <= est_e1_r;
  end

  // Unwrap and prediction rules with wide arithmetic, from the history that
  // each block sees
  logic signed [BPW-1:0][        1:0] sva_step;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_hist;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      int history, phi, prev_spread, spread, advance, d2, ahead, step;
      d2 = 0;
      ahead = 0;
      step = 0;
      sva_hist[b] = '0;
      history = int'($signed(hist[b]));
      phi = int'($signed(phi_e1_r[b]));
      prev_spread = int'($signed(sva_prev_track_r[b]));
      spread = int'($signed(sva_track_r[b]));
      advance = sva_advance_r[b];
      if (est_e1_r[b]) begin
        d2 = 2 * (history - phi);
        if (spread != 0) d2 = d2 + prev_spread + spread;
        else if (sva_log2_used_r[b] >= 2) d2 = d2 + 2 * advance;
        if (d2 > ANGLE_QUARTER) step = 1;
        else if (d2 < -ANGLE_QUARTER) step = -1;
        else step = 0;
        if (spread == 0) sva_hist[b] = ANGLE_W'(phi);
        else sva_hist[b] = ANGLE_W'(phi + ((d2 - 2 * ANGLE_QUARTER * step + 2) >>> 2));
      end else begin
        ahead = history + advance;
        if (ahead >= ANGLE_EIGHTH) step = 1;
        else if (ahead < -ANGLE_EIGHTH) step = -1;
        else step = 0;
        sva_hist[b] = ANGLE_W'(ahead - ANGLE_QUARTER * step);
      end
      sva_step[b] = 2'(step);
    end
  end

  // Estimates in and history out of each block, as numbers
  int sva_track_in[BPW];
  int sva_phi_in  [BPW];
  int sva_hist_out[BPW];

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      sva_track_in[b] = int'($signed(i_track[b]));
      sva_phi_in[b]   = int'($signed(i_phi[b]));
      sva_hist_out[b] = int'($signed(hist[b+1]));
    end
  end

  a_one_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(early_close_r && close_last_r))
  else $error("mrd_unwrap_chain: two batch closes open at once");

  a_advance_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(adv_state) == sva_adv_r) && (int'(sum_in[0]) == sva_sum_r) &&
      (int'(pairs_in[0]) == sva_pairs_r) && (int'(log2_in[0]) == sva_log2_r) &&
      (pair_r == sva_pair_r) && (last_phi_r == ADVANCE_W'(sva_last_r)))
  else $error("mrd_unwrap_chain: advance or batch off the advance rule");

  a_batch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sva_sum_r >= -(1 << (SUM_W - 1))) && (sva_sum_r < (1 << (SUM_W - 1))) &&
      (sva_pairs_r < (1 << sva_log2_r)) && (sva_log2_r <= int'(ADV_LOG2_MAX)))
  else $error("mrd_unwrap_chain: batch sum %0d or count %0d out of range", sva_sum_r, sva_pairs_r);

  for (genvar b = 0; b < BPW; b++) begin : g_sva
    // The history bound holds only for estimates within these ranges
    a_estimate_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] |-> (sva_track_in[b] >= -ANGLE_EIGHTH) && (sva_track_in[b] <= ANGLE_EIGHTH) &&
        (!i_est_valid[b] || ((sva_phi_in[b] >= -ANGLE_EIGHTH) && (sva_phi_in[b] < ANGLE_EIGHTH))))
    else $error("mrd_unwrap_chain: angle or tracking spread of block %0d out of range", b);

    a_history_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e1_r[b] |-> (sva_hist_out[b] >= -12288) && (sva_hist_out[b] <= 12287))
    else $error("mrd_unwrap_chain: history %0d of block %0d out of range", sva_hist_out[b], b);

    a_advance_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] |-> (int'(log2_seen[b]) == sva_log2_seen[b]) ##1 (int'(adv_e1[b]) == sva_advance_r[b]))
    else $error("mrd_unwrap_chain: block %0d takes an advance off the advance rule", b);

    a_step_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        est_e1_r[b] |-> (step_nxt[b] == sva_step[b]) && (hist[b+1] == sva_hist[b]))
    else $error("mrd_unwrap_chain: block %0d breaks the lead/lag rule", b);

    a_prediction_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e1_r[b] && !est_e1_r[b] |-> (step_nxt[b] == sva_step[b]) && (hist[b+1] == sva_hist[b]))
    else $error("mrd_unwrap_chain: block %0d without an estimate breaks the prediction rule", b);

    a_angle_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e1_r[b] |=> (phi_r[b] == (est_e2_sva_r[b] ? $past(
        phi_e1_r[b]
    ) : $past(
        hist[b+1]
    ))))
    else $error("mrd_unwrap_chain: angle of block %0d is neither its estimate nor its history", b);
  end
`endif

  // Cover points
  logic [BPW-1:0] close_full;
  logic           far_flag;
  logic           advance_d2;

  for (genvar b = 0; b < BPW; b++) begin : g_cover_close
    assign close_full[b] = close[b] && (log2_seen[b] == LOG2_W'(ADV_LOG2_MAX));
  end

  assign far_flag   = |(i_blk & i_freq_new) && i_freq_far && (adv_state != '0);
  assign advance_d2 = own[0] && (log2_seen[0] >= LOG2_W'(2)) && (adv_own[0] != '0);

  c_step_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == 2'sd1);

  c_step_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == -2'sd1);

  c_own_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_e1_r[0] && (step_nxt[0] != 2'sd0));

  c_advance_d2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) advance_d2);

  c_batch_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_full != '0);

  c_flag_far :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) far_flag);

  c_predict_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_e1_r[0] && !est_e1_r[0] && (adv_e1[0] != '0) && (step_nxt[0] != 2'sd0));

  c_restart_keeps_advance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && (adv_state != '0));

  if (BPW > 1) begin : g_cover_pair
    c_two_steps :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (step_r[0] != 2'sd0) && (step_r[BPW-1] != 2'sd0));
  end

endmodule
