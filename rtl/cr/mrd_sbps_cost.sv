// SBPS stage decisions and cost difference for one engine
//
// Both rotated windows are decided lane by lane, and each lane's cost under the
// positive angle minus its cost under the negative angle is summed over the
// cost set in four lane groups.
module mrd_sbps_cost
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Rotated windows with their settings, rings and cost set
    input  mrd_format_e                       i_format,
    input  mrd_sbps_win_t                     i_pos,
    input  mrd_sbps_win_t                     i_neg,
    input  mrd_sbps_lanes_t                   i_outer,
    input  mrd_sbps_lanes_t                   i_mask,
    // Group sums of cost(pos) - cost(neg), two cycles later
    output mrd_sbps_group_t [SBPS_GROUPS-1:0] o_group
);

  localparam int unsigned MAG_W = SBPS_W - 1;
  localparam int unsigned TRIAL_POS = 0;
  localparam int unsigned TRIAL_NEG = 1;
  localparam int unsigned TRIALS = 2;
  localparam int unsigned AXIS_RE = 0;
  localparam int unsigned AXIS_IM = 1;
  localparam int unsigned AXES = 2;

  // One coordinate against the upper and lower level of its axis. In QPSK
  // both levels are 572, so the level choice makes no difference there.
  typedef struct packed {
    logic            high;
    mrd_sbps_coord_t upper;
    mrd_sbps_coord_t lower;
  } axis_t;

  // The coordinate arguments are plain signed vectors, not mrd_sbps_coord_t.
  // slang types a bit-select of a signed typedef as signed, so with the
  // typedef SBPS_W'(v[SBPS_W-1]) was synthesized as -1 where Verilator gives 1.
  function automatic axis_t measure(logic signed [SBPS_W-1:0] v, mrd_format_e format);
    logic [MAG_W-1:0] folded;
    logic [SBPS_W-1:0] upper_level;
    logic [SBPS_W-1:0] lower_level;
    axis_t axis;

    // The folded value is |v| - 1 for negative v, so its threshold test is
    // exactly the decision rule v >= 512 or v < -512.
    folded = MAG_W'(v ^ {SBPS_W{v[SBPS_W-1]}});
    upper_level = (format == FMT_QPSK) ? SBPS_W'(QPSK_LEVEL << SBPS_FRAC) :
        SBPS_W'(QAM_OUTER << SBPS_FRAC);
    lower_level = (format == FMT_QPSK) ? SBPS_W'(QPSK_LEVEL << SBPS_FRAC) :
        SBPS_W'(QAM_S << SBPS_FRAC);

    axis.high = (folded >= MAG_W'(QAM_THRESH << SBPS_FRAC));
    axis.upper = SBPS_W'(folded) + SBPS_W'(v[SBPS_W-1]) - upper_level;
    axis.lower = SBPS_W'(folded) + SBPS_W'(v[SBPS_W-1]) - lower_level;
    return axis;
  endfunction

  function automatic logic [SBPS_W-1:0] magnitude(logic signed [SBPS_W-1:0] v);
    return SBPS_W'(MAG_W'(v ^ {SBPS_W{v[SBPS_W-1]}})) + SBPS_W'(v[SBPS_W-1]);
  endfunction

  mrd_sbps_sym_t [ SBPS_LANES-1:0][      TRIALS-1:0]                      rotated;
  logic          [ SBPS_LANES-1:0][      TRIALS-1:0][AXES-1:0][MAG_W-1:0] miss_nxt;
  logic          [ SBPS_LANES-1:0][      TRIALS-1:0][AXES-1:0][MAG_W-1:0] miss_r;
  logic          [ SBPS_LANES-1:0][      TRIALS-1:0][AXES-1:0]            sign_nxt;
  logic          [ SBPS_LANES-1:0][      TRIALS-1:0][AXES-1:0]            sign_r;
  logic          [SBPS_GROUPS-1:0][SBPS_GROUP_W-1:0]                      group_nxt;

  // Decided levels. A corner sends the smaller coordinate to the lower level.
  // The distance is kept in one's complement, and the missing ones of the
  // negative distances are added back in the group sums.
  always_comb begin
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      rotated[lane][TRIAL_POS] = i_pos[lane];
      rotated[lane][TRIAL_NEG] = i_neg[lane];
      for (int unsigned trial = 0; trial < TRIALS; trial++) begin
        axis_t re;
        axis_t im;
        logic re_ge_im;
        logic corner;
        mrd_sbps_coord_t pick_re;
        mrd_sbps_coord_t pick_im;

        re = measure(rotated[lane][trial].re, i_format);
        im = measure(rotated[lane][trial].im, i_format);
        re_ge_im = magnitude(rotated[lane][trial].re) >= magnitude(rotated[lane][trial].im);
        corner = !i_outer[lane] && re.high && im.high;

        if (i_outer[lane] || (re.high && !(corner && !re_ge_im))) begin
          pick_re = re.upper;
        end else begin
          pick_re = re.lower;
        end
        if (i_outer[lane] || (im.high && !(corner && re_ge_im))) begin
          pick_im = im.upper;
        end else begin
          pick_im = im.lower;
        end

        sign_nxt[lane][trial][AXIS_RE] = pick_re[SBPS_W-1] && i_mask[lane];
        sign_nxt[lane][trial][AXIS_IM] = pick_im[SBPS_W-1] && i_mask[lane];
        miss_nxt[lane][trial][AXIS_RE] = MAG_W'(pick_re ^ {SBPS_W{pick_re[SBPS_W-1]}}) &
            {MAG_W{i_mask[lane]}};
        miss_nxt[lane][trial][AXIS_IM] = MAG_W'(pick_im ^ {SBPS_W{pick_im[SBPS_W-1]}}) &
            {MAG_W{i_mask[lane]}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    miss_r <= miss_nxt;
    sign_r <= sign_nxt;
  end

  // Group sums
  always_comb begin
    for (int unsigned group = 0; group < SBPS_GROUPS; group++) begin
      group_nxt[group] = '0;
      for (int unsigned member = 0; member < SBPS_GROUP_LANES; member++) begin
        for (int unsigned axis = 0; axis < AXES; axis++) begin
          group_nxt[group] = group_nxt[group]
              + SBPS_GROUP_W'(miss_r[group*SBPS_GROUP_LANES+member][TRIAL_POS][axis])
              - SBPS_GROUP_W'(miss_r[group*SBPS_GROUP_LANES+member][TRIAL_NEG][axis])
              + SBPS_GROUP_W'(sign_r[group*SBPS_GROUP_LANES+member][TRIAL_POS][axis])
              - SBPS_GROUP_W'(sign_r[group*SBPS_GROUP_LANES+member][TRIAL_NEG][axis]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_group <= group_nxt;
  end

  // Assertions
  for (genvar group = 0; group < SBPS_GROUPS; group++) begin : g_check
    a_empty_group_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_mask[group*SBPS_GROUP_LANES+:SBPS_GROUP_LANES] == '0, 2
    ) |-> (o_group[group] == '0));
  end

endmodule
