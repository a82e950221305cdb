// Layout slice of mrd_fest: the X butterfly and the power and peak stage behind
// it, which hold the unit's slowest paths between registers. Bank outputs,
// twiddles, bin addresses and stage flags come from registers in the unit, so
// they are registered here. The Y butterfly is left out to stay near 40,000
// cells, and its outputs, which are registers in the unit, come from input
// registers instead.
module mrd_fest_slice
  import mrd_fest_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  mrd_fest_val_t               i_x_a,
    input  mrd_fest_val_t               i_x_b,
    input  mrd_fest_val_t               i_y_top,
    input  mrd_fest_val_t               i_y_bot,
    input  logic signed   [   TW_W-1:0] i_cos,
    input  logic signed   [   TW_W-1:0] i_sin,
    input  logic                        i_live,
    input  logic                        i_pair,
    input  logic                        i_first,
    input  logic                        i_single,
    input  logic          [ ADDR_W-1:0] i_bin_top,
    input  logic          [ ADDR_W-1:0] i_bin_bot,
    output logic          [  POW_W-1:0] o_peak_pow,
    output logic          [ ADDR_W-1:0] o_peak_bin,
    output logic          [TOTAL_W-1:0] o_total,
    output logic                        o_single_valid,
    output logic          [  POW_W-1:0] o_single_pow
);

  mrd_fest_val_t              x_a_r;
  mrd_fest_val_t              x_b_r;
  mrd_fest_val_t              y_top_r;
  mrd_fest_val_t              y_bot_r;
  logic signed   [  TW_W-1:0] cos_r;
  logic signed   [  TW_W-1:0] sin_r;
  logic                       live_r;
  logic                       pair_r;
  logic                       first_r;
  logic                       single_r;
  logic          [ADDR_W-1:0] bin_top_r;
  logic          [ADDR_W-1:0] bin_bot_r;
  mrd_fest_val_t              x_top;
  mrd_fest_val_t              x_bot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= 1'b0;
      pair_r   <= 1'b0;
      first_r  <= 1'b0;
      single_r <= 1'b0;
    end else begin
      live_r   <= i_live;
      pair_r   <= i_pair;
      first_r  <= i_first;
      single_r <= i_single;
    end
    x_a_r     <= i_x_a;
    x_b_r     <= i_x_b;
    y_top_r   <= i_y_top;
    y_bot_r   <= i_y_bot;
    cos_r     <= i_cos;
    sin_r     <= i_sin;
    bin_top_r <= i_bin_top;
    bin_bot_r <= i_bin_bot;
  end

  mrd_fest_bfly u_bfly_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_a    (x_a_r),
      .i_b    (x_b_r),
      .i_cos  (cos_r),
      .i_sin  (sin_r),
      .i_live (live_r),
      .o_top  (x_top),
      .o_bot  (x_bot)
  );

  // A single bin read back enters on the X top input, as in the unit
  mrd_fest_peak u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pair        (pair_r),
      .i_first       (first_r),
      .i_single      (single_r),
      .i_bin_top     (bin_top_r),
      .i_bin_bot     (bin_bot_r),
      .i_x_top       (single_r ? x_a_r : x_top),
      .i_x_bot       (x_bot),
      .i_y_top       (y_top_r),
      .i_y_bot       (y_bot_r),
      .o_peak_pow    (o_peak_pow),
      .o_peak_bin    (o_peak_bin),
      .o_total       (o_total),
      .o_single_valid(o_single_valid),
      .o_single_pow  (o_single_pow)
  );

endmodule
