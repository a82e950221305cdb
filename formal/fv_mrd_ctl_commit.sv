// Formal harness of mrd_ctl_commit: a reference of the shadows, the committed
// set and the marker in flight, checked at every commit and in between. Both
// resets toggle freely after the first cycle.
module fv_mrd_ctl_commit
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 16
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_preset_n,
    input mrd_ctl_reg_e              i_sel,
    input logic                      i_wr,
    input logic         [WORD_W-1:0] i_wdata,
    input logic         [STRB_W-1:0] i_strb,
    input logic                      i_frame_lock,
    input logic                      i_adc_sof,
    input logic         [       6:0] i_adc_sof_slot,
    input logic                      i_adc_sof_announced,
    input logic                      i_announce,
    input logic                      i_force_format
);

  localparam int unsigned LATENCY = lat_total(PARALLEL);

  logic                     illegal;
  logic        [WORD_W-1:0] rdata;
  mrd_cr_cfg_t              cfg;
  logic                     held_format;
  logic        [       3:0] held_avg_log2;
  logic                     commit;
  logic        [       6:0] commit_slot;
  logic                     busy;
  logic                     format_pending;
  logic                     format;
  logic                     commit_done;
  logic                     format_change;

  mrd_ctl_commit u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_sel              (i_sel),
      .i_wr               (i_wr),
      .i_wdata            (i_wdata),
      .i_strb             (i_strb),
      .o_illegal          (illegal),
      .o_rdata            (rdata),
      .i_frame_lock       (i_frame_lock),
      .i_adc_sof          (i_adc_sof),
      .i_adc_sof_slot     (i_adc_sof_slot),
      .i_adc_sof_announced(i_adc_sof_announced),
      .i_announce         (i_announce),
      .i_force_format     (i_force_format),
      .i_joint_gate       (1'b1),
      .o_joint_pol        (),
      .o_cr_cfg           (cfg),
      .o_held_format      (held_format),
      .o_held_avg_log2    (held_avg_log2),
      .o_commit           (commit),
      .o_commit_slot      (commit_slot),
      .o_busy             (busy),
      .o_format_pending   (format_pending),
      .o_format           (format),
      .o_commit_done      (commit_done),
      .o_format_change    (format_change)
  );

  // Environment: start in both resets, legal writes only (mrd_ctl_apb answers
  // an illegal one with PSLVERR), announced boundaries are frame boundaries
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_preset_n && !i_rst_n);
    if (i_wr) assume (!illegal);
    if (i_adc_sof_announced) assume (i_adc_sof);
    assume (i_adc_sof_slot < 7'(PARALLEL));
  end

  // Reference shadows
  logic [WORD_W-1:0] mask;
  logic              mode_wr;
  logic              sbps_wr;
  logic              spread_wr;

  assign mask      = strobe_mask(i_strb);
  assign mode_wr   = i_wr && (i_sel == REG_MODE);
  assign sbps_wr   = i_wr && (i_sel == REG_SBPS);
  assign spread_wr = i_wr && (i_sel == REG_SPREAD);

  mrd_cr_cfg_t shadow_r;
  mrd_cr_cfg_t committed_r;
  logic        mode_written_r;
  logic        sbps_written_r;
  logic        spread_written_r;
  logic        any_written;
  logic        pending;

  assign any_written = mode_written_r || sbps_written_r || spread_written_r;
  assign pending     = (shadow_r.format != committed_r.format);

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      shadow_r         <= CR_CFG_DEFAULT;
      mode_written_r   <= 1'b0;
      sbps_written_r   <= 1'b0;
      spread_written_r <= 1'b0;
    end else begin
      if (mode_wr && mask[0]) shadow_r.format <= mrd_format_e'(i_wdata[0]);
      if (mode_wr && mask[4]) shadow_r.joint_pol <= i_wdata[4];
      if (sbps_wr && mask[0]) begin
        shadow_r.stages <= i_wdata[2:0];
        shadow_r.window <= i_wdata[5:4];
      end
      if (spread_wr && mask[0]) begin
        shadow_r.avg_log2 <= i_wdata[3:0];
        shadow_r.ring_l   <= i_wdata[6:4];
      end
      if (spread_wr && mask[8]) shadow_r.sections <= i_wdata[10:8];
      if (spread_wr && mask[16]) shadow_r.deadzone[7:0] <= i_wdata[23:16];
      if (spread_wr && mask[24]) shadow_r.deadzone[12:8] <= i_wdata[28:24];
      mode_written_r   <= mode_wr || (mode_written_r && !commit);
      sbps_written_r   <= sbps_wr || (sbps_written_r && !commit);
      spread_written_r <= spread_wr || (spread_written_r && !commit);
    end
  end

  // Reference of the committed set, and of the events of the marker in
  // flight, which a preset cancels
  logic [$clog2(LATENCY+1)-1:0] flight_r;
  logic                         armed_r;
  logic                         format_flight_r;
  logic                         announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      committed_r     <= CR_CFG_DEFAULT;
      armed_r         <= 1'b0;
      format_flight_r <= 1'b0;
    end else if (commit) begin
      committed_r     <= cfg;
      armed_r         <= 1'b1;
      format_flight_r <= (cfg.format != committed_r.format);
    end
  end

  // The marker in the datapath: a launch puts it there for LATENCY cycles,
  // whatever i_preset_n does, and only i_rst_n takes it out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else if (commit) begin
      flight_r <= LATENCY;
    end else if (flight_r != '0) begin
      flight_r <= flight_r - 1'b1;
    end
  end

  // No two markers in flight, across presets
  f_no_two_markers :
  assert property (@(posedge i_clk) !(started_r && commit && flight_r != '0));

  // An announce word with frame lock fixes a boundary ahead, lost with the lock
  // or at i_rst_n and kept through presets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_frame_lock) begin
      announced_r <= 1'b0;
    end else if (i_announce) begin
      announced_r <= 1'b1;
    end else if (i_adc_sof_announced) begin
      announced_r <= 1'b0;
    end
  end

  // Checks
  logic format_allowed;
  logic announced;

  assign format_allowed = !i_frame_lock || i_force_format || i_adc_sof_announced;
  assign announced = announced_r || (i_frame_lock && i_announce);

  // No launch from an announce word to its boundary but at that boundary
  f_held_to_announced :
  assert property (@(posedge i_clk)
      !(started_r && commit && i_frame_lock && announced && !i_adc_sof_announced));

  always_ff @(posedge i_clk) begin
    // A commit due in the first preset cycle is still made from the state
    // before the reset, so the marker checks hold in the preset cycles too
    if (started_r) begin
      // Busy for LATENCY cycles after the launch cycle, in presets too, and
      // the events only for a marker that met no preset
      f_busy : assert (busy == (commit || flight_r != '0));
      f_done : assert (commit_done == (i_preset_n && armed_r && flight_r == 1));
      f_format_change : assert (format_change == (commit_done && format_flight_r));

      // Status and read back of the shadows
      if (i_preset_n) begin
        f_pending : assert (format_pending == (shadow_r.format != cfg.format));
        f_format_status : assert (format == (cfg.format == FMT_16QAM));
        case (i_sel)
          REG_MODE:
          f_read_mode : assert (rdata == {27'd0, shadow_r.joint_pol, 3'd0, shadow_r.format});
          REG_SBPS: f_read_sbps : assert (rdata == {26'd0, shadow_r.window, 1'b0, shadow_r.stages});
          REG_SPREAD:
          f_read_spread :
          assert (rdata == {3'd0, shadow_r.deadzone, 5'd0, shadow_r.sections, 1'b0,
                                          shadow_r.ring_l, shadow_r.avg_log2});
          default: f_read_other : assert (rdata == '0);
        endcase
      end

      // The sequencer's copy is the set in force before this cycle's commit
      f_held :
      assert (held_format == committed_r.format[0] && held_avg_log2 == committed_r.avg_log2);

      // No change without a marker, no marker without a change to commit
      if (!commit) begin
        f_no_silent_change : assert (cfg == committed_r);
      end
      if (commit) begin
        f_no_duplicate : assert (any_written || pending);
      end

      // Every written register goes out whole, exactly with its shadow
      if (commit) begin
        f_joint :
        assert (cfg.joint_pol == (mode_written_r ? shadow_r.joint_pol : committed_r.joint_pol));
        f_sbps :
        assert ({cfg.stages, cfg.window} == (sbps_written_r ?
            {shadow_r.stages, shadow_r.window} : {committed_r.stages, committed_r.window}));
        f_spread :
        assert ({cfg.avg_log2, cfg.ring_l, cfg.sections, cfg.deadzone} ==
            (spread_written_r ?
            {shadow_r.avg_log2, shadow_r.ring_l, shadow_r.sections, shadow_r.deadzone} :
            {committed_r.avg_log2, committed_r.ring_l, committed_r.sections,
            committed_r.deadzone}));
        f_format :
        assert (cfg.format == ((pending && format_allowed) ? shadow_r.format : committed_r.format));
        f_slot : assert (commit_slot == (i_frame_lock ? i_adc_sof_slot : 7'd0));
        if (i_frame_lock) begin
          f_on_boundary : assert (i_adc_sof);
        end
        // A commit held for an announced boundary takes a pending format along
        if (announced && pending && i_frame_lock) begin
          f_with_format : assert (cfg.format == shadow_r.format);
        end
      end

      // Nothing waits past its first opportunity
      if (flight_r == '0) begin
        if (!i_frame_lock && (any_written || pending)) begin
          f_unlocked_at_once : assert (commit);
        end
        if (i_frame_lock && i_adc_sof && (!announced || i_adc_sof_announced)) begin
          if (any_written) begin
            f_locked_at_boundary : assert (commit);
          end
          if (pending && format_allowed) begin
            f_format_at_boundary : assert (commit);
          end
        end
      end
    end
  end

endmodule
