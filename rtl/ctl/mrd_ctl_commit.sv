// Shadow registers and the commit controller. Writes to MODE, SBPS and SPREAD
// land in shadows, and a commit copies the written ones into the committed set
// and marks the word and slot where they begin (the next frame boundary with
// frame lock, slot 0 of the next word without it). A format change waits for
// an announced boundary unless it is forced or the frame is not locked, and
// from an announce word with frame lock to the boundary it announces every
// commit waits for that boundary. The committed set holds until the marker has
// left the pipeline.
module mrd_ctl_commit
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_preset_n,
    // Register access
    input  mrd_ctl_reg_e              i_sel,
    input  logic                      i_wr,
    input  logic         [WORD_W-1:0] i_wdata,
    input  logic         [STRB_W-1:0] i_strb,
    output logic                      o_illegal,
    output logic         [WORD_W-1:0] o_rdata,
    // Frame boundary at the ADC input
    input  logic                      i_frame_lock,
    input  logic                      i_adc_sof,
    input  logic         [       6:0] i_adc_sof_slot,
    input  logic                      i_adc_sof_announced,
    input  logic                      i_announce,
    input  logic                      i_force_format,
    // Joint-cost gate of the sequencer, and the written JOINT_POL
    input  logic                      i_joint_gate,
    output logic                      o_joint_pol,
    // Committed settings and marker
    output mrd_cr_cfg_t               o_cr_cfg,
    output mrd_format_e               o_held_format,
    output logic         [       3:0] o_held_avg_log2,
    output logic                      o_commit,
    output logic         [       6:0] o_commit_slot,
    // Status and events
    output logic                      o_busy,
    output logic                      o_format_pending,
    output logic                      o_format,
    output logic                      o_commit_done,
    output logic                      o_format_change
);

  localparam int unsigned LATENCY = lat_total(PARALLEL);
  localparam int unsigned BUSY_W = $clog2(LATENCY + 1);

  // Shadow layouts
  typedef struct packed {
    logic        joint_pol;
    mrd_format_e format;
  } mode_t;

  typedef struct packed {
    logic [1:0] window;
    logic [2:0] stages;
  } sbps_t;

  typedef struct packed {
    logic [12:0] deadzone;
    logic [2:0]  sections;
    logic [2:0]  ring_l;
    logic [3:0]  avg_log2;
  } spread_t;

  localparam mode_t MODE_DEFAULT = '{
      joint_pol: CR_CFG_DEFAULT.joint_pol,
      format: CR_CFG_DEFAULT.format
  };
  localparam sbps_t SBPS_DEFAULT = '{
      window: CR_CFG_DEFAULT.window,
      stages: CR_CFG_DEFAULT.stages
  };
  localparam spread_t SPREAD_DEFAULT = '{
      deadzone: CR_CFG_DEFAULT.deadzone,
      sections: CR_CFG_DEFAULT.sections,
      ring_l: CR_CFG_DEFAULT.ring_l,
      avg_log2: CR_CFG_DEFAULT.avg_log2
  };

  function automatic logic [WORD_W-1:0] mode_word(mode_t value);
    return {27'd0, value.joint_pol, 3'd0, value.format};
  endfunction

  function automatic logic [WORD_W-1:0] sbps_word(sbps_t value);
    return {26'd0, value.window, 1'b0, value.stages};
  endfunction

  function automatic logic [WORD_W-1:0] spread_word(spread_t value);
    return {3'd0, value.deadzone, 5'd0, value.sections, 1'b0, value.ring_l, value.avg_log2};
  endfunction

  // Shadows and written flags
  mode_t   mode_r;
  sbps_t   sbps_r;
  spread_t spread_r;
  logic    mode_written_r;
  logic    sbps_written_r;
  logic    spread_written_r;

  // Views with the reset values during i_preset_n, where a waiting transfer
  // takes its read data and checks its write
  mode_t   mode_v;
  sbps_t   sbps_v;
  spread_t spread_v;

  assign mode_v   = i_preset_n ? mode_r : MODE_DEFAULT;
  assign sbps_v   = i_preset_n ? sbps_r : SBPS_DEFAULT;
  assign spread_v = i_preset_n ? spread_r : SPREAD_DEFAULT;

  // Merged words, whose unlisted bits are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W-1:0] mode_m;
  logic [WORD_W-1:0] sbps_m;
  logic [WORD_W-1:0] spread_m;
  // verilator lint_on UNUSEDSIGNAL

  assign mode_m   = strobe_merge(mode_word(mode_v), i_wdata, i_strb);
  assign sbps_m   = strobe_merge(sbps_word(sbps_v), i_wdata, i_strb);
  assign spread_m = strobe_merge(spread_word(spread_v), i_wdata, i_strb);

  // Legal ranges
  logic sbps_legal;
  logic spread_legal;

  assign sbps_legal = (sbps_m[2:0] >= 3'(SBPS_STAGES_MIN)) && (sbps_m[5:4] <= 2'd2);
  assign spread_legal = (spread_m[3:0] <= 4'(AVG_LOG2_MAX)) && (spread_m[6:4] >= 3'd1) &&
      (spread_m[6:4] <= 3'(RING_L_MAX)) && (spread_m[10:8] <= 3'd4);

  always_comb begin
    case (i_sel)
      REG_SBPS:   o_illegal = !sbps_legal;
      REG_SPREAD: o_illegal = !spread_legal;
      default:    o_illegal = 1'b0;
    endcase
  end

  // Launch
  mrd_cr_cfg_t              committed_r;
  mrd_cr_cfg_t              cfg_next;
  logic        [BUSY_W-1:0] busy_r;
  logic                     armed_r;
  logic                     format_flight_r;
  logic                     format_pending;
  logic                     format_go;
  logic                     hold;
  logic                     boundary;
  logic                     launch;

  assign format_pending = (mode_r.format != committed_r.format);

  // The committed JOINT_POL is the written one while the sequencer's gate is
  // open, and a change of the gate commits like a write of MODE
  logic joint;
  logic joint_go;

  assign joint    = mode_r.joint_pol && i_joint_gate;
  assign joint_go = (joint != committed_r.joint_pol);
  assign o_joint_pol = mode_r.joint_pol;

  // Announced boundary ahead. An announce word found in frame F fixes the
  // start of frame F + 3, and at 128 a commit made at an earlier boundary can
  // still be in flight there, so every commit is held for it, from the
  // announce cycle on. This is frame timing, so a preset keeps it and only
  // i_rst_n or the loss of lock drops it.
  logic announced_r;

  assign hold = i_frame_lock && (announced_r || i_announce);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= 1'b0;
    end else begin
      announced_r <= i_frame_lock && (i_announce || (announced_r && !i_adc_sof_announced));
    end
  end

  always_comb begin
    if (i_frame_lock) begin
      boundary  = i_adc_sof;
      format_go = format_pending && (i_adc_sof_announced || i_force_format);
    end else begin
      boundary  = 1'b1;
      format_go = format_pending;
    end
    // i_preset_n stays out of the launch, so its reset tree does not reach
    // o_cr_cfg. A launch in the first preset cycle is overwritten by the
    // defaults at the next edge, and its marker is counted like any other.
    launch = (busy_r == '0) && boundary &&
        (mode_written_r || sbps_written_r || spread_written_r || format_go || joint_go) &&
        (!hold || i_adc_sof_announced);
  end

  always_comb begin
    cfg_next = committed_r;
    if (format_go) cfg_next.format = mode_r.format;
    cfg_next.joint_pol = joint;
    if (sbps_written_r) begin
      cfg_next.stages = sbps_r.stages;
      cfg_next.window = sbps_r.window;
    end
    if (spread_written_r) begin
      cfg_next.avg_log2 = spread_r.avg_log2;
      cfg_next.ring_l   = spread_r.ring_l;
      cfg_next.sections = spread_r.sections;
      cfg_next.deadzone = spread_r.deadzone;
    end
  end

  // The new set is on o_cr_cfg in the launch cycle itself, together with the
  // marker, so a datapath reset in that cycle adopts it. The sequencer takes
  // the registered set one cycle later instead, which keeps the frame inputs
  // off its mode outputs.
  assign o_cr_cfg        = launch ? cfg_next : committed_r;
  assign o_commit        = launch;
  assign o_commit_slot   = i_frame_lock ? i_adc_sof_slot : 7'd0;
  assign o_held_format   = committed_r.format;
  assign o_held_avg_log2 = committed_r.avg_log2;

  // Shadow writes
  logic mode_wr;
  logic sbps_wr;
  logic spread_wr;

  assign mode_wr   = i_wr && (i_sel == REG_MODE);
  assign sbps_wr   = i_wr && (i_sel == REG_SBPS);
  assign spread_wr = i_wr && (i_sel == REG_SPREAD);

  // A write in the launch cycle keeps its flag for the next commit
  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      mode_r           <= MODE_DEFAULT;
      sbps_r           <= SBPS_DEFAULT;
      spread_r         <= SPREAD_DEFAULT;
      mode_written_r   <= 1'b0;
      sbps_written_r   <= 1'b0;
      spread_written_r <= 1'b0;
    end else begin
      if (mode_wr) begin
        mode_r.format    <= mrd_format_e'(mode_m[0]);
        mode_r.joint_pol <= mode_m[4];
      end
      if (sbps_wr) begin
        sbps_r.stages <= sbps_m[2:0];
        sbps_r.window <= sbps_m[5:4];
      end
      if (spread_wr) begin
        spread_r.avg_log2 <= spread_m[3:0];
        spread_r.ring_l   <= spread_m[6:4];
        spread_r.sections <= spread_m[10:8];
        spread_r.deadzone <= spread_m[28:16];
      end
      mode_written_r   <= mode_wr || (mode_written_r && !launch);
      sbps_written_r   <= sbps_wr || (sbps_written_r && !launch);
      spread_written_r <= spread_wr || (spread_written_r && !launch);
    end
  end

  // Committed set, and the events of the marker in flight, which a preset
  // disarms
  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      committed_r     <= CR_CFG_DEFAULT;
      armed_r         <= 1'b0;
      format_flight_r <= 1'b0;
    end else if (launch) begin
      committed_r     <= cfg_next;
      armed_r         <= 1'b1;
      format_flight_r <= format_go;
    end
  end

  // Marker in flight, also across a preset. i_rst_n clears every sideband
  // register of the datapath and the primed flag of the unwrap delay line,
  // and the units take o_cr_cfg directly, so no marker outlives it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else if (launch) begin
      busy_r <= BUSY_W'(LATENCY);
    end else if (busy_r != '0) begin
      busy_r <= busy_r - 1'b1;
    end
  end

  // Events, in the last cycle of the marker in the pipeline
  assign o_commit_done    = i_preset_n && armed_r && (busy_r == BUSY_W'(1));
  assign o_format_change  = o_commit_done && format_flight_r;

  // Status from the launch cycle on. Busy shows the marker in flight in the
  // preset cycles too, the others take their reset values there.
  assign o_busy           = launch || busy_r != '0;
  assign o_format_pending = i_preset_n && (mode_r.format != o_cr_cfg.format);
  assign o_format         = i_preset_n && (o_cr_cfg.format == FMT_16QAM);

  // Read back
  always_comb begin
    case (i_sel)
      REG_MODE:   o_rdata = mode_word(mode_v);
      REG_SBPS:   o_rdata = sbps_word(sbps_v);
      REG_SPREAD: o_rdata = spread_word(spread_v);
      default:    o_rdata = '0;
    endcase
  end

  // Assertions
  // Across presets too
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit [* LATENCY])
  else $error("mrd_ctl_commit: commit launched with one in flight");

  a_busy_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |=> (busy_r != '0) [* LATENCY] ##1 (busy_r == '0))
  else $error("mrd_ctl_commit: busy does not last lat_total cycles");

  a_locked_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit && i_frame_lock |-> i_adc_sof)
  else $error("mrd_ctl_commit: commit off the frame boundary with frame lock");

  a_slot_in_word :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit |-> int'(o_commit_slot) < PARALLEL)
  else $error("mrd_ctl_commit: commit slot outside the word");

  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      !o_commit |=> o_commit || (o_cr_cfg == $past(
      o_cr_cfg
  )))
  else $error("mrd_ctl_commit: committed settings changed without a commit");

  a_format_announced :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit && (o_cr_cfg.format != committed_r.format) && i_frame_lock && !i_force_format
      |-> i_adc_sof_announced)
  else $error("mrd_ctl_commit: format committed at an unannounced boundary");

  // Announced boundary, across presets too
  a_held_to_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit && hold |-> i_adc_sof_announced && i_adc_sof)
  else $error("mrd_ctl_commit: commit made ahead of an announced boundary");

  // The same from the ports, without the internal hold flag
  a_held_for_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_lock && i_announce |->
      (!o_commit || i_adc_sof_announced) until
      (!i_frame_lock || (i_adc_sof_announced && !i_announce)))
  else $error("mrd_ctl_commit: commit made between an announce word and its boundary");

  a_held_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit && hold && format_pending |-> o_cr_cfg.format == mode_r.format)
  else $error("mrd_ctl_commit: held commit made without the pending format");

  a_announced_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announced_r |-> $past(i_frame_lock))
  else $error("mrd_ctl_commit: announced boundary held without frame lock");

  a_announced_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold && !i_adc_sof_announced |=> announced_r)
  else $error("mrd_ctl_commit: announced boundary dropped before it was reached");

  a_no_empty_commit :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit |-> mode_written_r || sbps_written_r || spread_written_r || format_pending ||
      joint_go)
  else $error("mrd_ctl_commit: commit without a written register or a format change");

  a_written_committed :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit |-> (!mode_written_r || o_cr_cfg.joint_pol == joint) &&
      (!sbps_written_r || (o_cr_cfg.stages == sbps_r.stages && o_cr_cfg.window == sbps_r.window)) &&
      (!spread_written_r || (o_cr_cfg.avg_log2 == spread_r.avg_log2 &&
      o_cr_cfg.ring_l == spread_r.ring_l && o_cr_cfg.sections == spread_r.sections &&
      o_cr_cfg.deadzone == spread_r.deadzone)))
  else $error("mrd_ctl_commit: written shadow not committed");

  a_unwritten_kept :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      o_commit |-> (mode_written_r || joint_go || o_cr_cfg.joint_pol == committed_r.joint_pol) &&
      (sbps_written_r || (o_cr_cfg.stages == committed_r.stages &&
      o_cr_cfg.window == committed_r.window)) &&
      (spread_written_r || (o_cr_cfg.avg_log2 == committed_r.avg_log2 &&
      o_cr_cfg.ring_l == committed_r.ring_l && o_cr_cfg.sections == committed_r.sections &&
      o_cr_cfg.deadzone == committed_r.deadzone)))
  else $error("mrd_ctl_commit: unwritten shadow committed");

  a_unlocked_at_once :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      busy_r == '0 && !i_frame_lock && (mode_written_r || sbps_written_r || spread_written_r ||
      format_pending) |-> o_commit)
  else $error("mrd_ctl_commit: commit without frame lock not made at once");

  a_legal_shadows :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      (sbps_r.stages >= 3'(SBPS_STAGES_MIN)) && (sbps_r.window <= 2'd2) &&
      (spread_r.avg_log2 <= 4'(AVG_LOG2_MAX)) && (spread_r.ring_l >= 3'd1) &&
      (spread_r.ring_l <= 3'(RING_L_MAX)) && (spread_r.sections <= 3'd4))
  else $error("mrd_ctl_commit: shadow out of range");

endmodule
