// Formal harness of mrd_unwrap_chain: the count of every block against the
// unwrap rule, and at most one step per block along the chain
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

  // Reference of the unwrap rule, one block after the other in symbol order
  logic signed [ANGLE_W-1:0] ref_phi_r;
  logic signed [ANGLE_W-1:0] ref_theta_r;
  logic [1:0] ref_quad_r;
  logic signed [BPW:0][ANGLE_W-1:0] ref_phi;
  logic signed [BPW:0][ANGLE_W-1:0] ref_theta;
  logic [BPW:0][1:0] ref_quad;
  logic signed [BPW-1:0][1:0] ref_step;
  logic [BPW-1:0] est;

  always_comb begin
    ref_phi[0]   = i_restart ? '0 : ref_phi_r;
    ref_theta[0] = i_restart ? '0 : ref_theta_r;
    ref_quad[0]  = i_restart ? '0 : ref_quad_r;
    for (int b = 0; b < BPW; b++) begin
      int d2;
      est[b] = i_blk[b] && i_est_valid[b];
      // Packed elements are unsigned, so each angle is signed here
      d2 = 2 * (int'($signed(ref_phi[b])) - int'($signed(i_phi[b])))
          + int'($signed(ref_theta[b])) + int'($signed(i_theta[b]));
      if (!est[b]) ref_step[b] = 2'sd0;
      else if (d2 > ANGLE_QUARTER) ref_step[b] = 2'sd1;
      else if (d2 < -ANGLE_QUARTER) ref_step[b] = -2'sd1;
      else ref_step[b] = 2'sd0;
      ref_quad[b+1]  = ref_quad[b] + ref_step[b];
      ref_phi[b+1]   = est[b] ? i_phi[b] : ref_phi[b];
      ref_theta[b+1] = est[b] ? i_theta[b] : ref_theta[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_phi_r   <= '0;
      ref_theta_r <= '0;
      ref_quad_r  <= '0;
    end else begin
      ref_phi_r   <= ref_phi[BPW];
      ref_theta_r <= ref_theta[BPW];
      ref_quad_r  <= ref_quad[BPW];
    end
  end

  // Reference steps two cycles on, counts three cycles on
  logic signed [1:0][BPW-1:0][1:0] ref_step_r;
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
      ref_step_r <= {ref_step_r[0], ref_step};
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
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_check
    always_ff @(posedge i_clk) begin
      if (past_valid_r && i_rst_n) begin
        f_quad_one_step : assert (!blk_r[2][b] || (quad[b] - prev_quad[b]) != 2'd2);
        f_quad_hold : assert (!blk_r[2][b] || est_r[2][b] || quad[b] == prev_quad[b]);
        f_quad_rule : assert (!blk_r[2][b] || quad[b] == ref_quad_d_r[2][b]);
        f_step_rule : assert (step[b] == ref_step_r[1][b]);
        f_angle_rule :
        assert (!i_blk[b] || (phi[b] == ref_phi[b+1] && theta[b] == ref_theta[b+1]));
      end
    end
  end

endmodule
