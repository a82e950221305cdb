// One output polarization of the butterfly equalizer for a whole word, two
// 11-tap complex FIRs summed per slot. Every real product has its own stage,
// then a registered adder tree folds the 44 products per component and the
// rounding offset into one sum, of which we keep only the bits above the
// rounding point. The last stage saturates.
// None of these registers is reset, and i_rst_n only gates the assertions.
module mrd_eq_mac
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned SPAN = PARALLEL + EQ_TAPS - 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Window slot i holds sample w*PARALLEL + i - 5
    input  mrd_fe_sym_t                i_win_a [   SPAN],
    input  mrd_fe_sym_t                i_win_b [   SPAN],
    input  mrd_tap_t                   i_taps_a[EQ_TAPS],
    input  mrd_tap_t                   i_taps_b[EQ_TAPS],
    output mrd_sym_t    [PARALLEL-1:0] o_sym
);

  localparam int unsigned TERMS = 2 * EQ_TAPS;
  localparam int unsigned PARTS = EQ_TAPS;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned PROD_W = TAP_W + FE_W;
  localparam int unsigned PART_W = PROD_W + 2;
  localparam int unsigned GROUP_W = PART_W + 2;
  localparam int unsigned SUM_W = GROUP_W + 2;
  localparam int unsigned ROUND_W = SUM_W - TAP_FRAC;
  localparam logic signed [PART_W-1:0] ROUND_HALF = PART_W'(2 ** (TAP_FRAC - 1));
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  // The tree pairs 22 terms into 11 parts, pads them with the rounding offset
  // to 12 and sums groups of four, so it only fits EQ_TAPS = 11.
  if (2 * PARTS != TERMS || 4 * GROUPS != PARTS + 1) begin : g_shape_check
    $error("mrd_eq_mac adder tree does not match EQ_TAPS");
  end

  function automatic logic signed [PROD_W-1:0] product(logic signed [TAP_W-1:0] tap,
                                                       logic signed [FE_W-1:0] sample);
    return PROD_W'(tap) * PROD_W'(sample);
  endfunction

  function automatic logic signed [SYM_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(SYM_MAX)) return SYM_MAX;
    if (value < ROUND_W'(SYM_MIN)) return SYM_MIN;
    return value[SYM_W-1:0];
  endfunction

  // Products, tap k against the sample k places back from n + 5
  logic signed [PROD_W-1:0] prod_rr_r[PARALLEL][TERMS];
  logic signed [PROD_W-1:0] prod_ii_r[PARALLEL][TERMS];
  logic signed [PROD_W-1:0] prod_ri_r[PARALLEL][TERMS];
  logic signed [PROD_W-1:0] prod_ir_r[PARALLEL][TERMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PARALLEL; s++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        prod_rr_r[s][k] <= product(i_taps_a[k].re, i_win_a[s+EQ_TAPS-1-k].re);
        prod_ii_r[s][k] <= product(i_taps_a[k].im, i_win_a[s+EQ_TAPS-1-k].im);
        prod_ri_r[s][k] <= product(i_taps_a[k].re, i_win_a[s+EQ_TAPS-1-k].im);
        prod_ir_r[s][k] <= product(i_taps_a[k].im, i_win_a[s+EQ_TAPS-1-k].re);
        prod_rr_r[s][EQ_TAPS+k] <= product(i_taps_b[k].re, i_win_b[s+EQ_TAPS-1-k].re);
        prod_ii_r[s][EQ_TAPS+k] <= product(i_taps_b[k].im, i_win_b[s+EQ_TAPS-1-k].im);
        prod_ri_r[s][EQ_TAPS+k] <= product(i_taps_b[k].re, i_win_b[s+EQ_TAPS-1-k].im);
        prod_ir_r[s][EQ_TAPS+k] <= product(i_taps_b[k].im, i_win_b[s+EQ_TAPS-1-k].re);
      end
    end
  end

  // Two complex terms per part, rounding offset in the last slot
  logic signed [PART_W-1:0] part_re_r[PARALLEL][PARTS+1];
  logic signed [PART_W-1:0] part_im_r[PARALLEL][PARTS+1];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PARALLEL; s++) begin
      for (int g = 0; g < PARTS; g++) begin
        part_re_r[s][g] <= (PART_W'(prod_rr_r[s][2*g]) - PART_W'(prod_ii_r[s][2*g]))
            + (PART_W'(prod_rr_r[s][2*g+1]) - PART_W'(prod_ii_r[s][2*g+1]));
        part_im_r[s][g] <= (PART_W'(prod_ri_r[s][2*g]) + PART_W'(prod_ir_r[s][2*g]))
            + (PART_W'(prod_ri_r[s][2*g+1]) + PART_W'(prod_ir_r[s][2*g+1]));
      end
      part_re_r[s][PARTS] <= ROUND_HALF;
      part_im_r[s][PARTS] <= ROUND_HALF;
    end
  end

  // Groups of four parts
  logic signed [GROUP_W-1:0] group_re_r[PARALLEL][GROUPS];
  logic signed [GROUP_W-1:0] group_im_r[PARALLEL][GROUPS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PARALLEL; s++) begin
      for (int q = 0; q < GROUPS; q++) begin
        group_re_r[s][q] <= (GROUP_W'(part_re_r[s][4*q]) + GROUP_W'(part_re_r[s][4*q+1]))
            + (GROUP_W'(part_re_r[s][4*q+2]) + GROUP_W'(part_re_r[s][4*q+3]));
        group_im_r[s][q] <= (GROUP_W'(part_im_r[s][4*q]) + GROUP_W'(part_im_r[s][4*q+1]))
            + (GROUP_W'(part_im_r[s][4*q+2]) + GROUP_W'(part_im_r[s][4*q+3]));
      end
    end
  end

  // Final sum and saturation
  logic [PARALLEL-1:0][ROUND_W-1:0] round_re_r;
  logic [PARALLEL-1:0][ROUND_W-1:0] round_im_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PARALLEL; s++) begin
      round_re_r[s] <= ROUND_W'(((SUM_W'(group_re_r[s][0]) + SUM_W'(group_re_r[s][1]))
          + SUM_W'(group_re_r[s][2])) >>> TAP_FRAC);
      round_im_r[s] <= ROUND_W'(((SUM_W'(group_im_r[s][0]) + SUM_W'(group_im_r[s][1]))
          + SUM_W'(group_im_r[s][2])) >>> TAP_FRAC);
      o_sym[s].re <= saturate(round_re_r[s]);
      o_sym[s].im <= saturate(round_im_r[s]);
    end
  end

  // Assertions

  // Clamp by the bits above the output sign, as a cross-check of saturate()
  function automatic logic signed [SYM_W-1:0] clamp(logic signed [ROUND_W-1:0] value);
    logic [ROUND_W-SYM_W:0] upper;
    upper = value[ROUND_W-1:SYM_W-1];
    if (upper == '0 || upper == '1) return value[SYM_W-1:0];
    return value[ROUND_W-1] ? SYM_MIN : SYM_MAX;
  endfunction

  property p_clamp(logic signed [ROUND_W-1:0] sum, logic signed [SYM_W-1:0] out);
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> out == clamp(
        $past(sum)
    );
  endproperty

  for (genvar s = 0; s < PARALLEL; s++) begin : g_check
    a_clamp_re :
    assert property (p_clamp(round_re_r[s], o_sym[s].re))
    else $error("mrd_eq_mac: real output of slot %0d is not the clamped sum", s);

    a_clamp_im :
    assert property (p_clamp(round_im_r[s], o_sym[s].im))
    else $error("mrd_eq_mac: imaginary output of slot %0d is not the clamped sum", s);
  end

endmodule
