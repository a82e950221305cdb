// Gradient and tap step, one tap column (the four filters at one position)
// at a time. For column k the products e conj(s) of every capture position
// are summed over four cycles, a quarter of the positions in each, then each
// tap moves by the sum shifted down by the step shift and loses itself
// shifted down by LEAK_SHIFT. A column is read two cycles before it is
// written and no two columns overlap, so the serial walk needs no forwarding.
module mrd_eqad_step
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter int unsigned POSITIONS = 4
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start,
    input  logic         [             4:0]              i_mu_shift,
    input  logic         [             3:0]              i_leak_shift,
    // Errors of outputs X and Y and the input windows per position
    input  mrd_err_t     [   POSITIONS-1:0]              i_err_x,
    input  mrd_err_t     [   POSITIONS-1:0]              i_err_y,
    input  mrd_fe_sym_t  [   POSITIONS-1:0][EQ_TAPS-1:0] i_win_x,
    input  mrd_fe_sym_t  [   POSITIONS-1:0][EQ_TAPS-1:0] i_win_y,
    // Working taps and the column write
    input  mrd_tap_acc_t [EQ_TAP_COUNT-1:0]              i_work,
    output logic                                         o_col_we,
    output logic         [             3:0]              o_col,
    output mrd_tap_acc_t [  EQ_FILTERS-1:0]              o_col_data,
    output logic                                         o_done
);

  localparam int unsigned ROUNDS = 4;
  localparam int unsigned GROUP = POSITIONS / ROUNDS;
  localparam int unsigned ROUND_W = $clog2(ROUNDS);
  localparam int unsigned POS_W = $clog2(POSITIONS);
  localparam int unsigned PROD_W = ERR_W + FE_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SUM_ALL_W = SUM_W + $clog2(POSITIONS);
  localparam int unsigned G_W = (SUM_ALL_W > GRAD_W) ? SUM_ALL_W : GRAD_W;
  localparam int unsigned NEW_W = G_W + 2;
  localparam logic signed [TAP_ACC_W-1:0] PART_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] PART_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};
  localparam logic signed [NEW_W-1:0] ACC_MAX = NEW_W'(PART_MAX);
  localparam logic signed [NEW_W-1:0] ACC_MIN = NEW_W'(PART_MIN);

  if (GROUP * ROUNDS != POSITIONS || G_W < TAP_ACC_W) begin : g_size_check
    $error("mrd_eqad_step: positions not a multiple of four, or gradient too narrow");
  end

  function automatic logic signed [TAP_ACC_W-1:0] clamp(logic signed [NEW_W-1:0] value);
    if (value > ACC_MAX) return ACC_MAX[TAP_ACC_W-1:0];
    if (value < ACC_MIN) return ACC_MIN[TAP_ACC_W-1:0];
    return value[TAP_ACC_W-1:0];
  endfunction

  // Walk over columns and rounds
  logic running_r;
  logic [3:0] col_r;
  logic [ROUND_W-1:0] round_r;
  logic last_round;
  logic last_col;

  assign last_round = (round_r == ROUND_W'(ROUNDS - 1));
  assign last_col   = (col_r == 4'(EQ_TAPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      col_r     <= '0;
      round_r   <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      col_r     <= '0;
      round_r   <= '0;
    end else if (running_r) begin
      round_r <= round_r + 1'b1;
      if (last_round) begin
        round_r <= '0;
        col_r   <= col_r + 1'b1;
        if (last_col) running_r <= 1'b0;
      end
    end
  end

  // Stage 1 operands, positions GROUP r to GROUP r + GROUP - 1 in round r.
  // Tap k multiplies sample n + EQ_MAIN - k, window index 10 - k.
  logic [4:0] valid_r;
  logic [2:0] first_r;
  logic [4:0] last_r;
  logic [4:0][3:0] col_pipe_r;
  mrd_err_t op_err_r[2][GROUP];
  mrd_fe_sym_t op_sym_r[2][GROUP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[3:0], running_r};
      first_r <= {first_r[1:0], running_r && round_r == '0};
      last_r  <= {last_r[3:0], running_r && last_round};
    end
    col_pipe_r <= {col_pipe_r[3:0], col_r};
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < int'(GROUP); j++) begin
      logic [POS_W-1:0] p;
      p = POS_W'(int'(round_r) * int'(GROUP) + j);
      op_err_r[0][j] <= i_err_x[p];
      op_err_r[1][j] <= i_err_y[p];
      op_sym_r[0][j] <= i_win_x[p][4'(EQ_TAPS-1)-col_r];
      op_sym_r[1][j] <= i_win_y[p][4'(EQ_TAPS-1)-col_r];
    end
  end

  // Stage 2 products, filter f = 2 * output + input
  logic signed [PROD_W-1:0] prod_rr_r[EQ_FILTERS][GROUP];
  logic signed [PROD_W-1:0] prod_ii_r[EQ_FILTERS][GROUP];
  logic signed [PROD_W-1:0] prod_ir_r[EQ_FILTERS][GROUP];
  logic signed [PROD_W-1:0] prod_ri_r[EQ_FILTERS][GROUP];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int j = 0; j < int'(GROUP); j++) begin
        prod_rr_r[f][j] <= PROD_W'(op_err_r[f/2][j].re) * PROD_W'(op_sym_r[f%2][j].re);
        prod_ii_r[f][j] <= PROD_W'(op_err_r[f/2][j].im) * PROD_W'(op_sym_r[f%2][j].im);
        prod_ir_r[f][j] <= PROD_W'(op_err_r[f/2][j].im) * PROD_W'(op_sym_r[f%2][j].re);
        prod_ri_r[f][j] <= PROD_W'(op_err_r[f/2][j].re) * PROD_W'(op_sym_r[f%2][j].im);
      end
    end
  end

  // Stage 3 e conj(s) per position, stage 4 sum over the round and the rounds
  logic signed [SUM_W-1:0] term_re_r[EQ_FILTERS] [GROUP];
  logic signed [SUM_W-1:0] term_im_r[EQ_FILTERS] [GROUP];
  logic signed [  G_W-1:0] grad_re_r[EQ_FILTERS];
  logic signed [  G_W-1:0] grad_im_r[EQ_FILTERS];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      logic signed [G_W-1:0] round_re;
      logic signed [G_W-1:0] round_im;
      round_re = '0;
      round_im = '0;
      for (int j = 0; j < int'(GROUP); j++) begin
        term_re_r[f][j] <= SUM_W'(prod_rr_r[f][j]) + SUM_W'(prod_ii_r[f][j]);
        term_im_r[f][j] <= SUM_W'(prod_ir_r[f][j]) - SUM_W'(prod_ri_r[f][j]);
        round_re = round_re + G_W'(term_re_r[f][j]);
        round_im = round_im + G_W'(term_im_r[f][j]);
      end
      if (first_r[2]) begin
        grad_re_r[f] <= round_re;
        grad_im_r[f] <= round_im;
      end else begin
        grad_re_r[f] <= grad_re_r[f] + round_re;
        grad_im_r[f] <= grad_im_r[f] + round_im;
      end
    end
  end

  // Stage 5 step and leakage of a finished column
  logic signed [G_W-1:0] move_re_r[EQ_FILTERS];
  logic signed [G_W-1:0] move_im_r[EQ_FILTERS];
  logic signed [TAP_ACC_W-1:0] leak_re_r[EQ_FILTERS];
  logic signed [TAP_ACC_W-1:0] leak_im_r[EQ_FILTERS];
  mrd_tap_acc_t tap_r[EQ_FILTERS];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      mrd_tap_acc_t tap;
      tap = i_work[f*EQ_TAPS+int'(col_pipe_r[3])];
      move_re_r[f] <= grad_re_r[f] >>> i_mu_shift;
      move_im_r[f] <= grad_im_r[f] >>> i_mu_shift;
      leak_re_r[f] <= tap.re >>> i_leak_shift;
      leak_im_r[f] <= tap.im >>> i_leak_shift;
      tap_r[f] <= tap;
    end
  end

  // Stage 6 new column
  mrd_tap_acc_t [EQ_FILTERS-1:0] col_data_r;
  logic col_we_r;
  logic [3:0] col_out_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      col_data_r[f].re <= clamp(NEW_W'(tap_r[f].re) - NEW_W'(move_re_r[f]) - NEW_W'(leak_re_r[f]));
      col_data_r[f].im <= clamp(NEW_W'(tap_r[f].im) - NEW_W'(move_im_r[f]) - NEW_W'(leak_im_r[f]));
    end
    col_out_r <= col_pipe_r[4];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_we_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      col_we_r <= last_r[4];
      done_r   <= last_r[4] && col_pipe_r[4] == 4'(EQ_TAPS - 1);
    end
  end

  assign o_col_we   = col_we_r;
  assign o_col      = col_out_r;
  assign o_col_data = col_data_r;
  assign o_done     = done_r;

  // Assertions

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r && valid_r == '0)
  else $error("mrd_eqad_step: start while a step runs");

  a_column_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_we |-> o_col < 4'(EQ_TAPS))
  else $error("mrd_eqad_step: column out of range");

endmodule
