// Power of the last FFT stage and peak tracking. Each cycle brings two bins of
// both polarizations, whose powers are summed over the polarizations, and the
// pair is reduced to its larger bin before the running peak and total are
// updated. A single bin read back for interpolation takes the same power path.
module mrd_fest_peak
  import mrd_fest_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Two bins of the last stage, or one bin read back
    input  logic                        i_pair,
    input  logic                        i_first,
    input  logic                        i_single,
    input  logic          [ ADDR_W-1:0] i_bin_top,
    input  logic          [ ADDR_W-1:0] i_bin_bot,
    input  mrd_fest_val_t               i_x_top,
    input  mrd_fest_val_t               i_x_bot,
    input  mrd_fest_val_t               i_y_top,
    input  mrd_fest_val_t               i_y_bot,
    // Results
    output logic          [  POW_W-1:0] o_peak_pow,
    output logic          [ ADDR_W-1:0] o_peak_bin,
    output logic          [TOTAL_W-1:0] o_total,
    output logic                        o_single_valid,
    output logic          [  POW_W-1:0] o_single_pow
);

  localparam int unsigned SQ_W = 2 * FFT_W;
  localparam int unsigned MAG_W = SQ_W + 1;
  localparam int unsigned PAIR_W = POW_W + 1;
  localparam int unsigned DEPTH = 4;

  function automatic logic [SQ_W-1:0] square(logic signed [FFT_W-1:0] value);
    return SQ_W'($signed(SQ_W'(value)) * $signed(SQ_W'(value)));
  endfunction

  // Control delay line
  logic [ DEPTH-1:0] pair_r;
  logic [ DEPTH-1:0] first_r;
  logic [ DEPTH-2:0] single_r;
  logic [ADDR_W-1:0] bin_top_r[DEPTH-1];
  logic [ADDR_W-1:0] bin_bot_r[DEPTH-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r   <= '0;
      first_r  <= '0;
      single_r <= '0;
    end else begin
      pair_r   <= {pair_r[DEPTH-2:0], i_pair};
      first_r  <= {first_r[DEPTH-2:0], i_first};
      single_r <= {single_r[DEPTH-3:0], i_single};
    end
  end

  always_ff @(posedge i_clk) begin
    bin_top_r[0] <= i_bin_top;
    bin_bot_r[0] <= i_bin_bot;
    for (int i = 1; i < DEPTH - 1; i++) begin
      bin_top_r[i] <= bin_top_r[i-1];
      bin_bot_r[i] <= bin_bot_r[i-1];
    end
  end

  // Stage 1 squares
  logic [SQ_W-1:0] sq_r[8];

  always_ff @(posedge i_clk) begin
    sq_r[0] <= square(i_x_top.re);
    sq_r[1] <= square(i_x_top.im);
    sq_r[2] <= square(i_x_bot.re);
    sq_r[3] <= square(i_x_bot.im);
    sq_r[4] <= square(i_y_top.re);
    sq_r[5] <= square(i_y_top.im);
    sq_r[6] <= square(i_y_bot.re);
    sq_r[7] <= square(i_y_bot.im);
  end

  // Stage 2 magnitudes
  logic [MAG_W-1:0] mag_r[4];

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 4; v++) mag_r[v] <= MAG_W'(sq_r[2*v]) + MAG_W'(sq_r[2*v+1]);
  end

  // Stage 3 powers of both polarizations
  logic [POW_W-1:0] pow_top_r;
  logic [POW_W-1:0] pow_bot_r;

  always_ff @(posedge i_clk) begin
    pow_top_r <= POW_W'(mag_r[0]) + POW_W'(mag_r[2]);
    pow_bot_r <= POW_W'(mag_r[1]) + POW_W'(mag_r[3]);
  end

  assign o_single_valid = single_r[2];
  assign o_single_pow   = pow_top_r;

  // Stage 4 larger bin of the pair
  logic [ POW_W-1:0] best_pow_r;
  logic [ADDR_W-1:0] best_bin_r;
  logic [PAIR_W-1:0] pair_sum_r;

  always_ff @(posedge i_clk) begin
    if (pow_top_r >= pow_bot_r) begin
      best_pow_r <= pow_top_r;
      best_bin_r <= bin_top_r[2];
    end else begin
      best_pow_r <= pow_bot_r;
      best_bin_r <= bin_bot_r[2];
    end
    pair_sum_r <= PAIR_W'(pow_top_r) + PAIR_W'(pow_bot_r);
  end

  // Stage 5 running peak and total
  logic take;

  assign take = first_r[3] || (best_pow_r > o_peak_pow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_peak_pow <= '0;
      o_peak_bin <= '0;
      o_total    <= '0;
    end else if (pair_r[3]) begin
      if (take) begin
        o_peak_pow <= best_pow_r;
        o_peak_bin <= best_bin_r;
      end
      o_total <= (first_r[3] ? '0 : o_total) + TOTAL_W'(pair_sum_r);
    end
  end

  // Assertions
  // verilog_format: off
  a_single_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pair && i_single));

  a_first_in_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_pair);
  // verilog_format: on

endmodule
