// Error of one captured output symbol. CMA and radius-directed errors are
// y(|y|^2 - R) scaled down, taken from the equalizer output itself. The
// decision-directed error comes from the slicer, which sits after the NCO
// and carrier recovery, so we turn it back by the angle between the captured
// equalizer output and the slicer input of the same symbol. A CORDIC drives
// z = y_eq conj(y_slc) onto the real axis and applies the opposite micro
// rotations to the error, which turns it by arg(z) without an angle register.
module mrd_eqad_error
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Captured equalizer output, read from i_start on
    input  logic         i_start,
    input  mrd_eq_mode_e i_mode,
    input  logic         i_qam,
    input  mrd_sym_t     i_y,
    // Slicer level and error of the same symbol, decision-directed mode only
    input  logic         i_slc_take,
    input  mrd_cr_sym_t  i_slc_level,
    input  mrd_cr_sym_t  i_slc_err,
    output mrd_err_t     o_err,
    output logic         o_ready
);

  localparam int unsigned SQ_W = 2 * SYM_W - 1;
  localparam int unsigned DIFF_FULL_W = R2_FULL_W + 1;
  localparam int unsigned PROD_W = SYM_W + CMA_DIFF_W;
  localparam int unsigned ZP_W = SYM_W + CR_W;
  localparam int unsigned GAIN_PROD_W = CORDIC_E_W + CORDIC_GAIN_FRAC + 1;
  localparam int unsigned STEP_W = $clog2(CORDIC_STEPS);
  localparam logic signed [CMA_DIFF_W-1:0] DIFF_MAX = {1'b0, {(CMA_DIFF_W - 1) {1'b1}}};
  localparam logic signed [CMA_DIFF_W-1:0] DIFF_MIN = {1'b1, {(CMA_DIFF_W - 1) {1'b0}}};
  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SQUARE,
    ST_RADIUS,
    ST_DIFF,
    ST_SCALE,
    ST_CMA_OUT,
    ST_WAIT_SLC,
    ST_Z_MUL,
    ST_Z_ADD,
    ST_QUADRANT,
    ST_CORDIC,
    ST_GAIN,
    ST_DD_OUT,
    ST_DONE
  } state_e;

  function automatic logic signed [ERR_W-1:0] saturate(logic signed [GAIN_PROD_W-1:0] value);
    if (value > GAIN_PROD_W'(ERR_MAX)) return ERR_MAX;
    if (value < GAIN_PROD_W'(ERR_MIN)) return ERR_MIN;
    return value[ERR_W-1:0];
  endfunction

  // Control
  state_e state_r;
  state_e state_nxt;
  logic [STEP_W-1:0] step_r;
  logic dd;

  assign dd = (i_mode == EQ_MODE_DD);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE, ST_DONE: begin
        if (i_start) state_nxt = dd ? ST_WAIT_SLC : ST_SQUARE;
      end
      ST_SQUARE:   state_nxt = ST_RADIUS;
      ST_RADIUS:   state_nxt = ST_DIFF;
      ST_DIFF:     state_nxt = ST_SCALE;
      ST_SCALE:    state_nxt = ST_CMA_OUT;
      ST_CMA_OUT:  state_nxt = ST_DONE;
      ST_WAIT_SLC: if (i_slc_take) state_nxt = ST_Z_MUL;
      ST_Z_MUL:    state_nxt = ST_Z_ADD;
      ST_Z_ADD:    state_nxt = ST_QUADRANT;
      ST_QUADRANT: state_nxt = ST_CORDIC;
      ST_CORDIC:   if (step_r == STEP_W'(CORDIC_STEPS - 1)) state_nxt = ST_GAIN;
      ST_GAIN:     state_nxt = ST_DD_OUT;
      ST_DD_OUT:   state_nxt = ST_DONE;
      default:     state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= (state_r == ST_CORDIC) ? step_r + 1'b1 : '0;
    end
  end

  assign o_ready = (state_r == ST_DONE);

  // Constant-modulus path
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic [R2_FULL_W-1:0] r2_r;
  logic [R2_FULL_W-1:0] radius;
  logic signed [DIFF_FULL_W-1:0] diff_full;
  logic signed [CMA_DIFF_W-1:0] diff_nxt;
  logic signed [CMA_DIFF_W-1:0] diff_r;
  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W-1:0] prod_im_r;

  always_comb begin
    radius = R2_FULL_W'(CMA_R2_QPSK);
    if (i_qam) begin
      if (i_mode != EQ_MODE_RDE) radius = R2_FULL_W'(CMA_R2_16QAM);
      else if (r2_r < R2_FULL_W'(R2_MID_LO)) radius = R2_FULL_W'(RING_R2_INNER);
      else if (r2_r < R2_FULL_W'(R2_MID_HI)) radius = R2_FULL_W'(RING_R2_MIDDLE);
      else radius = R2_FULL_W'(RING_R2_OUTER);
    end
    diff_full = $signed({1'b0, r2_r}) - $signed({1'b0, radius});
    diff_full = diff_full >>> CMA_PRE_SHIFT;
    if (diff_full > DIFF_FULL_W'(DIFF_MAX)) diff_nxt = DIFF_MAX;
    else if (diff_full < DIFF_FULL_W'(DIFF_MIN)) diff_nxt = DIFF_MIN;
    else diff_nxt = diff_full[CMA_DIFF_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SQUARE) begin
      sq_re_r <= SQ_W'(SQ_W'(i_y.re) * SQ_W'(i_y.re));
      sq_im_r <= SQ_W'(SQ_W'(i_y.im) * SQ_W'(i_y.im));
    end
    if (state_r == ST_RADIUS) r2_r <= R2_FULL_W'(sq_re_r) + R2_FULL_W'(sq_im_r);
    if (state_r == ST_DIFF) diff_r <= diff_nxt;
    if (state_r == ST_SCALE) begin
      prod_re_r <= PROD_W'(i_y.re) * PROD_W'(diff_r);
      prod_im_r <= PROD_W'(i_y.im) * PROD_W'(diff_r);
    end
  end

  // Decision-directed path
  logic signed [CR_W-1:0] slc_re_r;
  logic signed [CR_W-1:0] slc_im_r;
  logic signed [CR_W-1:0] slc_err_re_r;
  logic signed [CR_W-1:0] slc_err_im_r;
  logic signed [ZP_W-1:0] zp_rr_r;
  logic signed [ZP_W-1:0] zp_ii_r;
  logic signed [ZP_W-1:0] zp_ir_r;
  logic signed [ZP_W-1:0] zp_ri_r;
  logic signed [CORDIC_Z_W-1:0] z_re_r;
  logic signed [CORDIC_Z_W-1:0] z_im_r;
  logic signed [CORDIC_E_W-1:0] e_re_r;
  logic signed [CORDIC_E_W-1:0] e_im_r;
  logic signed [GAIN_PROD_W-1:0] gain_re_r;
  logic signed [GAIN_PROD_W-1:0] gain_im_r;

  // One micro rotation, z toward the real axis and the error the other way
  logic signed [CORDIC_Z_W-1:0] z_re_step;
  logic signed [CORDIC_Z_W-1:0] z_im_step;
  logic signed [CORDIC_E_W-1:0] e_re_step;
  logic signed [CORDIC_E_W-1:0] e_im_step;

  always_comb begin
    logic signed [CORDIC_Z_W-1:0] z_re_shift;
    logic signed [CORDIC_Z_W-1:0] z_im_shift;
    logic signed [CORDIC_E_W-1:0] e_re_shift;
    logic signed [CORDIC_E_W-1:0] e_im_shift;
    z_re_shift = z_re_r >>> step_r;
    z_im_shift = z_im_r >>> step_r;
    e_re_shift = e_re_r >>> step_r;
    e_im_shift = e_im_r >>> step_r;
    if (!z_im_r[CORDIC_Z_W-1]) begin
      z_re_step = z_re_r + z_im_shift;
      z_im_step = z_im_r - z_re_shift;
      e_re_step = e_re_r - e_im_shift;
      e_im_step = e_im_r + e_re_shift;
    end else begin
      z_re_step = z_re_r - z_im_shift;
      z_im_step = z_im_r + z_re_shift;
      e_re_step = e_re_r + e_im_shift;
      e_im_step = e_im_r - e_re_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_WAIT_SLC) begin
      slc_re_r     <= i_slc_level.re + i_slc_err.re;
      slc_im_r     <= i_slc_level.im + i_slc_err.im;
      slc_err_re_r <= i_slc_err.re;
      slc_err_im_r <= i_slc_err.im;
    end
    if (state_r == ST_Z_MUL) begin
      zp_rr_r <= ZP_W'(i_y.re) * ZP_W'(slc_re_r);
      zp_ii_r <= ZP_W'(i_y.im) * ZP_W'(slc_im_r);
      zp_ir_r <= ZP_W'(i_y.im) * ZP_W'(slc_re_r);
      zp_ri_r <= ZP_W'(i_y.re) * ZP_W'(slc_im_r);
    end
    if (state_r == ST_Z_ADD) begin
      z_re_r <= CORDIC_Z_W'(zp_rr_r) + CORDIC_Z_W'(zp_ii_r);
      z_im_r <= CORDIC_Z_W'(zp_ir_r) - CORDIC_Z_W'(zp_ri_r);
      e_re_r <= CORDIC_E_W'(slc_err_re_r) <<< CORDIC_FRAC;
      e_im_r <= CORDIC_E_W'(slc_err_im_r) <<< CORDIC_FRAC;
    end
    // Half turn into the right half plane, within the CORDIC's reach
    if (state_r == ST_QUADRANT && z_re_r[CORDIC_Z_W-1]) begin
      z_re_r <= -z_re_r;
      z_im_r <= -z_im_r;
      e_re_r <= -e_re_r;
      e_im_r <= -e_im_r;
    end
    if (state_r == ST_CORDIC) begin
      z_re_r <= z_re_step;
      z_im_r <= z_im_step;
      e_re_r <= e_re_step;
      e_im_r <= e_im_step;
    end
    if (state_r == ST_GAIN) begin
      gain_re_r <= GAIN_PROD_W'(e_re_r) * GAIN_PROD_W'(CORDIC_INV_GAIN);
      gain_im_r <= GAIN_PROD_W'(e_im_r) * GAIN_PROD_W'(CORDIC_INV_GAIN);
    end
  end

  // Output
  localparam int unsigned DD_SHIFT = CORDIC_GAIN_FRAC + CORDIC_FRAC;
  localparam logic signed [GAIN_PROD_W-1:0] DD_HALF = GAIN_PROD_W'(2 ** (DD_SHIFT - 1));

  mrd_err_t err_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CMA_OUT) begin
      err_r.re <= saturate(GAIN_PROD_W'(prod_re_r >>> CMA_POST_SHIFT));
      err_r.im <= saturate(GAIN_PROD_W'(prod_im_r >>> CMA_POST_SHIFT));
    end
    if (state_r == ST_DD_OUT) begin
      err_r.re <= saturate((gain_re_r + DD_HALF) >>> DD_SHIFT);
      err_r.im <= saturate((gain_im_r + DD_HALF) >>> DD_SHIFT);
    end
  end

  assign o_err = err_r;

  // Assertions

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r inside {ST_IDLE, ST_DONE})
  else $error("mrd_eqad_error: start while busy");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> !$isunknown(o_err))
  else $error("mrd_eqad_error: unknown error when ready");

endmodule
