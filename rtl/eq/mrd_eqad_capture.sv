// Capture of the adaptation positions. On i_take the input windows of the
// capture slots are registered from the word entering mrd_eq, and LAT_EQ
// cycles later the equalizer outputs of the same word. At the positions that
// the polarization guard sums, Y is also kept at the two neighbours on either
// side. Everything is held until the next capture.
module mrd_eqad_capture
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter  int unsigned PARALLEL  = 128,
    localparam int unsigned POSITIONS = capture_positions(PARALLEL)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_take,
    // Word entering mrd_eq and the equalizer output
    input  mrd_fe_sym_t [       PARALLEL-1:0]                 i_x,
    input  mrd_fe_sym_t [       PARALLEL-1:0]                 i_y,
    input  mrd_sym_t    [       PARALLEL-1:0]                 i_eq_x,
    input  mrd_sym_t    [       PARALLEL-1:0]                 i_eq_y,
    // Window index j holds sample n - EQ_MAIN + j of position n
    output mrd_fe_sym_t [      POSITIONS-1:0][   EQ_TAPS-1:0] o_win_x,
    output mrd_fe_sym_t [      POSITIONS-1:0][   EQ_TAPS-1:0] o_win_y,
    // Outputs, and o_guard_y lag l at guard position n + l - GUARD_REACH
    output mrd_sym_t    [      POSITIONS-1:0]                 o_out_x,
    output mrd_sym_t    [      POSITIONS-1:0]                 o_out_y,
    output mrd_sym_t    [GUARD_POSITIONS-1:0][GUARD_LAGS-1:0] o_guard_y,
    output logic                                              o_out_valid
);

  for (genvar p = 0; p < POSITIONS; p++) begin : g_slot_check
    if (capture_slot(
            PARALLEL, p
        ) < EQ_MAIN || capture_slot(
            PARALLEL, p
        ) + EQ_TAPS - EQ_MAIN > PARALLEL) begin : g_bad
      $error("mrd_eqad_capture: capture window leaves the word");
    end
  end

  // Output strobe
  logic [LAT_EQ-1:0] take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= {take_r[LAT_EQ-2:0], i_take};
    end
  end

  // Windows. The first and last windows reach the ends of the word, so we
  // register the whole word once and take the overlapping windows from it.
  mrd_fe_sym_t [PARALLEL-1:0] word_x_r;
  mrd_fe_sym_t [PARALLEL-1:0] word_y_r;

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      word_x_r <= i_x;
      word_y_r <= i_y;
    end
  end

  for (genvar p = 0; p < POSITIONS; p++) begin : g_window
    for (genvar j = 0; j < EQ_TAPS; j++) begin : g_sample
      assign o_win_x[p][j] = word_x_r[capture_slot(PARALLEL, p)-EQ_MAIN+j];
      assign o_win_y[p][j] = word_y_r[capture_slot(PARALLEL, p)-EQ_MAIN+j];
    end
  end

  // Outputs of the same word
  mrd_sym_t [POSITIONS-1:0] out_x_r;
  mrd_sym_t [POSITIONS-1:0] out_y_r;
  mrd_sym_t [GUARD_POSITIONS-1:0][GUARD_LAGS-1:0] guard_y_r;
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (take_r[LAT_EQ-1]) begin
      for (int p = 0; p < POSITIONS; p++) begin
        out_x_r[p] <= i_eq_x[capture_slot(PARALLEL, p)];
        out_y_r[p] <= i_eq_y[capture_slot(PARALLEL, p)];
      end
      for (int g = 0; g < GUARD_POSITIONS; g++) begin
        for (int l = 0; l < GUARD_LAGS; l++) begin
          guard_y_r[g][l] <=
              i_eq_y[capture_slot(PARALLEL, guard_position(PARALLEL, g))+l-GUARD_REACH];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= take_r[LAT_EQ-1];
    end
  end

  assign o_out_x     = out_x_r;
  assign o_out_y     = out_y_r;
  assign o_guard_y   = guard_y_r;
  assign o_out_valid = out_valid_r;

  // Assertions

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> take_r == '0)
  else $error("mrd_eqad_capture: a capture while another is in flight");

endmodule
