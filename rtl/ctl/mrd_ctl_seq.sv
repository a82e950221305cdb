// Acquisition sequencer. With CTRL.ACQUIRE set it restarts every loop, carrier
// recovery and the pilot logic, then steps the loops through settle, CMA, RDE, one
// frequency estimate, spread fill and frame search into decision-directed
// tracking, where it watches for loss of lock and gates the joint cost. Every
// phase ends on a condition or a fixed count, and every failure goes back to
// RESTART, counted.
module mrd_ctl_seq
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    // State times in cycles, lowered only by the formal harness
    parameter int unsigned SETTLE_CYCLES = SEQ_SETTLE_CYCLES,
    parameter int unsigned CMA_CYCLES = SEQ_CMA_CYCLES,
    parameter int unsigned RDE_CYCLES = SEQ_RDE_CYCLES,
    parameter int unsigned FEST_TIMEOUT = SEQ_FEST_TIMEOUT,
    parameter int unsigned FRAME_TIMEOUT = SEQ_FRAME_TIMEOUT_FRAMES * (FRAME_LEN / PARALLEL),
    parameter int unsigned ROWS_CYCLES = SEQ_ROWS_CYCLES,
    parameter int unsigned ROTATE_CYCLES = SEQ_ROTATE_CYCLES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Registers
    input  logic                         i_acquire,
    input  logic                         i_restart_req,
    input  logic                         i_eq_freeze,
    input  logic           [        1:0] i_eq_mode,
    input  logic                         i_nco_manual,
    input  logic                         i_fest_enable,
    input  logic                         i_joint_pol,
    input  logic                         i_format,
    input  logic           [        3:0] i_avg_log2,
    // Unit reports
    input  logic                         i_adc_valid,
    input  logic                         i_fest_valid,
    input  logic                         i_fest_floor_event,
    input  logic                         i_framed_x,
    input  logic                         i_framed_y,
    input  logic                         i_frame_lock,
    input  logic                         i_loss_of_frame,
    input  logic                         i_swap,
    input  logic                         i_same_pol,
    input  logic signed    [        7:0] i_xy_offset,
    input  logic           [        4:0] i_pilot_err_inc_x,
    input  logic           [        4:0] i_pilot_err_inc_y,
    input  logic                         i_pol_guard,
    input  logic signed    [ANGLE_W-1:0] i_xy_phase,
    input  logic                         i_xy_phase_valid,
    // State and events
    output mrd_seq_state_e               o_state,
    output logic                         o_lock,
    output logic                         o_loss,
    output logic                         o_restart,
    output logic                         o_rows_restart,
    // Unit controls
    output logic           [        1:0] o_eq_mode,
    output logic           [        1:0] o_ted_mode,
    output logic                         o_ted_freeze,
    output logic                         o_fest_enable,
    output logic                         o_fest_req,
    output logic                         o_joint_gate,
    output logic                         o_swap_req,
    output logic                         o_shift_req,
    output logic signed    [        7:0] o_xy_offset,
    output logic                         o_rot_req,
    output logic signed    [ANGLE_W-1:0] o_rot_angle
);

  localparam int unsigned FRAME_CYCLES = FRAME_LEN / PARALLEL;
  localparam int unsigned PARALLEL_LOG2 = $clog2(PARALLEL);
  localparam int unsigned WINDOW_W = $clog2(FRAME_CYCLES);
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned ERR_W = 6;
  localparam int unsigned ROWS_W = $clog2(SEQ_ROW_REQUESTS + 1);
  localparam int unsigned DISCARD_W = $clog2(SEQ_FEST_DISCARDS + 1);

  localparam logic signed [ANGLE_W-1:0] XY_LIMIT = ANGLE_W'(SEQ_XY_LIMIT);

  typedef logic [SEQ_TIMER_W-1:0] timer_t;

  mrd_seq_state_e                state_r;
  mrd_seq_state_e                state_nxt;
  timer_t                        timer_r;
  logic                          timer_clear;

  // Time since the release of i_rst_n, for the front-end settle
  logic           [SETTLE_W-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != SETTLE_W'(SETTLE_CYCLES)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Spread fill, 2^AVG_LOG2 blocks in cycles
  timer_t spread_len;

  always_comb begin
    if (32'(i_avg_log2) + BLOCK_LOG2 >= PARALLEL_LOG2) begin
      spread_len = timer_t'(1) << (32'(i_avg_log2) + BLOCK_LOG2 - PARALLEL_LOG2);
    end else begin
      spread_len = timer_t'(1);
    end
  end

  // Conditions
  logic locked;
  logic blind_rde;

  assign locked    = (state_r == SEQ_TRACK) || (state_r == SEQ_ROTATE) || (state_r == SEQ_JOINT);
  assign blind_rde = i_format;

  // Pilot-error windows of one frame, running from the cycle LOCK is set
  logic [WINDOW_W-1:0] window_r;
  logic [   ERR_W-1:0] err_x_r;
  logic [   ERR_W-1:0] err_y_r;
  logic [     ERR_W:0] err_x_sum;
  logic [     ERR_W:0] err_y_sum;
  logic                err_over;

  assign err_x_sum = (window_r == '0 ? '0 : (ERR_W + 1)'(err_x_r)) + (ERR_W + 1)'(i_pilot_err_inc_x);
  assign err_y_sum = (window_r == '0 ? '0 : (ERR_W + 1)'(err_y_r)) + (ERR_W + 1)'(i_pilot_err_inc_y);
  assign err_over  = (err_x_sum > (ERR_W + 1)'(SEQ_PILOT_ERR_LIMIT)) ||
      (err_y_sum > (ERR_W + 1)'(SEQ_PILOT_ERR_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked) begin
      window_r <= '0;
      err_x_r  <= '0;
      err_y_r  <= '0;
    end else begin
      window_r <= (window_r == WINDOW_W'(FRAME_CYCLES - 1)) ? '0 : window_r + 1'b1;
      err_x_r  <= err_x_sum[ERR_W] ? '1 : err_x_sum[ERR_W-1:0];
      err_y_r  <= err_y_sum[ERR_W] ? '1 : err_y_sum[ERR_W-1:0];
    end
  end

  logic loss_of_lock;

  assign loss_of_lock = locked &&
      (i_loss_of_frame || !i_frame_lock || !i_adc_valid || err_over || i_pol_guard);

  // Frequency estimate bookkeeping
  logic [DISCARD_W-1:0] discards_r;
  logic                 fest_retry;
  logic                 fest_fail;

  assign fest_retry = (state_r == SEQ_FREQ) && i_fest_floor_event &&
      (discards_r != DISCARD_W'(SEQ_FEST_DISCARDS - 1));
  assign fest_fail = (state_r == SEQ_FREQ) && !i_fest_valid &&
      (i_fest_floor_event ? !fest_retry : (timer_r == timer_t'(FEST_TIMEOUT - 1)));

  // Row requests in FRAME
  logic        [ROWS_W-1:0] rows_r;
  logic                     rows_wanted;
  logic                     offset_fits;
  logic                     swap_go;
  logic                     shift_go;
  logic                     rows_fail;
  logic signed [       7:0] offset_abs;

  assign offset_abs = (i_xy_offset < 0) ? -i_xy_offset : i_xy_offset;
  assign offset_fits = (offset_abs <= SEQ_SHIFT_MAX) && (i_xy_offset != 8'sh80);
  assign rows_wanted = (state_r == SEQ_FRAME) && i_framed_x && i_framed_y && !i_frame_lock;
  assign swap_go = rows_wanted && i_swap && (rows_r != ROWS_W'(SEQ_ROW_REQUESTS));
  assign shift_go = rows_wanted && !i_swap && !i_same_pol && (i_xy_offset != '0) && offset_fits &&
      (rows_r != ROWS_W'(SEQ_ROW_REQUESTS));
  assign rows_fail = rows_wanted && (i_swap || (!i_same_pol && i_xy_offset != '0)) &&
      ((rows_r == ROWS_W'(SEQ_ROW_REQUESTS)) || (!i_swap && !offset_fits));

  // X to Y phase in TRACK and JOINT
  logic xy_counted;
  logic xy_over;
  logic xy_over_r;
  logic rotate_go;
  logic fallback;

  assign xy_counted = i_xy_phase_valid && (timer_r >= timer_t'(SEQ_XY_SETTLE));
  assign xy_over = (i_xy_phase > XY_LIMIT) || (i_xy_phase < -XY_LIMIT);
  assign rotate_go = (state_r == SEQ_TRACK) && i_joint_pol && xy_counted;
  assign fallback = (state_r == SEQ_JOINT) && xy_counted && xy_over && xy_over_r;

  // A new estimate empties the spread average again
  logic spread_again;

  assign spread_again = (state_r == SEQ_SPREAD) && i_fest_valid && !i_nco_manual;

  // Next state
  logic fail;

  always_comb begin
    state_nxt = state_r;
    fail      = 1'b0;
    case (state_r)
      SEQ_IDLE:    state_nxt = SEQ_RESTART;
      SEQ_RESTART: state_nxt = SEQ_SETTLE;
      SEQ_SETTLE: begin
        if (settle_r == SETTLE_W'(SETTLE_CYCLES)) state_nxt = SEQ_CMA;
      end
      SEQ_CMA: begin
        if (i_eq_freeze || timer_r == timer_t'(CMA_CYCLES - 1)) begin
          state_nxt = blind_rde ? SEQ_RDE : SEQ_FREQ;
        end
      end
      SEQ_RDE: begin
        if (i_eq_freeze || timer_r == timer_t'(RDE_CYCLES - 1)) state_nxt = SEQ_FREQ;
      end
      SEQ_FREQ: begin
        if (i_nco_manual || i_fest_valid) state_nxt = SEQ_SPREAD;
        else if (fest_fail) fail = 1'b1;
      end
      SEQ_SPREAD: begin
        // A commit can shorten the fill below the count already made
        if (timer_r >= spread_len - 1'b1 && !spread_again) state_nxt = SEQ_FRAME;
      end
      SEQ_FRAME: begin
        if (i_frame_lock) state_nxt = SEQ_TRACK;
        else if (swap_go || shift_go) state_nxt = SEQ_ROWS;
        else if (rows_fail || timer_r == timer_t'(FRAME_TIMEOUT - 1)) fail = 1'b1;
      end
      SEQ_ROWS: begin
        if (timer_r == timer_t'(ROWS_CYCLES - 1)) state_nxt = SEQ_SPREAD;
      end
      SEQ_TRACK: begin
        if (rotate_go) state_nxt = SEQ_ROTATE;
      end
      SEQ_ROTATE: begin
        if (!i_joint_pol) state_nxt = SEQ_TRACK;
        else if (timer_r == timer_t'(ROTATE_CYCLES - 1)) state_nxt = SEQ_JOINT;
      end
      SEQ_JOINT: begin
        if (!i_joint_pol || fallback) state_nxt = SEQ_TRACK;
      end
      default: state_nxt = SEQ_IDLE;
    endcase

    if (loss_of_lock) fail = 1'b1;
    if (fail || i_restart_req) state_nxt = SEQ_RESTART;
    if (!i_acquire) state_nxt = SEQ_IDLE;
  end

  // The SPREAD count starts again at a new estimate, and FREQ times from the
  // last request
  assign timer_clear = (state_nxt != state_r) || spread_again || fest_retry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      timer_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (timer_clear) timer_r <= '0;
      else if (timer_r != '1) timer_r <= timer_r + 1'b1;
    end
  end

  // Counts kept across states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discards_r <= '0;
      rows_r     <= '0;
      xy_over_r  <= 1'b0;
    end else begin
      if (state_r != SEQ_FREQ) discards_r <= '0;
      else if (fest_retry) discards_r <= discards_r + 1'b1;

      if (state_r == SEQ_RESTART) rows_r <= '0;
      else if (state_nxt == SEQ_ROWS && state_r == SEQ_FRAME) rows_r <= rows_r + 1'b1;

      if (state_r != SEQ_JOINT) xy_over_r <= 1'b0;
      else if (xy_counted) xy_over_r <= xy_over;
    end
  end

  // Pulses, registered so that each lands in the first cycle of its state
  logic                      loss_r;
  logic                      fest_req_r;
  logic                      swap_req_r;
  logic                      shift_req_r;
  logic signed [        7:0] xy_offset_r;
  logic                      rot_req_r;
  logic signed [ANGLE_W-1:0] rot_angle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_r      <= 1'b0;
      fest_req_r  <= 1'b0;
      swap_req_r  <= 1'b0;
      shift_req_r <= 1'b0;
      rot_req_r   <= 1'b0;
    end else begin
      loss_r <= fail && i_acquire;
      fest_req_r <= (state_nxt == SEQ_FREQ) && !i_nco_manual &&
          ((state_r != SEQ_FREQ) || fest_retry);
      swap_req_r <= (state_nxt == SEQ_ROWS) && swap_go;
      shift_req_r <= (state_nxt == SEQ_ROWS) && shift_go;
      rot_req_r <= (state_nxt == SEQ_ROTATE) && rotate_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && state_nxt == SEQ_ROWS && shift_go) xy_offset_r <= i_xy_offset;
    if (i_rst_n && state_nxt == SEQ_ROTATE && rotate_go) rot_angle_r <= i_xy_phase;
  end

  // Outputs
  logic [1:0] blind_mode;
  logic [1:0] seq_mode;
  logic [1:0] ted_seq_mode;
  logic       settling;

  assign blind_mode = blind_rde ? EQ_MODE_RDE : EQ_MODE_CMA;
  assign settling   = (state_r == SEQ_RESTART) || (state_r == SEQ_SETTLE);

  always_comb begin
    case (state_r)
      SEQ_CMA:                                   seq_mode = EQ_MODE_CMA;
      SEQ_RDE:                                   seq_mode = EQ_MODE_RDE;
      SEQ_FREQ, SEQ_SPREAD, SEQ_FRAME, SEQ_ROWS: seq_mode = blind_mode;
      SEQ_TRACK, SEQ_ROTATE, SEQ_JOINT:          seq_mode = EQ_MODE_DD;
      default:                                   seq_mode = EQ_MODE_HOLD;
    endcase
  end

  // The timing loop holds in mode 0 whatever its freeze, so while settling
  // it gets a detector mode with the freeze set
  assign ted_seq_mode = settling ? EQ_MODE_CMA : seq_mode;

  assign o_state = state_r;
  assign o_lock = locked;
  assign o_loss = loss_r;
  assign o_restart = (state_r == SEQ_RESTART);
  assign o_rows_restart = (state_r == SEQ_ROWS) && (timer_r == timer_t'(ROWS_CYCLES - 1));
  assign o_eq_mode = (i_eq_mode != EQ_MODE_HOLD) ? i_eq_mode : seq_mode;
  assign o_ted_mode = (i_eq_mode != EQ_MODE_HOLD) ? i_eq_mode : ted_seq_mode;
  assign o_ted_freeze = settling;
  assign o_fest_enable = i_fest_enable && !settling && (state_r != SEQ_CMA) &&
      (state_r != SEQ_RDE) && (state_r != SEQ_FREQ);
  assign o_fest_req = fest_req_r;
  assign o_joint_gate = (state_r == SEQ_IDLE) || (state_r == SEQ_JOINT);
  assign o_swap_req = swap_req_r;
  assign o_shift_req = shift_req_r;
  assign o_xy_offset = xy_offset_r;
  assign o_rot_req = rot_req_r;
  assign o_rot_angle = rot_angle_r;

  // Assertions
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= SEQ_JOINT)
  else $error("mrd_ctl_seq: illegal state");

  a_idle_without_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_acquire
  ) |-> state_r == SEQ_IDLE)
  else $error("mrd_ctl_seq: running without CTRL.ACQUIRE");

  a_restart_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RESTART |=> state_r != SEQ_RESTART || $past(
      i_restart_req || fail
  ))
  else $error("mrd_ctl_seq: RESTART held without a cause");

  a_loss_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loss |-> state_r == SEQ_RESTART)
  else $error("mrd_ctl_seq: loss of lock counted without a restart");

  a_lock_from_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock && !$past(
      o_lock
  ) |-> $past(
      state_r == SEQ_FRAME && i_frame_lock
  ))
  else $error("mrd_ctl_seq: LOCK set without frame lock");

  a_one_row_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_swap_req && o_shift_req))
  else $error("mrd_ctl_seq: swap and shift requested together");

  a_rows_request_in_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swap_req || o_shift_req |-> state_r == SEQ_ROWS)
  else $error("mrd_ctl_seq: row request outside ROWS");

  a_rotate_request_in_rotate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rot_req |-> state_r == SEQ_ROTATE)
  else $error("mrd_ctl_seq: rotation request outside ROTATE");

  a_fest_request_in_freq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fest_req |-> state_r == SEQ_FREQ)
  else $error("mrd_ctl_seq: estimate request outside FREQ");

  a_shift_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shift_req |-> (o_xy_offset != 0) && (o_xy_offset <= SEQ_SHIFT_MAX) &&
      (o_xy_offset >= -SEQ_SHIFT_MAX))
  else $error("mrd_ctl_seq: shift request beyond the tap span");

  a_rows_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEQ_ROWS |-> rows_r != '0)
  else $error("mrd_ctl_seq: ROWS entered without counting the request");

  a_idle_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_IDLE && i_acquire |=> state_r != SEQ_IDLE)
  else $error("mrd_ctl_seq: IDLE held with CTRL.ACQUIRE set");

  // A visit of SETTLE from the release of i_rst_n starts in its second cycle
  a_settle_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_SETTLE) [* SETTLE_CYCLES - 1] |=> state_r != SEQ_SETTLE)
  else $error("mrd_ctl_seq: SETTLE held past the settle time");

  a_cma_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_CMA) [* CMA_CYCLES] |=> state_r != SEQ_CMA)
  else $error("mrd_ctl_seq: CMA held past its time");

  a_rde_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_RDE) [* RDE_CYCLES] |=> state_r != SEQ_RDE)
  else $error("mrd_ctl_seq: RDE held past its time");

  a_frozen_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_CMA || state_r == SEQ_RDE) && i_eq_freeze |=> state_r != $past(
      state_r
  ))
  else $error("mrd_ctl_seq: CMA or RDE held with EQ_CTRL.FREEZE");

  a_freq_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_FREQ && !i_fest_floor_event) [* FEST_TIMEOUT] |=> state_r != SEQ_FREQ)
  else $error("mrd_ctl_seq: FREQ held past the estimate time-out");

  a_freq_discards :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_FREQ && i_fest_floor_event &&
      discards_r == DISCARD_W'(SEQ_FEST_DISCARDS - 1) |=> state_r != SEQ_FREQ)
  else $error("mrd_ctl_seq: FREQ held after the last discarded estimate");

  a_manual_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_FREQ && i_nco_manual |=> state_r != SEQ_FREQ)
  else $error("mrd_ctl_seq: FREQ held with NCO_CTRL.MANUAL");

  a_spread_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_SPREAD && timer_r >= spread_len - 1'b1 && !spread_again
      |=> state_r != SEQ_SPREAD)
  else $error("mrd_ctl_seq: SPREAD held past the spread length");

  a_frame_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_FRAME) [* FRAME_TIMEOUT] |=> state_r != SEQ_FRAME)
  else $error("mrd_ctl_seq: FRAME held past its time-out");

  a_rows_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_ROWS) [* ROWS_CYCLES] |=> state_r != SEQ_ROWS)
  else $error("mrd_ctl_seq: ROWS held past its time");

  a_rotate_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_ROTATE) [* ROTATE_CYCLES] |=> state_r != SEQ_ROTATE)
  else $error("mrd_ctl_seq: ROTATE held past its time");

  // Failures restart and count once
  a_lock_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock && i_acquire &&
      (i_loss_of_frame || !i_frame_lock || !i_adc_valid || err_over || i_pol_guard)
      |=> state_r == SEQ_RESTART && o_loss)
  else $error("mrd_ctl_seq: loss of lock not restarted and counted");

  a_fest_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_FREQ && !i_fest_floor_event && !i_fest_valid && !i_nco_manual)
      [* FEST_TIMEOUT] ##0 i_acquire |=> state_r == SEQ_RESTART && o_loss)
  else $error("mrd_ctl_seq: estimate time-out not restarted and counted");

  a_fest_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_FREQ && i_fest_floor_event && !i_fest_valid && !i_nco_manual &&
      discards_r == DISCARD_W'(SEQ_FEST_DISCARDS - 1) && i_acquire
      |=> state_r == SEQ_RESTART && o_loss)
  else $error("mrd_ctl_seq: last discarded estimate not restarted and counted");

  a_frame_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_FRAME && !i_frame_lock && !swap_go && !shift_go) [* FRAME_TIMEOUT] ##0
      i_acquire |=> state_r == SEQ_RESTART && o_loss)
  else $error("mrd_ctl_seq: frame time-out not restarted and counted");

  a_rows_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rows_fail && i_acquire |=> state_r == SEQ_RESTART && o_loss)
  else $error("mrd_ctl_seq: refused row request not restarted and counted");

  a_loss_from_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loss |-> $past(fail && i_acquire))
  else $error("mrd_ctl_seq: loss of lock counted without a failure");

  a_loss_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loss |=> !o_loss)
  else $error("mrd_ctl_seq: one failure counted twice");

  a_gate_closed_acquiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_joint_gate |-> (state_r == SEQ_IDLE) || (state_r == SEQ_JOINT))
  else $error("mrd_ctl_seq: joint gate open outside IDLE and JOINT");

endmodule
