// Formal harness of mrd_unwrap_chain: history, advance, angle and count of
// every block against the unwrap, advance and prediction rules, and at most
// one step per block along the chain
module fv_mrd_unwrap_chain
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned CHECK_GROUP = 0,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_restart,
    input logic        [BPW-1:0]              i_blk,
    input logic        [BPW-1:0]              i_est_valid,
    input logic signed [BPW-1:0][ANGLE_W-1:0] i_phi,
    input logic signed [BPW-1:0][ANGLE_W-1:0] i_theta,
    input logic signed [BPW-1:0][ANGLE_W-1:0] i_track,
    input logic        [BPW-1:0]              i_freq_new,
    input logic signed [ANGLE_W-3:0]          i_freq_step,
    input logic                               i_freq_far
);

  // Wide enough for every term of the rule
  localparam int unsigned REF_W = 24;

  typedef logic signed [REF_W-1:0] wide_t;

  logic signed [BPW-1:0][ANGLE_W-1:0] theta;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi;
  logic signed [BPW-1:0][        1:0] step;
  logic        [BPW-1:0][        1:0] quad;

  mrd_unwrap_chain #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (i_restart),
      .i_blk      (i_blk),
      .i_est_valid(i_est_valid),
      .i_phi      (i_phi),
      .i_theta    (i_theta),
      .i_track    (i_track),
      .i_freq_new (i_freq_new),
      .i_freq_step(i_freq_step),
      .i_freq_far (i_freq_far),
      .o_theta    (theta),
      .o_phi      (phi),
      .o_quad     (quad)
  );

  // The chain keeps its steps inside
  assign step = u_dut.step_r;

  // Start in reset, SBPS angles and spreads in their ranges
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    for (int b = 0; b < BPW; b++) begin
      assume ($signed(i_phi[b]) >= -ANGLE_EIGHTH && $signed(i_phi[b]) < ANGLE_EIGHTH);
      assume ($signed(i_track[b]) >= -ANGLE_EIGHTH && $signed(i_track[b]) <= ANGLE_EIGHTH);
      assume ($signed(i_theta[b]) >= -ANGLE_EIGHTH && $signed(i_theta[b]) <= ANGLE_EIGHTH);
    end
  end

  // Reference of the rules, one block after the other in symbol order. The
  // advance runs in the cycle of the estimates, the history one cycle later
  // like the chain. Each block of the reference starts from the state that
  // the chain hands to that block, and the checks compare that state with
  // what the reference made of the block before, or with the reference's
  // registers for block 0. So the chain is still held to the rule from
  // reset, while the solver meets one block at a time.
  function automatic wide_t wrap14(wide_t value);
    return REF_W'($signed(14'(value)));
  endfunction

  // Advance
  wide_t ref_adv_r;
  wide_t ref_sum_r;
  logic [3:0] ref_log2_r;
  logic [8:0] ref_pairs_r;
  logic signed [ANGLE_W-1:0] ref_last_r;
  logic ref_pair_r;
  logic signed [ANGLE_W-1:0] ref_track_r;
  wide_t [BPW:1] ref_adv;
  wide_t [BPW:1] ref_sum;
  logic [BPW:1][3:0] ref_log2;
  logic [BPW:1][8:0] ref_pairs;
  logic signed [BPW:0][ANGLE_W-1:0] ref_last;
  logic [BPW:0] ref_pair;
  logic signed [BPW:0][ANGLE_W-1:0] ref_track;
  wide_t [BPW-1:0] ref_seen;
  logic [BPW-1:0][3:0] ref_seen_log2;
  logic [BPW-1:0] est;

  // Advance and batch into each block as the chain holds them. A close in
  // block 0 reaches the advance of block 1 one cycle late, so its mean is
  // added here.
  wide_t [BPW-1:0] chain_adv;
  wide_t [BPW-1:0] chain_sum;
  logic [BPW-1:0][3:0] chain_log2;
  logic [BPW-1:0][8:0] chain_pairs;

  assign chain_adv[0]   = REF_W'($signed(u_dut.adv_state));
  assign chain_sum[0]   = REF_W'($signed(u_dut.sum_in[0]));
  assign chain_log2[0]  = u_dut.log2_in[0];
  assign chain_pairs[0] = 9'(u_dut.pairs_in[0]);

  for (genvar b = 1; b < BPW; b++) begin : g_hand
    wide_t mean;

    assign mean = REF_W'($signed(u_dut.close_sum) >>> u_dut.log2_seen[0]);
    assign chain_adv[b] = u_dut.late_in[b] ? wrap14(REF_W'($signed(u_dut.adv_in[b])) + mean) :
        REF_W'($signed(u_dut.adv_in[b]));
    assign chain_sum[b] = REF_W'($signed(u_dut.sum_in[b]));
    assign chain_log2[b] = u_dut.log2_in[b];
    assign chain_pairs[b] = 9'(u_dut.pairs_in[b]);
  end

  always_comb begin
    ref_last[0]  = ANGLE_W'($signed(u_dut.last_phi_r));
    ref_pair[0]  = u_dut.pair_r;
    ref_track[0] = i_restart ? '0 : u_dut.track_prev_r;
    for (int b = 0; b < BPW; b++) begin
      wide_t angle, advance, sum, seen;
      logic [3:0] log2;
      logic [8:0] pairs;
      logic pair;
      angle = REF_W'($signed(i_phi[b]));
      est[b] = i_blk[b] && i_est_valid[b];

      // New frequency, the block takes the advance, then its pair
      advance = chain_adv[b];
      sum = chain_sum[b];
      log2 = chain_log2[b];
      pairs = chain_pairs[b];
      pair = ref_pair[b];
      seen = advance;
      if (i_blk[b] && i_freq_new[b]) begin
        seen = wrap14(advance - ((REF_W'($signed(i_freq_step)) + 1) >>> 1));
        advance = wrap14(advance - REF_W'($signed(i_freq_step)));
        pair = 1'b0;
        if (i_freq_far) begin
          sum = '0;
          pairs = '0;
          log2 = '0;
        end
      end
      ref_seen[b] = seen;
      ref_seen_log2[b] = log2;
      if (est[b] && pair) begin
        sum = sum + wrap14(angle - REF_W'($signed(ref_last[b])) - advance);
        pairs = pairs + 1'b1;
        if (pairs == (9'd1 << log2)) begin
          advance = wrap14(advance + ((sum + ((REF_W'(1) << log2) >>> 1)) >>> log2));
          sum = '0;
          pairs = '0;
          if (log2 < 4'(ADV_LOG2_MAX)) log2 = log2 + 1'b1;
        end
      end
      ref_adv[b+1] = advance;
      ref_sum[b+1] = sum;
      ref_log2[b+1] = log2;
      ref_pairs[b+1] = pairs;
      ref_last[b+1] = est[b] ? i_phi[b] : ref_last[b];
      ref_pair[b+1] = i_blk[b] ? est[b] : ref_pair[b];
      ref_track[b+1] = i_blk[b] ? i_track[b] : ref_track[b];
    end
  end

  // A restart leaves the advance, its batch, the last angle and the pair flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_adv_r   <= '0;
      ref_sum_r   <= '0;
      ref_log2_r  <= '0;
      ref_pairs_r <= '0;
      ref_last_r  <= '0;
      ref_pair_r  <= 1'b0;
      ref_track_r <= '0;
    end else begin
      ref_adv_r   <= ref_adv[BPW];
      ref_sum_r   <= ref_sum[BPW];
      ref_log2_r  <= ref_log2[BPW];
      ref_pairs_r <= ref_pairs[BPW];
      ref_last_r  <= ref_last[BPW];
      ref_pair_r  <= ref_pair[BPW];
      ref_track_r <= ref_track[BPW];
    end
  end

  // Inputs of the history one cycle on
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_e1_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] track_e1_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] prev_track_e1_r;
  logic [BPW-1:0][3:0] seen_log2_e1_r;
  wide_t [BPW-1:0] ref_seen_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_in_r;
  logic [BPW-1:0] est_e1_r;
  logic [2:0][BPW-1:0] blk_r;
  logic [2:0] restart_r;

  always_ff @(posedge i_clk) begin
    phi_e1_r <= i_phi;
    track_e1_r <= i_track;
    prev_track_e1_r <= ref_track[BPW-1:0];
    seen_log2_e1_r <= ref_seen_log2;
    ref_seen_r <= ref_seen;
    theta_in_r <= i_theta;
    if (!i_rst_n) begin
      est_e1_r <= '0;
      blk_r <= '0;
      restart_r <= '0;
    end else begin
      est_e1_r <= est;
      blk_r <= {blk_r[1:0], i_blk};
      restart_r <= {restart_r[1:0], i_restart};
    end
  end

  // History and count. Each block starts from the history the chain hands
  // it and takes the advance the chain holds for it, both checked below.
  // Only a block in flight uses the advance, and no block is in flight in
  // the cycle after a reset, when that check is off.
  logic signed [ANGLE_W-1:0] ref_hist_r;
  logic [1:0] ref_quad_r;
  logic signed [BPW:0][ANGLE_W-1:0] ref_hist;
  logic [BPW:0][1:0] ref_quad;
  logic signed [BPW-1:0][1:0] ref_step;
  logic signed [BPW-1:0][ANGLE_W-1:0] ref_angle;

  always_comb begin
    ref_hist[0] = restart_r[0] ? '0 : ref_hist_r;
    ref_quad[0] = restart_r[0] ? '0 : ref_quad_r;
    for (int b = 0; b < BPW; b++) begin
      wide_t history, angle, prev_spread, spread, seen, d2, ahead, next;
      history = REF_W'($signed(u_dut.hist[b]));
      angle = REF_W'($signed(phi_e1_r[b]));
      prev_spread = REF_W'($signed(prev_track_e1_r[b]));
      spread = REF_W'($signed(track_e1_r[b]));
      seen = REF_W'($signed(u_dut.adv_e1[b]));

      d2 = 2 * (history - angle);
      if (spread != 0) d2 = d2 + prev_spread + spread;
      else if (seen_log2_e1_r[b] >= 4'd2) d2 = d2 + 2 * seen;
      ahead = history + seen;
      if (est_e1_r[b]) begin
        if (d2 > ANGLE_QUARTER) ref_step[b] = 2'sd1;
        else if (d2 < -ANGLE_QUARTER) ref_step[b] = -2'sd1;
        else ref_step[b] = 2'sd0;
        if (spread == 0) next = angle;
        else next = angle + ((d2 - 2 * ANGLE_QUARTER * REF_W'($signed(ref_step[b])) + 2) >>> 2);
        ref_angle[b] = phi_e1_r[b];
      end else if (blk_r[0][b]) begin
        if (ahead >= ANGLE_EIGHTH) ref_step[b] = 2'sd1;
        else if (ahead < -ANGLE_EIGHTH) ref_step[b] = -2'sd1;
        else ref_step[b] = 2'sd0;
        next = ahead - ANGLE_QUARTER * REF_W'($signed(ref_step[b]));
        ref_angle[b] = ANGLE_W'(next);
      end else begin
        ref_step[b] = 2'sd0;
        next = history;
        ref_angle[b] = '0;
      end
      ref_hist[b+1] = ANGLE_W'(next);
      ref_quad[b+1] = ref_quad[b] + ref_step[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_hist_r <= '0;
      ref_quad_r <= '0;
    end else begin
      ref_hist_r <= ref_hist[BPW];
      ref_quad_r <= ref_quad[BPW];
    end
  end

  // Reference steps and angles one cycle on, counts two cycles on
  logic signed [BPW-1:0][1:0] ref_step_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] ref_angle_r;
  logic [1:0][BPW-1:0][1:0] ref_quad_d_r;
  logic [1:0][1:0] ref_quad_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_step_r <= '0;
      ref_quad_back_r <= '0;
    end else begin
      ref_step_r <= ref_step;
      ref_quad_back_r <= {ref_quad_back_r[0], ref_quad_r};
    end
    ref_angle_r  <= ref_angle;
    ref_quad_d_r <= {ref_quad_d_r[0], ref_quad[BPW:1]};
  end

  // Count before each block, taken from the outputs of the blocks before it
  logic [1:0] last_quad_r;
  logic [BPW:0][1:0] prev_quad;

  always_comb begin
    prev_quad[0] = restart_r[2] ? '0 : last_quad_r;
    for (int b = 0; b < BPW; b++) begin
      prev_quad[b+1] = blk_r[2][b] ? quad[b] : prev_quad[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_quad_r <= '0;
    else last_quad_r <= prev_quad[BPW];
  end

  // Checks, in groups. CHECK_GROUP 0 checks every group at once. Any other
  // value checks that group alone and assumes that the other groups held up
  // to the cycle before, so that the solver meets one kind of check at a
  // time. The jobs of all groups together prove as much as group 0, because
  // the first check to fail on any trace fails in the job of its own group.
  localparam int unsigned GROUPS = 7;
  localparam int unsigned G_CHAIN_HIST = 1;
  localparam int unsigned G_HIST = 2;
  localparam int unsigned G_RANGE = 3;
  localparam int unsigned G_ADV = 4;
  localparam int unsigned G_CHAIN_ADV = 5;
  localparam int unsigned G_SEEN = 6;
  localparam int unsigned G_OUT = 7;

  function automatic logic checked(int unsigned group);
    return CHECK_GROUP == 0 || CHECK_GROUP == group;
  endfunction

  // Every block keeps the history and the batch in range, so that the
  // induction needs the rule of one block at a time for the ranges
  function automatic logic hist_in_range(logic signed [ANGLE_W-1:0] history);
    return $signed(history) >= -ANGLE_QUARTER && $signed(history) <= ANGLE_QUARTER;
  endfunction

  function automatic logic batch_in_range(logic [3:0] log2, logic [8:0] pairs, wide_t sum);
    return log2 <= 4'(ADV_LOG2_MAX) && pairs < (9'd1 << log2) &&
        $signed(sum) >= -ANGLE_EIGHTH * $signed({1'b0, pairs}) &&
        $signed(sum) <= (ANGLE_EIGHTH - 1) * $signed({1'b0, pairs});
  endfunction

  // The held state and the hand-over checks run in every cycle out of
  // reset, because the reference goes on from the values they compare. The
  // mean of a close in block 0 comes from registers that a reset clears,
  // while the advance of block 1 was formed before the reset, so the check
  // of the advance a block takes skips the cycle after a reset.
  logic past_valid_r = 1'b0;
  logic rst_n_r = 1'b0;
  logic live;
  logic live_out;
  logic live_seen;

  always_ff @(posedge i_clk) begin
    past_valid_r <= started_r;
    rst_n_r <= i_rst_n;
  end

  assign live = started_r && i_rst_n;
  assign live_out = past_valid_r && i_rst_n;
  assign live_seen = live_out && rst_n_r;

  // Held state of the chain, which lets the induction close in a few steps.
  // The history stays within a quarter turn, as the rule promises.
  logic hist_range_ok;
  logic hist_angle_ok;
  logic hist_track_ok;
  logic hist_quad_ok;
  logic adv_range_ok;
  logic adv_ok;
  logic adv_last_ok;
  logic adv_pair_ok;
  logic batch_range_ok;
  logic batch_sum_ok;
  logic batch_pairs_ok;
  logic batch_log2_ok;
  logic close_once_ok;
  logic last_quad_ok;

  assign hist_range_ok = !live || hist_in_range(ref_hist_r);
  assign hist_angle_ok = !live || u_dut.hist_r == ref_hist_r;
  assign hist_track_ok = !live || u_dut.track_prev_r == ref_track_r;
  assign hist_quad_ok = !live || u_dut.hist_quad_r == ref_quad_back_r[0];
  assign adv_range_ok = !live ||
      ($signed(ref_adv_r) >= -ANGLE_EIGHTH && $signed(ref_adv_r) < ANGLE_EIGHTH);
  assign adv_ok = !live || $signed(u_dut.adv_state) == $signed(ref_adv_r);
  assign adv_last_ok = !live || u_dut.last_phi_r == ref_last_r[ANGLE_W-3:0];
  assign adv_pair_ok = !live || u_dut.pair_r == ref_pair_r;
  assign batch_range_ok = !live || batch_in_range(ref_log2_r, ref_pairs_r, ref_sum_r);
  assign batch_sum_ok = !live || $signed(u_dut.sum_in[0]) == $signed(ref_sum_r);
  assign batch_pairs_ok = !live || u_dut.pairs_in[0] == ref_pairs_r[7:0];
  assign batch_log2_ok = !live || u_dut.log2_in[0] == ref_log2_r;
  assign close_once_ok = !live || !(u_dut.early_close_r && u_dut.close_last_r);
  assign last_quad_ok = !live || last_quad_r == ref_quad_back_r[1];

  // Per block, and the advance and batch handed to a later block of the word
  logic [BPW-1:0] chain_hist_ok;
  logic [BPW-1:0] block_hist_range_ok;
  logic [BPW-1:0] block_batch_range_ok;
  logic [BPW-1:0] adv_seen_ok;
  logic [BPW-1:0] quad_one_step_ok;
  logic [BPW-1:0] quad_rule_ok;
  logic [BPW-1:0] step_rule_ok;
  logic [BPW-1:0] angle_rule_ok;
  logic [BPW-1:0] tilt_ok;
  logic [BPW-1:0] chain_adv_ok;
  logic [BPW-1:0] chain_sum_ok;
  logic [BPW-1:0] chain_log2_ok;
  logic [BPW-1:0] chain_pairs_ok;

  for (genvar b = 0; b < BPW; b++) begin : g_block
    assign chain_hist_ok[b] = !live || u_dut.hist[b] == ref_hist[b];
    assign block_hist_range_ok[b] = !live || !hist_in_range(u_dut.hist[b]) ||
        hist_in_range(ref_hist[b+1]);
    assign block_batch_range_ok[b] = !live ||
        !batch_in_range(chain_log2[b], chain_pairs[b], chain_sum[b]) ||
        batch_in_range(ref_log2[b+1], ref_pairs[b+1], ref_sum[b+1]);
    assign adv_seen_ok[b] = !live_seen || $signed(u_dut.adv_e1[b]) == $signed(ref_seen_r[b]);
    assign quad_one_step_ok[b] = !live_out || !blk_r[2][b] || (quad[b] - prev_quad[b]) != 2'd2;
    assign quad_rule_ok[b] = !live_out || !blk_r[2][b] || quad[b] == ref_quad_d_r[1][b];
    assign step_rule_ok[b] = !live_out || step[b] == ref_step_r[b];
    assign angle_rule_ok[b] = !live_out || !blk_r[1][b] || phi[b] == ref_angle_r[b];
    assign tilt_ok[b] = !live_out || !blk_r[0][b] || theta[b] == theta_in_r[b];
    if (b == 0) begin : g_first
      assign chain_adv_ok[b]   = 1'b1;
      assign chain_sum_ok[b]   = 1'b1;
      assign chain_log2_ok[b]  = 1'b1;
      assign chain_pairs_ok[b] = 1'b1;
    end else begin : g_later
      assign chain_adv_ok[b] = !live || $signed(chain_adv[b]) == $signed(ref_adv[b]);
      assign chain_sum_ok[b] = !live || $signed(chain_sum[b]) == $signed(ref_sum[b]);
      assign chain_log2_ok[b] = !live || chain_log2[b] == ref_log2[b];
      assign chain_pairs_ok[b] = !live || chain_pairs[b] == ref_pairs[b];
    end
  end

  // Groups
  logic [GROUPS:1] group_ok;
  logic [GROUPS:1] group_ok_r = '1;
  logic [GROUPS:1] group_ok_back_r = '1;

  assign group_ok[G_CHAIN_HIST] = &chain_hist_ok;
  assign group_ok[G_HIST] = hist_angle_ok;
  assign group_ok[G_RANGE] = hist_range_ok && adv_range_ok && batch_range_ok &&
      (&block_hist_range_ok) && (&block_batch_range_ok);
  assign group_ok[G_ADV] = hist_track_ok && adv_ok && adv_last_ok && adv_pair_ok &&
      batch_sum_ok && batch_pairs_ok && batch_log2_ok && close_once_ok;
  assign group_ok[G_CHAIN_ADV] = (&chain_adv_ok) && (&chain_sum_ok) && (&chain_log2_ok) &&
      (&chain_pairs_ok);
  assign group_ok[G_SEEN] = &adv_seen_ok;
  assign group_ok[G_OUT] = hist_quad_ok && last_quad_ok && (&quad_one_step_ok) &&
      (&quad_rule_ok) && (&step_rule_ok) && (&angle_rule_ok) && (&tilt_ok);

  always_ff @(posedge i_clk) begin
    group_ok_r <= group_ok;
    group_ok_back_r <= group_ok_r;
  end

  // The checks below sample a cycle late, so the assumption takes the other
  // groups two cycles back. A clocked assumption on group_ok_r would reach
  // the cycle that the checks sample and let two groups prove each other.
  always_comb begin
    for (int g = 1; g <= GROUPS; g++) begin
      if (!checked(g)) assume (group_ok_back_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checked(G_CHAIN_HIST)) begin
      f_chain_hist : assert (&chain_hist_ok);
    end
    if (checked(G_HIST)) begin
      f_hist_angle : assert (hist_angle_ok);
    end
    if (checked(G_RANGE)) begin
      f_hist_range : assert (hist_range_ok);
      f_adv_range : assert (adv_range_ok);
      f_batch_range : assert (batch_range_ok);
      f_block_hist_range : assert (&block_hist_range_ok);
      f_block_batch_range : assert (&block_batch_range_ok);
    end
    if (checked(G_ADV)) begin
      f_hist_track : assert (hist_track_ok);
      f_adv : assert (adv_ok);
      f_adv_last : assert (adv_last_ok);
      f_adv_pair : assert (adv_pair_ok);
      f_batch_sum : assert (batch_sum_ok);
      f_batch_pairs : assert (batch_pairs_ok);
      f_batch_log2 : assert (batch_log2_ok);
      f_close_once : assert (close_once_ok);
    end
    if (checked(G_CHAIN_ADV)) begin
      f_chain_adv : assert (&chain_adv_ok);
      f_chain_sum : assert (&chain_sum_ok);
      f_chain_log2 : assert (&chain_log2_ok);
      f_chain_pairs : assert (&chain_pairs_ok);
    end
    if (checked(G_SEEN)) begin
      f_adv_seen : assert (&adv_seen_ok);
    end
    if (checked(G_OUT)) begin
      f_hist_quad : assert (hist_quad_ok);
      f_last_quad : assert (last_quad_ok);
      f_quad_one_step : assert (&quad_one_step_ok);
      f_quad_rule : assert (&quad_rule_ok);
      f_step_rule : assert (&step_rule_ok);
      f_angle_rule : assert (&angle_rule_ok);
      f_tilt : assert (&tilt_ok);
    end
  end

endmodule
