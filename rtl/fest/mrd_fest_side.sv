// Side of the peak interpolation. We hold the complex bins k-1, k and k+1 of
// both polarizations and take the sign of the summed Re[(A - C) conj(2B - A - C)],
// which points to the neighbour that the tone leans to. The pipeline runs
// freely on the held bins and settles six cycles after the last one arrives.
module mrd_fest_side
  import mrd_fest_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_left,
    input  logic          i_right,
    input  logic          i_centre,
    input  mrd_fest_val_t i_nb_x,
    input  mrd_fest_val_t i_nb_y,
    input  mrd_fest_val_t i_centre_x,
    input  mrd_fest_val_t i_centre_y,
    output logic          o_right
);

  localparam int unsigned DIFF_W = FFT_W + 2;
  localparam int unsigned LOW_W = DIFF_W / 2;
  localparam int unsigned PART_W = DIFF_W + LOW_W + 1;
  localparam int unsigned PRODUCT_W = 2 * DIFF_W;
  localparam int unsigned ACC_W = PRODUCT_W + 2;
  localparam int unsigned TERMS = 4;

  // Held bins
  mrd_fest_val_t left_x_r;
  mrd_fest_val_t left_y_r;
  mrd_fest_val_t right_x_r;
  mrd_fest_val_t right_y_r;
  mrd_fest_val_t centre_x_r;
  mrd_fest_val_t centre_y_r;

  always_ff @(posedge i_clk) begin
    if (i_left) begin
      left_x_r <= i_nb_x;
      left_y_r <= i_nb_y;
    end
    if (i_right) begin
      right_x_r <= i_nb_x;
      right_y_r <= i_nb_y;
    end
    if (i_centre) begin
      centre_x_r <= i_centre_x;
      centre_y_r <= i_centre_y;
    end
  end

  // Stage 1 differences, terms in the order x.re, x.im, y.re, y.im
  logic signed [FFT_W-1:0] left_c  [TERMS];
  logic signed [FFT_W-1:0] right_c [TERMS];
  logic signed [FFT_W-1:0] centre_c[TERMS];

  assign left_c   = '{left_x_r.re, left_x_r.im, left_y_r.re, left_y_r.im};
  assign right_c  = '{right_x_r.re, right_x_r.im, right_y_r.re, right_y_r.im};
  assign centre_c = '{centre_x_r.re, centre_x_r.im, centre_y_r.re, centre_y_r.im};

  logic signed [DIFF_W-1:0] outer_r[TERMS];
  logic signed [DIFF_W-1:0] curve_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TERMS; t++) begin
      outer_r[t] <= DIFF_W'(left_c[t]) - DIFF_W'(right_c[t]);
      curve_r[t] <= (DIFF_W'(centre_c[t]) <<< 1) - DIFF_W'(left_c[t]) - DIFF_W'(right_c[t]);
    end
  end

  // Stage 2 partial products on the two halves of the curvature
  logic signed [PART_W-1:0] low_r [TERMS];
  logic signed [PART_W-1:0] high_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TERMS; t++) begin
      low_r[t]  <= PART_W'(outer_r[t]) * $signed({1'b0, curve_r[t][LOW_W-1:0]});
      high_r[t] <= PART_W'(outer_r[t]) * PART_W'($signed(curve_r[t][DIFF_W-1:LOW_W]));
    end
  end

  // Stage 3 products
  logic signed [PRODUCT_W-1:0] prod_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TERMS; t++) begin
      prod_r[t] <= (PRODUCT_W'(high_r[t]) <<< LOW_W) + PRODUCT_W'(low_r[t]);
    end
  end

  // Stages 4 and 5 sum and sign
  logic signed [ACC_W-1:0] pol_x_r;
  logic signed [ACC_W-1:0] pol_y_r;

  always_ff @(posedge i_clk) begin
    pol_x_r <= ACC_W'(prod_r[0]) + ACC_W'(prod_r[1]);
    pol_y_r <= ACC_W'(prod_r[2]) + ACC_W'(prod_r[3]);
    o_right <= (pol_x_r + pol_y_r) >= 0;
  end

  // Assertions
  // verilog_format: off
  a_one_bin_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_left && i_right));
  // verilog_format: on

endmodule
