// EVM monitor of one polarization. Squared slicer errors are summed until the
// symbol count reaches 2^LOG2, and then the mean (the sum shifted down by
// LOG2, saturated to 24 bits) is published. The batch that reaches
// the count closes the window and is part of it, so a window can run up to one
// batch past 2^LOG2 symbols. A clear empties the open window and keeps the
// published mean.
module mrd_ctl_evm
  import mrd_ctl_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      4:0] i_log2,
    input  logic             i_clear,
    input  logic             i_valid,
    input  logic [     31:0] i_err_sq,
    input  logic [      7:0] i_count,
    output logic [EVM_W-1:0] o_evm
);

  localparam int unsigned LOG2_MAX = int'(EVM_LOG2_MAX);
  localparam int unsigned ACC_W = EVM_W + LOG2_MAX;
  localparam int unsigned CNT_W = LOG2_MAX + 1;

  // Input stage. The clear travels with the batch of its cycle, which is the
  // first one of the new window.
  logic        valid_r;
  logic        clear_r;
  logic [31:0] err_sq_r;
  logic [ 7:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      clear_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    err_sq_r <= i_err_sq;
    count_r  <= i_count;
  end

  // Accumulate, saturating at the top of the sum
  logic [ACC_W-1:0] acc_r;
  logic [CNT_W-1:0] cnt_r;
  logic [  ACC_W:0] acc_sum;
  logic [ACC_W-1:0] acc_sat;
  logic [CNT_W-1:0] cnt_sum;
  logic             close;

  logic [ACC_W-1:0] acc_base;
  logic [CNT_W-1:0] cnt_base;

  assign acc_base = clear_r ? '0 : acc_r;
  assign cnt_base = clear_r ? '0 : cnt_r;
  assign acc_sum = {1'b0, acc_base} + (ACC_W + 1)'(err_sq_r);
  assign acc_sat = acc_sum[ACC_W] ? '1 : acc_sum[ACC_W-1:0];
  assign cnt_sum = cnt_base + CNT_W'(count_r);
  assign close = valid_r && (cnt_sum >= (CNT_W'(1) << i_log2));

  logic [ACC_W-1:0] total_r;
  logic [      4:0] total_log2_r;
  logic             total_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r         <= '0;
      cnt_r         <= '0;
      total_valid_r <= 1'b0;
    end else begin
      total_valid_r <= close;
      if (close) begin
        acc_r <= '0;
        cnt_r <= '0;
      end else if (valid_r) begin
        acc_r <= acc_sat;
        cnt_r <= cnt_sum;
      end else if (clear_r) begin
        acc_r <= '0;
        cnt_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (close) begin
      total_r      <= acc_sat;
      total_log2_r <= i_log2;
    end
  end

  // Publish the mean
  logic [ACC_W-1:0] mean;
  logic [EVM_W-1:0] evm_r;

  assign mean = total_r >> total_log2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evm_r <= '0;
    end else if (total_valid_r) begin
      evm_r <= (|mean[ACC_W-1:EVM_W]) ? '1 : mean[EVM_W-1:0];
    end
  end

  assign o_evm = evm_r;

  // Assertions
  a_log2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_log2 >= EVM_LOG2_MIN) && (i_log2 <= EVM_LOG2_MAX))
  else $error("mrd_ctl_evm: averaging length out of range");

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r < (CNT_W'(1) << LOG2_MAX))
  else $error("mrd_ctl_evm: symbol count past the longest window");

endmodule
