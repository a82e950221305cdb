// Formal harness of the acquisition sequencer with LOL_COUNT of mrd_ctl_mon, at
// state times lowered through the parameters of mrd_ctl_seq
module fv_mrd_ctl_seq
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned SETTLE_CYCLES = 6,
    parameter int unsigned CMA_CYCLES = 5,
    parameter int unsigned RDE_CYCLES = 4,
    parameter int unsigned FEST_TIMEOUT = 5,
    parameter int unsigned FRAME_TIMEOUT = 7,
    parameter int unsigned ROWS_CYCLES = 3,
    parameter int unsigned ROTATE_CYCLES = 3,
    parameter int unsigned AVG_LOG2_LIMIT = AVG_LOG2_MAX
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    // Registers
    input mrd_ctl_reg_e               i_sel,
    input logic                       i_wr,
    input logic         [ WORD_W-1:0] i_wdata,
    input logic         [ STRB_W-1:0] i_strb,
    input logic                       i_acquire,
    input logic                       i_eq_freeze,
    input logic         [        1:0] i_eq_mode,
    input logic                       i_nco_manual,
    input logic                       i_fest_enable,
    input logic                       i_joint_pol,
    input logic                       i_format,
    input logic         [        3:0] i_avg_log2,
    // Unit reports
    input logic                       i_adc_valid,
    input logic                       i_fest_valid,
    input logic                       i_fest_floor_event,
    input logic                       i_framed_x,
    input logic                       i_framed_y,
    input logic                       i_frame_lock,
    input logic                       i_loss_of_frame,
    input logic                       i_swap,
    input logic                       i_same_pol,
    input logic signed  [        7:0] i_xy_offset,
    input logic         [        4:0] i_pilot_err_inc_x,
    input logic         [        4:0] i_pilot_err_inc_y,
    input logic                       i_pol_guard,
    input logic signed  [ANGLE_W-1:0] i_xy_phase,
    input logic                       i_xy_phase_valid
);

  localparam int unsigned FRAME_CYCLES = FRAME_LEN / PARALLEL;
  localparam int unsigned PARALLEL_LOG2 = $clog2(PARALLEL);
  localparam int unsigned DWELL_W = 10;
  localparam int unsigned RELEASE_W = $clog2(SETTLE_CYCLES + 2);
  localparam int unsigned POS_W = $clog2(FRAME_CYCLES);

  // Sequencer and monitor as wired in mrd_ctl
  logic           [       3:0] state_code;
  mrd_seq_state_e              state;
  logic                        lock;
  logic                        loss;
  logic                        restart;
  logic                        restart_req;
  logic           [WORD_W-1:0] rdata;

  mrd_ctl_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_acquire         (i_acquire),
      .i_restart_req     (restart_req),
      .i_eq_freeze       (i_eq_freeze),
      .i_eq_mode         (i_eq_mode),
      .i_nco_manual      (i_nco_manual),
      .i_fest_enable     (i_fest_enable),
      .i_joint_pol       (i_joint_pol),
      .i_format          (i_format),
      .i_avg_log2        (i_avg_log2),
      .i_adc_valid       (i_adc_valid),
      .i_fest_valid      (i_fest_valid),
      .i_fest_floor_event(i_fest_floor_event),
      .i_framed_x        (i_framed_x),
      .i_framed_y        (i_framed_y),
      .i_frame_lock      (i_frame_lock),
      .i_loss_of_frame   (i_loss_of_frame),
      .i_swap            (i_swap),
      .i_same_pol        (i_same_pol),
      .i_xy_offset       (i_xy_offset),
      .i_pilot_err_inc_x (i_pilot_err_inc_x),
      .i_pilot_err_inc_y (i_pilot_err_inc_y),
      .i_pol_guard       (i_pol_guard),
      .i_xy_phase        (i_xy_phase),
      .i_xy_phase_valid  (i_xy_phase_valid),
      .o_state           (state_code),
      .o_lock            (lock),
      .o_loss            (loss),
      .o_restart         (restart),
      .o_rows_restart    (),
      .o_eq_mode         (),
      .o_ted_mode        (),
      .o_ted_freeze      (),
      .o_fest_enable     (),
      .o_fest_req        (),
      .o_joint_gate      (),
      .o_swap_req        (),
      .o_shift_req       (),
      .o_xy_offset       (),
      .o_rot_req         (),
      .o_rot_angle       ()
  );

  assign state = mrd_seq_state_e'(state_code);

  mrd_ctl_mon u_mon (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sel            (i_sel),
      .i_wr             (i_wr),
      .i_wdata          (i_wdata),
      .i_strb           (i_strb),
      .o_rdata          (rdata),
      .i_seq_state      (state),
      .i_lock           (lock),
      .i_loss           (loss),
      .i_evm_log2       (EVM_LOG2_DEFAULT),
      .i_seq_restart    (restart),
      .i_commit_busy    (1'b0),
      .i_format_pending (1'b0),
      .i_format         (1'b0),
      .i_fe_est_x       ('0),
      .i_fe_est_y       ('0),
      .i_nco_freq       ('0),
      .i_fest_floor     (1'b0),
      .i_spread_blk     ('0),
      .i_theta_x        ('0),
      .i_theta_y        ('0),
      .i_framed_x       (i_framed_x),
      .i_framed_y       (i_framed_y),
      .i_frame_lock     (i_frame_lock),
      .i_swap           (i_swap),
      .i_same_pol       (i_same_pol),
      .i_xy_offset      (i_xy_offset),
      .i_slip_x         (1'b0),
      .i_slip_y         (1'b0),
      .i_pilot_err_inc_x(i_pilot_err_inc_x),
      .i_pilot_err_inc_y(i_pilot_err_inc_y),
      .i_err_sq_valid   (1'b0),
      .i_err_sq_x       ('0),
      .i_err_sq_y       ('0),
      .i_err_count      ('0),
      .o_restart        (),
      .o_restart_req    (restart_req),
      .o_tap_load       (),
      .o_lock_rise      ()
  );

  // Environment: start in i_rst_n, action writes only out of it (mrd_ctl_apb
  // answers them with PSLVERR), a committed AVG_LOG2 in its legal range or
  // below a lower limit
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_wr && i_sel == REG_ACTION) assume (i_rst_n);
    assume (i_avg_log2 <= 4'(AVG_LOG2_LIMIT));
  end

  // Action decode
  logic action_restart;
  logic counter_clear;

  assign action_restart = i_wr && (i_sel == REG_ACTION) && i_strb[0] && i_wdata[0];
  assign counter_clear  = i_wr && (i_sel == REG_ACTION) && i_strb[0] && i_wdata[1];

  // Visits. A visit starts where the state changes, where a restart hits
  // RESTART again, and where the count of FREQ or SPREAD starts again.
  mrd_seq_state_e               state_prev_r;
  logic                         again_r;
  logic                         fresh;
  logic           [DWELL_W-1:0] dwell_r;
  logic           [DWELL_W-1:0] dwell;

  assign fresh = (state != state_prev_r) || again_r;
  assign dwell = fresh ? '0 : (dwell_r == '1 ? dwell_r : dwell_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r <= SEQ_IDLE;
      again_r      <= 1'b0;
      dwell_r      <= '0;
    end else begin
      state_prev_r <= state;
      again_r <= ((state == SEQ_RESTART) && action_restart) ||
          ((state == SEQ_FREQ) && i_fest_floor_event) ||
          ((state == SEQ_SPREAD) && i_fest_valid && !i_nco_manual);
      dwell_r <= dwell;
    end
  end

  // Cycles since the release of i_rst_n, held past the settle time
  logic [RELEASE_W-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) released_r <= '0;
    else if (released_r != RELEASE_W'(SETTLE_CYCLES + 1)) released_r <= released_r + 1'b1;
  end

  // Spread length with the committed AVG_LOG2
  logic [DWELL_W-1:0] spread_len;

  assign spread_len = (int'(i_avg_log2) + BLOCK_LOG2 >= PARALLEL_LOG2) ?
      DWELL_W'(1) << (int'(i_avg_log2) + BLOCK_LOG2 - PARALLEL_LOG2) : DWELL_W'(1);

  // Per visit: discarded estimates in FREQ, row requests since RESTART
  logic [1:0] discards_r;
  logic [2:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discards_r <= '0;
      rows_r     <= '0;
    end else begin
      if (state != SEQ_FREQ) discards_r <= '0;
      else if (i_fest_floor_event && discards_r != 2'd3) discards_r <= discards_r + 1'b1;

      if (state == SEQ_RESTART) rows_r <= '0;
      else if (state == SEQ_ROWS && fresh && rows_r != 3'd7) rows_r <= rows_r + 1'b1;
    end
  end

  // Pilot-error windows of one frame from the first cycle of lock
  logic             locked;
  logic [POS_W-1:0] pos_r;
  logic [      6:0] errors_x_r;
  logic [      6:0] errors_y_r;
  logic [      6:0] errors_x;
  logic [      6:0] errors_y;

  assign locked   = (state == SEQ_TRACK) || (state == SEQ_ROTATE) || (state == SEQ_JOINT);
  assign errors_x = (pos_r == '0 ? 7'd0 : errors_x_r) + 7'(i_pilot_err_inc_x);
  assign errors_y = (pos_r == '0 ? 7'd0 : errors_y_r) + 7'(i_pilot_err_inc_y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked) begin
      pos_r      <= '0;
      errors_x_r <= '0;
      errors_y_r <= '0;
    end else begin
      pos_r      <= (int'(pos_r) == FRAME_CYCLES - 1) ? '0 : pos_r + 1'b1;
      errors_x_r <= errors_x;
      errors_y_r <= errors_y;
    end
  end

  // Failures of the sequencer document, with the exits of FREQ and FRAME
  // taking precedence in the cycle of a time-out
  logic loss_of_lock;
  logic fest_failure;
  logic rows_needed;
  logic offset_far;
  logic rows_request;
  logic frame_failure;
  logic failure;

  assign loss_of_lock = locked && (i_loss_of_frame || !i_frame_lock || !i_adc_valid ||
      (errors_x > 7'(SEQ_PILOT_ERR_LIMIT)) || (errors_y > 7'(SEQ_PILOT_ERR_LIMIT)) || i_pol_guard);

  assign fest_failure = (state == SEQ_FREQ) && !i_fest_valid && !i_nco_manual &&
      (i_fest_floor_event ? (discards_r == 2'd2) : (int'(dwell) == FEST_TIMEOUT - 1));

  assign offset_far = (i_xy_offset > SEQ_SHIFT_MAX) || (i_xy_offset < -SEQ_SHIFT_MAX);
  assign rows_needed = (state == SEQ_FRAME) && i_framed_x && i_framed_y && !i_frame_lock &&
      (i_swap || (!i_same_pol && i_xy_offset != '0));
  assign rows_request = rows_needed && (rows_r < 3'(SEQ_ROW_REQUESTS)) && (i_swap || !offset_far);
  assign frame_failure = (state == SEQ_FRAME) && !i_frame_lock && !rows_request &&
      (rows_needed || (int'(dwell) == FRAME_TIMEOUT - 1));

  assign failure = loss_of_lock || fest_failure || frame_failure;

  // LOL_COUNT as the document counts it, one per failure with CTRL.ACQUIRE set
  logic               counted_r;
  logic [COUNT_W-1:0] lol_count_r;
  logic [COUNT_W : 0] lol_sum;

  assign lol_sum = {1'b0, lol_count_r} + (COUNT_W + 1)'(counted_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r   <= 1'b0;
      lol_count_r <= '0;
    end else begin
      counted_r <= failure && i_acquire;
      if (counter_clear) lol_count_r <= COUNT_W'(counted_r);
      else lol_count_r <= lol_sum[COUNT_W] ? '1 : lol_sum[COUNT_W-1:0];
    end
  end

  // SPREAD is due to end once its count has reached the length. A commit can
  // move AVG_LOG2 during the count, and we check that case on its own.
  logic [3:0] avg_log2_r;
  logic       avg_moved_r;
  logic       avg_moved;
  logic       spread_due;

  assign avg_moved = !fresh && (avg_moved_r || (i_avg_log2 != avg_log2_r));
  assign spread_due = i_rst_n && (state == SEQ_SPREAD) && (dwell >= spread_len - 1'b1) &&
      !(i_fest_valid && !i_nco_manual);

  // Last cycle
  logic acquire_r;
  logic frame_lock_r;
  logic frozen_r;
  logic manual_r;
  logic spread_due_r;
  logic spread_due_moved_r;

  always_ff @(posedge i_clk) begin
    acquire_r          <= i_acquire;
    frame_lock_r       <= i_frame_lock;
    frozen_r           <= i_eq_freeze;
    manual_r           <= i_nco_manual;
    avg_log2_r         <= i_avg_log2;
    avg_moved_r        <= avg_moved;
    spread_due_r       <= spread_due && !avg_moved;
    spread_due_moved_r <= spread_due && avg_moved;
  end

  // Checks
  logic after_reset;

  assign after_reset = started_r && i_rst_n && (released_r != '0);

  always_ff @(posedge i_clk) begin
    if (after_reset) begin
`ifdef CHECK_PROGRESS
      // Every state is left within its time
      if (state_prev_r == SEQ_IDLE && acquire_r) begin
        f_idle_left : assert (state != SEQ_IDLE);
      end
      f_restart_left : assert (state != SEQ_RESTART || dwell == '0);
      f_settle_left :
      assert (state != SEQ_SETTLE || dwell == '0 || int'(released_r) <= SETTLE_CYCLES);
      f_cma_left : assert (state != SEQ_CMA || int'(dwell) < CMA_CYCLES);
      f_rde_left : assert (state != SEQ_RDE || int'(dwell) < RDE_CYCLES);
      f_frozen_left :
      assert (!(frozen_r && (state_prev_r == SEQ_CMA || state_prev_r == SEQ_RDE) &&
          state == state_prev_r));
      f_freq_left : assert (state != SEQ_FREQ || int'(dwell) < FEST_TIMEOUT);
      f_freq_discards : assert (state != SEQ_FREQ || discards_r < 2'd3);
      f_manual_left : assert (!(manual_r && state_prev_r == SEQ_FREQ && state == SEQ_FREQ));
      f_spread_left : assert (!(spread_due_r && state == SEQ_SPREAD));
      f_frame_left : assert (state != SEQ_FRAME || int'(dwell) < FRAME_TIMEOUT);
      f_rows_left : assert (state != SEQ_ROWS || int'(dwell) < ROWS_CYCLES);
      f_rotate_left : assert (state != SEQ_ROTATE || int'(dwell) < ROTATE_CYCLES);

      // LOCK is the tracking states, and rises only out of FRAME on frame lock
      f_lock : assert (lock == locked);
      if (lock && state_prev_r != SEQ_TRACK && state_prev_r != SEQ_ROTATE &&
          state_prev_r != SEQ_JOINT) begin
        f_lock_from_frame : assert (state_prev_r == SEQ_FRAME && frame_lock_r);
      end
`endif

`ifdef CHECK_SPREAD_COMMIT
      f_spread_commit_left : assert (!(spread_due_moved_r && state == SEQ_SPREAD));
`endif

`ifdef CHECK_COUNT
      // Every failure goes through RESTART and counts once
      f_failure_restarts : assert (!counted_r || state == SEQ_RESTART);
      f_loss_once : assert (loss == counted_r);
      if (i_sel == REG_LOL_COUNT) begin
        f_lol_count : assert (rdata == {16'd0, lol_count_r});
      end
`endif
    end
  end

endmodule
