// Cosine of the mean (c, s) vector
//
// We shift both sum magnitudes so that the larger one has its leading one at
// bit 11, take the squared length of the shifted pair, look up its reciprocal
// square root and multiply it into both parts, which gives the cosine and the
// sine of the mean angle. Only the 12-bit shifted pair reaches the multipliers,
// so every stage stays narrow. The sine also leaves scaled to spread angle
// units, for the magnitude of small spreads. Both sums zero give a cosine of
// 4095 and a sine of 0.
module mrd_spread_norm
  import mrd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic signed [ SPREAD_SUM_W-1:0] i_sum_c,
    input  logic signed [ SPREAD_SUM_W-1:0] i_sum_s,
    output logic                            o_valid,
    output logic signed [        COS_W-1:0] o_cos,
    output logic        [SPREAD_NORM_W-1:0] o_sine
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned MAG_W = SPREAD_SUM_W - 1;
  localparam int unsigned LEAD_W = $clog2(MAG_W);
  localparam int unsigned TOP = SPREAD_NORM_W - 1;
  localparam int unsigned WIDE_W = MAG_W + TOP;
  localparam int unsigned SQ_W = 2 * SPREAD_NORM_W;
  localparam int unsigned E_W = SQ_W + 1;
  localparam int unsigned P_W = SPREAD_NORM_W + RSQRT_W;
  localparam int unsigned RND_W = P_W + 1;
  localparam int unsigned RND_FRAC = 12;
  localparam int unsigned Q_MAX = COS_ONE - 1;
  localparam int unsigned RSQRT_LEN = $size(mrd_rsqrt_pkg::RSQRT_TABLE);
  localparam int unsigned SINE_GAIN_W = 12;
  localparam int unsigned SINE_P_W = SPREAD_NORM_W + SINE_GAIN_W;

  localparam logic signed [SPREAD_SUM_W-1:0] SUM_MAX = SPREAD_SUM_W'(1) <<< (MAG_W - 1);
  localparam logic signed [COS_W-1:0] COS_MAX = COS_W'(Q_MAX);
  localparam logic [RND_W-1:0] HALF = RND_W'(1) << (RND_FRAC - 1);
  localparam logic [SINE_P_W-1:0] SINE_HALF = SINE_P_W'(1) << (RND_FRAC - 1);
  localparam logic [SINE_GAIN_W-1:0] SINE_GAIN = SINE_GAIN_W'(SPREAD_SINE_GAIN);

  function automatic logic [LEAD_W-1:0] leading_one(input logic [MAG_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int i = 0; i < int'(MAG_W); i++) if (value[i]) position = LEAD_W'(i);
    return position;
  endfunction

  // Right shift by n - 11, or left by 11 - n, as one right shift
  function automatic logic [SPREAD_NORM_W-1:0] shifted(input logic [MAG_W-1:0] value,
                                                       input logic [LEAD_W-1:0] lead);
    logic [WIDE_W-1:0] wide;
    wide = {value, {TOP{1'b0}}};
    return SPREAD_NORM_W'(wide >> lead);
  endfunction

  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-1:1], i_valid};
  end

  // Stage 1 magnitudes
  logic [MAG_W-1:0] s1_a_r;
  logic [MAG_W-1:0] s1_b_r;
  logic             s1_neg_r;

  always_ff @(posedge i_clk) begin
    s1_a_r   <= MAG_W'((i_sum_c < 0) ? -i_sum_c : i_sum_c);
    s1_b_r   <= MAG_W'((i_sum_s < 0) ? -i_sum_s : i_sum_s);
    s1_neg_r <= i_sum_c < 0;
  end

  // Stage 2 leading one and shift. The leading one of a | b is that of max(a, b).
  logic [        MAG_W-1:0] either;
  logic [       LEAD_W-1:0] lead;
  logic [SPREAD_NORM_W-1:0] s2_a_r;
  logic [SPREAD_NORM_W-1:0] s2_b_r;
  logic                     s2_zero_r;
  logic                     s2_neg_r;

  assign either = s1_a_r | s1_b_r;
  assign lead   = leading_one(either);

  always_ff @(posedge i_clk) begin
    s2_a_r    <= shifted(s1_a_r, lead);
    s2_b_r    <= shifted(s1_b_r, lead);
    s2_zero_r <= either == '0;
    s2_neg_r  <= s1_neg_r;
  end

  // Stage 3 squares
  logic [         SQ_W-1:0] s3_sq_a_r;
  logic [         SQ_W-1:0] s3_sq_b_r;
  logic [SPREAD_NORM_W-1:0] s3_a_r;
  logic [SPREAD_NORM_W-1:0] s3_b_r;
  logic                     s3_zero_r;
  logic                     s3_neg_r;

  always_ff @(posedge i_clk) begin
    s3_sq_a_r <= SQ_W'(s2_a_r) * SQ_W'(s2_a_r);
    s3_sq_b_r <= SQ_W'(s2_b_r) * SQ_W'(s2_b_r);
    s3_a_r    <= s2_a_r;
    s3_b_r    <= s2_b_r;
    s3_zero_r <= s2_zero_r;
    s3_neg_r  <= s2_neg_r;
  end

  // Stage 4 squared length and table index
  logic [          E_W-1:0] length_sq;
  logic                     wide_length;
  logic [ RSQRT_ADDR_W-1:0] length_top;
  logic [ RSQRT_ADDR_W-1:0] s4_index_r;
  logic                     s4_wide_r;
  logic [SPREAD_NORM_W-1:0] s4_a_r;
  logic [SPREAD_NORM_W-1:0] s4_b_r;
  logic                     s4_zero_r;
  logic                     s4_neg_r;

  assign length_sq = E_W'(s3_sq_a_r) + E_W'(s3_sq_b_r);
  assign wide_length = length_sq[E_W-1];
  assign length_top = wide_length ? RSQRT_ADDR_W'(length_sq >> (RSQRT_SHIFT + 2))
                                  : RSQRT_ADDR_W'(length_sq >> RSQRT_SHIFT);

  // Both sums zero leaves the length at zero, so the index is parked at 0
  always_ff @(posedge i_clk) begin
    s4_index_r <= s3_zero_r ? '0 : length_top - RSQRT_ADDR_W'(RSQRT_BASE);
    s4_wide_r  <= wide_length;
    s4_a_r     <= s3_a_r;
    s4_b_r     <= s3_b_r;
    s4_zero_r  <= s3_zero_r;
    s4_neg_r   <= s3_neg_r;
  end

  // Stage 5 reciprocal square root
  logic [      RSQRT_W-1:0] s5_rsqrt_r;
  logic                     s5_wide_r;
  logic [SPREAD_NORM_W-1:0] s5_a_r;
  logic [SPREAD_NORM_W-1:0] s5_b_r;
  logic                     s5_zero_r;
  logic                     s5_neg_r;

  always_ff @(posedge i_clk) begin
    s5_rsqrt_r <= mrd_rsqrt_pkg::RSQRT_TABLE[s4_index_r];
    s5_wide_r  <= s4_wide_r;
    s5_a_r     <= s4_a_r;
    s5_b_r     <= s4_b_r;
    s5_zero_r  <= s4_zero_r;
    s5_neg_r   <= s4_neg_r;
  end

  // Stage 6 cosine and sine products
  logic [P_W-1:0] s6_product_r;
  logic [P_W-1:0] s6_sin_product_r;
  logic           s6_wide_r;
  logic           s6_zero_r;
  logic           s6_neg_r;

  always_ff @(posedge i_clk) begin
    s6_product_r     <= P_W'(s5_a_r) * P_W'(s5_rsqrt_r);
    s6_sin_product_r <= P_W'(s5_b_r) * P_W'(s5_rsqrt_r);
    s6_wide_r        <= s5_wide_r;
    s6_zero_r        <= s5_zero_r;
    s6_neg_r         <= s5_neg_r;
  end

  // Stage 7 rounding, one more fraction bit for a wide length
  function automatic logic [RND_W-1:0] rounded(input logic [P_W-1:0] product, input logic wide);
    return wide ? (RND_W'(product) + (HALF << 1)) >> (RND_FRAC + 1)
                : (RND_W'(product) + HALF) >> RND_FRAC;
  endfunction

  logic [        RND_W-1:0] cos_rounded;
  logic [        RND_W-1:0] sin_rounded;
  logic [SPREAD_NORM_W-1:0] s7_cos_r;
  logic [SPREAD_NORM_W-1:0] s7_sin_r;
  logic                     s7_neg_r;

  assign cos_rounded = rounded(s6_product_r, s6_wide_r);
  assign sin_rounded = rounded(s6_sin_product_r, s6_wide_r);

  always_ff @(posedge i_clk) begin
    if (s6_zero_r || cos_rounded > RND_W'(Q_MAX)) s7_cos_r <= SPREAD_NORM_W'(Q_MAX);
    else s7_cos_r <= SPREAD_NORM_W'(cos_rounded);
    if (s6_zero_r) s7_sin_r <= '0;
    else if (sin_rounded > RND_W'(Q_MAX)) s7_sin_r <= SPREAD_NORM_W'(Q_MAX);
    else s7_sin_r <= SPREAD_NORM_W'(sin_rounded);
    s7_neg_r <= s6_neg_r;
  end

  // Stage 8 sign of the cosine sum, sine in spread angle units
  logic        [     SINE_P_W-1:0] sine_product;
  logic signed [        COS_W-1:0] s8_cos_r;
  logic        [SPREAD_NORM_W-1:0] s8_sine_r;

  assign sine_product = SINE_P_W'(s7_sin_r) * SINE_P_W'(SINE_GAIN);

  always_ff @(posedge i_clk) begin
    s8_cos_r  <= s7_neg_r ? -COS_W'(s7_cos_r) : COS_W'(s7_cos_r);
    s8_sine_r <= SPREAD_NORM_W'((sine_product + SINE_HALF) >> RND_FRAC);
  end

  assign o_valid = valid_r[STAGES];
  assign o_cos   = s8_cos_r;
  assign o_sine  = s8_sine_r;

  // Assertions
  logic [E_W-1:0] s4_length_sq_r;

  always_ff @(posedge i_clk) s4_length_sq_r <= length_sq;

  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_sum_c <= SUM_MAX) && (i_sum_c >= -SUM_MAX)
                && (i_sum_s <= SUM_MAX) && (i_sum_s >= -SUM_MAX))
  else $error("mrd_spread_norm: sums (%0d, %0d) beyond 2^21", i_sum_c, i_sum_s);

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[2] && !s2_zero_r) |-> (s2_a_r[TOP] || s2_b_r[TOP]))
  else $error("mrd_spread_norm: normalized pair (%0d, %0d) below 2048", s2_a_r, s2_b_r);

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[4] && !s4_zero_r) |-> (s4_length_sq_r >= (E_W'(1) << (2 * TOP))))
  else $error("mrd_spread_norm: squared length %0d below 2^22", s4_length_sq_r);

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] |-> (int'(s4_index_r) < int'(RSQRT_LEN)))
  else $error("mrd_spread_norm: table index %0d beyond the table", s4_index_r);

  a_cos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_cos <= COS_MAX) && (o_cos >= -COS_MAX))
  else $error("mrd_spread_norm: cosine %0d out of range", o_cos);

  // Shadow of the normalization with plain integers
