// Main-tap asymmetry for the timing loop: the correlation of the main tap of
// the X rows with the tap after it minus that with the tap before it, taken
// from the set in use by mrd_eq. Tap k weighs sample n + EQ_MAIN - k, so a
// positive value means the taps lean toward earlier samples. The Y rows are
// left out because a row shift or a guard rebuild may put their main tap off
// the centre on purpose.
module mrd_eqad_asym
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  mrd_tap_t    [EQ_TAP_COUNT-1:0] i_taps,
    // A tap of 1.0 times a tap of 1.0 is 2^16, three cycles after i_taps
    output logic signed [      ASYM_W-1:0] o_asym
);

  localparam int unsigned PROD_W = 2 * TAP_W + 1;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned ROWS = 2;
  localparam logic signed [ASYM_W-1:0] LIMIT_MAX = {1'b0, {(ASYM_W - 1) {1'b1}}};
  localparam logic signed [ASYM_W-1:0] LIMIT_MIN = {1'b1, {(ASYM_W - 1) {1'b0}}};
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'(LIMIT_MAX);
  localparam logic signed [SUM_W-1:0] OUT_MIN = SUM_W'(LIMIT_MIN);

  // Re(centre* side) either side of the centre, filters xx and xy
  logic signed [PROD_W-1:0] late_r [ROWS];
  logic signed [PROD_W-1:0] early_r[ROWS];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < ROWS; f++) begin
      mrd_tap_t centre;
      mrd_tap_t late;
      mrd_tap_t early;
      centre = i_taps[f*EQ_TAPS+EQ_MAIN];
      late   = i_taps[f*EQ_TAPS+EQ_MAIN+1];
      early  = i_taps[f*EQ_TAPS+EQ_MAIN-1];
      late_r[f] <= PROD_W'(centre.re) * PROD_W'(late.re) + PROD_W'(centre.im) * PROD_W'(late.im);
      early_r[f] <= PROD_W'(centre.re) * PROD_W'(early.re) + PROD_W'(centre.im) * PROD_W'(early.im);
    end
  end

  // Difference and scaling. One output counts twice, so the scale is that
  // of both outputs on a common delay.
  logic signed [ SUM_W-1:0] diff_r;
  logic signed [ SUM_W-1:0] total;
  logic signed [ASYM_W-1:0] asym_r;

  always_ff @(posedge i_clk) begin
    diff_r <= (SUM_W'(late_r[0]) + SUM_W'(late_r[1])) - (SUM_W'(early_r[0]) + SUM_W'(early_r[1]));
  end

  assign total = diff_r >>> (ASYM_SHIFT - 1);

  always_ff @(posedge i_clk) begin
    if (total > OUT_MAX) asym_r <= OUT_MAX[ASYM_W-1:0];
    else if (total < OUT_MIN) asym_r <= OUT_MIN[ASYM_W-1:0];
    else asym_r <= total[ASYM_W-1:0];
  end

  assign o_asym = asym_r;

  // Assertions

  // The lean of the X rows from the taps themselves, summed at full width,
  // scaled and clamped like o_asym
  function automatic logic signed [ASYM_W-1:0] lean(mrd_tap_t [EQ_TAP_COUNT-1:0] taps);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int f = 0; f < ROWS; f++) begin
      mrd_tap_t centre;
      mrd_tap_t late;
      mrd_tap_t early;
      centre = taps[f*EQ_TAPS+EQ_MAIN];
      late   = taps[f*EQ_TAPS+EQ_MAIN+1];
      early  = taps[f*EQ_TAPS+EQ_MAIN-1];
      sum += SUM_W'(centre.re) * (SUM_W'(late.re) - SUM_W'(early.re));
      sum += SUM_W'(centre.im) * (SUM_W'(late.im) - SUM_W'(early.im));
    end
    sum = sum >>> (ASYM_SHIFT - 1);
    if (sum > OUT_MAX) return LIMIT_MAX;
    if (sum < OUT_MIN) return LIMIT_MIN;
    return sum[ASYM_W-1:0];
  endfunction

  // The pipeline holds no reset, so the check waits until it has been
  // filled from taps taken out of reset
  a_follows_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* 4] |-> o_asym == lean(
      $past(i_taps, 3)
  ))
  else $error("mrd_eqad_asym: o_asym does not follow the X rows of three cycles before");

endmodule
