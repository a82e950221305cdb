// Normalized fourth power of one symbol
module mrd_spread_pow4
  import mrd_pkg::*;
(
    input  logic                         i_clk,
    input  mrd_format_e                  i_format,
    input  logic                         i_outer,
    input  mrd_sym_t                     i_sym,
    input  logic        [   2*SYM_W-2:0] i_sq_re,
    input  logic        [   2*SYM_W-2:0] i_sq_im,
    output logic signed [SPREAD_V_W-1:0] o_v_re,
    output logic signed [SPREAD_V_W-1:0] o_v_im
);

  // 2*re*im reaches 2^19, so the square takes 21 bits
  localparam int unsigned SQ_W = 2 * SYM_W - 1;
  localparam int unsigned Z_W = 2 * SYM_W + 1;
  localparam int unsigned P_W = Z_W + SPREAD_K_FRAC - 1;
  localparam int unsigned M_W = 2 * SPREAD_U_W;
  localparam int unsigned D_W = M_W + 2;

  localparam logic signed [P_W-1:0] K_QPSK = P_W'(SPREAD_K_QPSK);
  localparam logic signed [P_W-1:0] K_INNER = P_W'(SPREAD_K_INNER);
  localparam logic signed [P_W-1:0] K_OUTER = P_W'(SPREAD_K_OUTER);
  localparam logic signed [P_W-1:0] P_HALF = P_W'(1) <<< (SPREAD_K_FRAC - 1);
  localparam logic signed [P_W-1:0] U_MAX = P_W'((1 << (SPREAD_U_W - 1)) - 1);
  localparam logic signed [P_W-1:0] U_MIN = -U_MAX - 1;
  localparam logic signed [D_W-1:0] D_HALF = D_W'(1) <<< (SPREAD_U_FRAC - 1);
  localparam logic signed [D_W-1:0] V_MAX = D_W'((1 << (SPREAD_V_W - 1)) - 1);
  localparam logic signed [D_W-1:0] V_MIN = -V_MAX - 1;

  function automatic logic signed [SPREAD_U_W-1:0] round_u(input logic signed [P_W-1:0] p);
    logic signed [P_W-1:0] r;
    r = (p + P_HALF) >>> SPREAD_K_FRAC;
    if (r > U_MAX) return SPREAD_U_W'(U_MAX);
    if (r < U_MIN) return SPREAD_U_W'(U_MIN);
    return SPREAD_U_W'(r);
  endfunction

  function automatic logic signed [SPREAD_V_W-1:0] round_v(input logic signed [D_W-1:0] d);
    logic signed [D_W-1:0] r;
    r = (d + D_HALF) >>> SPREAD_U_FRAC;
    if (r > V_MAX) return SPREAD_V_W'(V_MAX);
    if (r < V_MIN) return SPREAD_V_W'(V_MIN);
    return SPREAD_V_W'(r);
  endfunction

  // Stage 1 square
  logic signed [Z_W-1:0] z2_re_r;
  logic signed [Z_W-1:0] z2_im_r;
  mrd_format_e           format_r;
  logic                  outer_r;

  always_ff @(posedge i_clk) begin
    z2_re_r  <= Z_W'(signed'({1'b0, i_sq_re})) - Z_W'(signed'({1'b0, i_sq_im}));
    z2_im_r  <= (Z_W'(i_sym.re) * Z_W'(i_sym.im)) <<< 1;
    format_r <= i_format;
    outer_r  <= i_outer;
  end

  // Stage 2 ring constant
  logic signed [P_W-1:0] p_re_nxt;
  logic signed [P_W-1:0] p_im_nxt;
  logic signed [P_W-1:0] p_re_r;
  logic signed [P_W-1:0] p_im_r;

  always_comb begin
    if (format_r == FMT_QPSK) begin
      p_re_nxt = P_W'(z2_re_r) * K_QPSK;
      p_im_nxt = P_W'(z2_im_r) * K_QPSK;
    end else if (outer_r) begin
      p_re_nxt = P_W'(z2_re_r) * K_OUTER;
      p_im_nxt = P_W'(z2_im_r) * K_OUTER;
    end else begin
      p_re_nxt = P_W'(z2_re_r) * K_INNER;
      p_im_nxt = P_W'(z2_im_r) * K_INNER;
    end
  end

  always_ff @(posedge i_clk) begin
    p_re_r <= p_re_nxt;
    p_im_r <= p_im_nxt;
  end

  // Stage 3 round and clamp
  logic signed [SPREAD_U_W-1:0] u_re_r;
  logic signed [SPREAD_U_W-1:0] u_im_r;

  always_ff @(posedge i_clk) begin
    u_re_r <= round_u(p_re_r);
    u_im_r <= round_u(p_im_r);
  end

  // Stage 4 products
  logic signed [M_W-1:0] uu_re_r;
  logic signed [M_W-1:0] uu_im_r;
  logic signed [M_W-1:0] uu_cross_r;

  always_ff @(posedge i_clk) begin
    uu_re_r    <= M_W'(u_re_r) * M_W'(u_re_r);
    uu_im_r    <= M_W'(u_im_r) * M_W'(u_im_r);
    uu_cross_r <= M_W'(u_re_r) * M_W'(u_im_r);
  end

  // Stage 5 round and clamp
  logic signed [SPREAD_V_W-1:0] v_re_r;
  logic signed [SPREAD_V_W-1:0] v_im_r;

  always_ff @(posedge i_clk) begin
    v_re_r <= round_v(D_W'(uu_re_r) - D_W'(uu_im_r));
    v_im_r <= round_v(D_W'(uu_cross_r) <<< 1);
  end

  assign o_v_re = v_re_r;
  assign o_v_im = v_im_r;

  // Assertions
  function automatic logic [SQ_W-1:0] sym_square(input logic signed [SYM_W-1:0] v);
    return SQ_W'((2 * SYM_W)'(v) * (2 * SYM_W)'(v));
  endfunction

  logic squares_match;
  assign squares_match = (i_sq_re == sym_square(i_sym.re)) && (i_sq_im == sym_square(i_sym.im));

  // The datapath has no reset, so the first two cycles are skipped
  a_square_input :
  assert property (@(posedge i_clk) ##2 squares_match)
  else $error("mrd_spread_pow4: squares do not belong to the symbol");

endmodule
