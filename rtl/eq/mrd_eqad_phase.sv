// X to Y phase measurement. We take the slicer level and error of four
// positions of every valid word per polarization and turn each into a carrier
// phase error with a constant per level, -Im(err conj(level)) / |level|^2,
// which is minus the sine of the symbol's angle. Sums over 2^PHASE_WORDS_LOG2
// valid words give each polarization's mean. The X to Y phase adds the mean
// difference of the two SBPS block angles to the X minus Y slicer difference,
// so it holds the whole offset with per-polarization cost as well as with
// joint cost, and is wrapped to a quarter turn.
module mrd_eqad_phase
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Drops the running sums and the words in flight
    input  logic                                    i_clear,
    input  logic                                    i_slc_valid,
    input  mrd_cr_sym_t [PARALLEL-1:0]              i_slc_level_x,
    input  mrd_cr_sym_t [PARALLEL-1:0]              i_slc_level_y,
    input  mrd_cr_sym_t [PARALLEL-1:0]              i_slc_err_x,
    input  mrd_cr_sym_t [PARALLEL-1:0]              i_slc_err_y,
    // SBPS block angles of both polarizations
    input  logic        [     BPW-1:0]              i_blk,
    input  logic        [     BPW-1:0]              i_est_valid,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_x,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_y,
    output logic                                    o_valid,
    output logic signed [ ANGLE_W-1:0]              o_xy_phase
);

  localparam int unsigned POLS = 2;
  localparam int unsigned PROD_W = CR_W + PHASE_COEF_W + 1;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned WORD_W = TERM_W + $clog2(PHASE_POSITIONS);
  localparam int unsigned ACC_W = WORD_W + PHASE_WORDS_LOG2 + 1;
  localparam int unsigned MEAN_SHIFT = PHASE_WORDS_LOG2 + $clog2(PHASE_POSITIONS) + PHASE_COEF_FRAC;
  localparam int unsigned COUNT_W = PHASE_WORDS_LOG2;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(2 ** (MEAN_SHIFT - 1));

  typedef logic signed [PHASE_COEF_W:0] coef_t;
  typedef logic signed [QUARTER_W-1:0] quarter_t;

  // Phase constant of one level component with its partner, round(c 2^(16 + F) / (2 pi |l|^2))
  function automatic coef_t coef(logic signed [CR_W-1:0] part, logic signed [CR_W-1:0] partner);
    int size_part;
    int size_partner;
    logic [PHASE_COEF_W-1:0] size;
    size_part    = (part < 0) ? -int'(part) : int'(part);
    size_partner = (partner < 0) ? -int'(partner) : int'(partner);
    if (size_part == QPSK_LEVEL && size_partner == QPSK_LEVEL)
      size = PHASE_COEF_W'(PHASE_COEF_QPSK);
    else if (size_part == QAM_S && size_partner == QAM_S) size = PHASE_COEF_W'(PHASE_COEF_INNER);
    else if (size_part == QAM_S && size_partner == QAM_OUTER)
      size = PHASE_COEF_W'(PHASE_COEF_MIDDLE_IN);
    else if (size_part == QAM_OUTER && size_partner == QAM_S)
      size = PHASE_COEF_W'(PHASE_COEF_MIDDLE_OUT);
    else if (size_part == QAM_OUTER && size_partner == QAM_OUTER)
      size = PHASE_COEF_W'(PHASE_COEF_OUTER);
    else size = '0;
    return (part < 0) ? -coef_t'({1'b0, size}) : coef_t'({1'b0, size});
  endfunction

  // Stage 1 positions
  logic [4:0] valid_r;
  mrd_cr_sym_t [POLS-1:0][PHASE_POSITIONS-1:0] level_r;
  mrd_cr_sym_t [POLS-1:0][PHASE_POSITIONS-1:0] err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_slc_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < int'(PHASE_POSITIONS); p++) begin
      level_r[0][p] <= i_slc_level_x[phase_slot(PARALLEL, p)];
      level_r[1][p] <= i_slc_level_y[phase_slot(PARALLEL, p)];
      err_r[0][p]   <= i_slc_err_x[phase_slot(PARALLEL, p)];
      err_r[1][p]   <= i_slc_err_y[phase_slot(PARALLEL, p)];
    end
  end

  // Stage 2, constants of each level
  coef_t coef_re_r[POLS][PHASE_POSITIONS];
  coef_t coef_im_r[POLS][PHASE_POSITIONS];
  mrd_cr_sym_t [POLS-1:0][PHASE_POSITIONS-1:0] err_hold_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < int'(POLS); q++) begin
      for (int p = 0; p < int'(PHASE_POSITIONS); p++) begin
        coef_re_r[q][p]  <= coef(level_r[q][p].re, level_r[q][p].im);
        coef_im_r[q][p]  <= coef(level_r[q][p].im, level_r[q][p].re);
        err_hold_r[q][p] <= err_r[q][p];
      end
    end
  end

  // Stage 3, products, and stage 4, err.re A - err.im B
  logic signed [PROD_W-1:0] prod_re_r[POLS][PHASE_POSITIONS];
  logic signed [PROD_W-1:0] prod_im_r[POLS][PHASE_POSITIONS];
  logic signed [TERM_W-1:0] term_r[POLS][PHASE_POSITIONS];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < int'(POLS); q++) begin
      for (int p = 0; p < int'(PHASE_POSITIONS); p++) begin
        prod_re_r[q][p] <= PROD_W'(err_hold_r[q][p].re) * PROD_W'(coef_im_r[q][p]);
        prod_im_r[q][p] <= PROD_W'(err_hold_r[q][p].im) * PROD_W'(coef_re_r[q][p]);
        term_r[q][p]    <= TERM_W'(prod_re_r[q][p]) - TERM_W'(prod_im_r[q][p]);
      end
    end
  end

  // Stage 5, word sums
  logic signed [WORD_W-1:0] word_r[POLS];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < int'(POLS); q++) begin
      word_r[q] <= (WORD_W'(term_r[q][0]) + WORD_W'(term_r[q][1])) +
          (WORD_W'(term_r[q][2]) + WORD_W'(term_r[q][3]));
    end
  end

  // Carrier angle difference phi_y - phi_x. A cycle counts when every block
  // in it has an estimate. The first difference of a window is the reference,
  // and every difference enters the sum as its offset from the reference
  // wrapped to a quarter turn, so a difference near 45 degrees does not
  // average out.
  localparam int unsigned BPW_LOG2 = $clog2(BPW);
  localparam int unsigned LANE_SUM_W = QUARTER_W + BPW_LOG2;
  localparam int unsigned ANGLE_ACC_W = LANE_SUM_W + PHASE_BLOCKS_LOG2;
  localparam int unsigned ANGLE_COUNT_W = PHASE_BLOCKS_LOG2 + 1;
  localparam int unsigned ANGLE_FRAC = PHASE_BLOCKS_LOG2 + BPW_LOG2;

  logic last;
  logic est_take;
  logic est_take_r;
  logic est_first_r;
  logic [ANGLE_COUNT_W-1:0] est_count_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] angle_diff_r;
  logic signed [ANGLE_W-1:0] reference;
  logic signed [ANGLE_W-1:0] reference_r;
  quarter_t offset_r[BPW];
  logic offset_valid_r;
  logic signed [ANGLE_ACC_W-1:0] angle_acc_r;
  logic angle_done;

  function automatic logic signed [ANGLE_ACC_W-1:0] lane_sum(quarter_t offsets[BPW]);
    logic signed [ANGLE_ACC_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < int'(BPW); b++) sum += ANGLE_ACC_W'(offsets[b]);
    return sum;
  endfunction

  assign est_take = (i_blk != '0) && ((i_blk & i_est_valid) == i_blk) &&
      (est_count_r < ANGLE_COUNT_W'(2 ** PHASE_BLOCKS_LOG2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || last) begin
      est_count_r <= '0;
      est_take_r  <= 1'b0;
      est_first_r <= 1'b0;
    end else begin
      est_take_r  <= est_take;
      est_first_r <= est_take && (est_count_r == '0);
      if (est_take) est_count_r <= est_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < int'(BPW); b++) angle_diff_r[b] <= i_phi_y[b] - i_phi_x[b];
  end

  assign reference = est_first_r ? angle_diff_r[0] : reference_r;

  always_ff @(posedge i_clk) begin
    if (est_take_r) reference_r <= reference;
    for (int b = 0; b < int'(BPW); b++) begin
      offset_r[b] <= quarter_t'(angle_diff_r[b] - reference);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || last) begin
      offset_valid_r <= 1'b0;
      angle_acc_r    <= '0;
    end else begin
      offset_valid_r <= est_take_r;
      if (offset_valid_r) begin
        angle_acc_r <= angle_acc_r + lane_sum(offset_r);
      end
    end
  end

  // The last sum lands two cycles after the count is full
  assign angle_done = (est_count_r == ANGLE_COUNT_W'(2 ** PHASE_BLOCKS_LOG2)) && !est_take_r &&
      !offset_valid_r;

  // Running sums over PHASE_WORDS valid words
  logic [COUNT_W-1:0] count_r;
  logic signed [ACC_W-1:0] acc_r[POLS];
  logic signed [ACC_W-1:0] total_r[POLS];
  logic signed [ACC_W-1:0] diff_r;
  logic [2:0] done_r;

  assign last = valid_r[4] && (count_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      done_r  <= '0;
    end else begin
      done_r <= {done_r[1:0], last};
      if (valid_r[4]) count_r <= count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int q = 0; q < int'(POLS); q++) acc_r[q] <= '0;
    end else if (valid_r[4]) begin
      for (int q = 0; q < int'(POLS); q++) begin
        acc_r[q] <= last ? '0 : acc_r[q] + ACC_W'(word_r[q]);
      end
    end
  end

  // The angle window must be complete when the slicer window ends, or the
  // result is dropped
  logic angle_ok_r;
  logic signed [ACC_W-1:0] angle_term_r;
  logic signed [ACC_W-1:0] xy_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_ok_r <= 1'b0;
    end else if (last) begin
      angle_ok_r <= angle_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last) begin
      for (int q = 0; q < int'(POLS); q++) total_r[q] <= acc_r[q] + ACC_W'(word_r[q]);
      angle_term_r <= (ACC_W'(reference_r) <<< MEAN_SHIFT) +
          (ACC_W'(angle_acc_r) <<< (MEAN_SHIFT - ANGLE_FRAC));
    end
    if (done_r[0]) diff_r <= total_r[0] - total_r[1];
    if (done_r[1]) xy_total_r <= diff_r + angle_term_r;
  end

  // Rounded and wrapped to [-1/8, 1/8) turn
  function automatic logic signed [ANGLE_W-1:0] quarter_mean(logic signed [ACC_W-1:0] sum);
    return ANGLE_W'(quarter_t'((sum + ROUND_HALF) >>> MEAN_SHIFT));
  endfunction

  logic valid_out_r;
  logic signed [ANGLE_W-1:0] xy_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
      xy_phase_r  <= '0;
    end else begin
      valid_out_r <= done_r[2] && angle_ok_r && !i_clear;
      if (done_r[2] && angle_ok_r && !i_clear) begin
        xy_phase_r <= quarter_mean(xy_total_r);
      end
    end
  end

  assign o_valid    = valid_out_r;
  assign o_xy_phase = xy_phase_r;

  // Assertions

  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_clear, i_slc_valid}))
  else $error("mrd_eqad_phase: unknown valid or clear");

  a_blocks_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_blk, i_est_valid}))
  else $error("mrd_eqad_phase: unknown block strobe");

  a_result_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid)
  else $error("mrd_eqad_phase: results closer than one word apart");

endmodule
