// Derotation of one slot of both polarizations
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
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  mrd_sym_t                 x_r;
  mrd_sym_t                 y_r;

  mrd_trig_lookup u_lookup (
      .i_clk  (i_clk),
      .i_index(i_idx),
      .o_cos  (cos_r),
      .o_sin  (sin_r)
  );

  always_ff @(posedge i_clk) begin
    x_r <= i_x;
    y_r <= i_y;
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

endmodule