`ifndef SYNTHESIS
  function automatic int shadow_mean(input int sum_c, input int sum_s, output int sine);
    int a, b, m, n, a1, b1, e, k, f, r, q0, p0;
    a = (sum_c < 0) ? -sum_c : sum_c;
    b = (sum_s < 0) ? -sum_s : sum_s;
    m = (a > b) ? a : b;
    sine = 0;
    if (m == 0) return int'(Q_MAX);
    n = 0;
    for (int i = 0; i < 31; i++) if (m >= (1 << i)) n = i;
    a1 = (n >= int'(TOP)) ? a >> (n - int'(TOP)) : a << (int'(TOP) - n);
    b1 = (n >= int'(TOP)) ? b >> (n - int'(TOP)) : b << (int'(TOP) - n);
    e  = a1 * a1 + b1 * b1;
    k  = (e >= (1 << 24)) ? 1 : 0;
    f  = (k == 1) ? e >> 2 : e;
    r  = int'(mrd_rsqrt_pkg::RSQRT_TABLE[(f>>RSQRT_SHIFT)-int'(RSQRT_BASE)]);
    q0 = (a1 * r + (1 << (RND_FRAC - 1 + k))) >>> (RND_FRAC + k);
    p0 = (b1 * r + (1 << (RND_FRAC - 1 + k))) >>> (RND_FRAC + k);
    if (q0 > int'(Q_MAX)) q0 = int'(Q_MAX);
    if (p0 > int'(Q_MAX)) p0 = int'(Q_MAX);
    sine = (p0 * int'(SPREAD_SINE_GAIN) + (1 << (RND_FRAC - 1))) >>> RND_FRAC;
    return (sum_c < 0) ? -q0 : q0;
  endfunction

  logic signed [SPREAD_SUM_W-1:0] sva_sum_c_r[STAGES:1];
  logic signed [SPREAD_SUM_W-1:0] sva_sum_s_r[STAGES:1];
  int                             sva_cos;
  int                             sva_sine;

  always_ff @(posedge i_clk) begin
    sva_sum_c_r[1] <= i_sum_c;
    sva_sum_s_r[1] <= i_sum_s;
    for (int s = 2; s <= int'(STAGES); s++) begin
      sva_sum_c_r[s] <= sva_sum_c_r[s-1];
      sva_sum_s_r[s] <= sva_sum_s_r[s-1];
    end
  end

  always_comb sva_cos = shadow_mean(int'(sva_sum_c_r[STAGES]), int'(sva_sum_s_r[STAGES]), sva_sine);

  a_mean_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (int'(o_cos) == sva_cos) && (int'(o_sine) == sva_sine))
  else $error("mrd_spread_norm: cosine %0d, sine %0d against the rule", o_cos, o_sine);
`endif

endmodule
