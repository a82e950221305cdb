// Equalizer taps and their adaptation. The bank holds the working taps
// behind the register window and hands a rounded set to mrd_eq. One update
// captures PARALLEL/4 positions of a word with their input windows, waits for
// their errors, walks the tap columns once and hands the new set over, so a
// capture always sees the taps of the previous update. Between updates we
// serve row swaps and shifts, the Y rotation and the polarization guard's
// rebuild, each ending in a hand-over too.
module mrd_eqad
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
#(
    parameter  int unsigned PARALLEL   = 128,
    // Cycles from the equalizer output of a word to its slicer error
    parameter  int unsigned SLC_DELAY  = slicer_delay(PARALLEL),
    localparam int unsigned TAP_WORDS  = 2 * EQ_TAP_COUNT,
    localparam int unsigned TAP_ADDR_W = $clog2(TAP_WORDS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Tap writes are dropped while it is asserted
    input  logic                                        i_preset_n,
    input  logic                                        i_restart,
    input  mrd_reg_pkg::mrd_eq_cfg_t                    i_cfg,
    input  mrd_format_e                                 i_format,
    // ACTION.TAP_LOAD written
    input  logic                                        i_load,
    // Tap window, word 2t real and 2t+1 imaginary part of tap t
    input  logic                                        i_tap_req,
    input  logic                                        i_tap_we,
    input  logic                     [  TAP_ADDR_W-1:0] i_tap_addr,
    input  logic signed              [   TAP_ACC_W-1:0] i_tap_wdata,
    output logic                                        o_tap_ack,
    output logic signed              [   TAP_ACC_W-1:0] o_tap_rdata,
    // Word entering mrd_eq, and the equalizer output LAT_EQ cycles later.
    // Only valid is read from the sideband.
    // verilator lint_off UNUSEDSIGNAL
    input  mrd_side_t                                   i_side,
    // verilator lint_on UNUSEDSIGNAL
    input  mrd_fe_sym_t              [    PARALLEL-1:0] i_x,
    input  mrd_fe_sym_t              [    PARALLEL-1:0] i_y,
    input  mrd_sym_t                 [    PARALLEL-1:0] i_eq_x,
    input  mrd_sym_t                 [    PARALLEL-1:0] i_eq_y,
    // Slicer levels and errors, SLC_DELAY cycles after the equalizer output
    input  logic                                        i_slc_valid,
    input  mrd_cr_sym_t              [    PARALLEL-1:0] i_slc_level_x,
    input  mrd_cr_sym_t              [    PARALLEL-1:0] i_slc_level_y,
    input  mrd_cr_sym_t              [    PARALLEL-1:0] i_slc_err_x,
    input  mrd_cr_sym_t              [    PARALLEL-1:0] i_slc_err_y,
    // Row requests: swap X and Y, advance Y by i_xy_offset, turn Y by -i_rot_angle
    input  logic                                        i_swap_req,
    input  logic                                        i_shift_req,
    input  logic signed              [             7:0] i_xy_offset,
    input  logic                                        i_rot_req,
    input  logic signed              [     ANGLE_W-1:0] i_rot_angle,
    output mrd_tap_t                 [EQ_TAP_COUNT-1:0] o_taps,
    // Events and monitors
    output logic                                        o_pol_guard,
    output logic                                        o_update,
    output logic signed              [      ASYM_W-1:0] o_asym
);

  localparam int unsigned POSITIONS = capture_positions(PARALLEL);
  localparam int unsigned TAKE_AT = LAT_EQ + SLC_DELAY;
  localparam int unsigned COUNT_W = $clog2(TAKE_AT + 2);
  localparam logic [EQ_FILTERS-1:0] ALL_ROWS = '1;
  localparam logic [EQ_FILTERS-1:0] Y_ROWS = EQ_FILTERS'((1 << FILT_YX) | (1 << FILT_YY));

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_WAIT,
    ST_STEP,
    ST_ROTATE,
    ST_SEARCH,
    ST_REBUILD,
    ST_HANDOVER
  } state_e;

  // Requests wait for the end of an update
  logic swap_pend_r;
  logic shift_pend_r;
  logic rot_pend_r;
  logic guard_pend_r;
  logic drop_r;
  logic signed [7:0] shift_by_r;
  logic signed [ANGLE_W-1:0] angle_r;

  // Control
  state_e state_r;
  state_e state_nxt;
  logic [COUNT_W-1:0] count_r;
  mrd_eqad_pkg::mrd_eq_mode_e mode;
  mrd_eqad_pkg::mrd_eq_mode_e mode_r;
  logic qam_r;
  logic adapt;
  logic slc_ok_r;
  logic take;
  logic slc_take;
  logic errors_ready;
  logic step_start;
  logic step_done;
  logic rot_start;
  logic rot_done;
  logic swap;
  logic shift;
  logic rebuild;
  logic spike;
  logic search_done;
  logic guard_hit;
  logic out_valid;

  assign mode  = mrd_eqad_pkg::mrd_eq_mode_e'(i_cfg.mode);
  assign adapt = (mode != EQ_MODE_SEQ) && !i_cfg.freeze;
  assign spike = i_restart && (mode == EQ_MODE_SEQ);

  always_comb begin
    state_nxt  = state_r;
    take       = 1'b0;
    step_start = 1'b0;
    rot_start  = 1'b0;
    swap       = 1'b0;
    shift      = 1'b0;
    rebuild    = 1'b0;
    unique case (state_r)
      ST_IDLE: begin
        if (swap_pend_r) begin
          swap      = 1'b1;
          state_nxt = ST_HANDOVER;
        end else if (shift_pend_r) begin
          shift     = 1'b1;
          state_nxt = ST_HANDOVER;
        end else if (rot_pend_r) begin
          rot_start = 1'b1;
          state_nxt = ST_ROTATE;
        end else if (guard_pend_r && adapt) begin
          state_nxt = ST_SEARCH;
        end else if (adapt) begin
          state_nxt = ST_CAPTURE;
        end
      end
      ST_CAPTURE: begin
        if (!adapt || swap_pend_r || shift_pend_r || rot_pend_r) begin
          state_nxt = ST_IDLE;
        end else if (i_side.valid) begin
          take      = 1'b1;
          state_nxt = ST_WAIT;
        end
      end
      // Every capture runs to its end so that the error units finish
      ST_WAIT: begin
        if (errors_ready && count_r > COUNT_W'(TAKE_AT)) begin
          if (adapt && !drop_r && !spike && mode == mode_r &&
              (mode_r != EQ_MODE_DD || slc_ok_r)) begin
            step_start = 1'b1;
            state_nxt  = ST_STEP;
          end else begin
            state_nxt = ST_IDLE;
          end
        end
      end
      ST_STEP:   if (step_done) state_nxt = ST_HANDOVER;
      ST_ROTATE: if (rot_done) state_nxt = ST_HANDOVER;
      ST_SEARCH: if (search_done) state_nxt = ST_REBUILD;
      ST_REBUILD: begin
        rebuild   = 1'b1;
        state_nxt = ST_HANDOVER;
      end
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      count_r <= '0;
      mode_r  <= EQ_MODE_SEQ;
      qam_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (take) begin
        count_r <= COUNT_W'(1);
        mode_r  <= mode;
        qam_r   <= (i_format == FMT_16QAM);
      end else if (state_r == ST_WAIT && count_r <= COUNT_W'(TAKE_AT)) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  assign slc_take = (state_r == ST_WAIT) && (count_r == COUNT_W'(TAKE_AT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slc_ok_r <= 1'b0;
    end else if (slc_take) begin
      slc_ok_r <= i_slc_valid;
    end
  end

  // After a restart the capture in flight ends without a step, and a walk in
  // flight writes nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (spike) begin
      drop_r <= 1'b1;
    end else if (take || rot_start) begin
      drop_r <= 1'b0;
    end
  end

  // Requests, dropped by a restart unless they come with it. A restart with the
  // mode at 0 also puts the centre spike into both tap sets at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_pend_r  <= 1'b0;
      shift_pend_r <= 1'b0;
      rot_pend_r   <= 1'b0;
      guard_pend_r <= 1'b0;
      shift_by_r   <= '0;
      angle_r      <= '0;
    end else begin
      if (spike) begin
        swap_pend_r  <= 1'b0;
        shift_pend_r <= 1'b0;
        rot_pend_r   <= 1'b0;
        guard_pend_r <= 1'b0;
      end
      if (swap) swap_pend_r <= 1'b0;
      if (i_swap_req) swap_pend_r <= 1'b1;
      if (shift) shift_pend_r <= 1'b0;
      if (i_shift_req) begin
        shift_pend_r <= 1'b1;
        shift_by_r   <= i_xy_offset;
      end
      if (rot_start) rot_pend_r <= 1'b0;
      if (i_rot_req) begin
        rot_pend_r <= 1'b1;
        angle_r    <= i_rot_angle;
      end
      if (rebuild || !adapt) guard_pend_r <= 1'b0;
      if (guard_hit && adapt) guard_pend_r <= 1'b1;
    end
  end

  // Tap bank
  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] work;
  logic col_we;
  logic [3:0] col;
  logic [EQ_FILTERS-1:0] col_mask;
  mrd_tap_acc_t [EQ_FILTERS-1:0] col_data;
  logic step_we;
  logic [3:0] step_col;
  mrd_tap_acc_t [EQ_FILTERS-1:0] step_data;
  logic rot_we;
  logic [3:0] rot_col;
  mrd_tap_acc_t [EQ_FILTERS-1:0] rot_data;
  logic [3:0] main_r;
  logic handover;

  assign col_we   = (step_we || rot_we) && !drop_r && !spike;
  assign col      = rot_we ? rot_col : step_col;
  assign col_mask = rot_we ? Y_ROWS : ALL_ROWS;
  assign col_data = rot_we ? rot_data : step_data;
  assign handover = i_load || (state_r == ST_HANDOVER);

  mrd_eqad_taps u_taps (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_preset_n(i_preset_n),
      .i_req     (i_tap_req),
      .i_we      (i_tap_we),
      .i_addr    (i_tap_addr),
      .i_wdata   (i_tap_wdata),
      .o_ack     (o_tap_ack),
      .o_rdata   (o_tap_rdata),
      .i_handover(handover),
      .o_taps    (o_taps),
      .o_work    (work),
      .i_col_we  (col_we),
      .i_col     (col),
      .i_col_mask(col_mask),
      .i_col_data(col_data),
      .i_swap    (swap),
      .i_shift   (shift),
      .i_shift_by(shift_by_r),
      .i_rebuild (rebuild),
      .i_main    (main_r),
      .i_spike   (spike)
  );

  // Capture
  mrd_fe_sym_t [POSITIONS-1:0][EQ_TAPS-1:0] win_x;
  mrd_fe_sym_t [POSITIONS-1:0][EQ_TAPS-1:0] win_y;
  mrd_sym_t [POSITIONS-1:0] out_x;
  mrd_sym_t [POSITIONS-1:0] out_y;
  mrd_sym_t [GUARD_POSITIONS-1:0][GUARD_LAGS-1:0] guard_y;

  mrd_eqad_capture #(
      .PARALLEL(PARALLEL)
  ) u_capture (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (take),
      .i_x        (i_x),
      .i_y        (i_y),
      .i_eq_x     (i_eq_x),
      .i_eq_y     (i_eq_y),
      .o_win_x    (win_x),
      .o_win_y    (win_y),
      .o_out_x    (out_x),
      .o_out_y    (out_y),
      .o_guard_y  (guard_y),
      .o_out_valid(out_valid)
  );

  // Errors per position and output
  mrd_err_t [POSITIONS-1:0] err_x;
  mrd_err_t [POSITIONS-1:0] err_y;
  logic [2*POSITIONS-1:0] ready;

  for (genvar p = 0; p < POSITIONS; p++) begin : g_error
    localparam int unsigned SLOT = capture_slot(PARALLEL, p);

    mrd_eqad_error u_error_x (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (out_valid),
        .i_mode     (mode_r),
        .i_qam      (qam_r),
        .i_y        (out_x[p]),
        .i_slc_take (slc_take),
        .i_slc_level(i_slc_level_x[SLOT]),
        .i_slc_err  (i_slc_err_x[SLOT]),
        .o_err      (err_x[p]),
        .o_ready    (ready[2*p])
    );

    mrd_eqad_error u_error_y (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (out_valid),
        .i_mode     (mode_r),
        .i_qam      (qam_r),
        .i_y        (out_y[p]),
        .i_slc_take (slc_take),
        .i_slc_level(i_slc_level_y[SLOT]),
        .i_slc_err  (i_slc_err_y[SLOT]),
        .o_err      (err_y[p]),
        .o_ready    (ready[2*p+1])
    );
  end

  // The ready flags stay up from the last capture, so wait for the new ones
  logic fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else if (take) begin
      fresh_r <= 1'b0;
    end else if (out_valid) begin
      fresh_r <= 1'b1;
    end
  end

  assign errors_ready = fresh_r && !out_valid && (&ready);

  // Gradient and step. CMA steps on the gradient scaled to four positions,
  // so that its gain per update, which acquisition from the spike depends on,
  // is the same at every PARALLEL. The other modes keep the step per position
  // and so the gain per symbol with which they follow the channel.
  localparam int unsigned CMA_SCALE_SHIFT = $clog2(POSITIONS / CMA_POSITIONS);

  logic step_done_pulse;
  logic [3:0] lead;
  logic [4:0] step_shift;

  always_comb begin
    unique case (mode_r)
      EQ_MODE_CMA: lead = 4'(CMA_STEP_LEAD);
      EQ_MODE_RDE: lead = 4'(RDE_STEP_LEAD);
      default:     lead = 4'd0;
    endcase
    step_shift = 5'((i_cfg.mu_shift > lead) ? i_cfg.mu_shift - lead : 4'd0);
    if (mode_r == EQ_MODE_CMA) step_shift = step_shift + 5'(CMA_SCALE_SHIFT);
  end

  mrd_eqad_step #(
      .POSITIONS(POSITIONS)
  ) u_step (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (step_start),
      .i_mu_shift  (step_shift),
      .i_leak_shift(i_cfg.leak_shift),
      .i_err_x     (err_x),
      .i_err_y     (err_y),
      .i_win_x     (win_x),
      .i_win_y     (win_y),
      .i_work      (work),
      .o_col_we    (step_we),
      .o_col       (step_col),
      .o_col_data  (step_data),
      .o_done      (step_done_pulse)
  );

  // The last column is written in the cycle after done
  logic step_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_done_r <= 1'b0;
    end else begin
      step_done_r <= step_done_pulse;
    end
  end

  assign step_done = step_done_r;

  // Y rotation
  logic rot_done_pulse;
  logic rot_done_r;

  mrd_eqad_rotate u_rotate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (rot_start),
      .i_angle   (angle_r),
      .i_work    (work),
      .o_col_we  (rot_we),
      .o_col     (rot_col),
      .o_col_data(rot_data),
      .o_done    (rot_done_pulse)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_done_r <= 1'b0;
    end else begin
      rot_done_r <= rot_done_pulse;
    end
  end

  assign rot_done = rot_done_r;

  // Polarization guard
  logic guard_clear;

  assign guard_clear = !adapt || rebuild;

  mrd_sym_t [GUARD_POSITIONS-1:0] guard_x;

  for (genvar g = 0; g < GUARD_POSITIONS; g++) begin : g_guard_pick
    assign guard_x[g] = out_x[guard_position(PARALLEL, g)];
  end

  mrd_eqad_guard u_guard (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(guard_clear),
      .i_take (out_valid),
      .i_out_x(guard_x),
      .i_out_y(guard_y),
      .o_hit  (guard_hit)
  );

  // Main tap of X, the column with the most hxx and hxy energy
  localparam int unsigned SQUARE_W = 2 * TAP_W;
  localparam int unsigned ENERGY_W = SQUARE_W + 2;
  localparam int unsigned PARTS = 4;

  logic [3:0] search_col_r;
  logic [1:0][3:0] energy_col_r;
  logic [1:0] search_valid_r;
  logic [SQUARE_W-1:0] square_r[PARTS];
  logic [ENERGY_W-1:0] energy_r;
  logic [ENERGY_W-1:0] best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_col_r   <= '0;
      search_valid_r <= '0;
    end else begin
      search_valid_r <= {search_valid_r[0], state_r == ST_SEARCH && search_col_r < 4'(EQ_TAPS)};
      if (state_r == ST_SEARCH) begin
        if (search_col_r < 4'(EQ_TAPS)) search_col_r <= search_col_r + 1'b1;
      end else begin
        search_col_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mrd_tap_t xx;
    mrd_tap_t xy;
    xx = o_taps[int'(FILT_XX)*EQ_TAPS+int'(search_col_r)];
    xy = o_taps[int'(FILT_XY)*EQ_TAPS+int'(search_col_r)];
    square_r[0] <= SQUARE_W'(SQUARE_W'(xx.re) * SQUARE_W'(xx.re));
    square_r[1] <= SQUARE_W'(SQUARE_W'(xx.im) * SQUARE_W'(xx.im));
    square_r[2] <= SQUARE_W'(SQUARE_W'(xy.re) * SQUARE_W'(xy.re));
    square_r[3] <= SQUARE_W'(SQUARE_W'(xy.im) * SQUARE_W'(xy.im));
    energy_r <= (ENERGY_W'(square_r[0]) + ENERGY_W'(square_r[1])) +
        (ENERGY_W'(square_r[2]) + ENERGY_W'(square_r[3]));
    energy_col_r <= {energy_col_r[0], search_col_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_SEARCH) begin
      best_r <= '0;
      main_r <= 4'(EQ_MAIN);
    end else if (search_valid_r[1] && energy_r > best_r) begin
      best_r <= energy_r;
      main_r <= energy_col_r[1];
    end
  end

  assign search_done = (state_r == ST_SEARCH) && search_col_r == 4'(EQ_TAPS) &&
      search_valid_r == '0;

  // Events
  logic pol_guard_r;
  logic update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pol_guard_r <= 1'b0;
      update_r    <= 1'b0;
    end else begin
      pol_guard_r <= rebuild;
      update_r    <= step_done && !drop_r;
    end
  end

  assign o_pol_guard = pol_guard_r;
  assign o_update    = update_r;

  // Asymmetry
  mrd_eqad_asym u_asym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_taps (o_taps),
      .o_asym (o_asym)
  );

  // Assertions

  a_ack_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_tap_ack == $past(
      i_tap_req
  ))
  else $error("mrd_eqad: tap ack is not one cycle after the request");

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_req |-> i_tap_addr < TAP_ADDR_W'(TAP_WORDS))
  else $error("mrd_eqad: tap address out of range");

  a_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_load, i_tap_req, i_swap_req, i_shift_req, i_rot_req}
  ))
  else $error("mrd_eqad: unknown load or request");

  a_taps_only_handover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !handover && !spike |=> $stable(o_taps))
  else $error("mrd_eqad: o_taps changed without a hand-over");

  a_frozen_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.freeze |-> !step_start)
  else $error("mrd_eqad: tap step while frozen");

  a_restart_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_restart))
  else $error("mrd_eqad: unknown restart");

  a_spike_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spike |=> o_taps == $past(
      u_taps.TAPS_RESET
  ))
  else $error("mrd_eqad: restart did not bring the centre spike back");

  a_column_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(step_we && rot_we))
  else $error("mrd_eqad: step and rotation write in one cycle");

endmodule
