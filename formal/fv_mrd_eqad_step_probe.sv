// mrd_eqad_step with its column sums brought out, for fv_mrd_eqad_step.
// Read with the RTL, so the hierarchical names resolve.
module fv_mrd_eqad_step_probe
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter int unsigned POSITIONS = 32
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start,
    input  logic         [             4:0]              i_mu_shift,
    input  logic         [             3:0]              i_leak_shift,
    input  mrd_err_t     [   POSITIONS-1:0]              i_err_x,
    input  mrd_err_t     [   POSITIONS-1:0]              i_err_y,
    input  mrd_fe_sym_t  [   POSITIONS-1:0][EQ_TAPS-1:0] i_win_x,
    input  mrd_fe_sym_t  [   POSITIONS-1:0][EQ_TAPS-1:0] i_win_y,
    input  mrd_tap_acc_t [EQ_TAP_COUNT-1:0]              i_work,
    output logic                                         o_col_we,
    output logic         [             3:0]              o_col,
    output mrd_tap_acc_t [  EQ_FILTERS-1:0]              o_col_data,
    output logic                                         o_done,
    // Column sums, sign-extended
    output logic signed  [  EQ_FILTERS-1:0][       31:0] o_grad_re,
    output logic signed  [  EQ_FILTERS-1:0][       31:0] o_grad_im
);

  mrd_eqad_step #(
      .POSITIONS(POSITIONS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_mu_shift  (i_mu_shift),
      .i_leak_shift(i_leak_shift),
      .i_err_x     (i_err_x),
      .i_err_y     (i_err_y),
      .i_win_x     (i_win_x),
      .i_win_y     (i_win_y),
      .i_work      (i_work),
      .o_col_we    (o_col_we),
      .o_col       (o_col),
      .o_col_data  (o_col_data),
      .o_done      (o_done)
  );

  for (genvar f = 0; f < EQ_FILTERS; f++) begin : g_grad
    assign o_grad_re[f] = 32'(u_dut.grad_re_r[f]);
    assign o_grad_im[f] = 32'(u_dut.grad_im_r[f]);
  end

endmodule
