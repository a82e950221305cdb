// Rotation of the Y rows by e^(-j angle), one column per cycle. The angle is
// rounded to the 1,024-entry sine table, and each product is rounded back to
// tap precision and clamped.
module mrd_eqad_rotate
  import mrd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    // Fraction of a turn
    input  logic signed  [     ANGLE_W-1:0] i_angle,
    input  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] i_work,
    output logic                            o_col_we,
    output logic         [             3:0] o_col,
    output mrd_tap_acc_t [  EQ_FILTERS-1:0] o_col_data,
    output logic                            o_done
);

  localparam int unsigned PROD_W = TAP_ACC_W + TRIG_W;
  localparam int unsigned IDX_SHIFT = ANGLE_W - TRIG_ADDR_W;
  localparam logic signed [PROD_W:0] ROUND_HALF = (PROD_W + 1)'(2 ** (TRIG_FRAC - 1));
  localparam logic signed [TAP_ACC_W-1:0] PART_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] PART_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};
  localparam logic signed [PROD_W:0] ACC_MAX = (PROD_W + 1)'(PART_MAX);
  localparam logic signed [PROD_W:0] ACC_MIN = (PROD_W + 1)'(PART_MIN);
  localparam int unsigned ROWS = 2;

  function automatic logic signed [TAP_ACC_W-1:0] round_clamp(logic signed [PROD_W:0] sum);
    logic signed [PROD_W:0] value;
    value = (sum + ROUND_HALF) >>> TRIG_FRAC;
    if (value > ACC_MAX) return ACC_MAX[TAP_ACC_W-1:0];
    if (value < ACC_MIN) return ACC_MIN[TAP_ACC_W-1:0];
    return value[TAP_ACC_W-1:0];
  endfunction

  // Column walk and table lookup
  logic running_r;
  logic [3:0] col_r;
  logic [TRIG_ADDR_W-1:0] idx;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;

  assign idx = TRIG_ADDR_W'((ANGLE_W'(i_angle) + ANGLE_W'(2 ** (IDX_SHIFT - 1))) >> IDX_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      col_r     <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      col_r     <= '0;
    end else if (running_r) begin
      col_r <= col_r + 1'b1;
      if (col_r == 4'(EQ_TAPS - 1)) running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cos_r <= mrd_trig_pkg::COS_TABLE[idx];
      sin_r <= mrd_trig_pkg::SIN_TABLE[idx];
    end
  end

  // Read, products and sums
  logic [2:0] valid_r;
  logic [1:0][3:0] col_pipe_r;
  mrd_tap_acc_t tap_r[ROWS];
  logic signed [PROD_W-1:0] prod_rc_r[ROWS];
  logic signed [PROD_W-1:0] prod_is_r[ROWS];
  logic signed [PROD_W-1:0] prod_ic_r[ROWS];
  logic signed [PROD_W-1:0] prod_rs_r[ROWS];
  mrd_tap_acc_t [EQ_FILTERS-1:0] col_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], running_r};
    end
    col_pipe_r <= {col_pipe_r[0], col_r};
  end

  always_ff @(posedge i_clk) begin
    tap_r[0] <= i_work[int'(FILT_YX)*EQ_TAPS+int'(col_r)];
    tap_r[1] <= i_work[int'(FILT_YY)*EQ_TAPS+int'(col_r)];
    for (int r = 0; r < ROWS; r++) begin
      prod_rc_r[r] <= PROD_W'(tap_r[r].re) * PROD_W'(cos_r);
      prod_is_r[r] <= PROD_W'(tap_r[r].im) * PROD_W'(sin_r);
      prod_ic_r[r] <= PROD_W'(tap_r[r].im) * PROD_W'(cos_r);
      prod_rs_r[r] <= PROD_W'(tap_r[r].re) * PROD_W'(sin_r);
    end
    col_data_r <= '0;
    for (int r = 0; r < ROWS; r++) begin
      col_data_r[int'(FILT_YX)+r].re <= round_clamp(
          (PROD_W + 1)'(prod_rc_r[r]) + (PROD_W + 1)'(prod_is_r[r])
      );
      col_data_r[int'(FILT_YX)+r].im <= round_clamp(
          (PROD_W + 1)'(prod_ic_r[r]) - (PROD_W + 1)'(prod_rs_r[r])
      );
    end
  end

  logic done_r;
  logic col_we_r;
  logic [3:0] col_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_we_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      col_we_r <= valid_r[1];
      done_r   <= valid_r[1] && col_pipe_r[1] == 4'(EQ_TAPS - 1);
    end
    col_out_r <= col_pipe_r[1];
  end

  assign o_col_we   = col_we_r;
  assign o_col      = col_out_r;
  assign o_col_data = col_data_r;
  assign o_done     = done_r;

  // Assertions

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r && valid_r == '0)
  else $error("mrd_eqad_rotate: start while a rotation runs");

endmodule
