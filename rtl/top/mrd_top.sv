// Mardin-CR top level
//
// ADC words pass the front end, the equalizer, the NCO and carrier recovery,
// and leave as decision words. The register file configures every unit and
// places commits on frame boundaries, and the timing loop or the manual
// register drives the interpolator code.
module mrd_top
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_eqad_pkg::ASYM_W;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned SLOT_W   = $clog2(PARALLEL)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_preset_n,
    // ADC lanes
    input  logic                      i_adc_valid,
    input  logic [ADC_W*PARALLEL-1:0] i_adc_xi,
    input  logic [ADC_W*PARALLEL-1:0] i_adc_xq,
    input  logic [ADC_W*PARALLEL-1:0] i_adc_yi,
    input  logic [ADC_W*PARALLEL-1:0] i_adc_yq,
    // Decisions
    output logic                      o_dec_valid,
    output logic [    8*PARALLEL-1:0] o_dec_data,
    output logic [      PARALLEL-1:0] o_dec_pilot,
    output logic                      o_dec_sof,
    output logic [        SLOT_W-1:0] o_dec_sof_slot,
    // Clock synthesizer
    output logic [               7:0] o_pi_code,
    // APB4 completer
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [              11:0] i_paddr,
    input  logic [              31:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    output logic [              31:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq
);

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned CR_AHEAD = LAT_FE + LAT_EQ + LAT_NCO;
  localparam int unsigned LATENCY = lat_total(PARALLEL);

  // Register file outputs
  mrd_fe_cfg_t fe_cfg;
  mrd_eq_cfg_t eq_cfg;
  mrd_nco_cfg_t nco_cfg;
  logic nco_cfg_wr;
  mrd_ctl_pkg::mrd_ctl_fest_t fest_cfg;
  mrd_cr_cfg_t cr_cfg;
  logic commit;
  logic [6:0] commit_slot;
  logic restart;
  logic cr_restart;
  logic tap_load;
  logic tap_req;
  logic tap_we;
  logic [6:0] tap_addr;
  logic signed [TAP_ACC_W-1:0] tap_wdata;
  logic tap_ack;
  logic signed [TAP_ACC_W-1:0] tap_rdata;

  // Input sideband
  mrd_side_t side_in;

  always_comb begin
    side_in             = '0;
    side_in.valid       = i_adc_valid;
    side_in.commit      = commit;
    side_in.commit_slot = commit_slot;
  end

  // Front end
  mrd_side_t fe_side;
  mrd_fe_sym_t [PARALLEL-1:0] fe_x;
  mrd_fe_sym_t [PARALLEL-1:0] fe_y;
  mrd_fe_est_t fe_est_x;
  mrd_fe_est_t fe_est_y;

  mrd_fe #(
      .PARALLEL(PARALLEL)
  ) u_fe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_side (side_in),
      .i_xi   (i_adc_xi),
      .i_xq   (i_adc_xq),
      .i_yi   (i_adc_yi),
      .i_yq   (i_adc_yq),
      .i_cfg  (fe_cfg),
      .o_x    (fe_x),
      .o_y    (fe_y),
      .o_side (fe_side),
      .o_est_x(fe_est_x),
      .o_est_y(fe_est_y)
  );

  // Equalizer and tap bank
  mrd_tap_t [EQ_TAP_COUNT-1:0] taps;
  mrd_side_t eq_side;
  mrd_sym_t [PARALLEL-1:0] eq_x;
  mrd_sym_t [PARALLEL-1:0] eq_y;

  // Row requests and asymmetry
  logic pol_guard;
  logic swap_req;
  logic shift_req;
  logic signed [7:0] shift_offset;
  logic rot_req;
  logic signed [ANGLE_W-1:0] rot_angle;
  logic signed [ASYM_W-1:0] eq_asym;
  /* verilator lint_off UNUSEDSIGNAL */
  logic eq_update;
  /* verilator lint_on UNUSEDSIGNAL */
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_x;
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_y;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_x;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_y;
  logic slc_valid;
  // SBPS block angles, also read by the X to Y phase
  logic [BPW-1:0] sbps_blk;
  logic [BPW-1:0] sbps_est_valid;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_y;
  // X to Y phase, for the sequencer
  logic xy_phase_valid;
  logic signed [ANGLE_W-1:0] xy_phase;

  mrd_eqad #(
      .PARALLEL(PARALLEL)
  ) u_eqad (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_preset_n   (i_preset_n),
      .i_restart    (restart),
      .i_cfg        (eq_cfg),
      .i_format     (cr_cfg.format),
      .i_load       (tap_load),
      .i_tap_req    (tap_req),
      .i_tap_we     (tap_we),
      .i_tap_addr   (tap_addr),
      .i_tap_wdata  (tap_wdata),
      .o_tap_ack    (tap_ack),
      .o_tap_rdata  (tap_rdata),
      .i_side       (fe_side),
      .i_x          (fe_x),
      .i_y          (fe_y),
      .i_eq_x       (eq_x),
      .i_eq_y       (eq_y),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(slc_level_x),
      .i_slc_level_y(slc_level_y),
      .i_slc_err_x  (slc_err_x),
      .i_slc_err_y  (slc_err_y),
      .i_swap_req   (swap_req),
      .i_shift_req  (shift_req),
      .i_xy_offset  (shift_offset),
      .i_rot_req    (rot_req),
      .i_rot_angle  (rot_angle),
      .o_taps       (taps),
      .o_pol_guard  (pol_guard),
      .o_update     (eq_update),
      .o_asym       (eq_asym)
  );

  mrd_eqad_phase #(
      .PARALLEL(PARALLEL)
  ) u_eqad_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (cr_restart),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(slc_level_x),
      .i_slc_level_y(slc_level_y),
      .i_slc_err_x  (slc_err_x),
      .i_slc_err_y  (slc_err_y),
      .i_blk        (sbps_blk),
      .i_est_valid  (sbps_est_valid),
      .i_phi_x      (phi_x),
      .i_phi_y      (phi_y),
      .o_valid      (xy_phase_valid),
      .o_xy_phase   (xy_phase)
  );

  mrd_eq #(
      .PARALLEL(PARALLEL)
  ) u_eq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_side (fe_side),
      .i_x    (fe_x),
      .i_y    (fe_y),
      .i_taps (taps),
      .o_side (eq_side),
      .o_x    (eq_x),
      .o_y    (eq_y)
  );

  // Frequency estimator
  logic fest_req;
  logic fest_valid;
  logic signed [NCO_W-1:0] fest_freq;
  logic fest_floor;
  logic fest_floor_event;

  mrd_fest #(
      .PARALLEL(PARALLEL)
  ) u_fest (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (eq_side.valid),
      .i_x          (eq_x),
      .i_y          (eq_y),
      .i_size       (fest_cfg.size),
      .i_enable     (fest_cfg.enable),
      .i_interval_us(fest_cfg.interval_us),
      .i_req        (fest_req),
      .i_restart    (restart),
      .o_valid      (fest_valid),
      .o_freq       (fest_freq),
      .o_floor      (fest_floor),
      .o_floor_event(fest_floor_event)
  );

  // NCO
  logic signed [NCO_W-1:0] nco_freq;
  mrd_side_t nco_side;
  mrd_side_t cr_in_side;
  mrd_sym_t [PARALLEL-1:0] cr_in_x;
  mrd_sym_t [PARALLEL-1:0] cr_in_y;

  mrd_nco #(
      .PARALLEL(PARALLEL)
  ) u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_side      (eq_side),
      .i_x         (eq_x),
      .i_y         (eq_y),
      .i_cfg       (nco_cfg),
      .i_cfg_wr    (nco_cfg_wr),
      .i_fest_valid(fest_valid),
      .i_fest_freq (fest_freq),
      .i_restart   (restart),
      .o_x         (cr_in_x),
      .o_y         (cr_in_y),
      .o_side      (nco_side),
      .o_freq      (nco_freq)
  );

  // Block grid
  //
  // Blocks are counted at the carrier-recovery input from the release of
  // i_rst_n, one word per cycle. The flag is made here rather than at the ADC
  // input so that the pipeline bubbles after a reset are on the grid too.
  logic [1:0] block_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_word_r <= '0;
    end else if (block_word_r == 2'(WPB - 1)) begin
      block_word_r <= '0;
    end else begin
      block_word_r <= block_word_r + 2'd1;
    end
  end

  always_comb begin
    cr_in_side       = nco_side;
    cr_in_side.first = (block_word_r == '0);
  end

  // Carrier recovery
  mrd_cr_cfg_t [BPW-1:0] cr_blk_cfg;
  logic [BPW-1:0] spread_blk;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_y;
  logic signed [BPW-1:0][ANGLE_W-1:0] track_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] track_y;
  mrd_side_t cr_out_side;
  mrd_cr_sym_t [PARALLEL-1:0] cr_out_x;
  mrd_cr_sym_t [PARALLEL-1:0] cr_out_y;

  mrd_cr_cfg #(
      .PARALLEL(PARALLEL)
  ) u_cr_cfg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_preset_n   (i_preset_n),
      .i_commit     (cr_in_side.commit),
      .i_commit_slot(cr_in_side.commit_slot),
      .i_cfg        (cr_cfg),
      .o_blk_cfg    (cr_blk_cfg)
  );

  mrd_sbps #(
      .PARALLEL(PARALLEL)
  ) u_sbps (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_side     (cr_in_side),
      .i_blk_cfg  (cr_blk_cfg),
      .i_x        (cr_in_x),
      .i_y        (cr_in_y),
      .o_blk      (sbps_blk),
      .o_est_valid(sbps_est_valid),
      .o_phi_x    (phi_x),
      .o_phi_y    (phi_y)
  );

  mrd_spread #(
      .PARALLEL(PARALLEL)
  ) u_spread (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_side   (cr_in_side),
      .i_blk_cfg(cr_blk_cfg),
      .i_x      (cr_in_x),
      .i_y      (cr_in_y),
      .i_restart(cr_restart),
      .o_blk    (spread_blk),
      .o_theta_x(theta_x),
      .o_theta_y(theta_y),
      .o_track_x(track_x),
      .o_track_y(track_y)
  );

  mrd_unwrap #(
      .PARALLEL(PARALLEL)
  ) u_unwrap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_side     (cr_in_side),
      .i_blk_cfg  (cr_blk_cfg),
      .i_x        (cr_in_x),
      .i_y        (cr_in_y),
      .i_restart  (cr_restart),
      .i_blk      (sbps_blk),
      .i_est_valid(sbps_est_valid),
      .i_phi_x    (phi_x),
      .i_phi_y    (phi_y),
      .i_theta_x  (theta_x),
      .i_theta_y  (theta_y),
      .i_track_x  (track_x),
      .i_track_y  (track_y),
      .o_side     (cr_out_side),
      .o_x        (cr_out_x),
      .o_y        (cr_out_y)
  );

  // Pilot, slicer and decision word
  logic err_sq_valid;
  logic [31:0] err_sq_x;
  logic [31:0] err_sq_y;
  logic [7:0] err_count;
  logic framed_x;
  logic framed_y;
  logic frame_lock;
  logic swap;
  logic same_pol;
  logic signed [7:0] xy_offset;
  logic slip_x;
  logic slip_y;
  logic [4:0] pilot_err_inc_x;
  logic [4:0] pilot_err_inc_y;
  logic loss_of_frame;
  logic announce;
  logic adc_sof;
  logic [SLOT_W-1:0] adc_sof_slot;
  logic adc_sof_announced;

  mrd_pilot #(
      .PARALLEL(PARALLEL)
  ) u_pilot (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_side             (cr_out_side),
      .i_x                (cr_out_x),
      .i_y                (cr_out_y),
      .i_format           (cr_cfg.format),
      .i_restart          (cr_restart),
      .o_dec_valid        (o_dec_valid),
      .o_dec_data         (o_dec_data),
      .o_dec_pilot        (o_dec_pilot),
      .o_dec_sof          (o_dec_sof),
      .o_dec_sof_slot     (o_dec_sof_slot),
      .o_slc_valid        (slc_valid),
      .o_slc_level_x      (slc_level_x),
      .o_slc_level_y      (slc_level_y),
      .o_slc_err_x        (slc_err_x),
      .o_slc_err_y        (slc_err_y),
      .o_err_sq_valid     (err_sq_valid),
      .o_err_sq_x         (err_sq_x),
      .o_err_sq_y         (err_sq_y),
      .o_err_count        (err_count),
      .o_framed_x         (framed_x),
      .o_framed_y         (framed_y),
      .o_frame_lock       (frame_lock),
      .o_swap             (swap),
      .o_same_pol         (same_pol),
      .o_xy_offset        (xy_offset),
      .o_slip_x           (slip_x),
      .o_slip_y           (slip_y),
      .o_pilot_err_inc_x  (pilot_err_inc_x),
      .o_pilot_err_inc_y  (pilot_err_inc_y),
      .o_loss_of_frame    (loss_of_frame),
      .o_announce         (announce),
      .o_adc_sof          (adc_sof),
      .o_adc_sof_slot     (adc_sof_slot),
      .o_adc_sof_announced(adc_sof_announced)
  );

  // Register file
  logic [1:0] spread_blk_pair;
  logic signed [1:0][ANGLE_W-1:0] theta_x_pair;
  logic signed [1:0][ANGLE_W-1:0] theta_y_pair;

  always_comb begin
    spread_blk_pair = '0;
    theta_x_pair    = '0;
    theta_y_pair    = '0;
    for (int b = 0; b < BPW; b++) begin
      spread_blk_pair[b] = spread_blk[b];
      theta_x_pair[b]    = theta_x[b];
      theta_y_pair[b]    = theta_y[b];
    end
  end

  logic [7:0] manual_code;
  logic       ted_manual;
  logic [1:0] ted_mode;
  logic       ted_freeze;
  logic [3:0] ted_kp_shift;
  logic [3:0] ted_ki_shift;

  mrd_ctl #(
      .PARALLEL(PARALLEL)
  ) u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_fe_cfg           (fe_cfg),
      .o_eq_cfg           (eq_cfg),
      .o_nco_cfg          (nco_cfg),
      .o_nco_cfg_wr       (nco_cfg_wr),
      .o_fest_cfg         (fest_cfg),
      .o_cr_cfg           (cr_cfg),
      .o_pi_code          (manual_code),
      .o_ted_manual       (ted_manual),
      .o_ted_mode         (ted_mode),
      .o_ted_freeze       (ted_freeze),
      .o_ted_kp           (ted_kp_shift),
      .o_ted_ki           (ted_ki_shift),
      .o_commit           (commit),
      .o_commit_slot      (commit_slot),
      .o_restart          (restart),
      .o_cr_restart       (cr_restart),
      .o_tap_load         (tap_load),
      .o_fest_req         (fest_req),
      .o_swap_req         (swap_req),
      .o_shift_req        (shift_req),
      .o_xy_offset        (shift_offset),
      .o_rot_req          (rot_req),
      .o_rot_angle        (rot_angle),
      .o_tap_req          (tap_req),
      .o_tap_we           (tap_we),
      .o_tap_addr         (tap_addr),
      .o_tap_wdata        (tap_wdata),
      .i_tap_ack          (tap_ack),
      .i_tap_rdata        (tap_rdata),
      .i_fe_est_x         (fe_est_x),
      .i_fe_est_y         (fe_est_y),
      .i_nco_freq         (nco_freq),
      .i_adc_valid        (i_adc_valid),
      .i_fest_valid       (fest_valid),
      .i_fest_floor       (fest_floor),
      .i_fest_floor_event (fest_floor_event),
      .i_spread_blk       (spread_blk_pair),
      .i_theta_x          (theta_x_pair),
      .i_theta_y          (theta_y_pair),
      .i_framed_x         (framed_x),
      .i_framed_y         (framed_y),
      .i_frame_lock       (frame_lock),
      .i_swap             (swap),
      .i_same_pol         (same_pol),
      .i_xy_offset        (xy_offset),
      .i_slip_x           (slip_x),
      .i_slip_y           (slip_y),
      .i_pilot_err_inc_x  (pilot_err_inc_x),
      .i_pilot_err_inc_y  (pilot_err_inc_y),
      .i_loss_of_frame    (loss_of_frame),
      .i_announce         (announce),
      .i_err_sq_valid     (err_sq_valid),
      .i_err_sq_x         (err_sq_x),
      .i_err_sq_y         (err_sq_y),
      .i_err_count        (err_count),
      .i_adc_sof          (adc_sof),
      .i_adc_sof_slot     (7'(adc_sof_slot)),
      .i_adc_sof_announced(adc_sof_announced),
      .i_pol_guard        (pol_guard),
      .i_xy_phase         (xy_phase),
      .i_xy_phase_valid   (xy_phase_valid),
      .o_irq              (o_irq)
  );

  // Timing loop
  mrd_ted #(
      .PARALLEL(PARALLEL)
  ) u_ted (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (restart),
      .i_eq_valid   (eq_side.valid),
      .i_eq_x       (eq_x),
      .i_eq_y       (eq_y),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(slc_level_x),
      .i_slc_level_y(slc_level_y),
      .i_slc_err_x  (slc_err_x),
      .i_slc_err_y  (slc_err_y),
      .i_mode       (ted_mode),
      .i_freeze     (ted_freeze),
      .i_asym       (eq_asym),
      .i_manual     (ted_manual),
      .i_manual_code(manual_code),
      .i_kp_shift   (ted_kp_shift),
      .i_ki_shift   (ted_ki_shift),
      .o_pi_code    (o_pi_code)
  );

  // Assertions
  //
  // The latency checks look back a whole pipeline, which Verilator flags as
  // costly, but the cost is paid in simulation only.
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [* LATENCY + 1] |-> (o_dec_valid == $past(
      i_adc_valid, LATENCY
  )));

  a_side_at_cr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [* CR_AHEAD + 1] |-> (cr_in_side.valid == $past(
      i_adc_valid, CR_AHEAD
  )));

  /* verilator lint_on TICKCOUNT */

  a_sof_with_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_sof |-> o_dec_valid);

  // The acquisition restart clears carrier recovery too
  a_restart_with_cr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> cr_restart);

endmodule
