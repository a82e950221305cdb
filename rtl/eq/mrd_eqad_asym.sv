// Main-tap asymmetry for the timing loop: the energy of the four filters at
// the tap after the centre minus that at the tap before it, taken from the
// set in use by mrd_eq. Tap k weighs sample n + EQ_MAIN - k, so a positive
// value means the taps lean toward earlier samples.
module mrd_eqad_asym
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
(
    input  logic                           i_clk,
    input  mrd_tap_t    [EQ_TAP_COUNT-1:0] i_taps,
    // A tap of 1.0 squared is 2^16, three cycles after i_taps
    output logic signed [      ASYM_W-1:0] o_asym
);

  localparam int unsigned SQ_W = 2 * TAP_W;
  localparam int unsigned SUM_W = SQ_W + 3;
  localparam logic signed [ASYM_W-1:0] LIMIT_MAX = {1'b0, {(ASYM_W - 1) {1'b1}}};
  localparam logic signed [ASYM_W-1:0] LIMIT_MIN = {1'b1, {(ASYM_W - 1) {1'b0}}};
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'(LIMIT_MAX);
  localparam logic signed [SUM_W-1:0] OUT_MIN = SUM_W'(LIMIT_MIN);

  // Squares of the taps either side of the centre
  logic [SQ_W-1:0] late_r [EQ_FILTERS];
  logic [SQ_W-1:0] early_r[EQ_FILTERS];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      mrd_tap_t late;
      mrd_tap_t early;
      late  = i_taps[f*EQ_TAPS+EQ_MAIN+1];
      early = i_taps[f*EQ_TAPS+EQ_MAIN-1];
      late_r[f]  <= SQ_W'(late.re) * SQ_W'(late.re) + SQ_W'(late.im) * SQ_W'(late.im);
      early_r[f] <= SQ_W'(early.re) * SQ_W'(early.re) + SQ_W'(early.im) * SQ_W'(early.im);
    end
  end

  // Difference and scaling
  logic signed [ SUM_W-1:0] half_r [2];
  logic signed [ SUM_W-1:0] total;
  logic signed [ASYM_W-1:0] asym_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      half_r[h] <= (SUM_W'(late_r[2*h]) + SUM_W'(late_r[2*h+1])) -
          (SUM_W'(early_r[2*h]) + SUM_W'(early_r[2*h+1]));
    end
  end

  assign total = (half_r[0] + half_r[1]) >>> ASYM_SHIFT;

  always_ff @(posedge i_clk) begin
    if (total > OUT_MAX) asym_r <= OUT_MAX[ASYM_W-1:0];
    else if (total < OUT_MIN) asym_r <= OUT_MIN[ASYM_W-1:0];
    else asym_r <= total[ASYM_W-1:0];
  end

  assign o_asym = asym_r;

endmodule
