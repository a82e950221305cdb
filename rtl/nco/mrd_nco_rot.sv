// Derotation of one slot of both polarizations, stages 1 to 3: table lookup,
// multiply-add with the rounding constant, then shift and clamp. The lookup
// keeps only the first quadrant of the shared sine and cosine table and folds
// the other three onto it by swapping and negating, which gives exactly the
// entries of the full table.
module mrd_nco_rot
  import mrd_pkg::*;
(
    input  logic                       i_clk,
    input  logic     [TRIG_ADDR_W-1:0] i_idx,
    input  mrd_sym_t                   i_x,
    input  mrd_sym_t                   i_y,
    output mrd_sym_t                   o_x,
    output mrd_sym_t                   o_y
);

  localparam int unsigned ACC_W = SYM_W + TRIG_W + 1;
  localparam int unsigned RES_W = ACC_W - TRIG_FRAC;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (TRIG_FRAC - 1);
  localparam logic signed [RES_W-1:0] RES_MAX = RES_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [RES_W-1:0] RES_MIN = -RES_W'(1 << (SYM_W - 1));
  localparam int unsigned OFFSET_W = TRIG_ADDR_W - 2;
  localparam int unsigned QUARTER = 1 << OFFSET_W;

  typedef logic [TRIG_W-2:0] magnitude_t;
  typedef magnitude_t [QUARTER-1:0] quarter_t;

  // First quadrant of the shared table, 0 to 4096 without the sign bit
  function automatic quarter_t quarter_cos();
    for (int i = 0; i < QUARTER; i++) begin
      quarter_cos[i] = magnitude_t'(mrd_trig_pkg::COS_TABLE[i]);
    end
  endfunction

  function automatic quarter_t quarter_sin();
    for (int i = 0; i < QUARTER; i++) begin
      quarter_sin[i] = magnitude_t'(mrd_trig_pkg::SIN_TABLE[i]);
    end
  endfunction

  localparam quarter_t COS_QUARTER = quarter_cos();
  localparam quarter_t SIN_QUARTER = quarter_sin();

  function automatic logic signed [ACC_W-1:0] mul(input logic signed [SYM_W-1:0] a,
                                                  input logic signed [TRIG_W-1:0] c);
    return ACC_W'(a) * ACC_W'(c);
  endfunction

  function automatic logic signed [SYM_W-1:0] clamp(input logic signed [ACC_W-1:0] acc);
    logic signed [RES_W-1:0] res;
    res = RES_W'(acc >>> TRIG_FRAC);
    if (res > RES_MAX) return SYM_W'(RES_MAX);
    if (res < RES_MIN) return SYM_W'(RES_MIN);
    return SYM_W'(res);
  endfunction

  // Stage 1 lookup
  logic signed [  TRIG_W-1:0] cos_nxt;
  logic signed [  TRIG_W-1:0] sin_nxt;
  logic signed [  TRIG_W-1:0] cos_r;
  logic signed [  TRIG_W-1:0] sin_r;
  mrd_sym_t                   x_r;
  mrd_sym_t                   y_r;

  logic        [         1:0] quadrant;
  logic        [OFFSET_W-1:0] offset;
  logic signed [  TRIG_W-1:0] cos_first;
  logic signed [  TRIG_W-1:0] sin_first;

  assign {quadrant, offset} = i_idx;
  assign cos_first = $signed({1'b0, COS_QUARTER[offset]});
  assign sin_first = $signed({1'b0, SIN_QUARTER[offset]});

  // Angle q*pi/2 + a from cos a and sin a
  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_nxt = cos_first;
        sin_nxt = sin_first;
      end
      2'd1: begin
        cos_nxt = -sin_first;
        sin_nxt = cos_first;
      end
      2'd2: begin
        cos_nxt = -cos_first;
        sin_nxt = -sin_first;
      end
      default: begin
        cos_nxt = sin_first;
        sin_nxt = -cos_first;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    cos_r <= cos_nxt;
    sin_r <= sin_nxt;
    x_r   <= i_x;
    y_r   <= i_y;
  end

  // Stage 2 multiply
  logic signed [ACC_W-1:0] x_re_r;
  logic signed [ACC_W-1:0] x_im_r;
  logic signed [ACC_W-1:0] y_re_r;
  logic signed [ACC_W-1:0] y_im_r;

  always_ff @(posedge i_clk) begin
    x_re_r <= mul(x_r.re, cos_r) + mul(x_r.im, sin_r) + ROUND_HALF;
    x_im_r <= mul(x_r.im, cos_r) - mul(x_r.re, sin_r) + ROUND_HALF;
    y_re_r <= mul(y_r.re, cos_r) + mul(y_r.im, sin_r) + ROUND_HALF;
    y_im_r <= mul(y_r.im, cos_r) - mul(y_r.re, sin_r) + ROUND_HALF;
  end

  // Stage 3 clamp
  always_ff @(posedge i_clk) begin
    o_x.re <= clamp(x_re_r);
    o_x.im <= clamp(x_im_r);
    o_y.re <= clamp(y_re_r);
    o_y.im <= clamp(y_im_r);
  end

  // Assertions
  // Every table entry lies on the circle of radius COS_ONE to within rounding.
  function automatic bit on_circle(input logic [TRIG_ADDR_W-1:0] idx);
    int c;
    int s;
    c = int'(mrd_trig_pkg::COS_TABLE[idx]);
    s = int'(mrd_trig_pkg::SIN_TABLE[idx]);
    return (c * c + s * s - COS_ONE * COS_ONE) inside {[-2 * COS_ONE : 2 * COS_ONE]};
  endfunction

  a_table_norm :
  assert property (@(posedge i_clk) on_circle(i_idx));

  a_fold_exact :
  assert property (@(posedge i_clk)
      cos_nxt == mrd_trig_pkg::COS_TABLE[i_idx] && sin_nxt == mrd_trig_pkg::SIN_TABLE[i_idx]);

endmodule
