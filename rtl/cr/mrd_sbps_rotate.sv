// SBPS stage rotation by both test angles
//
// The window is turned by -pi/2^(STAGE+2) and +pi/2^(STAGE+2) at once. The
// cosine and sine factors are constants of the stage, so each product is a
// short shift-and-add over their canonical signed digits, and all terms of one
// output coordinate go into one sum with the rounding constant.
module mrd_sbps_rotate
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Window, and whether it holds a block (for the checks only)
    input  mrd_sbps_win_t i_z,
    input  logic          i_blk,
    // Registered, positive and negative test angle
    output mrd_sbps_win_t o_pos,
    output mrd_sbps_win_t o_neg
);

  localparam int unsigned COS = SBPS_ROT_COS[STAGE-1];
  localparam int unsigned SIN = SBPS_ROT_SIN[STAGE-1];
  localparam int unsigned DIGITS = SBPS_ROT_FRAC + 3;
  localparam int unsigned PROD_W = SBPS_W + SBPS_ROT_FRAC + 2;
  localparam mrd_sbps_coord_t CHECK_LIMIT = SBPS_W'(1 << (SBPS_W - 2));

  // Non-adjacent form: k = plus - minus
  localparam int unsigned COS_PLUS = ((3 * COS) & ((3 * COS) ^ COS)) >> 1;
  localparam int unsigned COS_MINUS = (COS & ((3 * COS) ^ COS)) >> 1;
  localparam int unsigned SIN_PLUS = ((3 * SIN) & ((3 * SIN) ^ SIN)) >> 1;
  localparam int unsigned SIN_MINUS = (SIN & ((3 * SIN) ^ SIN)) >> 1;

  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1 << (SBPS_ROT_FRAC - 1));

  typedef logic signed [PROD_W-1:0] prod_t;

  function automatic prod_t scale(mrd_sbps_coord_t x, int unsigned plus, int unsigned minus);
    prod_t wide;
    prod_t acc;
    wide = PROD_W'(x);
    acc  = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      if (plus[digit]) begin
        acc = acc + (wide <<< digit);
      end
      if (minus[digit]) begin
        acc = acc - (wide <<< digit);
      end
    end
    return acc;
  endfunction

  // Bits above the kept coordinate must repeat its sign
  localparam int unsigned HEAD = SBPS_ROT_FRAC + SBPS_W - 1;

  function automatic logic fits(logic [PROD_W-1:HEAD] head);
    return (&head) || !(|head);
  endfunction

  prod_t [SBPS_LANES-1:0] pos_re;
  prod_t [SBPS_LANES-1:0] pos_im;
  prod_t [SBPS_LANES-1:0] neg_re;
  prod_t [SBPS_LANES-1:0] neg_im;

  always_comb begin
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      pos_re[lane] = scale(i_z[lane].re, COS_PLUS, COS_MINUS) +
          scale(i_z[lane].im, SIN_PLUS, SIN_MINUS) + ROUND;
      pos_im[lane] = scale(i_z[lane].im, COS_PLUS, COS_MINUS) -
          scale(i_z[lane].re, SIN_PLUS, SIN_MINUS) + ROUND;
      neg_re[lane] = scale(i_z[lane].re, COS_PLUS, COS_MINUS) -
          scale(i_z[lane].im, SIN_PLUS, SIN_MINUS) + ROUND;
      neg_im[lane] = scale(i_z[lane].im, COS_PLUS, COS_MINUS) +
          scale(i_z[lane].re, SIN_PLUS, SIN_MINUS) + ROUND;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      o_pos[lane].re <= pos_re[lane][SBPS_ROT_FRAC+:SBPS_W];
      o_pos[lane].im <= pos_im[lane][SBPS_ROT_FRAC+:SBPS_W];
      o_neg[lane].re <= neg_re[lane][SBPS_ROT_FRAC+:SBPS_W];
      o_neg[lane].im <= neg_im[lane][SBPS_ROT_FRAC+:SBPS_W];
    end
  end

  // Assertions

  // A block's window comes from 10-bit symbols and stays inside half the
  // range, so its rotation must never overflow. Windows between blocks may
  // hold anything (lanes not yet written after reset, for example).
  // verilog_format: off
  for (genvar lane = 0; lane < SBPS_LANES; lane++) begin : g_check
    a_window_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk |-> ((i_z[lane].re < CHECK_LIMIT) && (i_z[lane].re > -CHECK_LIMIT) &&
                 (i_z[lane].im < CHECK_LIMIT) && (i_z[lane].im > -CHECK_LIMIT)));

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk |->
      (fits(pos_re[lane][PROD_W-1:HEAD]) && fits(pos_im[lane][PROD_W-1:HEAD]) &&
       fits(neg_re[lane][PROD_W-1:HEAD]) && fits(neg_im[lane][PROD_W-1:HEAD])));
  end
  // verilog_format: on

endmodule
