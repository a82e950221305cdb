// Quadrant chain of one polarization. Each block with an estimate compares
// the lead of the held estimate with the lag of its own, steps the quadrant
// count by at most one and becomes the new history. A block without one
// carries the held angle forward by the mean step and steps the count by the
// wrap. Angles are settled at arrival, the counts two cycles later from
// registered steps.
module mrd_unwrap_chain
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Restart, in the cycle of the first estimates it clears
    input  logic                               i_restart,
    input  logic        [BPW-1:0]              i_blk,
    input  logic        [BPW-1:0]              i_est_valid,
    input  logic signed [BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [BPW-1:0][ANGLE_W-1:0] i_theta,
    // Angle and spread of the block at the angle stage, combinational
    output logic signed [BPW-1:0][ANGLE_W-1:0] o_phi,
    output logic signed [BPW-1:0][ANGLE_W-1:0] o_theta,
    // Count per block, three cycles after the estimates, held for the block
    output logic        [BPW-1:0][        1:0] o_quad
);

  localparam int unsigned DIFF_W = ANGLE_W + 1;
  localparam int unsigned D2_W = ANGLE_W + 3;
  localparam int unsigned STEP_W = ANGLE_W + 1;
  localparam logic signed [D2_W-1:0] STEP_LIMIT = D2_W'(ANGLE_QUARTER);

  if (BPW > 2) begin : g_bpw_check
    $error("mrd_unwrap_chain: at most two blocks per word");
  end

  localparam int unsigned EIGHTH_LOG2 = $clog2(ANGLE_EIGHTH);
  localparam int unsigned QUARTER_LOG2 = $clog2(ANGLE_QUARTER);

  // Wrap of an angle carried forward by the mean step, from the top bits of
  // the sum, and the angle after it
  function automatic logic signed [1:0] carry_wrap(logic signed [ANGLE_W-EIGHTH_LOG2:0] top);
    if (top >= 1) return 2'sd1;
    if (top <= -2) return -2'sd1;
    return 2'sd0;
  endfunction

  function automatic logic signed [ANGLE_W-1:0] carry_angle(logic signed [ANGLE_W:0] sum);
    logic [ANGLE_W-QUARTER_LOG2-1:0] quarters;
    quarters = sum[ANGLE_W-1:QUARTER_LOG2] -
        (ANGLE_W - QUARTER_LOG2)'(carry_wrap(sum[ANGLE_W:EIGHTH_LOG2]));
    return {quarters, sum[QUARTER_LOG2-1:0]};
  endfunction

  // Arrival: history select per block
  logic signed [ANGLE_W-1:0] hist_phi_r;
  logic signed [ANGLE_W-1:0] hist_theta_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] blk_phi_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] blk_theta_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] mean;
  logic signed [BPW:0][ANGLE_W-1:0] prev_phi;
  logic signed [BPW:0][ANGLE_W-1:0] prev_theta;
  logic [BPW-1:0] est;
  logic signed [BPW-1:0][DIFF_W-1:0] phi_diff_nxt;
  logic signed [BPW-1:0][DIFF_W-1:0] theta_sum_nxt;
  logic signed [BPW-1:0][1:0] wrap_nxt;

  // prev_*[b] is the history seen by block b, prev_*[BPW] the one left behind
  assign prev_phi[0]   = i_restart ? '0 : hist_phi_r;
  assign prev_theta[0] = i_restart ? '0 : hist_theta_r;

  // Carried angles. Every candidate is formed from registers, or at 128 from
  // the estimate of the first block, and the restart, the blocks and the
  // estimates only select among them at the end. A restart clears the
  // history and the mean, which leaves a zero angle and no wrap.
  for (genvar b = 0; b < BPW; b++) begin : g_arrive
    logic signed [ANGLE_W-1:0] carried_phi;
    logic signed [1:0] carried_wrap;

    if (b == 0) begin : g_first
      logic signed [ANGLE_W:0] sum;
      // Packed elements are unsigned, so each is signed here
      assign sum = (ANGLE_W + 1)'(hist_phi_r) + (ANGLE_W + 1)'($signed(mean[0]));
      assign carried_phi = i_restart ? '0 : carry_angle(sum);
      assign carried_wrap = i_restart ? '0 : carry_wrap(sum[ANGLE_W:EIGHTH_LOG2]);
    end else begin : g_second
      logic signed [ANGLE_W:0] first_sum;
      logic signed [ANGLE_W-1:0] first_phi;
      logic signed [ANGLE_W:0] held_sum;
      logic signed [ANGLE_W:0] est_sum;
      logic signed [ANGLE_W:0] restart_sum;
      logic signed [ANGLE_W-1:0] held_phi;
      logic signed [1:0] held_wrap;
      logic signed [ANGLE_W-1:0] est_phi;
      logic signed [1:0] est_wrap;

      // History carried through the first block, then through this one
      assign first_sum = (ANGLE_W + 1)'(hist_phi_r) + (ANGLE_W + 1)'($signed(mean[0]));
      assign first_phi = carry_angle(first_sum);
      assign held_sum = (ANGLE_W + 1)'(first_phi) + (ANGLE_W + 1)'($signed(mean[1]));
      assign held_phi = i_restart ? '0 : i_blk[0] ? carry_angle(held_sum) : first_phi;
      assign held_wrap = i_restart ? '0 : i_blk[0] ? carry_wrap(
          held_sum[ANGLE_W:EIGHTH_LOG2]
      ) : carry_wrap(
          first_sum[ANGLE_W:EIGHTH_LOG2]
      );

      // Estimate of the first block carried through this one
      assign est_sum = (ANGLE_W + 1)'($signed(i_phi[0])) + (ANGLE_W + 1)'($signed(mean[1]));
      assign restart_sum = (ANGLE_W + 1)'($signed(i_phi[0]));
      assign est_phi = i_restart ? carry_angle(restart_sum) : carry_angle(est_sum);
      assign est_wrap = i_restart ? carry_wrap(
          restart_sum[ANGLE_W:EIGHTH_LOG2]
      ) : carry_wrap(
          est_sum[ANGLE_W:EIGHTH_LOG2]
      );

      assign carried_phi = est[0] ? est_phi : held_phi;
      assign carried_wrap = est[0] ? est_wrap : held_wrap;
    end

    assign est[b] = i_blk[b] && i_est_valid[b];
    assign prev_phi[b+1] = est[b] ? i_phi[b] : i_blk[b] ? carried_phi : prev_phi[b];
    assign prev_theta[b+1] = est[b] ? i_theta[b] : prev_theta[b];
    assign wrap_nxt[b] = (i_blk[b] && !est[b]) ? carried_wrap : 2'sd0;
    assign phi_diff_nxt[b] = DIFF_W'($signed(prev_phi[b])) - DIFF_W'($signed(i_phi[b]));
    assign theta_sum_nxt[b] = DIFF_W'($signed(prev_theta[b])) + DIFF_W'($signed(i_theta[b]));
    assign o_phi[b] = i_blk[b] ? prev_phi[b+1] : blk_phi_r[b];
    assign o_theta[b] = i_blk[b] ? prev_theta[b+1] : blk_theta_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_phi_r <= '0;
      hist_theta_r <= '0;
      blk_phi_r <= '0;
      blk_theta_r <= '0;
    end else begin
      hist_phi_r <= prev_phi[BPW];
      hist_theta_r <= prev_theta[BPW];
      blk_phi_r <= o_phi;
      blk_theta_r <= o_theta;
    end
  end

  // Lead/lag difference
  logic signed [BPW-1:0][DIFF_W-1:0] phi_diff_r;
  logic signed [BPW-1:0][DIFF_W-1:0] theta_sum_r;
  logic [BPW-1:0] est_e1_r;
  logic [BPW-1:0] blk_e1_r;
  logic signed [BPW-1:0][1:0] wrap_r;
  logic restart_e1_r;
  logic signed [BPW-1:0][1:0] lead_nxt;
  logic signed [BPW-1:0][1:0] step_nxt;
  logic signed [BPW-1:0][STEP_W-1:0] block_step;

  always_ff @(posedge i_clk) begin
    phi_diff_r  <= phi_diff_nxt;
    theta_sum_r <= theta_sum_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_e1_r <= '0;
      blk_e1_r <= '0;
      wrap_r <= '0;
      restart_e1_r <= 1'b0;
    end else begin
      est_e1_r <= est;
      blk_e1_r <= i_blk;
      wrap_r <= wrap_nxt;
      restart_e1_r <= i_restart;
    end
  end

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      logic signed [D2_W-1:0] d2;
      d2 = D2_W'($signed({phi_diff_r[b], 1'b0})) + D2_W'($signed(theta_sum_r[b]));
      if (!est_e1_r[b]) begin
        lead_nxt[b] = 2'sd0;
      end else if (d2 > STEP_LIMIT) begin
        lead_nxt[b] = 2'sd1;
      end else if (d2 < -STEP_LIMIT) begin
        lead_nxt[b] = -2'sd1;
      end else begin
        lead_nxt[b] = 2'sd0;
      end
      step_nxt[b] = est_e1_r[b] ? lead_nxt[b] : wrap_r[b];
      block_step[b] = STEP_W'($signed({lead_nxt[b], QUARTER_LOG2'(0)})) -
          STEP_W'($signed(phi_diff_r[b]));
    end
  end

  // Mean step for blocks without an estimate
  mrd_unwrap_mean #(
      .PARALLEL(PARALLEL)
  ) u_mean (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_restart),
      .i_blk       (i_blk),
      .i_step_blk  (blk_e1_r),
      .i_step_valid(est_e1_r),
      .i_step      (block_step),
      .o_mean      (mean)
  );

  // Quadrant count
  logic signed [BPW-1:0][1:0] step_r;
  logic [BPW-1:0] blk_e2_r;
  logic restart_e2_r;
  logic [1:0] hist_quad_r;
  logic [BPW:0][1:0] run_quad;
  logic [BPW-1:0][1:0] quad_r;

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

  // The restart reaches the count two cycles after the angle history, which
  // is exactly when the steps of the blocks that saw the cleared history
  // arrive here.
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
  // Unwrap rule with wide arithmetic, block after block from the held history
  int sva_phi[BPW+1];
  int sva_theta[BPW+1];
  logic signed [BPW-1:0][1:0] sva_step;
  logic signed [BPW-1:0][1:0] sva_wrap;

  // Mean seen by each block
  int sva_mean[BPW];

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      if (i_restart) sva_mean[b] = 0;
      else if (b > 0 && i_blk[0]) sva_mean[b] = int'($signed(mean[BPW-1]));
      else sva_mean[b] = int'($signed(mean[0]));
    end
  end

  always_comb begin
    sva_phi[0]   = i_restart ? 0 : int'(hist_phi_r);
    sva_theta[0] = i_restart ? 0 : int'(hist_theta_r);
    for (int b = 0; b < BPW; b++) begin
      int d2;
      int carried;
      d2 = 0;
      carried = 0;
      sva_phi[b+1] = sva_phi[b];
      sva_theta[b+1] = sva_theta[b];
      sva_step[b] = 2'sd0;
      sva_wrap[b] = 2'sd0;
      if (est[b]) begin
        d2 = 2 * (sva_phi[b] - int'($signed(i_phi[b]))) + sva_theta[b] + int'($signed(i_theta[b]));
        if (d2 > ANGLE_QUARTER) sva_step[b] = 2'sd1;
        else if (d2 < -ANGLE_QUARTER) sva_step[b] = -2'sd1;
        sva_phi[b+1]   = int'($signed(i_phi[b]));
        sva_theta[b+1] = int'($signed(i_theta[b]));
      end else if (i_blk[b]) begin
        carried = sva_phi[b] + sva_mean[b];
        if (carried >= ANGLE_EIGHTH) sva_wrap[b] = 2'sd1;
        else if (carried < -ANGLE_EIGHTH) sva_wrap[b] = -2'sd1;
        sva_step[b]  = sva_wrap[b];
        sva_phi[b+1] = carried - ANGLE_QUARTER * int'($signed(sva_wrap[b]));
      end
    end
  end

  a_quad_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart_e2_r && (blk_e2_r == '0) |-> (run_quad[BPW] == hist_quad_r))
  else $error("mrd_unwrap_chain: count moved between blocks");

  // verilog_format: off
  for (genvar b = 0; b < BPW; b++) begin : g_sva
    a_step_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[b] != 2'b10)
    else $error("mrd_unwrap_chain: step of block %0d out of range", b);

    a_quad_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_quad[b+1] - run_quad[b]) != 2'd2)
    else $error("mrd_unwrap_chain: count of block %0d moved by more than one", b);

    a_angle_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] |-> (int'($signed(o_phi[b])) == sva_phi[b+1]) &&
        (int'($signed(o_theta[b])) == sva_theta[b+1]))
    else $error("mrd_unwrap_chain: angle of block %0d breaks the unwrap rule", b);

    a_step_needs_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_blk[b] |-> ##2 step_r[b] == 2'sd0)
    else $error("mrd_unwrap_chain: position %0d stepped without a block", b);

    a_step_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        est[b] |-> ##2 (step_r[b] == $past(sva_step[b], 2)))
    else $error("mrd_unwrap_chain: step of block %0d breaks the lead/lag rule", b);

    a_step_is_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] && !est[b] |-> ##2 (step_r[b] == $past(sva_wrap[b], 2)))
    else $error("mrd_unwrap_chain: block %0d without an estimate stepped by other than its wrap", b);

    a_quad_block_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[b] |=> ((quad_r[b] - $past(run_quad[b])) != 2'd2))
    else $error("mrd_unwrap_chain: o_quad of block %0d moved by more than one", b);

    a_quad_invalid_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[b] && !$past(est_e1_r[b]) |=> (quad_r[b] == 2'($past(run_quad[b]) + $past(sva_wrap[b], 3))))
    else $error("mrd_unwrap_chain: o_quad of block %0d without an estimate moved by other than its wrap", b);
  end
  // verilog_format: on

  if (BPW > 1) begin : g_sva_pair
    a_quad_pair_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[1] && blk_e2_r[0] |=> ((quad_r[1] - quad_r[0]) != 2'd2))
    else $error("mrd_unwrap_chain: the two blocks of a word are more than one step apart");
  end
`endif

  // Cover points
  c_step_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == 2'sd1);

  c_step_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == -2'sd1);

  c_carry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk[0] && !est[0] && !i_restart && (mean[0] != '0));

  if (BPW > 1) begin : g_cover_pair
    c_two_steps :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (step_r[0] != 2'sd0) && (step_r[BPW-1] != 2'sd0));
  end

endmodule
