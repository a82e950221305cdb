// Proportional-integral loop filter and phase code. Every word error moves the
// phase by err / 2^(KP_SHIFT+6) codes plus the integrator, and adds
// err / 2^(KI_SHIFT+10) codes per word to the integrator. Hold stops both,
// freeze keeps the phase turning at the integrator's rate, and manual mode
// loads the phase with the manual code so that release is bumpless. A restart
// clears the integrator unless manual mode is set, and the phase keeps turning
// from where it is.
module mrd_ted_loop
  import mrd_pkg::*;
  import mrd_ted_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_restart,
    input  logic                         i_valid,
    input  logic signed [ TED_ERR_W-1:0] i_err,
    input  logic                         i_acquire,
    input  logic                         i_hold,
    input  logic                         i_freeze,
    input  logic                         i_manual,
    input  logic        [TED_CODE_W-1:0] i_manual_code,
    input  logic        [           3:0] i_kp_shift,
    input  logic        [           3:0] i_ki_shift,
    output logic        [TED_CODE_W-1:0] o_code
);

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [INTEG_W:0] inc_t;
  typedef logic signed [PHASE_W-1:0] step_t;

  localparam integ_t INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam integ_t INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};
  localparam inc_t INC_MAX = {1'b0, {INTEG_W{1'b1}}};
  localparam inc_t INC_MIN = {1'b1, {INTEG_W{1'b0}}};
  localparam step_t STEP_MAX = {1'b0, {(PHASE_W - 1) {1'b1}}};
  localparam step_t STEP_MIN = {1'b1, {(PHASE_W - 1) {1'b0}}};

  // Stage 1: gains
  shift_t prop_shift_r;
  shift_t integ_shift_r;
  logic valid_s1_r;

  logic [4:0] prop_amount;
  logic [4:0] integ_amount;

  assign prop_amount  = 5'(GAIN_BASE) + (i_acquire ? 5'(ACQ_KP_BOOST) : 5'd0) - 5'(i_kp_shift);
  assign integ_amount = 5'(GAIN_BASE) + (i_acquire ? 5'(ACQ_KI_BOOST) : 5'd0) - 5'(i_ki_shift);

  always_ff @(posedge i_clk) begin
    prop_shift_r  <= shift_t'(i_err) <<< prop_amount;
    integ_shift_r <= shift_t'(i_err) <<< integ_amount;
  end

  // Stage 2: clamp
  step_t prop_r;
  inc_t  integ_inc_r;
  logic  valid_s2_r;

  always_ff @(posedge i_clk) begin
    if (prop_shift_r > shift_t'(STEP_MAX)) begin
      prop_r <= STEP_MAX;
    end else if (prop_shift_r < shift_t'(STEP_MIN)) begin
      prop_r <= STEP_MIN;
    end else begin
      prop_r <= step_t'(prop_shift_r);
    end

    // The increment is clamped at twice the integrator range, so the sum below
    // saturates exactly as the unclamped one would.
    if (integ_shift_r > shift_t'(INC_MAX)) begin
      integ_inc_r <= INC_MAX;
    end else if (integ_shift_r < shift_t'(INC_MIN)) begin
      integ_inc_r <= INC_MIN;
    end else begin
      integ_inc_r <= inc_t'(integ_shift_r);
    end
  end

  // Stage 3: integrator and phase
  // A word's error counts unless hold, freeze or manual is set, and the word
  // moves the phase unless hold or manual is set.
  logic                      use_err;
  logic                      step;
  logic signed [INTEG_W+1:0] integ_sum;
  integ_t                    integ_nxt;
  integ_t                    integ_r;
  logic        [PHASE_W-1:0] phase_nxt;
  logic        [PHASE_W-1:0] phase_r;

  assign use_err = valid_s2_r && !i_hold && !i_freeze && !i_manual;
  assign step = valid_s2_r && !i_hold && !i_manual;
  assign integ_sum = (INTEG_W + 2)'(integ_r) + (INTEG_W + 2)'(integ_inc_r);

  always_comb begin
    integ_nxt = integ_r;
    if (use_err) begin
      if (integ_sum > (INTEG_W + 2)'(INTEG_MAX)) begin
        integ_nxt = INTEG_MAX;
      end else if (integ_sum < (INTEG_W + 2)'(INTEG_MIN)) begin
        integ_nxt = INTEG_MIN;
      end else begin
        integ_nxt = integ_t'(integ_sum);
      end
    end
  end

  // Both phase sums are formed before hold, freeze and manual pick one, so
  // that the mode port drives only the last muxes (the layout at the slow
  // corner had no room for the adder behind it)
  logic [PHASE_W-1:0] phase_turn;
  logic [PHASE_W-1:0] phase_both;

  assign phase_turn = phase_r + PHASE_W'(integ_r >>> INTEG_EXTRA);
  assign phase_both = phase_turn + PHASE_W'(prop_r);

  always_comb begin
    phase_nxt = phase_r;
    if (i_manual) begin
      phase_nxt = {i_manual_code, PHASE_FRAC'(0)};
    end else if (step) begin
      phase_nxt = use_err ? phase_both : phase_turn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      integ_r   <= '0;
      phase_r   <= '0;
      o_code    <= '0;
    end else begin
      valid_s1_r <= i_valid;
      valid_s2_r <= valid_s1_r;
      integ_r    <= (i_restart && !i_manual) ? '0 : integ_nxt;
      phase_r    <= phase_nxt;
      o_code     <= i_manual ? i_manual_code : phase_nxt[PHASE_W-1-:TED_CODE_W];
    end
  end

  // Assertions
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_hold && !i_manual |=> $stable(
      phase_r
  ) && ($past(
      i_restart
  ) || $stable(
      integ_r
  )));

  a_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_freeze && !(i_restart && !i_manual) |=> $stable(
      integ_r
  ));

  a_manual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_manual |=> o_code == $past(
      i_manual_code
  ));

  a_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && !i_manual |=> integ_r == '0);

  a_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_manual
  ) |-> o_code == phase_r[PHASE_W-1-:TED_CODE_W]);

endmodule
