// Formal harness of mrd_unwrap_chain: history, advance, angle and count of
// every block against the unwrap, advance and prediction rules, and at most
// one step per block along the chain
module fv_mrd_unwrap_chain
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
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
  localparam int unsigned ADV_LOG2_MAX = 8;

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

  // Reference of the unwrap rule, one block after the other in symbol order
  function automatic wide_t wrap14(wide_t value);
    return REF_W'($signed(14'(value)));
  endfunction

  logic signed [ANGLE_W-1:0] ref_hist_r;
  logic signed [ANGLE_W-1:0] ref_track_r;
  logic [1:0] ref_quad_r;
  wide_t ref_adv_r;
  wide_t ref_sum_r;
  logic [3:0] ref_log2_r;
  logic [8:0] ref_pairs_r;
  logic signed [ANGLE_W-1:0] ref_last_r;
  logic ref_pair_r;
  logic signed [BPW:0][ANGLE_W-1:0] ref_hist;
  logic signed [BPW:0][ANGLE_W-1:0] ref_track;
  logic [BPW:0][1:0] ref_quad;
  wide_t [BPW:0] ref_adv;
  wide_t [BPW:0] ref_sum;
  logic [BPW:0][3:0] ref_log2;
  logic [BPW:0][8:0] ref_pairs;
  logic signed [BPW:0][ANGLE_W-1:0] ref_last;
  logic [BPW:0] ref_pair;
  logic signed [BPW-1:0][1:0] ref_step;
  logic signed [BPW-1:0][ANGLE_W-1:0] ref_angle;
  wide_t [BPW-1:0] ref_seen;
  logic [BPW-1:0] est;

  always_comb begin
    ref_hist[0]  = i_restart ? '0 : ref_hist_r;
    ref_track[0] = i_restart ? '0 : ref_track_r;
    ref_quad[0]  = i_restart ? '0 : ref_quad_r;
    // A restart leaves the advance, its batch, the last angle and the pair flag
    ref_adv[0]   = ref_adv_r;
    ref_sum[0]   = ref_sum_r;
    ref_log2[0]  = ref_log2_r;
    ref_pairs[0] = ref_pairs_r;
    ref_last[0]  = ref_last_r;
    ref_pair[0]  = ref_pair_r;
    for (int b = 0; b < BPW; b++) begin
      wide_t history, angle, prev_spread, spread, d2, ahead, next;
      wide_t advance, sum, seen;
      logic [3:0] log2, seen_log2;
      logic [8:0] pairs;
      logic pair;
      // Packed elements are unsigned, so each angle is signed here
      history = REF_W'($signed(ref_hist[b]));
      angle = REF_W'($signed(i_phi[b]));
      prev_spread = REF_W'($signed(ref_track[b]));
      spread = REF_W'($signed(i_track[b]));
      est[b] = i_blk[b] && i_est_valid[b];

      // Advance: new frequency, the block takes the advance, then its pair
      advance = ref_adv[b];
      sum = ref_sum[b];
      log2 = ref_log2[b];
      pairs = ref_pairs[b];
      pair = ref_pair[b];
      seen = advance;
      if (i_blk[b] && i_freq_new[b]) begin
        seen = wrap14(advance - ((REF_W'($signed(i_freq_step)) + 1) >>> 1));
        advance = wrap14(advance - REF_W'($signed(i_freq_step)));
        sum = '0;
        pairs = '0;
        pair = 1'b0;
        if (i_freq_far) log2 = '0;
      end
      seen_log2 = log2;
      ref_seen[b] = seen;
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

      d2 = 2 * (history - angle);
      if (spread != 0) d2 = d2 + prev_spread + spread;
      else if (seen_log2 >= 4'd2) d2 = d2 + 2 * seen;
      ahead = history + seen;
      if (est[b]) begin
        if (d2 > ANGLE_QUARTER) ref_step[b] = 2'sd1;
        else if (d2 < -ANGLE_QUARTER) ref_step[b] = -2'sd1;
        else ref_step[b] = 2'sd0;
        if (spread == 0) next = angle;
        else next = angle + ((d2 - 2 * ANGLE_QUARTER * REF_W'($signed(ref_step[b])) + 2) >>> 2);
        ref_angle[b] = i_phi[b];
      end else if (i_blk[b]) begin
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
      ref_hist[b+1]  = ANGLE_W'(next);
      ref_track[b+1] = i_blk[b] ? i_track[b] : ref_track[b];
      ref_quad[b+1]  = ref_quad[b] + ref_step[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_hist_r  <= '0;
      ref_track_r <= '0;
      ref_quad_r  <= '0;
      ref_adv_r   <= '0;
      ref_sum_r   <= '0;
      ref_log2_r  <= '0;
      ref_pairs_r <= '0;
      ref_last_r  <= '0;
      ref_pair_r  <= 1'b0;
    end else begin
      ref_hist_r  <= ref_hist[BPW];
      ref_track_r <= ref_track[BPW];
      ref_quad_r  <= ref_quad[BPW];
      ref_adv_r   <= ref_adv[BPW];
      ref_sum_r   <= ref_sum[BPW];
      ref_log2_r  <= ref_log2[BPW];
      ref_pairs_r <= ref_pairs[BPW];
      ref_last_r  <= ref_last[BPW];
      ref_pair_r  <= ref_pair[BPW];
    end
  end

  // Reference steps and angles two cycles on, counts three cycles on
  logic signed [1:0][BPW-1:0][1:0] ref_step_r;
  logic signed [1:0][BPW-1:0][ANGLE_W-1:0] ref_angle_r;
  logic [2:0][BPW-1:0][1:0] ref_quad_d_r;
  logic [2:0][BPW-1:0] blk_r;
  logic [2:0] restart_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_in_r;
  wide_t [BPW-1:0] ref_seen_r;

  always_ff @(posedge i_clk) begin
    theta_in_r  <= i_theta;
    ref_seen_r  <= ref_seen;
    if (!i_rst_n) begin
      ref_step_r <= '0;
      blk_r <= '0;
      restart_r <= '0;
    end else begin
      ref_step_r <= {ref_step_r[0], ref_step};
      blk_r <= {blk_r[1:0], i_blk};
      restart_r <= {restart_r[1:0], i_restart};
    end
    ref_angle_r  <= {ref_angle_r[0], ref_angle};
    ref_quad_d_r <= {ref_quad_d_r[1:0], ref_quad[BPW:1]};
  end

  // Reference history and count one and two cycles back
  logic signed [ANGLE_W-1:0] ref_hist_back_r;
  logic [2:0][1:0] ref_quad_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_hist_back_r <= '0;
      ref_quad_back_r <= '0;
    end else begin
      ref_hist_back_r <= ref_hist_r;
      ref_quad_back_r <= {ref_quad_back_r[1:0], ref_quad_r};
    end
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

  // Checks
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= started_r;

  // Held state of the chain, which lets the induction close in a few steps.
  // The history stays within a quarter turn, as the rule promises.
  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      f_hist_range :
      assert ($signed(ref_hist_r) >= -ANGLE_QUARTER && $signed(ref_hist_r) <= ANGLE_QUARTER);
      f_hist_angle : assert (u_dut.hist_r == ref_hist_back_r);
      f_hist_track : assert (u_dut.track_prev_r == ref_track_r);
      f_hist_quad : assert (u_dut.hist_quad_r == ref_quad_back_r[1]);
      f_adv_range :
      assert ($signed(ref_adv_r) >= -ANGLE_EIGHTH && $signed(ref_adv_r) < ANGLE_EIGHTH);
      f_adv : assert ($signed(u_dut.adv_state) == $signed(ref_adv_r));
      f_adv_last : assert (u_dut.last_phi_r == ref_last_r[ANGLE_W-3:0]);
      f_adv_pair : assert (u_dut.pair_r == ref_pair_r);
      f_batch_range :
      assert (ref_log2_r <= 4'(ADV_LOG2_MAX) && ref_pairs_r < (9'd1 << ref_log2_r) &&
          $signed(ref_sum_r) >= -ANGLE_EIGHTH * $signed({1'b0, ref_pairs_r}) &&
          $signed(ref_sum_r) <= (ANGLE_EIGHTH - 1) * $signed({1'b0, ref_pairs_r}));
      f_batch_sum : assert ($signed(u_dut.sum_in[0]) == $signed(ref_sum_r));
      f_batch_pairs : assert (u_dut.pairs_in[0] == ref_pairs_r[7:0]);
      f_batch_log2 : assert (u_dut.log2_in[0] == ref_log2_r);
      f_close_once : assert (!(u_dut.early_close_r && u_dut.close_last_r));
      f_last_quad : assert (last_quad_r == ref_quad_back_r[2]);
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_check
    always_ff @(posedge i_clk) begin
      if (past_valid_r && i_rst_n) begin
        // The advance each block takes, on its own. The mean of a close in
        // block 0 comes from registers that a reset clears, while the advance
        // of block 1 was formed before the reset, so the cycle after a reset
        // is left out. No block is in flight then.
        if ($past(i_rst_n)) begin
          f_adv_seen : assert ($signed(u_dut.adv_e1[b]) == $signed(ref_seen_r[b]));
        end
        f_quad_one_step : assert (!blk_r[2][b] || (quad[b] - prev_quad[b]) != 2'd2);
        f_quad_rule : assert (!blk_r[2][b] || quad[b] == ref_quad_d_r[2][b]);
        f_step_rule : assert (step[b] == ref_step_r[1][b]);
        f_angle_rule : assert (!blk_r[1][b] || phi[b] == ref_angle_r[1][b]);
        f_tilt : assert (!blk_r[0][b] || theta[b] == theta_in_r[b]);
      end
    end
  end

endmodule
