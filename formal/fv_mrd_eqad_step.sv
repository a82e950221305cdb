// Formal harness of the tap step: in one column walk every column is written
// once, in order, and its sum takes every capture position exactly once
module fv_mrd_eqad_step
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter  int unsigned PARALLEL  = 128,
    localparam int unsigned POSITIONS = capture_positions(PARALLEL),
    localparam int unsigned POS_W     = $clog2(POSITIONS)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic         [       POS_W-1:0] i_pick,
    input logic         [             4:0] i_mu_shift,
    input logic         [             3:0] i_leak_shift,
    input mrd_tap_acc_t [EQ_TAP_COUNT-1:0] i_work
);

  // Start in cycle 1, first write 10 cycles later, then one column every four
  // cycles, and done with the last write 50 cycles after the start
  localparam int unsigned START = 1;
  localparam int unsigned FIRST_WRITE = START + 10;
  localparam int unsigned LAST_WRITE = FIRST_WRITE + 4 * (EQ_TAPS - 1);
  localparam int unsigned CYCLE_W = 7;
  // Window value of the picked position at tap index j is (j + 1) in X and
  // Y_SCALE (j + 1) in Y
  localparam int unsigned Y_SCALE = 16;

  // Reset in cycle 0 only, and one start
  logic [CYCLE_W-1:0] cycle_r = '0;

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) cycle_r <= cycle_r + 1'b1;
  end

  always_comb begin
    assume (i_rst_n == (cycle_r != '0));
  end

  logic start;

  assign start = (cycle_r == CYCLE_W'(START));

  // The data path is narrowed to mark one position, picked by the solver in
  // the reset cycle and held, as mrd_eqad holds the capture. Its windows
  // carry the tap index, every other window is zero, and the errors are 1 in
  // X and the imaginary unit in Y, so each column sum counts the reads of the
  // picked position.
  logic [POS_W-1:0] pick_r;

  always_ff @(posedge i_clk) begin
    if (cycle_r == '0) pick_r <= i_pick;
  end

  mrd_err_t [POSITIONS-1:0] err_x;
  mrd_err_t [POSITIONS-1:0] err_y;
  mrd_fe_sym_t [POSITIONS-1:0][EQ_TAPS-1:0] win_x;
  mrd_fe_sym_t [POSITIONS-1:0][EQ_TAPS-1:0] win_y;

  always_comb begin
    for (int p = 0; p < int'(POSITIONS); p++) begin
      err_x[p] = '{re: ERR_W'(1), im: '0};
      err_y[p] = '{re: '0, im: ERR_W'(1)};
      for (int j = 0; j < EQ_TAPS; j++) begin
        win_x[p][j] = '0;
        win_y[p][j] = '0;
        if (pick_r == POS_W'(p)) begin
          win_x[p][j].re = FE_W'(j + 1);
          win_y[p][j].re = FE_W'(Y_SCALE * (j + 1));
        end
      end
    end
  end

  logic col_we;
  logic [3:0] col;
  logic done;
  logic signed [EQ_FILTERS-1:0][31:0] col_sum_re;
  logic signed [EQ_FILTERS-1:0][31:0] col_sum_im;

  // Read beforehand at POSITIONS, with its own assertions left out
  fv_mrd_eqad_step_probe u_probe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_mu_shift  (i_mu_shift),
      .i_leak_shift(i_leak_shift),
      .i_err_x     (err_x),
      .i_err_y     (err_y),
      .i_win_x     (win_x),
      .i_win_y     (win_y),
      .i_work      (i_work),
      .o_col_we    (col_we),
      .o_col       (col),
      .o_col_data  (),
      .o_done      (done),
      .o_grad_re   (col_sum_re),
      .o_grad_im   (col_sum_im)
  );

  // Write schedule
  logic write_due;
  logic [3:0] due_col;

  always_comb begin
    write_due = 1'b0;
    due_col   = '0;
    for (int k = 0; k < EQ_TAPS; k++) begin
      if (cycle_r == CYCLE_W'(FIRST_WRITE + 4 * k)) begin
        write_due = 1'b1;
        due_col   = 4'(k);
      end
    end
  end

  // Reference sums. Tap k takes window index 10 - k, and filter f = 2 o + i
  // has e conj(s) = s.re on the real part in X output and on the imaginary
  // part in Y output.
  logic signed [31:0] want_re[EQ_FILTERS][EQ_TAPS];
  logic signed [31:0] want_im[EQ_FILTERS][EQ_TAPS];

  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        logic signed [31:0] value;
        value = 32'(EQ_TAPS - k) * ((f % 2 == 0) ? 32'sd1 : 32'(Y_SCALE));
        want_re[f][k] = (f < 2) ? value : '0;
        want_im[f][k] = (f < 2) ? '0 : value;
      end
    end
  end

  // Checks
  always_ff @(posedge i_clk) begin
    if (cycle_r != '0) begin
      f_write : assert (col_we == write_due);
      f_done : assert (done == (cycle_r == CYCLE_W'(LAST_WRITE)));
      if (write_due) begin
        f_col : assert (col == due_col);
      end
    end
  end

  // The column sum is complete two cycles before its write
  for (genvar f = 0; f < EQ_FILTERS; f++) begin : g_check
    for (genvar k = 0; k < EQ_TAPS; k++) begin : g_tap
      always_ff @(posedge i_clk) begin
        if (cycle_r == CYCLE_W'(FIRST_WRITE + 4 * k - 2)) begin
          f_sum_re : assert (col_sum_re[f] == want_re[f][k]);
          f_sum_im : assert (col_sum_im[f] == want_im[f][k]);
        end
      end
    end
  end

endmodule
