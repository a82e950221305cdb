// IQ-skew correction for one polarization.
// The Q lane goes through the 7-tap fractional-delay filter of SKEW_TABLE, selected by
// the code of the word as it enters the front end, and the I lane is only delayed. The
// filter is centred on the output sample, so we hold each word for one cycle until the
// next word brings the three look-ahead samples, and slot k keeps holding sample k.
module mrd_fe_skew
  import mrd_pkg::*;
  import mrd_skew_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned Q_W = FE_W + FE_FRAC + 1,
    localparam int unsigned CODE_W = $clog2($size(SKEW_TABLE, 1))
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic signed [CODE_W-1:0] i_code,
    input  logic signed [  FE_W-1:0] i_i   [PARALLEL],
    input  logic signed [  FE_W-1:0] i_q   [PARALLEL],
    output logic signed [  FE_W-1:0] o_i   [PARALLEL],
    output logic signed [   Q_W-1:0] o_q   [PARALLEL]
);

  localparam int unsigned CODES = $size(SKEW_TABLE, 1);
  localparam int unsigned TAPS = $size(SKEW_TABLE, 2);
  localparam int unsigned CENTER = TAPS / 2;
  localparam int unsigned COEF_W = $bits(SKEW_TABLE[0][0]);
  localparam int unsigned COEF_FRAC = 10;
  localparam int unsigned DROP = COEF_FRAC - FE_FRAC;
  localparam int unsigned EXT_N = PARALLEL + 2 * CENTER;

  // Widths follow from the table, so a regenerated table cannot overflow them
  function automatic int unsigned coef_peak();
    int unsigned peak;
    peak = 1 << COEF_FRAC;
    for (int c = 0; c < CODES; c++) begin
      for (int k = 0; k < TAPS; k++) begin
        int unsigned magnitude;
        magnitude = (SKEW_TABLE[c][k] < 0) ? -int'(SKEW_TABLE[c][k]) : int'(SKEW_TABLE[c][k]);
        if (magnitude > peak) peak = magnitude;
      end
    end
    return peak;
  endfunction

  function automatic int unsigned gain_peak();
    int unsigned peak;
    peak = 1 << COEF_FRAC;
    for (int c = 0; c < CODES; c++) begin
      int unsigned total;
      total = 0;
      for (int k = 0; k < TAPS; k++) begin
        total += (SKEW_TABLE[c][k] < 0) ? -int'(SKEW_TABLE[c][k]) : int'(SKEW_TABLE[c][k]);
      end
      if (total > peak) peak = total;
    end
    return peak;
  endfunction

  localparam int unsigned HALF_SCALE = 1 << (FE_W - 1);
  localparam int unsigned PROD_W = $clog2(HALF_SCALE * coef_peak() + 1) + 1;
  localparam int unsigned SUM_W = $clog2(HALF_SCALE * gain_peak() + 1) + 1;

  typedef logic signed [COEF_W-1:0] coef_row_t[TAPS];

  function automatic coef_row_t unity_row();
    coef_row_t row;
    for (int k = 0; k < TAPS; k++) begin
      row[k] = (k == CENTER) ? COEF_W'(1 << COEF_FRAC) : '0;
    end
    return row;
  endfunction

  logic [CODE_W-1:0] index;
  coef_row_t coef_nxt;
  coef_row_t coef_r1;

  logic signed [FE_W-1:0] inphase_r2[PARALLEL];
  logic signed [FE_W-1:0] inphase_r3[PARALLEL];
  logic signed [FE_W-1:0] quadrature_r2[PARALLEL];
  logic signed [FE_W-1:0] tail_r[CENTER];
  logic signed [FE_W-1:0] ext[EXT_N];

  // Coefficients of the word, kept in step with it
  assign index = $unsigned(i_code) + CODE_W'(CODES / 2);
  assign coef_nxt = i_en ? SKEW_TABLE[index] : unity_row();

  always_ff @(posedge i_clk) begin
    coef_r1 <= coef_nxt;
  end

  // Look-ahead hold
  always_ff @(posedge i_clk) begin
    inphase_r2 <= i_i;
    quadrature_r2 <= i_q;
    for (int m = 0; m < CENTER; m++) begin
      tail_r[m] <= quadrature_r2[PARALLEL-CENTER+m];
    end
  end

  // Previous tail, this word, next head
  always_comb begin
    for (int m = 0; m < CENTER; m++) begin
      ext[m] = tail_r[m];
      ext[CENTER+PARALLEL+m] = i_q[m];
    end
    for (int j = 0; j < PARALLEL; j++) begin
      ext[CENTER+j] = quadrature_r2[j];
    end
  end

  // I lane delay
  always_ff @(posedge i_clk) begin
    inphase_r3 <= inphase_r2;
    o_i <= inphase_r3;
  end

  // Filter per slot, so synthesis maps one and reuses it
  for (genvar j = 0; j < PARALLEL; j++) begin : g_slot
    logic signed [FE_W-1:0] window[TAPS];

    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      assign window[k] = ext[j+2*CENTER-k];
    end

    mrd_fe_skew_slot #(
        .TAPS  (TAPS),
        .COEF_W(COEF_W),
        .PROD_W(PROD_W),
        .SUM_W (SUM_W),
        .DROP  (DROP),
        .Q_W   (Q_W)
    ) u_slot (
        .i_clk   (i_clk),
        .i_sample(window),
        .i_coef  (coef_r1),
        .o_q     (o_q[j])
    );
  end

  // Checks
  a_unity_when_off :
  assert property (@(posedge i_clk) !i_en |=> (coef_r1[CENTER] == COEF_W'(1 << COEF_FRAC))
      && (coef_r1[0] == '0) && (coef_r1[TAPS-1] == '0));

  logic signed [FE_W-1:0] check_in;
  logic signed [FE_W-1:0] check_out;
  assign check_in  = i_i[PARALLEL-1];
  assign check_out = o_i[PARALLEL-1];

  a_i_delay :
  assert property (@(posedge i_clk) ##3 1'b1 |-> (check_out == $past(check_in, 3)));

endmodule
