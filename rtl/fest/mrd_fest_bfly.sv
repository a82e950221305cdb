// Radix-2 butterfly of one polarization, with a fixed stage scale of one half
module mrd_fest_bfly
  import mrd_fest_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  mrd_fest_val_t            i_a,
    input  mrd_fest_val_t            i_b,
    input  logic signed   [TW_W-1:0] i_cos,
    input  logic signed   [TW_W-1:0] i_sin,
    input  logic                     i_live,
    output mrd_fest_val_t            o_top,
    output mrd_fest_val_t            o_bot
);

  localparam int unsigned SHIFT = TW_FRAC + 1;
  localparam int unsigned BIAS_W = FFT_W + 1;

  // Stage 1 operands
  mrd_fest_val_t a_r;
  mrd_fest_val_t b_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  // Stage 2 products. The rounding half of the final shift is 2^TW_FRAC, so
  // it is added to A here as one LSB.
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;
  logic signed [BIAS_W-1:0] a_re_r;
  logic signed [BIAS_W-1:0] a_im_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= PROD_W'(b_r.re) * PROD_W'(i_cos);
    im_sin_r <= PROD_W'(b_r.im) * PROD_W'(i_sin);
    im_cos_r <= PROD_W'(b_r.im) * PROD_W'(i_cos);
    re_sin_r <= PROD_W'(b_r.re) * PROD_W'(i_sin);
    a_re_r   <= BIAS_W'(a_r.re) + BIAS_W'(1);
    a_im_r   <= BIAS_W'(a_r.im) + BIAS_W'(1);
  end

  // Stage 3 twiddle sums
  logic signed [TERM_W-1:0] t_re_r;
  logic signed [TERM_W-1:0] t_im_r;
  logic signed [BIAS_W-1:0] a2_re_r;
  logic signed [BIAS_W-1:0] a2_im_r;

  always_ff @(posedge i_clk) begin
    t_re_r  <= TERM_W'(re_cos_r) + TERM_W'(im_sin_r);
    t_im_r  <= TERM_W'(im_cos_r) - TERM_W'(re_sin_r);
    a2_re_r <= a_re_r;
    a2_im_r <= a_im_r;
  end

  // Stage 4 outputs
  logic signed [SUM_W-1:0] top_re;
  logic signed [SUM_W-1:0] top_im;
  logic signed [SUM_W-1:0] bot_re;
  logic signed [SUM_W-1:0] bot_im;

  assign top_re = (SUM_W'(a2_re_r) <<< TW_FRAC) + SUM_W'(t_re_r);
  assign top_im = (SUM_W'(a2_im_r) <<< TW_FRAC) + SUM_W'(t_im_r);
  assign bot_re = (SUM_W'(a2_re_r) <<< TW_FRAC) - SUM_W'(t_re_r);
  assign bot_im = (SUM_W'(a2_im_r) <<< TW_FRAC) - SUM_W'(t_im_r);

  always_ff @(posedge i_clk) begin
    o_top.re <= FFT_W'(top_re >>> SHIFT);
    o_top.im <= FFT_W'(top_im >>> SHIFT);
    o_bot.re <= FFT_W'(bot_re >>> SHIFT);
    o_bot.im <= FFT_W'(bot_im >>> SHIFT);
  end

  // Assertions
  // verilog_format: off
  a_top_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |->
      (top_re >>> SHIFT) == SUM_W'(FFT_W'(top_re >>> SHIFT)) &&
      (top_im >>> SHIFT) == SUM_W'(FFT_W'(top_im >>> SHIFT)));

  a_bot_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |->
      (bot_re >>> SHIFT) == SUM_W'(FFT_W'(bot_re >>> SHIFT)) &&
      (bot_im >>> SHIFT) == SUM_W'(FFT_W'(bot_im >>> SHIFT)));
  // verilog_format: on

endmodule
