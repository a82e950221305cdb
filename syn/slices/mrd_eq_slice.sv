// Layout slice of mrd_eq: one complex 11-tap filter of one output slot. The
// window and taps are registered here as mrd_eq registers them, so the product
// stage starts from flops as it does in the unit. The slot's second filter gets
// zero taps and samples, and synthesis removes it.
module mrd_eq_slice
  import mrd_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  mrd_fe_sym_t i_win  [EQ_TAPS],
    input  mrd_tap_t    i_taps [EQ_TAPS],
    output mrd_sym_t    o_sym
);

  mrd_fe_sym_t       win_r    [EQ_TAPS];
  mrd_tap_t          taps_r   [EQ_TAPS];
  mrd_fe_sym_t       win_zero [EQ_TAPS];
  mrd_tap_t          taps_zero[EQ_TAPS];
  mrd_sym_t    [0:0] sym;

  always_ff @(posedge i_clk) begin
    win_r  <= i_win;
    taps_r <= i_taps;
  end

  always_comb begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      win_zero[k]  = '0;
      taps_zero[k] = '0;
    end
  end

  mrd_eq_mac #(
      .PARALLEL(1)
  ) u_mac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_win_a (win_r),
      .i_win_b (win_zero),
      .i_taps_a(taps_r),
      .i_taps_b(taps_zero),
      .o_sym   (sym)
  );

  assign o_sym = sym[0];

endmodule
