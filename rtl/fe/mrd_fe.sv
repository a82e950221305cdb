// Front end of both polarizations: DC removal, IQ-skew correction and
// Gram-Schmidt IQ balance. Control fields act on the word entering with them,
// and the estimators run beside the datapath on decimated slots.
module mrd_fe
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  mrd_side_t                        i_side,
    input  logic        [ADC_W*PARALLEL-1:0] i_xi,
    input  logic        [ADC_W*PARALLEL-1:0] i_xq,
    input  logic        [ADC_W*PARALLEL-1:0] i_yi,
    input  logic        [ADC_W*PARALLEL-1:0] i_yq,
    input  mrd_fe_cfg_t                      i_cfg,
    output mrd_fe_sym_t [      PARALLEL-1:0] o_x,
    output mrd_fe_sym_t [      PARALLEL-1:0] o_y,
    output mrd_side_t                        o_side,
    output mrd_fe_est_t                      o_est_x,
    output mrd_fe_est_t                      o_est_y
);

  // FIR output keeps FE_FRAC bits below the output LSB and one bit of headroom
  localparam int unsigned Q_W = FE_W + FE_FRAC + 1;

  // Cycles from the input to the IQ stage (DC removal and skew filter)
  localparam int unsigned IQ_INPUT_STAGE = 4;

  logic valid_in;
  mrd_side_t side_r[LAT_FE];

  logic signed [FE_W-1:0] dc_xi[PARALLEL];
  logic signed [FE_W-1:0] dc_xq[PARALLEL];
  logic signed [FE_W-1:0] dc_yi[PARALLEL];
  logic signed [FE_W-1:0] dc_yq[PARALLEL];
  logic signed [FE_W-1:0] skew_xi[PARALLEL];
  logic signed [Q_W-1:0] skew_xq[PARALLEL];
  logic signed [FE_W-1:0] skew_yi[PARALLEL];
  logic signed [Q_W-1:0] skew_yq[PARALLEL];
  logic signed [FE_W-1:0] out_xi[PARALLEL];
  logic signed [FE_W-1:0] out_xq[PARALLEL];
  logic signed [FE_W-1:0] out_yi[PARALLEL];
  logic signed [FE_W-1:0] out_yq[PARALLEL];

  // Words presented during reset are dropped
  assign valid_in = i_side.valid && i_rst_n;

  // Sideband
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LAT_FE; s++) begin
        side_r[s] <= '0;
      end
    end else begin
      side_r[0] <= i_side;
      for (int s = 1; s < LAT_FE; s++) begin
        side_r[s] <= side_r[s-1];
      end
    end
  end

  assign o_side = side_r[LAT_FE-1];

  // DC removal
  mrd_fe_dc #(
      .PARALLEL(PARALLEL)
  ) u_dc_xi (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_in),
      .i_data  (i_xi),
      .i_en    (i_cfg.dc_en),
      .i_freeze(i_cfg.freeze),
      .i_shift (i_cfg.dc_shift),
      .o_data  (dc_xi),
      .o_dc    (o_est_x.dc_i)
  );

  mrd_fe_dc #(
      .PARALLEL(PARALLEL)
  ) u_dc_xq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_in),
      .i_data  (i_xq),
      .i_en    (i_cfg.dc_en),
      .i_freeze(i_cfg.freeze),
      .i_shift (i_cfg.dc_shift),
      .o_data  (dc_xq),
      .o_dc    (o_est_x.dc_q)
  );

  mrd_fe_dc #(
      .PARALLEL(PARALLEL)
  ) u_dc_yi (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_in),
      .i_data  (i_yi),
      .i_en    (i_cfg.dc_en),
      .i_freeze(i_cfg.freeze),
      .i_shift (i_cfg.dc_shift),
      .o_data  (dc_yi),
      .o_dc    (o_est_y.dc_i)
  );

  mrd_fe_dc #(
      .PARALLEL(PARALLEL)
  ) u_dc_yq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_in),
      .i_data  (i_yq),
      .i_en    (i_cfg.dc_en),
      .i_freeze(i_cfg.freeze),
      .i_shift (i_cfg.dc_shift),
      .o_data  (dc_yq),
      .o_dc    (o_est_y.dc_q)
  );

  // IQ skew
  mrd_fe_skew #(
      .PARALLEL(PARALLEL),
      .Q_W     (Q_W)
  ) u_skew_x (
      .i_clk (i_clk),
      .i_en  (i_cfg.skew_en),
      .i_code(i_cfg.skew_x),
      .i_i   (dc_xi),
      .i_q   (dc_xq),
      .o_i   (skew_xi),
      .o_q   (skew_xq)
  );

  mrd_fe_skew #(
      .PARALLEL(PARALLEL),
      .Q_W     (Q_W)
  ) u_skew_y (
      .i_clk (i_clk),
      .i_en  (i_cfg.skew_en),
      .i_code(i_cfg.skew_y),
      .i_i   (dc_yi),
      .i_q   (dc_yq),
      .o_i   (skew_yi),
      .o_q   (skew_yq)
  );

  // IQ balance
  mrd_fe_iq #(
      .PARALLEL   (PARALLEL),
      .Q_W        (Q_W),
      .INPUT_STAGE(IQ_INPUT_STAGE)
  ) u_iq_x (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_cfg.iq_en),
      .i_freeze   (i_cfg.freeze),
      .i_shift    (i_cfg.iq_shift),
      .i_out_valid(o_side.valid),
      .i_i        (skew_xi),
      .i_q        (skew_xq),
      .o_i        (out_xi),
      .o_q        (out_xq),
      .o_gain     (o_est_x.gain),
      .o_ortho    (o_est_x.ortho)
  );

  mrd_fe_iq #(
      .PARALLEL   (PARALLEL),
      .Q_W        (Q_W),
      .INPUT_STAGE(IQ_INPUT_STAGE)
  ) u_iq_y (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_cfg.iq_en),
      .i_freeze   (i_cfg.freeze),
      .i_shift    (i_cfg.iq_shift),
      .i_out_valid(o_side.valid),
      .i_i        (skew_yi),
      .i_q        (skew_yq),
      .o_i        (out_yi),
      .o_q        (out_yq),
      .o_gain     (o_est_y.gain),
      .o_ortho    (o_est_y.ortho)
  );

  // Output packing
  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      o_x[k].re = out_xi[k];
      o_x[k].im = out_xq[k];
      o_y[k].re = out_yi[k];
      o_y[k].im = out_yq[k];
    end
  end

  // Checks
  a_side_delay :
  assert property (@(posedge i_clk) i_rst_n [* LAT_FE] ##1 1'b1 |-> (o_side == $past(
      i_side, LAT_FE
  )));

  a_side_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_side == '0));

  a_known_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid |-> !$isunknown(
      o_x
  ) && !$isunknown(
      o_y
  ));

  a_known_estimates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_est_x
  ) && !$isunknown(
      o_est_y
  ));

endmodule
