// Spread and direction samples of one block and polarization
//
// We classify the twelve candidates by ring, pick the head, middle and tail
// symbols and raise the three picks to the normalized fourth power. The
// head-to-tail change gives the cosine and sine, and the head-to-middle and
// middle-to-tail changes give the two direction samples.
module mrd_spread_sample
  import mrd_pkg::*;
#(
    localparam int unsigned RING_W = $bits(CR_CFG_DEFAULT.ring_l)
) (
    input  logic                                i_clk,
    input  logic                                i_valid,
    input  mrd_format_e                         i_format,
    input  logic             [      RING_W-1:0] i_ring_l,
    input  mrd_sym_t         [3*RING_L_MAX-1:0] i_cand,
    output logic                                o_has_spread,
    output mrd_spread_pair_t                    o_pair,
    // Direction samples, head in bit 0 and tail in bit 1
    output logic             [             1:0] o_has_dir,
    output logic             [             1:0] o_dir_pos
);

  localparam int unsigned CAND = 3 * RING_L_MAX;
  localparam int unsigned SQ_W = 2 * SYM_W - 1;
  localparam int unsigned POW_LAT = 5;
  localparam int unsigned PR_W = 2 * SPREAD_V_W;
  localparam int unsigned S_W = PR_W + 1;

  localparam logic signed [S_W-1:0] S_HALF = S_W'(1) <<< (SPREAD_U_FRAC - 1);
  localparam logic signed [S_W-1:0] C_MAX = S_W'(COS_ONE);
  localparam logic signed [S_W-1:0] C_MIN = -C_MAX;

  function automatic logic signed [COS_W-1:0] round_clamp(input logic signed [S_W-1:0] v);
    logic signed [S_W-1:0] rounded;
    rounded = (v + S_HALF) >>> SPREAD_U_FRAC;
    if (rounded > C_MAX) return COS_W'(C_MAX);
    if (rounded < C_MIN) return COS_W'(C_MIN);
    return COS_W'(rounded);
  endfunction

  // Candidate groups, each in priority order
  typedef enum int unsigned {
    HEAD   = 0,
    MIDDLE = 1,
    TAIL   = 2
  } group_e;
  localparam int unsigned GROUPS = 3;

  // The top bit of the 20-bit product is always clear
  function automatic logic [SQ_W-1:0] square(input logic signed [SYM_W-1:0] v);
    return SQ_W'((2 * SYM_W)'(v) * (2 * SYM_W)'(v));
  endfunction

  // Stage 1 squares
  mrd_sym_t    [  CAND-1:0]           cand_r;
  logic        [  CAND-1:0][SQ_W-1:0] sq_re_r;
  logic        [  CAND-1:0][SQ_W-1:0] sq_im_r;
  logic                               valid_r;
  mrd_format_e                        format_r;
  logic        [RING_W-1:0]           ring_l_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(CAND); c++) begin
      sq_re_r[c] <= square(i_cand[c].re);
      sq_im_r[c] <= square(i_cand[c].im);
    end
    cand_r   <= i_cand;
    valid_r  <= i_valid;
    format_r <= i_format;
    ring_l_r <= i_ring_l;
  end

  // Stage 2 rings and picks
  mrd_sym_t [GROUPS-1:0]           pick_nxt;
  logic     [GROUPS-1:0][SQ_W-1:0] pick_sq_re_nxt;
  logic     [GROUPS-1:0][SQ_W-1:0] pick_sq_im_nxt;
  logic     [GROUPS-1:0]           pick_outer_nxt;
  logic     [GROUPS-1:0]           found;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      found[g]          = 1'b0;
      pick_nxt[g]       = cand_r[g*RING_L_MAX];
      pick_sq_re_nxt[g] = sq_re_r[g*RING_L_MAX];
      pick_sq_im_nxt[g] = sq_im_r[g*RING_L_MAX];
      pick_outer_nxt[g] = 1'b0;
      // Lowest priority first, so the first eligible candidate wins
      for (int i = int'(RING_L_MAX) - 1; i >= 0; i--) begin
        int unsigned c;
        logic [R2_W-1:0] r2;
        logic outer;
        logic eligible;
        c = g * RING_L_MAX + i;
        r2 = R2_W'(sq_re_r[c]) + R2_W'(sq_im_r[c]);
        outer = r2 >= R2_W'(R2_MID_HI);
        if (format_r == FMT_QPSK) eligible = i == 0;
        else eligible = (outer || r2 < R2_W'(R2_MID_LO)) && (i < int'(ring_l_r));
        if (eligible) begin
          found[g]          = 1'b1;
          pick_nxt[g]       = cand_r[c];
          pick_sq_re_nxt[g] = sq_re_r[c];
          pick_sq_im_nxt[g] = sq_im_r[c];
          pick_outer_nxt[g] = outer;
        end
      end
    end
  end

  mrd_sym_t    [GROUPS-1:0]           pick_r;
  logic        [GROUPS-1:0][SQ_W-1:0] pick_sq_re_r;
  logic        [GROUPS-1:0][SQ_W-1:0] pick_sq_im_r;
  logic        [GROUPS-1:0]           pick_outer_r;
  mrd_format_e                        pick_format_r;
  logic                               pick_spread_r;
  logic        [       1:0]           pick_dir_r;

  always_ff @(posedge i_clk) begin
    pick_r        <= pick_nxt;
    pick_sq_re_r  <= pick_sq_re_nxt;
    pick_sq_im_r  <= pick_sq_im_nxt;
    pick_outer_r  <= pick_outer_nxt;
    pick_format_r <= format_r;
    pick_spread_r <= valid_r && found[HEAD] && found[TAIL];
    pick_dir_r[0] <= valid_r && found[HEAD] && found[MIDDLE];
    pick_dir_r[1] <= valid_r && found[MIDDLE] && found[TAIL];
  end

  // Stages 3 to 7 fourth powers
  logic signed [GROUPS-1:0][SPREAD_V_W-1:0] v_re;
  logic signed [GROUPS-1:0][SPREAD_V_W-1:0] v_im;

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_pow
    mrd_spread_pow4 u_pow4 (
        .i_clk   (i_clk),
        .i_format(pick_format_r),
        .i_outer (pick_outer_r[g]),
        .i_sym   (pick_r[g]),
        .i_sq_re (pick_sq_re_r[g]),
        .i_sq_im (pick_sq_im_r[g]),
        .o_v_re  (v_re[g]),
        .o_v_im  (v_im[g])
    );
  end

  logic [POW_LAT-1:0]      spread_pipe_r;
  logic [POW_LAT-1:0][1:0] dir_pipe_r;

  always_ff @(posedge i_clk) begin
    spread_pipe_r <= {spread_pipe_r[POW_LAT-2:0], pick_spread_r};
    dir_pipe_r    <= {dir_pipe_r[POW_LAT-2:0], pick_dir_r};
  end

  // Stage 8 products
  logic signed [PR_W-1:0] cos_re_r;
  logic signed [PR_W-1:0] cos_im_r;
  logic signed [PR_W-1:0] sin_a_r;
  logic signed [PR_W-1:0] sin_b_r;
  logic signed [PR_W-1:0] head_a_r;
  logic signed [PR_W-1:0] head_b_r;
  logic signed [PR_W-1:0] tail_a_r;
  logic signed [PR_W-1:0] tail_b_r;
  logic                   prod_spread_r;
  logic        [     1:0] prod_dir_r;

  always_ff @(posedge i_clk) begin
    cos_re_r      <= PR_W'($signed(v_re[HEAD])) * PR_W'($signed(v_re[TAIL]));
    cos_im_r      <= PR_W'($signed(v_im[HEAD])) * PR_W'($signed(v_im[TAIL]));
    sin_a_r       <= PR_W'($signed(v_im[HEAD])) * PR_W'($signed(v_re[TAIL]));
    sin_b_r       <= PR_W'($signed(v_re[HEAD])) * PR_W'($signed(v_im[TAIL]));
    head_a_r      <= PR_W'($signed(v_im[MIDDLE])) * PR_W'($signed(v_re[HEAD]));
    head_b_r      <= PR_W'($signed(v_re[MIDDLE])) * PR_W'($signed(v_im[HEAD]));
    tail_a_r      <= PR_W'($signed(v_im[TAIL])) * PR_W'($signed(v_re[MIDDLE]));
    tail_b_r      <= PR_W'($signed(v_re[TAIL])) * PR_W'($signed(v_im[MIDDLE]));
    prod_spread_r <= spread_pipe_r[POW_LAT-1];
    prod_dir_r    <= dir_pipe_r[POW_LAT-1];
  end

  // Stage 9 cosine, sine and direction
  mrd_spread_pair_t       pair_r;
  logic                   has_spread_r;
  logic             [1:0] has_dir_r;
  logic             [1:0] dir_pos_r;

  always_ff @(posedge i_clk) begin
    pair_r.c     <= round_clamp(S_W'(cos_re_r) + S_W'(cos_im_r));
    pair_r.s     <= round_clamp(S_W'(sin_a_r) - S_W'(sin_b_r));
    dir_pos_r[0] <= head_a_r >= head_b_r;
    dir_pos_r[1] <= tail_a_r >= tail_b_r;
    has_spread_r <= prod_spread_r;
    has_dir_r    <= prod_dir_r;
  end

  assign o_has_spread = has_spread_r;
  assign o_pair       = pair_r;
  assign o_has_dir    = has_dir_r;
  assign o_dir_pos    = dir_pos_r;

  // Assertions
  logic [GROUPS-1:0] pick_middle;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      logic [R2_W-1:0] r2;
      r2 = R2_W'(square(pick_nxt[g].re)) + R2_W'(square(pick_nxt[g].im));
      pick_middle[g] = (r2 >= R2_W'(R2_MID_LO)) && (r2 < R2_W'(R2_MID_HI));
    end
  end

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_chk
    a_pick_qualifies :
    assert property (@(posedge i_clk) ##1 ((format_r == FMT_16QAM) && found[g]) |-> !pick_middle[g])
    else $error("mrd_spread_sample: middle-ring symbol picked in group %0d", g);
  end

  a_pair_range :
  assert property (@(posedge i_clk) ##1 ((S_W'(pair_r.c) <= C_MAX) && (S_W'(pair_r.c) >= C_MIN)
                                         && (S_W'(pair_r.s) <= C_MAX) && (S_W'(pair_r.s) >= C_MIN)))
  else $error("mrd_spread_sample: pair (%0d, %0d) out of range", pair_r.c, pair_r.s);

endmodule
