// Quadrant chain of one polarization. Each block compares the lead of the
// previous estimate with the lag of its own, steps the quadrant count by at
// most one and becomes the new history. At 128 block 1 takes block 0 as its
// history, which is only a select in front of the subtract, and the count of
// both blocks is a two-bit add two stages later.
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
  localparam logic signed [D2_W-1:0] STEP_LIMIT = D2_W'(ANGLE_QUARTER);

  // Arrival: history select per block
  logic signed [ANGLE_W-1:0] hist_phi_r;
  logic signed [ANGLE_W-1:0] hist_theta_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] blk_phi_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] blk_theta_r;
  logic signed [BPW:0][ANGLE_W-1:0] prev_phi;
  logic signed [BPW:0][ANGLE_W-1:0] prev_theta;
  logic [BPW-1:0] est;
  logic signed [BPW-1:0][DIFF_W-1:0] phi_diff_nxt;
  logic signed [BPW-1:0][DIFF_W-1:0] theta_sum_nxt;

  // prev_*[b] is the history seen by block b, prev_*[BPW] the one left behind
  assign prev_phi[0]   = i_restart ? '0 : hist_phi_r;
  assign prev_theta[0] = i_restart ? '0 : hist_theta_r;

  for (genvar b = 0; b < BPW; b++) begin : g_arrive
    assign est[b] = i_blk[b] && i_est_valid[b];
    assign prev_phi[b+1] = est[b] ? i_phi[b] : prev_phi[b];
    assign prev_theta[b+1] = est[b] ? i_theta[b] : prev_theta[b];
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
  logic restart_e1_r;
  logic signed [BPW-1:0][1:0] step_nxt;

  always_ff @(posedge i_clk) begin
    phi_diff_r  <= phi_diff_nxt;
    theta_sum_r <= theta_sum_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_e1_r <= '0;
      blk_e1_r <= '0;
      restart_e1_r <= 1'b0;
    end else begin
      est_e1_r <= est;
      blk_e1_r <= i_blk;
      restart_e1_r <= i_restart;
    end
  end

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      logic signed [D2_W-1:0] d2;
      d2 = D2_W'($signed({phi_diff_r[b], 1'b0})) + D2_W'($signed(theta_sum_r[b]));
      if (!est_e1_r[b]) begin
        step_nxt[b] = 2'sd0;
      end else if (d2 > STEP_LIMIT) begin
        step_nxt[b] = 2'sd1;
      end else if (d2 < -STEP_LIMIT) begin
        step_nxt[b] = -2'sd1;
      end else begin
        step_nxt[b] = 2'sd0;
      end
    end
  end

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
  for (genvar b = 0; b < BPW; b++) begin : g_sva
    a_step_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[b] != 2'b10)
    else $error("mrd_unwrap_chain: step of block %0d out of range", b);

    a_quad_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_quad[b+1] - run_quad[b]) != 2'd2)
    else $error("mrd_unwrap_chain: count of block %0d moved by more than one", b);

    a_step_needs_estimate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !est[b] |-> ##2 step_r[b] == 2'sd0)
    else $error("mrd_unwrap_chain: block %0d stepped without an estimate", b);
  end

  a_quad_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart_e2_r && (blk_e2_r == '0) |-> (run_quad[BPW] == hist_quad_r))
  else $error("mrd_unwrap_chain: count moved between blocks");

  // Lead/lag rule with wide arithmetic, as the step of each block should be
  logic signed [BPW-1:0][1:0] sva_step;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      int d2;
      d2 = 2 * (int'($signed(prev_phi[b])) - int'($signed(i_phi[b]))) +
          int'($signed(prev_theta[b])) + int'($signed(i_theta[b]));
      if (!est[b]) sva_step[b] = 2'sd0;
      else if (d2 > ANGLE_QUARTER) sva_step[b] = 2'sd1;
      else if (d2 < -ANGLE_QUARTER) sva_step[b] = -2'sd1;
      else sva_step[b] = 2'sd0;
    end
  end

  // Count of each block against the count before it, as seen on o_quad
  // verilog_format: off
  for (genvar b = 0; b < BPW; b++) begin : g_sva_block
    a_step_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        est[b] |-> ##2 (step_r[b] == $past(sva_step[b], 2)))
    else $error("mrd_unwrap_chain: step of block %0d breaks the lead/lag rule", b);

    a_quad_block_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[b] |=> ((quad_r[b] - $past(run_quad[b])) != 2'd2))
    else $error("mrd_unwrap_chain: o_quad of block %0d moved by more than one", b);

    a_quad_invalid_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[b] && !$past(est_e1_r[b]) |=> (quad_r[b] == $past(run_quad[b])))
    else $error("mrd_unwrap_chain: o_quad of block %0d moved without an estimate", b);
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

  if (BPW > 1) begin : g_cover_pair
    c_two_steps :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (step_r[0] != 2'sd0) && (step_r[BPW-1] != 2'sd0));
  end

endmodule
