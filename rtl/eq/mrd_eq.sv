// 2x2 butterfly equalizer, four 11-tap complex FIRs across both polarizations.
// Each output symbol needs five symbols on either side, so we hold one word of
// look-ahead and assemble a window of the current word with its neighbours'
// edges before the multipliers. The tap set travels with its input word, and
// one mrd_eq_mac per output polarization does the arithmetic for all slots.
// Samples, taps and sums have no reset, and only the sideband is cleared.
module mrd_eq
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  mrd_side_t                      i_side,
    input  mrd_fe_sym_t [    PARALLEL-1:0] i_x,
    input  mrd_fe_sym_t [    PARALLEL-1:0] i_y,
    // Index f*EQ_TAPS + k, filters in mrd_filt_e order
    input  mrd_tap_t    [EQ_TAP_COUNT-1:0] i_taps,
    output mrd_side_t                      o_side,
    output mrd_sym_t    [    PARALLEL-1:0] o_x,
    output mrd_sym_t    [    PARALLEL-1:0] o_y
);

  localparam int unsigned AHEAD = EQ_MAIN;
  localparam int unsigned BEHIND = EQ_TAPS - 1 - EQ_MAIN;
  localparam int unsigned SPAN = PARALLEL + EQ_TAPS - 1;
  localparam int unsigned MAC_LAT = 5;
  localparam int unsigned WINDOW_LAT = 3;

  if (WINDOW_LAT + MAC_LAT != LAT_EQ) begin : g_latency_check
    $error("mrd_eq pipeline does not add up to LAT_EQ");
  end

  // Input, look-ahead and window registers
  mrd_fe_sym_t x_in_r    [    PARALLEL];
  mrd_fe_sym_t y_in_r    [    PARALLEL];
  mrd_fe_sym_t x_mid_r   [    PARALLEL];
  mrd_fe_sym_t y_mid_r   [    PARALLEL];
  mrd_fe_sym_t x_win_r   [        SPAN];
  mrd_fe_sym_t y_win_r   [        SPAN];
  mrd_tap_t    taps_in_r [EQ_TAP_COUNT];
  mrd_tap_t    taps_mid_r[EQ_TAP_COUNT];
  mrd_tap_t    taps_win_r[  EQ_FILTERS] [EQ_TAPS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PARALLEL; k++) begin
      x_in_r[k] <= i_x[k];
      y_in_r[k] <= i_y[k];
    end
    x_mid_r <= x_in_r;
    y_mid_r <= y_in_r;
  end

  // The window stage re-registers samples and taps although they are already
  // flops. The taps fan out to every slot and each sample to 44 multipliers,
  // so synthesis gets a whole cycle to buffer and replicate them.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BEHIND; i++) begin
      x_win_r[i] <= x_win_r[PARALLEL+i];
      y_win_r[i] <= y_win_r[PARALLEL+i];
    end
    for (int k = 0; k < PARALLEL; k++) begin
      x_win_r[BEHIND+k] <= x_mid_r[k];
      y_win_r[BEHIND+k] <= y_mid_r[k];
    end
    for (int i = 0; i < AHEAD; i++) begin
      x_win_r[BEHIND+PARALLEL+i] <= x_in_r[i];
      y_win_r[BEHIND+PARALLEL+i] <= y_in_r[i];
    end
  end

  // Taps follow their word
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < EQ_TAP_COUNT; t++) begin
      taps_in_r[t] <= i_taps[t];
    end
    taps_mid_r <= taps_in_r;
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        taps_win_r[f][k] <= taps_mid_r[f*EQ_TAPS+k];
      end
    end
  end

  // Output polarizations
  mrd_eq_mac #(
      .PARALLEL(PARALLEL)
  ) u_mac_x (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_win_a (x_win_r),
      .i_win_b (y_win_r),
      .i_taps_a(taps_win_r[FILT_XX]),
      .i_taps_b(taps_win_r[FILT_XY]),
      .o_sym   (o_x)
  );

  mrd_eq_mac #(
      .PARALLEL(PARALLEL)
  ) u_mac_y (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_win_a (x_win_r),
      .i_win_b (y_win_r),
      .i_taps_a(taps_win_r[FILT_YX]),
      .i_taps_b(taps_win_r[FILT_YY]),
      .o_sym   (o_y)
  );

  // Sideband delay
  mrd_side_t [LAT_EQ-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r <= {side_r[LAT_EQ-2:0], i_side};
    end
  end

  assign o_side = side_r[LAT_EQ-1];

  // Assertions

  a_side_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* LAT_EQ] |=> o_side == $past(
      i_side, LAT_EQ
  ))
  else $error("mrd_eq: o_side is not i_side delayed by LAT_EQ");

  a_taps_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.valid |-> !$isunknown(i_taps))
  else $error("mrd_eq: unknown taps on a valid word");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid |-> !$isunknown({o_x, o_y}))
  else $error("mrd_eq: unknown output on a valid word");

endmodule
