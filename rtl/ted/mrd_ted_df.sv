// Decision-free baud-rate timing detector on the equalizer output. For a pair
// of neighbours a, b it forms Re{a* b} (|b|^2 - |a|^2), the Mueller-Muller
// detector with y|y|^2 in place of the decisions. Its mean is proportional to
// the fourth cumulant of the constellation times p(t+T) - p(t-T), so it needs
// neither decisions nor carrier phase.
module mrd_ted_df
  import mrd_pkg::*;
  import mrd_ted_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  mrd_sym_t    [ PARALLEL-1:0] i_x,
    input  mrd_sym_t    [ PARALLEL-1:0] i_y,
    output logic                        o_valid,
    output logic signed [TED_ERR_W-1:0] o_err
);

  localparam int unsigned PAIRS = 2 * TED_PAIRS;
  localparam int unsigned SQ_W = 2 * SYM_W + 1;
  localparam int unsigned TERM_W = 2 * DF_TERM_W;
  localparam int unsigned HALF_W = TERM_W + 2;

  typedef logic signed [2*SYM_W-1:0] prod_t;
  typedef logic signed [SQ_W:0] sum_t;
  typedef logic signed [DF_TERM_W-1:0] term_t;
  typedef logic signed [TERM_W-1:0] df_t;

  // Stage 1: pick the pairs
  mrd_sym_t [PAIRS-1:0] a_r;
  mrd_sym_t [PAIRS-1:0] b_r;
  logic                 valid_s1_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TED_PAIRS; j++) begin
      a_r[j]           <= i_x[pair_pos(PARALLEL, j)-1];
      b_r[j]           <= i_x[pair_pos(PARALLEL, j)];
      a_r[TED_PAIRS+j] <= i_y[pair_pos(PARALLEL, j)-1];
      b_r[TED_PAIRS+j] <= i_y[pair_pos(PARALLEL, j)];
    end
  end

  // Stage 2: products
  prod_t [PAIRS-1:0] cross_re_r;
  prod_t [PAIRS-1:0] cross_im_r;
  prod_t [PAIRS-1:0] a_re2_r;
  prod_t [PAIRS-1:0] a_im2_r;
  prod_t [PAIRS-1:0] b_re2_r;
  prod_t [PAIRS-1:0] b_im2_r;
  logic              valid_s2_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      cross_re_r[j] <= a_r[j].re * b_r[j].re;
      cross_im_r[j] <= a_r[j].im * b_r[j].im;
      a_re2_r[j]    <= a_r[j].re * a_r[j].re;
      a_im2_r[j]    <= a_r[j].im * a_r[j].im;
      b_re2_r[j]    <= b_r[j].re * b_r[j].re;
      b_im2_r[j]    <= b_r[j].im * b_r[j].im;
    end
  end

  // Stage 3: correlation and power difference, truncated
  sum_t  [PAIRS-1:0] corr;
  sum_t  [PAIRS-1:0] power_diff;
  term_t [PAIRS-1:0] corr_r;
  term_t [PAIRS-1:0] power_diff_r;
  logic              valid_s3_r;

  always_comb begin
    for (int j = 0; j < PAIRS; j++) begin
      corr[j] = sum_t'(cross_re_r[j]) + sum_t'(cross_im_r[j]);
      power_diff[j] = (sum_t'(b_re2_r[j]) + sum_t'(b_im2_r[j])) -
          (sum_t'(a_re2_r[j]) + sum_t'(a_im2_r[j]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      corr_r[j]       <= term_t'(corr[j] >>> DF_PROD_SHIFT);
      power_diff_r[j] <= term_t'(power_diff[j] >>> DF_PROD_SHIFT);
    end
  end

  // Stage 4: detector per pair
  df_t  [PAIRS-1:0] df_r;
  logic             valid_s4_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      df_r[j] <= corr_r[j] * power_diff_r[j];
    end
  end

  // Stage 5: two sums of four
  logic signed [HALF_W-1:0] half_r     [2];
  logic                     valid_s5_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      half_r[h] <= (HALF_W'(df_r[4*h]) + HALF_W'(df_r[4*h+1])) +
          (HALF_W'(df_r[4*h+2]) + HALF_W'(df_r[4*h+3]));
    end
  end

  // Stage 6: word error
  logic signed [HALF_W:0] total;

  assign total = (HALF_W + 1)'(half_r[0]) + (HALF_W + 1)'(half_r[1]);

  always_ff @(posedge i_clk) begin
    o_err <= TED_ERR_W'(total >>> DF_OUT_SHIFT);
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      valid_s5_r <= 1'b0;
      o_valid    <= 1'b0;
    end else begin
      valid_s1_r <= i_valid;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      valid_s5_r <= valid_s4_r;
      o_valid    <= valid_s5_r;
    end
  end

  // Assertions
  // Each pair is at most 2^20 in magnitude, so the word error needs 22 bits.
  a_err_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_s5_r |=> o_err == TED_ERR_W'($past(
      total
  ) >>> DF_OUT_SHIFT) && ($past(
      total
  ) >>> DF_OUT_SHIFT) == (HALF_W + 1)'(o_err));

  a_valid_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* 7] |-> o_valid == $past(
      i_valid, 6
  ));

endmodule
