// Timing recovery loop. A decision-free detector on the equalizer output drives
// the phase code during CMA and radius-directed adaptation, and the
// Mueller-Muller detector on the slicer output takes over once the equalizer is
// decision-directed. The main-tap asymmetry from the adaptation is added to
// every word error before the proportional-integral filter.
module mrd_ted
  import mrd_pkg::*;
  import mrd_ted_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_restart,
    input  logic                         i_eq_valid,
    input  mrd_sym_t    [  PARALLEL-1:0] i_eq_x,
    input  mrd_sym_t    [  PARALLEL-1:0] i_eq_y,
    input  logic                         i_slc_valid,
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_slc_level_x,
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_slc_level_y,
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_slc_err_x,
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_slc_err_y,
    input  logic        [           1:0] i_mode,
    input  logic                         i_freeze,
    input  logic signed [TED_ASYM_W-1:0] i_asym,
    input  logic                         i_manual,
    input  logic        [TED_CODE_W-1:0] i_manual_code,
    input  logic        [           3:0] i_kp_shift,
    input  logic        [           3:0] i_ki_shift,
    output logic        [TED_CODE_W-1:0] o_pi_code
);

  typedef logic signed [TED_ERR_W-1:0] err_t;

  // Detectors
  logic df_valid;
  err_t df_err;
  logic mm_valid;
  err_t mm_err;

  mrd_ted_df #(
      .PARALLEL(PARALLEL)
  ) u_df (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_eq_valid),
      .i_x    (i_eq_x),
      .i_y    (i_eq_y),
      .o_valid(df_valid),
      .o_err  (df_err)
  );

  mrd_ted_mm #(
      .PARALLEL(PARALLEL)
  ) u_mm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_slc_valid),
      .i_level_x(i_slc_level_x),
      .i_level_y(i_slc_level_y),
      .i_err_x  (i_slc_err_x),
      .i_err_y  (i_slc_err_y),
      .o_valid  (mm_valid),
      .o_err    (mm_err)
  );

  // Asymmetry in word-error units
  // Energy on the taps of earlier samples means late sampling, so the sign is
  // turned over. Negating first keeps the floor of -A / 128 symmetric.
  logic signed [TED_ASYM_W:0] asym_neg;
  err_t                       asym_err_r;

  assign asym_neg = -(TED_ASYM_W + 1)'(i_asym);

  always_ff @(posedge i_clk) begin
    asym_err_r <= err_t'(asym_neg >>> ASYM_ERR_SHIFT);
  end

  // Hand-over
  localparam err_t ERR_MAX = {1'b0, {(TED_ERR_W - 1) {1'b1}}};
  localparam err_t ERR_MIN = {1'b1, {(TED_ERR_W - 1) {1'b0}}};

  logic                      decided;
  logic                      word_valid;
  logic signed [TED_ERR_W:0] mm_sum;
  logic signed [TED_ERR_W:0] df_sum;
  err_t                      mm_word;
  err_t                      df_word;
  logic                      word_valid_r;
  logic                      acquire_r;
  err_t                      word_err_r;

  assign decided = (i_mode == TED_MODE_DD);
  assign word_valid = decided ? mm_valid : df_valid;

  // Both sums are saturated before the mode picks one, so that the mode port
  // drives only the last mux (its budget left no room for the adder behind it)
  assign mm_sum = (TED_ERR_W + 1)'(mm_err) + (TED_ERR_W + 1)'(asym_err_r);
  assign df_sum = (TED_ERR_W + 1)'(df_err) + (TED_ERR_W + 1)'(asym_err_r);

  always_comb begin
    if (mm_sum > (TED_ERR_W + 1)'(ERR_MAX)) mm_word = ERR_MAX;
    else if (mm_sum < (TED_ERR_W + 1)'(ERR_MIN)) mm_word = ERR_MIN;
    else mm_word = err_t'(mm_sum);

    if (df_sum > (TED_ERR_W + 1)'(ERR_MAX)) df_word = ERR_MAX;
    else if (df_sum < (TED_ERR_W + 1)'(ERR_MIN)) df_word = ERR_MIN;
    else df_word = err_t'(df_sum);
  end

  always_ff @(posedge i_clk) begin
    word_err_r <= decided ? mm_word : df_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      acquire_r    <= 1'b0;
    end else begin
      word_valid_r <= word_valid;
      acquire_r    <= !decided;
    end
  end

  // Loop filter
  mrd_ted_loop u_loop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (i_restart),
      .i_valid      (word_valid_r),
      .i_err        (word_err_r),
      .i_acquire    (acquire_r),
      .i_hold       (i_mode == TED_MODE_HOLD),
      .i_freeze     (i_freeze),
      .i_manual     (i_manual),
      .i_manual_code(i_manual_code),
      .i_kp_shift   (i_kp_shift),
      .i_ki_shift   (i_ki_shift),
      .o_code       (o_pi_code)
  );

  // Assertions
  a_hold_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_mode == TED_MODE_HOLD && !i_manual [* 2] |=> $stable(
      o_pi_code
  ));

  a_manual_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_manual |=> o_pi_code == $past(
      i_manual_code
  ));

endmodule
