// Formal harness of mrd_unwrap_chain: the angle and count of every block
// against the unwrap rule with the mean step, and at most one step per block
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
    input logic signed [BPW-1:0][ANGLE_W-1:0] i_theta
);

  logic signed [BPW-1:0][ANGLE_W-1:0] phi;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta;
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
      .o_phi      (phi),
      .o_theta    (theta),
      .o_quad     (quad)
  );

  // The chain keeps its steps inside
  assign step = u_dut.step_r;

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Reference of the unwrap rule, one block after the other in symbol order,
  // with the mean step sum and the steps of the last ten blocks (newest first)
  localparam int unsigned STEP_W = ANGLE_W + 1;
  localparam int unsigned SUM_W = 26;
  localparam int unsigned LINE = 10;

  function automatic int mean_of(int sum);
    int mean;
    mean = (sum + 256) >>> 9;
    if (mean > ANGLE_EIGHTH - 1) mean = ANGLE_EIGHTH - 1;
    if (mean < -ANGLE_EIGHTH) mean = -ANGLE_EIGHTH;
    return mean;
  endfunction

  logic signed [ANGLE_W-1:0] ref_phi_r;
  logic signed [ANGLE_W-1:0] ref_theta_r;
  logic [1:0] ref_quad_r;
  logic signed [SUM_W-1:0] ref_sum_r;
  logic signed [SUM_W-1:0] ref_before_r;
  logic [LINE-1:0] ref_held_valid_r;
  logic signed [LINE-1:0][STEP_W-1:0] ref_held_step_r;
  logic signed [BPW:0][ANGLE_W-1:0] ref_phi;
  logic signed [BPW:0][ANGLE_W-1:0] ref_theta;
  logic [BPW:0][1:0] ref_quad;
  logic signed [BPW:0][SUM_W-1:0] ref_sum;
  logic signed [BPW:0][SUM_W-1:0] ref_before;
  logic [BPW:0][LINE-1:0] ref_held_valid;
  logic signed [BPW:0][LINE-1:0][STEP_W-1:0] ref_held_step;
  logic signed [BPW-1:0][1:0] ref_step;
  logic signed [BPW-1:0][ANGLE_W-1:0] ref_mean;
  logic [BPW-1:0] est;

  always_comb begin
    ref_phi[0] = i_restart ? '0 : ref_phi_r;
    ref_theta[0] = i_restart ? '0 : ref_theta_r;
    ref_quad[0] = i_restart ? '0 : ref_quad_r;
    ref_sum[0] = i_restart ? '0 : ref_sum_r;
    ref_before[0] = i_restart ? '0 : ref_before_r;
    ref_held_valid[0] = i_restart ? '0 : ref_held_valid_r;
    ref_held_step[0] = ref_held_step_r;
    for (int b = 0; b < BPW; b++) begin
      int d2, carried, mean, block_step, sum;
      est[b] = i_blk[b] && i_est_valid[b];
      // Packed elements are unsigned, so each value is signed here
      mean = mean_of(int'($signed(ref_before[b])));
      sum = int'($signed(ref_sum[b]));
      ref_mean[b] = ANGLE_W'(mean);
      ref_step[b] = 2'sd0;
      block_step = 0;
      ref_phi[b+1] = ref_phi[b];
      ref_theta[b+1] = ref_theta[b];
      if (est[b]) begin
        d2 = 2 * (int'($signed(ref_phi[b])) - int'($signed(i_phi[b])))
            + int'($signed(ref_theta[b])) + int'($signed(i_theta[b]));
        if (d2 > ANGLE_QUARTER) ref_step[b] = 2'sd1;
        else if (d2 < -ANGLE_QUARTER) ref_step[b] = -2'sd1;
        block_step = int'($signed(i_phi[b])) - int'($signed(ref_phi[b]))
            + ANGLE_QUARTER * int'($signed(ref_step[b]));
        ref_phi[b+1] = i_phi[b];
        ref_theta[b+1] = i_theta[b];
      end else if (i_blk[b]) begin
        carried = int'($signed(ref_phi[b])) + mean;
        if (carried >= ANGLE_EIGHTH) ref_step[b] = 2'sd1;
        else if (carried < -ANGLE_EIGHTH) ref_step[b] = -2'sd1;
        ref_phi[b+1] = ANGLE_W'(carried - ANGLE_QUARTER * int'($signed(ref_step[b])));
      end
      ref_quad[b+1] = ref_quad[b] + ref_step[b];
      ref_sum[b+1] = ref_sum[b];
      ref_before[b+1] = ref_before[b];
      ref_held_valid[b+1] = ref_held_valid[b];
      ref_held_step[b+1] = ref_held_step[b];
      if (i_blk[b]) begin
        if (ref_held_valid[b][7])
          sum = sum + int'($signed(ref_held_step[b][7])) - (sum >>> 9);
        ref_before[b+1] = ref_sum[b];
        ref_sum[b+1] = SUM_W'(sum);
        ref_held_valid[b+1] = {ref_held_valid[b][LINE-2:0], est[b]};
        ref_held_step[b+1] = {ref_held_step[b][LINE-2:0], STEP_W'(block_step)};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_phi_r <= '0;
      ref_theta_r <= '0;
      ref_quad_r <= '0;
      ref_sum_r <= '0;
      ref_before_r <= '0;
      ref_held_valid_r <= '0;
    end else begin
      ref_phi_r <= ref_phi[BPW];
      ref_theta_r <= ref_theta[BPW];
      ref_quad_r <= ref_quad[BPW];
      ref_sum_r <= ref_sum[BPW];
      ref_before_r <= ref_before[BPW];
      ref_held_valid_r <= ref_held_valid[BPW];
    end
    ref_held_step_r <= ref_held_step[BPW];
  end

  // Reference steps two and three cycles on, counts three cycles on
  logic signed [2:0][BPW-1:0][1:0] ref_step_r;
  logic [2:0][BPW-1:0][1:0] ref_quad_d_r;
  logic [2:0][BPW-1:0] blk_r;
  logic [2:0][BPW-1:0] est_r;
  logic [2:0] restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_step_r <= '0;
      blk_r <= '0;
      est_r <= '0;
      restart_r <= '0;
    end else begin
      ref_step_r <= {ref_step_r[1:0], ref_step};
      blk_r <= {blk_r[1:0], i_blk};
      est_r <= {est_r[1:0], est};
      restart_r <= {restart_r[1:0], i_restart};
    end
    ref_quad_d_r <= {ref_quad_d_r[1:0], ref_quad[BPW:1]};
  end

  // Reference count one, two and three cycles back
  logic [2:0][1:0] ref_quad_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ref_quad_back_r <= '0;
    else ref_quad_back_r <= {ref_quad_back_r[1:0], ref_quad_r};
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

  // Held state of the chain, which lets the induction close in a few steps
  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      f_hist_angle : assert (u_dut.hist_phi_r == ref_phi_r && u_dut.hist_theta_r == ref_theta_r);
      f_hist_quad : assert (u_dut.hist_quad_r == ref_quad_back_r[1]);
      f_last_quad : assert (last_quad_r == ref_quad_back_r[2]);
      f_sum : assert (u_dut.u_mean.sum_last_r == ref_sum_r && u_dut.u_mean.sum_before_r == ref_before_r);
      f_sum_mean : assert (u_dut.u_mean.mean_before_r == ANGLE_W'(mean_of(int'(ref_before_r))));
    end
  end

  if (BPW > 1) begin : g_check_pair
    always_ff @(posedge i_clk) begin
      if (past_valid_r && i_rst_n) begin
        f_sum_mean_last : assert (u_dut.u_mean.g_second.mean_last_r == ANGLE_W'(mean_of(int'(ref_sum_r))));
      end
    end
  end

  // The chain holds a step once its block is one cycle past arrival, so its
  // newest held step is that many blocks behind the reference
  logic [1:0] fresh;

  always_comb begin
    fresh = '0;
    for (int b = 0; b < BPW; b++) fresh = fresh + 2'(u_dut.blk_e1_r[b]);
  end

  for (genvar i = 0; i < 8; i++) begin : g_check_held
    always_ff @(posedge i_clk) begin
      if (past_valid_r && i_rst_n) begin
        f_held_valid : assert (u_dut.u_mean.held_valid_r[i] == ref_held_valid_r[i+fresh]);
        f_held_step :
        assert (!ref_held_valid_r[i+fresh] || u_dut.u_mean.held_step_r[i] == ref_held_step_r[i+fresh]);
      end
    end
  end

  // Mean that the chain gives each block
  logic signed [BPW-1:0][ANGLE_W-1:0] dut_mean;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      if (i_restart) dut_mean[b] = '0;
      else if (b > 0 && i_blk[0]) dut_mean[b] = u_dut.mean[BPW-1];
      else dut_mean[b] = u_dut.mean[0];
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_check
    always_ff @(posedge i_clk) begin
      if (past_valid_r && i_rst_n) begin
        f_quad_one_step : assert (!blk_r[2][b] || (quad[b] - prev_quad[b]) != 2'd2);
        f_quad_wrap :
        assert (!blk_r[2][b] || est_r[2][b] || quad[b] == prev_quad[b] + ref_step_r[2][b]);
        f_quad_rule : assert (!blk_r[2][b] || quad[b] == ref_quad_d_r[2][b]);
        f_step_rule : assert (step[b] == ref_step_r[1][b]);
        f_angle_rule :
        assert (!i_blk[b] || (phi[b] == ref_phi[b+1] && theta[b] == ref_theta[b+1]));
        f_mean_rule : assert (!i_blk[b] || dut_mean[b] == ref_mean[b]);
      end
    end
  end

endmodule
