// Register file and control of Mardin-CR. The APB completer decodes a transfer
// once and every register block answers for its own registers: direct
// configuration, the committed shadows, the status and monitors, and the
// interrupt status. Read data from the blocks is OR-ed and registered by the
// completer, and the tap window is passed on to mrd_eqad. The acquisition
// sequencer takes over the equalizer and timing-loop modes, the estimator
// request, the tap-row requests and the joint-cost gate while CTRL.ACQUIRE is
// set.
module mrd_ctl
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_preset_n,
    // APB4
    input  logic                                              i_psel,
    input  logic                                              i_penable,
    input  logic                                              i_pwrite,
    input  logic         [       APB_ADDR_W-1:0]              i_paddr,
    input  logic         [       APB_DATA_W-1:0]              i_pwdata,
    input  logic         [     APB_DATA_W/8-1:0]              i_pstrb,
    // Every protection type has the same access
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [                  2:0]              i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [       APB_DATA_W-1:0]              o_prdata,
    output logic                                              o_pready,
    output logic                                              o_pslverr,
    // Configuration
    output mrd_fe_cfg_t                                       o_fe_cfg,
    output mrd_eq_cfg_t                                       o_eq_cfg,
    output mrd_nco_cfg_t                                      o_nco_cfg,
    output logic                                              o_nco_cfg_wr,
    output logic         [       FEST_CFG_W-1:0]              o_fest_cfg,
    output mrd_cr_cfg_t                                       o_cr_cfg,
    output logic         [                  7:0]              o_pi_code,
    output logic                                              o_ted_manual,
    output logic         [                  1:0]              o_ted_mode,
    output logic                                              o_ted_freeze,
    output logic         [                  3:0]              o_ted_kp,
    output logic         [                  3:0]              o_ted_ki,
    // Commit marker for the word entering the ADC lanes
    output logic                                              o_commit,
    output logic         [                  6:0]              o_commit_slot,
    // Actions
    output logic                                              o_restart,
    output logic                                              o_cr_restart,
    output logic                                              o_tap_load,
    // Sequencer requests
    output logic                                              o_fest_req,
    output logic                                              o_swap_req,
    output logic                                              o_shift_req,
    output logic signed  [                  7:0]              o_xy_offset,
    output logic                                              o_rot_req,
    output logic signed  [          ANGLE_W-1:0]              o_rot_angle,
    // Tap window
    output logic                                              o_tap_req,
    output logic                                              o_tap_we,
    output logic         [TAP_WINDOW_ADDR_W-1:0]              o_tap_addr,
    output logic signed  [        TAP_ACC_W-1:0]              o_tap_wdata,
    input  logic                                              i_tap_ack,
    input  logic signed  [        TAP_ACC_W-1:0]              i_tap_rdata,
    // Monitors
    input  mrd_fe_est_t                                       i_fe_est_x,
    input  mrd_fe_est_t                                       i_fe_est_y,
    input  logic signed  [            NCO_W-1:0]              i_nco_freq,
    input  logic                                              i_adc_valid,
    input  logic                                              i_fest_valid,
    input  logic                                              i_fest_floor,
    input  logic                                              i_fest_floor_event,
    input  logic         [       BLOCKS_MAX-1:0]              i_spread_blk,
    input  logic signed  [       BLOCKS_MAX-1:0][ANGLE_W-1:0] i_theta_x,
    input  logic signed  [       BLOCKS_MAX-1:0][ANGLE_W-1:0] i_theta_y,
    // Pilot
    input  logic                                              i_framed_x,
    input  logic                                              i_framed_y,
    input  logic                                              i_frame_lock,
    input  logic                                              i_swap,
    input  logic                                              i_same_pol,
    // Only the slot difference modulo a block is used
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [                  7:0]              i_xy_offset,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              i_slip_x,
    input  logic                                              i_slip_y,
    input  logic         [                  4:0]              i_pilot_err_inc_x,
    input  logic         [                  4:0]              i_pilot_err_inc_y,
    input  logic                                              i_loss_of_frame,
    input  logic                                              i_announce,
    input  logic                                              i_err_sq_valid,
    input  logic         [                 31:0]              i_err_sq_x,
    input  logic         [                 31:0]              i_err_sq_y,
    input  logic         [                  7:0]              i_err_count,
    input  logic                                              i_adc_sof,
    input  logic         [                  6:0]              i_adc_sof_slot,
    input  logic                                              i_adc_sof_announced,
    // Polarization guard rebuild of mrd_eqad
    input  logic                                              i_pol_guard,
    // X to Y phase at the slicer, from mrd_eqad
    input  logic signed  [          ANGLE_W-1:0]              i_xy_phase,
    input  logic                                              i_xy_phase_valid,
    // Interrupt
    output logic                                              o_irq
);

  // Completer
  mrd_ctl_reg_e              sel;
  logic                      wr;
  logic                      illegal;
  logic         [WORD_W-1:0] rdata;

  mrd_ctl_apb u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_preset_n (i_preset_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_sel      (sel),
      .o_wr       (wr),
      .i_illegal  (illegal),
      .i_rdata    (rdata),
      .o_tap_req  (o_tap_req),
      .o_tap_we   (o_tap_we),
      .o_tap_addr (o_tap_addr),
      .o_tap_wdata(o_tap_wdata),
      .i_tap_ack  (i_tap_ack),
      .i_tap_rdata(i_tap_rdata)
  );

  // Direct configuration
  logic          [   WORD_W-1:0] cfg_rdata;
  logic                          cfg_illegal;
  mrd_ctl_ctrl_t                 ctrl;
  mrd_eq_cfg_t                   eq_cfg;
  mrd_nco_cfg_t                  nco_cfg;
  mrd_ctl_fest_t                 fest_cfg;
  logic          [          4:0] evm_log2;
  logic          [IRQ_COUNT-1:0] irq_enable;

  mrd_ctl_cfg u_cfg (
      .i_clk       (i_clk),
      .i_preset_n  (i_preset_n),
      .i_sel       (sel),
      .i_wr        (wr),
      .i_wdata     (i_pwdata),
      .i_strb      (i_pstrb),
      .o_illegal   (cfg_illegal),
      .o_rdata     (cfg_rdata),
      .o_fe_cfg    (o_fe_cfg),
      .o_eq_cfg    (eq_cfg),
      .o_nco_cfg   (nco_cfg),
      .o_nco_cfg_wr(o_nco_cfg_wr),
      .o_fest_cfg  (fest_cfg),
      .o_pi_code   (o_pi_code),
      .o_ted_manual(o_ted_manual),
      .o_ted_kp    (o_ted_kp),
      .o_ted_ki    (o_ted_ki),
      .o_ctrl      (ctrl),
      .o_evm_log2  (evm_log2),
      .o_irq_enable(irq_enable)
  );

  // Shadows and commit
  logic        [WORD_W-1:0] commit_rdata;
  logic                     commit_illegal;
  logic                     commit_busy;
  logic                     format_pending;
  logic                     format;
  logic                     commit_done;
  logic                     format_change;
  logic                     joint_gate;
  logic                     joint_pol;
  mrd_format_e              held_format;
  logic        [       3:0] held_avg_log2;

  mrd_ctl_commit #(
      .PARALLEL(PARALLEL)
  ) u_commit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_sel              (sel),
      .i_wr               (wr),
      .i_wdata            (i_pwdata),
      .i_strb             (i_pstrb),
      .o_illegal          (commit_illegal),
      .o_rdata            (commit_rdata),
      .i_frame_lock       (i_frame_lock),
      .i_adc_sof          (i_adc_sof),
      .i_adc_sof_slot     (i_adc_sof_slot),
      .i_adc_sof_announced(i_adc_sof_announced),
      .i_announce         (i_announce),
      .i_force_format     (ctrl.force_format),
      .i_joint_gate       (joint_gate),
      .o_joint_pol        (joint_pol),
      .o_cr_cfg           (o_cr_cfg),
      .o_held_format      (held_format),
      .o_held_avg_log2    (held_avg_log2),
      .o_commit           (o_commit),
      .o_commit_slot      (o_commit_slot),
      .o_busy             (commit_busy),
      .o_format_pending   (format_pending),
      .o_format           (format),
      .o_commit_done      (commit_done),
      .o_format_change    (format_change)
  );

  // Pilot slot of Y against X. mrd_pilot subtracts the raw slots, so Y eight
  // symbols late reads -56 when the X pilots sit in slot 60. The delay is only
  // known modulo a block, and we wrap it to -32..31 for STATUS and the row
  // requests.
  logic signed [7:0] slot_offset;

  assign slot_offset = {
    {(8 - BLOCK_LOG2) {i_xy_offset[BLOCK_LOG2-1]}}, i_xy_offset[BLOCK_LOG2-1:0]
  };

  // Status, monitors and actions
  logic           [WORD_W-1:0] mon_rdata;
  logic                        lock_rise;
  logic                        action_restart;
  logic                        restart_req;
  mrd_seq_state_e              seq_state;
  logic                        lock;
  logic                        loss;
  logic                        seq_restart;
  logic                        rows_restart;

  mrd_ctl_mon #(
      .PARALLEL(PARALLEL)
  ) u_mon (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sel            (sel),
      .i_wr             (wr),
      .i_wdata          (i_pwdata),
      .i_strb           (i_pstrb),
      .o_rdata          (mon_rdata),
      .i_seq_state      (seq_state),
      .i_lock           (lock),
      .i_loss           (loss),
      .i_evm_log2       (evm_log2),
      .i_seq_restart    (seq_restart),
      .i_commit_busy    (commit_busy),
      .i_format_pending (format_pending),
      .i_format         (format),
      .i_fe_est_x       (i_fe_est_x),
      .i_fe_est_y       (i_fe_est_y),
      .i_nco_freq       (i_nco_freq),
      .i_fest_floor     (i_fest_floor),
      .i_spread_blk     (i_spread_blk),
      .i_theta_x        (i_theta_x),
      .i_theta_y        (i_theta_y),
      .i_framed_x       (i_framed_x),
      .i_framed_y       (i_framed_y),
      .i_frame_lock     (i_frame_lock),
      .i_swap           (i_swap),
      .i_same_pol       (i_same_pol),
      .i_xy_offset      (slot_offset),
      .i_slip_x         (i_slip_x),
      .i_slip_y         (i_slip_y),
      .i_pilot_err_inc_x(i_pilot_err_inc_x),
      .i_pilot_err_inc_y(i_pilot_err_inc_y),
      .i_err_sq_valid   (i_err_sq_valid),
      .i_err_sq_x       (i_err_sq_x),
      .i_err_sq_y       (i_err_sq_y),
      .i_err_count      (i_err_count),
      .o_restart        (action_restart),
      .o_restart_req    (restart_req),
      .o_tap_load       (o_tap_load),
      .o_lock_rise      (lock_rise)
  );

  // Acquisition sequencer
  logic          [1:0] eq_mode;
  logic                fest_enable;
  mrd_ctl_fest_t       fest_out;

  mrd_ctl_seq #(
      .PARALLEL(PARALLEL)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_acquire         (ctrl.acquire),
      .i_restart_req     (restart_req),
      .i_eq_freeze       (eq_cfg.freeze),
      .i_eq_mode         (eq_cfg.mode),
      .i_nco_manual      (nco_cfg.manual),
      .i_fest_enable     (fest_cfg.enable),
      .i_joint_pol       (joint_pol),
      .i_format          (held_format == FMT_16QAM),
      .i_avg_log2        (held_avg_log2),
      .i_adc_valid       (i_adc_valid),
      .i_fest_valid      (i_fest_valid),
      .i_fest_floor_event(i_fest_floor_event),
      .i_framed_x        (i_framed_x),
      .i_framed_y        (i_framed_y),
      .i_frame_lock      (i_frame_lock),
      .i_loss_of_frame   (i_loss_of_frame),
      .i_swap            (i_swap),
      .i_same_pol        (i_same_pol),
      .i_xy_offset       (slot_offset),
      .i_pilot_err_inc_x (i_pilot_err_inc_x),
      .i_pilot_err_inc_y (i_pilot_err_inc_y),
      .i_pol_guard       (i_pol_guard),
      .i_xy_phase        (i_xy_phase),
      .i_xy_phase_valid  (i_xy_phase_valid),
      .o_state           (seq_state),
      .o_lock            (lock),
      .o_loss            (loss),
      .o_restart         (seq_restart),
      .o_rows_restart    (rows_restart),
      .o_eq_mode         (eq_mode),
      .o_ted_mode        (o_ted_mode),
      .o_ted_freeze      (o_ted_freeze),
      .o_fest_enable     (fest_enable),
      .o_fest_req        (o_fest_req),
      .o_joint_gate      (joint_gate),
      .o_swap_req        (o_swap_req),
      .o_shift_req       (o_shift_req),
      .o_xy_offset       (o_xy_offset),
      .o_rot_req         (o_rot_req),
      .o_rot_angle       (o_rot_angle)
  );

  // Settings as the units see them
  always_comb begin
    o_eq_cfg        = eq_cfg;
    o_eq_cfg.mode   = eq_mode;
    o_nco_cfg       = nco_cfg;
    fest_out        = fest_cfg;
    fest_out.enable = fest_enable;
  end

  assign o_fest_cfg = fest_out;

  // Restarts. An ACTION.RESTART with ACQUIRE set lands in the sequencer's
  // RESTART cycle, so the two make one pulse.
  assign o_restart    = seq_restart;
  assign o_cr_restart = seq_restart || rows_restart || action_restart;

  // Interrupt
  logic [IRQ_COUNT-1:0] irq_event;
  logic [   WORD_W-1:0] irq_rdata;

  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_LOCK]       = lock_rise;
    irq_event[IRQ_LOSS]       = loss;
    irq_event[IRQ_SLIP_X]     = i_slip_x;
    irq_event[IRQ_SLIP_Y]     = i_slip_y;
    irq_event[IRQ_POL_GUARD]  = i_pol_guard;
    irq_event[IRQ_FEST_FLOOR] = i_fest_floor_event;
    irq_event[IRQ_COMMIT]     = commit_done;
    irq_event[IRQ_FORMAT]     = format_change;
  end

  mrd_ctl_irq u_irq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sel   (sel),
      .i_wr    (wr),
      .i_wdata (i_pwdata),
      .i_strb  (i_pstrb),
      .o_rdata (irq_rdata),
      .i_event (irq_event),
      .i_enable(irq_enable),
      .o_irq   (o_irq)
  );

  // Register blocks answer only for their own registers
  assign rdata   = cfg_rdata | commit_rdata | mon_rdata | irq_rdata;
  assign illegal = cfg_illegal || commit_illegal;

  // Assertions
  a_one_block_answers :
  assert property (@(posedge i_clk) i_psel |-> $onehot0(
      {cfg_rdata != '0, commit_rdata != '0, mon_rdata != '0, irq_rdata != '0}
  ))
  else $error("mrd_ctl: two register blocks answer one address");

  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_preset_n) !$isunknown(o_irq))
  else $error("mrd_ctl: unknown interrupt");

  a_commit_known :
  assert property (@(posedge i_clk) disable iff (!i_preset_n) !$isunknown({o_commit, o_cr_cfg}))
  else $error("mrd_ctl: unknown commit marker or settings");

endmodule
