// Gram-Schmidt orthogonalization and gain balance for one polarization.
// The output is Q' = g*(Q - rho*I), computed as g*Q - c*I with c = g*rho formed at the
// coefficient rate. rho and g are LMS loops with a power-of-two step on the output:
// rho follows I*Q' and g follows I^2 - Q'^2, both on eight rotating slots per valid word,
// which drives E[I*Q'] to zero and E[Q'^2] to E[I^2] without a divider.
module mrd_fe_iq
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned Q_W = FE_W + FE_FRAC + 1,
    parameter int unsigned INPUT_STAGE = 4,
    localparam int unsigned SHIFT_W = 4,
    localparam int unsigned EST_W = $bits(mrd_reg_pkg::mrd_fe_est_t) / 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_en,
    input  logic                      i_freeze,
    input  logic        [SHIFT_W-1:0] i_shift,
    input  logic                      i_out_valid,
    input  logic signed [   FE_W-1:0] i_i        [PARALLEL],
    input  logic signed [    Q_W-1:0] i_q        [PARALLEL],
    output logic signed [   FE_W-1:0] o_i        [PARALLEL],
    output logic signed [   FE_W-1:0] o_q        [PARALLEL],
    output logic signed [  EST_W-1:0] o_gain,
    output logic signed [  EST_W-1:0] o_ortho
);

  // Coefficients: gain Q2.14, ortho Q1.15, cross Q2.14
  localparam int unsigned COEF_W = EST_W;
  localparam int unsigned GAIN_FRAC = COEF_W - 2;
  localparam int unsigned ORTHO_FRAC = COEF_W - 1;
  localparam logic signed [COEF_W-1:0] GAIN_ONE = COEF_W'(1 << GAIN_FRAC);

  // Estimator: eight slots per word, error scaled so that a full-scale product is 2^-shift
  localparam int unsigned EST_SLOTS = 8;
  localparam int unsigned SPACING = PARALLEL / EST_SLOTS;
  localparam int unsigned PHASE_W = $clog2(SPACING);
  localparam int unsigned SQUARE_W = 2 * FE_W;
  localparam int unsigned ERR_W = SQUARE_W + $clog2(EST_SLOTS);
  localparam int unsigned ACC_FRAC = 27;
  localparam int unsigned ERR_UP = ACC_FRAC - 2 * (FE_W - 1);
  localparam int unsigned STEP_W = ERR_W + ERR_UP;
  localparam int unsigned RHO_W = ACC_FRAC + 1;
  localparam int unsigned GAIN_ACC_W = ACC_FRAC + 2;
  localparam int unsigned UPDATE_W = STEP_W + 1;
  localparam int unsigned UPDATE_LAT = 5;

  localparam logic signed [UPDATE_W-1:0] RHO_MAX = UPDATE_W'((1 << (RHO_W - 1)) - 1);
  localparam logic signed [UPDATE_W-1:0] RHO_MIN = -UPDATE_W'(1 << (RHO_W - 1));
  localparam logic signed [UPDATE_W-1:0] GAIN_ACC_MAX = UPDATE_W'((1 << (GAIN_ACC_W - 1)) - 1);
  localparam logic signed [GAIN_ACC_W-1:0] GAIN_ACC_ONE = GAIN_ACC_W'(1 << ACC_FRAC);

  logic signed [COEF_W-1:0] gain_word_r[INPUT_STAGE];
  logic signed [COEF_W-1:0] cross_word_r[INPUT_STAGE];
  logic signed [COEF_W-1:0] gain_use;
  logic signed [COEF_W-1:0] cross_use;
  logic signed [FE_W-1:0] inphase_r5[PARALLEL];

  logic [PHASE_W-1:0] phase_r;
  logic [UPDATE_LAT-1:0] upd_r;
  logic signed [FE_W-1:0] pick_inphase_r[EST_SLOTS];
  logic signed [FE_W-1:0] pick_quadrature_r[EST_SLOTS];
  logic signed [SQUARE_W-1:0] cross_prod_r[EST_SLOTS];
  logic signed [SQUARE_W-1:0] inphase_sq_r[EST_SLOTS];
  logic signed [SQUARE_W-1:0] quadrature_sq_r[EST_SLOTS];
  logic signed [ERR_W-1:0] cross_sum_r;
  logic signed [ERR_W-1:0] inphase_sum_r;
  logic signed [ERR_W-1:0] quadrature_sum_r;
  logic signed [ERR_W-1:0] rho_err_r;
  logic signed [ERR_W-1:0] gain_err_r;
  logic signed [STEP_W-1:0] rho_step_r;
  logic signed [STEP_W-1:0] gain_step_r;
  logic signed [UPDATE_W-1:0] rho_sum;
  logic signed [UPDATE_W-1:0] gain_sum;
  logic signed [RHO_W-1:0] rho_nxt;
  logic signed [GAIN_ACC_W-1:0] gain_acc_nxt;
  logic signed [RHO_W-1:0] rho_acc_r;
  logic signed [GAIN_ACC_W-1:0] gain_acc_r;
  logic signed [COEF_W-1:0] gain_r;
  logic signed [COEF_W-1:0] cross_r;

  // Coefficient pair taken when the word enters the front end, then carried with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < INPUT_STAGE; s++) begin
        gain_word_r[s]  <= GAIN_ONE;
        cross_word_r[s] <= '0;
      end
    end else begin
      gain_word_r[0]  <= i_en ? gain_r : GAIN_ONE;
      cross_word_r[0] <= i_en ? cross_r : '0;
      for (int s = 1; s < INPUT_STAGE; s++) begin
        gain_word_r[s]  <= gain_word_r[s-1];
        cross_word_r[s] <= cross_word_r[s-1];
      end
    end
  end

  assign gain_use  = gain_word_r[INPUT_STAGE-1];
  assign cross_use = cross_word_r[INPUT_STAGE-1];

  // I lane delay
  always_ff @(posedge i_clk) begin
    inphase_r5 <= i_i;
    o_i <= inphase_r5;
  end

  // Correction per slot, so synthesis maps one and reuses it
  for (genvar j = 0; j < PARALLEL; j++) begin : g_slot
    mrd_fe_iq_slot #(
        .Q_W      (Q_W),
        .COEF_W   (COEF_W),
        .GAIN_FRAC(GAIN_FRAC)
    ) u_slot (
        .i_clk  (i_clk),
        .i_gain (gain_use),
        .i_cross(cross_use),
        .i_i    (i_i[j]),
        .i_q    (i_q[j]),
        .o_q    (o_q[j])
    );
  end

  // Estimator slot pick, rotating by one position each cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      upd_r   <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
      upd_r   <= UPDATE_LAT'({upd_r, i_out_valid});
    end
    for (int n = 0; n < EST_SLOTS; n++) begin
      pick_inphase_r[n] <= o_i[n*SPACING+int'(phase_r)];
      pick_quadrature_r[n] <= o_q[n*SPACING+int'(phase_r)];
    end
  end

  // Slot products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < EST_SLOTS; n++) begin
      cross_prod_r[n] <= SQUARE_W'(pick_inphase_r[n]) * SQUARE_W'(pick_quadrature_r[n]);
      inphase_sq_r[n] <= SQUARE_W'(pick_inphase_r[n]) * SQUARE_W'(pick_inphase_r[n]);
      quadrature_sq_r[n] <= SQUARE_W'(pick_quadrature_r[n]) * SQUARE_W'(pick_quadrature_r[n]);
    end
  end

  // Slot sums
  always_ff @(posedge i_clk) begin
    logic signed [ERR_W-1:0] cross_total;
    logic signed [ERR_W-1:0] inphase_total;
    logic signed [ERR_W-1:0] quadrature_total;
    cross_total = '0;
    inphase_total = '0;
    quadrature_total = '0;
    for (int n = 0; n < EST_SLOTS; n++) begin
      cross_total += ERR_W'(cross_prod_r[n]);
      inphase_total += ERR_W'(inphase_sq_r[n]);
      quadrature_total += ERR_W'(quadrature_sq_r[n]);
    end
    cross_sum_r <= cross_total;
    inphase_sum_r <= inphase_total;
    quadrature_sum_r <= quadrature_total;
  end

  // Errors
  always_ff @(posedge i_clk) begin
    rho_err_r  <= cross_sum_r;
    gain_err_r <= inphase_sum_r - quadrature_sum_r;
  end

  // Steps
  always_ff @(posedge i_clk) begin
    rho_step_r  <= (STEP_W'(rho_err_r) <<< ERR_UP) >>> i_shift;
    gain_step_r <= (STEP_W'(gain_err_r) <<< ERR_UP) >>> i_shift;
  end

  // Saturating accumulators
  always_comb begin
    rho_sum  = UPDATE_W'(rho_acc_r) + UPDATE_W'(rho_step_r);
    gain_sum = UPDATE_W'(gain_acc_r) + UPDATE_W'(gain_step_r);
    if (rho_sum > RHO_MAX) begin
      rho_nxt = RHO_MAX[RHO_W-1:0];
    end else if (rho_sum < RHO_MIN) begin
      rho_nxt = RHO_MIN[RHO_W-1:0];
    end else begin
      rho_nxt = rho_sum[RHO_W-1:0];
    end
    if (gain_sum > GAIN_ACC_MAX) begin
      gain_acc_nxt = GAIN_ACC_MAX[GAIN_ACC_W-1:0];
    end else if (gain_sum < 0) begin
      gain_acc_nxt = '0;
    end else begin
      gain_acc_nxt = gain_sum[GAIN_ACC_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rho_acc_r  <= '0;
      gain_acc_r <= GAIN_ACC_ONE;
    end else if (!i_en) begin
      rho_acc_r  <= '0;
      gain_acc_r <= GAIN_ACC_ONE;
    end else if (upd_r[UPDATE_LAT-1] && !i_freeze) begin
      rho_acc_r  <= rho_nxt;
      gain_acc_r <= gain_acc_nxt;
    end
  end

  assign o_gain  = gain_acc_r[GAIN_ACC_W-1-:COEF_W];
  assign o_ortho = rho_acc_r[RHO_W-1-:COEF_W];

  // Cross coefficient c = g * rho
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r  <= GAIN_ONE;
      cross_r <= '0;
    end else begin
      gain_r  <= o_gain;
      cross_r <= COEF_W'(((2 * COEF_W)'(o_gain) * (2 * COEF_W)'(o_ortho)) >>> ORTHO_FRAC);
    end
  end

  // Checks
  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !gain_acc_r[GAIN_ACC_W-1]);

  a_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_en |-> ##INPUT_STAGE ((gain_use == GAIN_ONE) && (cross_use == '0)));

  logic signed [FE_W-1:0] check_in;
  logic signed [FE_W-1:0] check_out;
  assign check_in  = i_i[PARALLEL-1];
  assign check_out = o_i[PARALLEL-1];

  a_i_delay :
  assert property (@(posedge i_clk) ##2 1'b1 |-> (check_out == $past(check_in, 2)));

  a_invalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_out_valid |-> ##(UPDATE_LAT + 1) ($stable(
      {rho_acc_r, gain_acc_r}
  ) || !$past(
      i_en
  )));

  a_freeze_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_en && i_freeze) |=> $stable(
      {rho_acc_r, gain_acc_r}
  ));

endmodule
