// mrd_ctl testbench with a cycle model of the register file
module tb_mrd_ctl;
  import mrd_pkg::*;
  import mrd_reg_pkg::*;

  parameter int unsigned PARALLEL = 16;

  import "DPI-C" function int unsigned tb_hdr_addr(input string name);
  import "DPI-C" function int unsigned tb_hdr_value(input string name);

  // Numbers from the interface document
  localparam int L_SPEC = (PARALLEL == 16) ? 61 : (PARALLEL == 32) ? 59 : 58;
  localparam int FRAME_WORDS = 4096 / PARALLEL;
  localparam int BLOCKS = (PARALLEL >= 128) ? 2 : 1;
  localparam int TAP_WORDS = 88;
  localparam int RANDOM_CYCLES = 60000;
  localparam int WATCHDOG_CYCLES = 2000000;

  // Register table
  typedef enum int {
    R_NONE,
    R_ID,
    R_BUILD,
    R_CTRL,
    R_STATUS,
    R_ACTION,
    R_MODE,
    R_SBPS,
    R_SPREAD,
    R_FEST,
    R_NCO_CTRL,
    R_NCO_FREQ,
    R_FREQ_EST,
    R_FE_CTRL,
    R_FE_SKEW,
    R_FE_DC_X,
    R_FE_DC_Y,
    R_FE_IQ_X,
    R_FE_IQ_Y,
    R_EQ_CTRL,
    R_TED_CTRL,
    R_RESID_FREQ,
    R_EVM_X,
    R_EVM_Y,
    R_EVM_LEN,
    R_SLIPS,
    R_PILOT_ERR,
    R_LOL_COUNT,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_TAP,
    R_COUNT
  } reg_e;

  typedef enum int {
    K_STATUS,
    K_DIRECT,
    K_SHADOW,
    K_ACTION,
    K_W1C,
    K_TAP
  } kind_e;

  string        reg_name [R_COUNT];
  int           reg_addr [R_COUNT];
  kind_e        reg_kind [R_COUNT];
  bit    [31:0] reg_reset[R_COUNT];
  bit    [31:0] reg_mask [R_COUNT];

  function automatic void reg_define(reg_e r, string name, int addr, kind_e kind, bit [31:0] reset,
                                     bit [31:0] mask);
    reg_name[r]  = name;
    reg_addr[r]  = addr;
    reg_kind[r]  = kind;
    reg_reset[r] = reset;
    reg_mask[r]  = mask;
  endfunction

  initial begin
    reg_define(R_NONE, "unmapped", -1, K_STATUS, 0, 0);
    reg_define(R_ID, "ID", 'h000, K_STATUS, 32'h4D52_4443, 32'hFFFF_FFFF);
    reg_define(R_BUILD, "BUILD", 'h004, K_STATUS, 32'(PARALLEL) | 32'(L_SPEC << 8), 32'h0000_FFFF);
    reg_define(R_CTRL, "CTRL", 'h010, K_DIRECT, 0, 32'h0000_0003);
    reg_define(R_STATUS, "STATUS", 'h014, K_STATUS, 0, 32'h00FF_F1FF);
    reg_define(R_ACTION, "ACTION", 'h018, K_ACTION, 0, 32'h0000_0007);
    reg_define(R_MODE, "MODE", 'h020, K_SHADOW, 0, 32'h0000_0011);
    reg_define(R_SBPS, "SBPS", 'h024, K_SHADOW, 32'h0000_0026, 32'h0000_0037);
    reg_define(R_SPREAD, "SPREAD", 'h028, K_SHADOW, 32'h0413_0239, 32'h1FFF_077F);
    reg_define(R_FEST, "FEST", 'h030, K_DIRECT, 32'h0064_0002, 32'hFFFF_0013);
    reg_define(R_NCO_CTRL, "NCO_CTRL", 'h034, K_DIRECT, 0, 32'h0000_0001);
    reg_define(R_NCO_FREQ, "NCO_FREQ", 'h038, K_DIRECT, 0, 32'h00FF_FFFF);
    reg_define(R_FREQ_EST, "FREQ_EST", 'h03C, K_STATUS, 0, 32'h80FF_FFFF);
    reg_define(R_FE_CTRL, "FE_CTRL", 'h040, K_DIRECT, 32'h0000_CC07, 32'h0000_FF0F);
    reg_define(R_FE_SKEW, "FE_SKEW", 'h044, K_DIRECT, 0, 32'h0000_3F3F);
    reg_define(R_FE_DC_X, "FE_DC_X", 'h048, K_STATUS, 0, 32'hFFFF_FFFF);
    reg_define(R_FE_DC_Y, "FE_DC_Y", 'h04C, K_STATUS, 0, 32'hFFFF_FFFF);
    reg_define(R_FE_IQ_X, "FE_IQ_X", 'h050, K_STATUS, 32'h0000_4000, 32'hFFFF_FFFF);
    reg_define(R_FE_IQ_Y, "FE_IQ_Y", 'h054, K_STATUS, 32'h0000_4000, 32'hFFFF_FFFF);
    reg_define(R_EQ_CTRL, "EQ_CTRL", 'h060, K_DIRECT, 32'h0000_F600, 32'h0000_FF31);
    reg_define(R_TED_CTRL, "TED_CTRL", 'h070, K_DIRECT, 32'h00C6_0000, 32'h00FF_FF01);
    reg_define(R_RESID_FREQ, "RESID_FREQ", 'h080, K_STATUS, 0, 32'hFFFF_FFFF);
    reg_define(R_EVM_X, "EVM_X", 'h084, K_STATUS, 0, 32'h00FF_FFFF);
    reg_define(R_EVM_Y, "EVM_Y", 'h088, K_STATUS, 0, 32'h00FF_FFFF);
    reg_define(R_EVM_LEN, "EVM_LEN", 'h08C, K_DIRECT, 32'd16, 32'h0000_001F);
    reg_define(R_SLIPS, "SLIPS", 'h090, K_STATUS, 0, 32'hFFFF_FFFF);
    reg_define(R_PILOT_ERR, "PILOT_ERR", 'h094, K_STATUS, 0, 32'hFFFF_FFFF);
    reg_define(R_LOL_COUNT, "LOL_COUNT", 'h098, K_STATUS, 0, 32'h0000_FFFF);
    reg_define(R_IRQ_STATUS, "IRQ_STATUS", 'h0A0, K_W1C, 0, 32'h0000_00FF);
    reg_define(R_IRQ_ENABLE, "IRQ_ENABLE", 'h0A4, K_DIRECT, 0, 32'h0000_00FF);
    reg_define(R_TAP, "TAP", 'h400, K_TAP, 0, 32'h000F_FFFF);
  end

  function automatic reg_e decode(bit [11:0] addr);
    int word;
    word = int'({addr[11:2], 2'b00});
    if (word >= 'h400 && word <= 'h55C) return R_TAP;
    for (int r = 1; r < R_TAP; r++) begin
      if (reg_addr[r] == word) return reg_e'(r);
    end
    return R_NONE;
  endfunction

  function automatic bit rst_domain(reg_e r);
    return reg_kind[r] inside {K_STATUS, K_ACTION, K_W1C, K_TAP};
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Legal ranges of the merged word
  function automatic bit legal(reg_e r, bit [31:0] w);
    case (r)
      R_SBPS: return (w[2:0] >= 4) && (w[5:4] <= 2);
      R_SPREAD: return (w[3:0] <= 9) && (w[6:4] >= 1) && (w[6:4] <= 4) && (w[10:8] <= 4);
      R_FEST: return (w[1:0] <= 2) && (int'(w[31:16]) >= (8 << w[1:0]));
      R_FE_CTRL: return (w[11:8] >= 4) && (w[15:12] >= 4);
      R_EVM_LEN: return (w[4:0] >= 8) && (w[4:0] <= 20);
      default: return 1'b1;
    endcase
  endfunction

  // Clock, resets and stimulus
  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                      rst_n;
  logic                      preset_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic         [11:0]       paddr;
  logic         [31:0]       pwdata;
  logic         [ 3:0]       pstrb;
  logic         [ 2:0]       pprot;
  logic                      tap_ack;
  logic signed  [19:0]       tap_rdata;
  mrd_fe_est_t               fe_est_x;
  mrd_fe_est_t               fe_est_y;
  logic signed  [23:0]       nco_freq;
  logic         [ 1:0]       spread_blk;
  logic signed  [ 1:0][15:0] theta_x;
  logic signed  [ 1:0][15:0] theta_y;
  logic                      framed_x;
  logic                      framed_y;
  logic                      frame_lock;
  logic                      swap;
  logic                      same_pol;
  logic         [ 7:0]       xy_offset;
  logic                      slip_x;
  logic                      slip_y;
  logic         [ 4:0]       perr_x;
  logic         [ 4:0]       perr_y;
  logic                      loss;
  logic                      announce;
  logic                      err_valid;
  logic         [31:0]       err_x;
  logic         [31:0]       err_y;
  logic         [ 7:0]       err_count;
  logic                      adc_sof;
  logic         [ 6:0]       adc_sof_slot;
  logic                      adc_sof_announced;
  logic                      adc_valid;
  logic                      fest_valid;
  logic                      fest_floor_event;
  logic                      pol_guard;
  logic signed  [15:0]       xy_phase;
  logic                      xy_phase_valid;

  logic         [31:0]       prdata;
  logic                      pready;
  logic                      pslverr;
  mrd_fe_cfg_t               fe_cfg;
  mrd_eq_cfg_t               eq_cfg;
  mrd_nco_cfg_t              nco_cfg;
  logic                      nco_cfg_wr;
  mrd_cr_cfg_t               cr_cfg;
  logic         [ 7:0]       pi_code;
  logic                      ted_manual;
  logic         [ 3:0]       ted_kp;
  logic         [ 3:0]       ted_ki;
  logic                      commit;
  logic         [ 6:0]       commit_slot;
  logic                      restart;
  logic                      cr_restart;
  logic                      tap_load;
  logic                      tap_req;
  logic                      tap_we;
  logic         [ 6:0]       tap_addr;
  logic signed  [19:0]       tap_wdata;
  logic                      irq;
  logic         [18:0]       fest_cfg;
  logic         [ 1:0]       ted_mode;
  logic                      ted_freeze;
  logic                      fest_req;
  logic                      swap_req;
  logic                      shift_req;
  logic signed  [ 7:0]       shift_offset;
  logic                      rot_req;
  logic signed  [15:0]       rot_angle;

  mrd_ctl #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_preset_n         (preset_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_pprot            (pprot),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_fe_cfg           (fe_cfg),
      .o_eq_cfg           (eq_cfg),
      .o_nco_cfg          (nco_cfg),
      .o_nco_cfg_wr       (nco_cfg_wr),
      .o_fest_cfg         (fest_cfg),
      .o_cr_cfg           (cr_cfg),
      .o_pi_code          (pi_code),
      .o_ted_manual       (ted_manual),
      .o_ted_mode         (ted_mode),
      .o_ted_freeze       (ted_freeze),
      .o_ted_kp           (ted_kp),
      .o_ted_ki           (ted_ki),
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
      .i_adc_valid        (adc_valid),
      .i_fest_valid       (fest_valid),
      .i_fest_floor       (1'b0),
      .i_fest_floor_event (fest_floor_event),
      .i_spread_blk       (spread_blk),
      .i_theta_x          (theta_x),
      .i_theta_y          (theta_y),
      .i_framed_x         (framed_x),
      .i_framed_y         (framed_y),
      .i_frame_lock       (frame_lock),
      .i_swap             (swap),
      .i_same_pol         (same_pol),
      .i_xy_offset        (xy_offset),
      .i_slip_x           (slip_x),
      .i_slip_y           (slip_y),
      .i_pilot_err_inc_x  (perr_x),
      .i_pilot_err_inc_y  (perr_y),
      .i_loss_of_frame    (loss),
      .i_announce         (announce),
      .i_err_sq_valid     (err_valid),
      .i_err_sq_x         (err_x),
      .i_err_sq_y         (err_y),
      .i_err_count        (err_count),
      .i_adc_sof          (adc_sof),
      .i_adc_sof_slot     (adc_sof_slot),
      .i_adc_sof_announced(adc_sof_announced),
      .i_pol_guard        (pol_guard),
      .i_xy_phase         (xy_phase),
      .i_xy_phase_valid   (xy_phase_valid),
      .o_irq              (irq)
  );

  // Failure bookkeeping
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // Mismatches printed, +REPORTS=N to see more
  int max_reports = 20;
  initial void'($value$plusargs("REPORTS=%d", max_reports));

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_reports) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Coverage of the cases the test must reach
  typedef enum int {
    C_READ,
    C_WRITE,
    C_PARTIAL,
    C_ERR_UNMAPPED,
    C_ERR_READ_ONLY,
    C_ERR_ILLEGAL,
    C_ERR_RST,
    C_CONFIG_IN_RST,
    C_PRESET_WAIT,
    C_PRESET_PULSE_READ,
    C_PRESET_COMMIT,
    C_PRESET_IN_FLIGHT,
    C_BUSY_THROUGH_PRESET,
    C_FIRST_AFTER_RST,
    C_FIRST_AFTER_PRESET,
    C_TAP_READ,
    C_TAP_WRITE,
    C_TAP_RMW,
    C_TAP_NEGATIVE,
    C_W1C_COLLIDE,
    C_CLEAR_COLLIDE,
    C_SATURATE,
    C_COUNT_HELD,
    C_COMMIT_LOCKED,
    C_COMMIT_UNLOCKED,
    C_COMMIT_AFTER_FLIGHT,
    C_BOUNDARY_BUSY,
    C_FORMAT_HELD,
    C_FORMAT_ANNOUNCED,
    C_FORMAT_FORCED,
    C_FORMAT_UNLOCKED,
    C_OTHERS_WITHOUT_FORMAT,
    C_FORMAT_TOGETHER,
    C_COMMIT_DEFERRED,
    C_DEFERRED_TOGETHER,
    C_WRITE_AT_LAUNCH,
    C_COMMIT_DONE_IRQ,
    C_FORMAT_CHANGE_IRQ,
    C_EVM_PUBLISHED,
    C_EVM_SATURATED,
    C_EVM_READ,
    C_EVM_RESTART,
    C_SWEEP_TOGETHER,
    C_SWEEP_AFTER,
    C_RESID_NEWER,
    C_LOCK_RISE,
    C_IRQ_LINE,
    C_RESTART,
    C_CR_RESTART_ONLY,
    C_TAP_LOAD,
    C_NCO_WR,
    C_SEQ_START,
    C_SEQ_SETTLE_WAIT,
    C_SEQ_CMA_TIME,
    C_SEQ_CMA_FROZEN,
    C_SEQ_RDE_TIME,
    C_SEQ_FREQ_VALID,
    C_SEQ_FREQ_MANUAL,
    C_SEQ_FREQ_RETRY,
    C_SEQ_FREQ_DISCARDS,
    C_SEQ_FREQ_TIMEOUT,
    C_SEQ_SPREAD_AGAIN,
    C_SEQ_SPREAD_DONE,
    C_SEQ_SPREAD_SHORTENED,
    C_SEQ_FRAME_LOCK,
    C_SEQ_SWAP,
    C_SEQ_SHIFT,
    C_SEQ_OFFSET_HELD,
    C_SEQ_SHIFT_FAR,
    C_SEQ_ROW_LIMIT,
    C_SEQ_FRAME_TIMEOUT,
    C_SEQ_ROWS_DONE,
    C_SEQ_ROTATE,
    C_SEQ_JOINT,
    C_SEQ_ROTATE_CLEARED,
    C_SEQ_JOINT_CLEARED,
    C_SEQ_FALLBACK,
    C_SEQ_LOSS_FRAME,
    C_SEQ_LOSS_FRAME_LOCK,
    C_SEQ_LOSS_GAP,
    C_SEQ_LOSS_PERR,
    C_SEQ_LOSS_GUARD,
    C_SEQ_ACQUIRE_CLEAR,
    C_SEQ_ACTION_RESTART,
    C_SEQ_RST_MID,
    C_SEQ_PRESET_MID,
    C_SEQ_GATE_COMMIT,
    C_SEQ_LOL_SATURATE,
    C_RST_IN_FLIGHT,
    C_RESETS_AT_LAUNCH,
    C_LAUNCH_AFTER_RST,
    C_HOLD_NO_FORMAT,
    C_HOLD_THROUGH_PRESET,
    C_HOLD_LOCK_LOSS,
    C_HOLD_RST,
    C_COUNT
  } cover_e;

  int            reached          [  C_COUNT];

  // Model state
  bit     [31:0] m_word           [  R_COUNT];
  bit            m_written        [  R_COUNT];
  bit     [31:0] m_com_mode;
  bit     [31:0] m_com_sbps;
  bit     [31:0] m_com_spread;
  // Last cycle of the marker in flight, kept across presets and cleared by
  // i_rst_n; its events are armed by a launch outside a preset
  longint        m_busy_until;
  bit            m_armed;
  bit            m_format_flight;
  // Announce received with frame lock and its boundary still ahead. Kept
  // across presets, cleared by i_rst_n and by the loss of frame lock.
  bit            m_announced;
  bit            m_hold_preset;
  longint        m_removed_until;
  bit     [ 7:0] m_irq;
  // Counters and EVM wide enough to saturate only at their register maxima
  bit     [31:0] m_slips_x;
  bit     [31:0] m_slips_y;
  bit     [31:0] m_perr_x;
  bit     [31:0] m_perr_y;
  bit     [31:0] m_lol;
  bit     [15:0] m_resid_x;
  bit     [15:0] m_resid_y;
  bit     [31:0] m_evm_x;
  bit     [31:0] m_evm_y;
  longint        m_evm_sum_x;
  longint        m_evm_sum_y;
  longint        m_evm_cnt;
  int            m_evm_quiet;
  bit            m_lock_prev;
  bit     [19:0] m_tap            [TAP_WORDS];
  // Taps of the cycle before, which a tap read returns
  bit     [19:0] m_tap_prev       [TAP_WORDS];
  bit            m_restart_next;
  bit            m_tap_load_next;
  bit            m_nco_wr_next;
  bit     [31:0] m_view_prev      [  R_COUNT];
  bit            m_view_prev_exact[  R_COUNT];

  // Transfer in progress as the model sees it
  bit            x_active;
  int            x_eligible;
  bit            x_rst;
  bit            x_short;
  bit     [11:0] x_addr;
  bit            x_write;
  bit            x_preset_seen;

  // Tap window device, one-cycle acknowledge like the equalizer tap bank
  bit     [19:0] dev_tap          [TAP_WORDS];
  bit            dev_ack_nxt;
  bit     [19:0] dev_rdata_nxt;
  bit            dev_we_nxt;
  int            dev_addr_nxt;
  bit     [19:0] dev_wdata_nxt;
  bit            dev_reset_nxt;
  bit            dev_spike_nxt;

  function automatic bit [19:0] spike(int word);
    // Real parts of xx and yy at position 5 are 1.0
    return (word == 2 * (0 * 11 + 5) || word == 2 * (3 * 11 + 5)) ? 20'h4_0000 : 20'h0;
  endfunction

  always @(posedge clk) begin
    // A restart in mode 0 brings the spike back, and a write in that cycle wins
    if (dev_reset_nxt || dev_spike_nxt) begin
      for (int w = 0; w < TAP_WORDS; w++) dev_tap[w] <= spike(w);
    end
    if (dev_we_nxt) dev_tap[dev_addr_nxt] <= dev_wdata_nxt;
    tap_ack   <= dev_ack_nxt;
    tap_rdata <= dev_rdata_nxt;
  end

  function automatic void preset_model();
    for (int r = 0; r < R_COUNT; r++) begin
      if (reg_kind[r] inside {K_DIRECT, K_SHADOW}) m_word[r] = reg_reset[r];
      m_written[r] = 1'b0;
    end
    m_com_mode      = reg_reset[R_MODE];
    m_com_sbps      = reg_reset[R_SBPS];
    m_com_spread    = reg_reset[R_SPREAD];
    m_armed         = 1'b0;
    m_format_flight = 1'b0;
  endfunction

  function automatic void rst_model();
    m_irq       = '0;
    m_slips_x   = '0;
    m_slips_y   = '0;
    m_perr_x    = '0;
    m_perr_y    = '0;
    m_lol       = '0;
    m_resid_x   = '0;
    m_resid_y   = '0;
    m_evm_x     = '0;
    m_evm_y     = '0;
    m_evm_sum_x = 0;
    m_evm_sum_y = 0;
    m_evm_cnt   = 0;
    m_lock_prev = 1'b0;
    for (int w = 0; w < TAP_WORDS; w++) m_tap[w] = spike(w);
  endfunction

  function automatic mrd_cr_cfg_t cr_from_words(bit [31:0] mode, bit [31:0] sbps,
                                                bit [31:0] spread);
    mrd_cr_cfg_t cfg;
    cfg.format    = mrd_format_e'(mode[0]);
    cfg.joint_pol = mode[4];
    cfg.stages    = sbps[2:0];
    cfg.window    = sbps[5:4];
    cfg.avg_log2  = spread[3:0];
    cfg.ring_l    = spread[6:4];
    cfg.sections  = spread[10:8];
    cfg.deadzone  = spread[28:16];
    return cfg;
  endfunction

  function automatic bit [31:0] saturate(longint value, bit [31:0] limit);
    return (value > longint'(limit)) ? limit : 32'(value);
  endfunction

  // Register maxima, from the register table
  function automatic bit [31:0] x_max(reg_e r);
    return 32'(reg_mask[r][15:0]);
  endfunction

  function automatic bit [31:0] y_max(reg_e r);
    return 32'(reg_mask[r][31:16]);
  endfunction

  // Commit rules
  bit ev_commit_done;
  bit m_launch_now;
  bit ev_format_change;

  function automatic void commit_step();
    bit pending, force_format, free, boundary, format_go, any_written, launch, hold, announced_sof;
    bit joint, joint_go;
    bit [6:0] slot;
    mrd_cr_cfg_t expected;

    ev_commit_done   = m_armed && (cycle == m_busy_until);
    ev_format_change = ev_commit_done && m_format_flight;

    pending          = m_word[R_MODE][0] != m_com_mode[0];
    force_format     = m_word[R_CTRL][1];
    free             = cycle > m_busy_until;
    any_written      = m_written[R_MODE] || m_written[R_SBPS] || m_written[R_SPREAD];
    // The committed JOINT_POL is the written one while the sequencer's gate is open
    joint            = m_word[R_MODE][4] && seq_gate(q_state);
    joint_go         = joint != m_com_mode[4];
    announced_sof    = adc_sof && adc_sof_announced;
    if (frame_lock) begin
      boundary  = adc_sof;
      format_go = pending && (adc_sof_announced || force_format);
    end else begin
      boundary  = 1'b1;
      format_go = pending;
    end
    // An announce word received with frame lock, in this cycle or before,
    // holds every commit to the boundary it announces
    hold = frame_lock && (m_announced || announce) && !announced_sof;
    launch = free && boundary && (any_written || format_go || joint_go) && !hold;
    m_launch_now = launch;
    slot = (launch && frame_lock) ? adc_sof_slot : 7'd0;

    if (frame_lock && adc_sof && !free && (any_written || pending)) reached[C_BOUNDARY_BUSY]++;
    if (frame_lock && adc_sof && free && pending && !adc_sof_announced && !force_format)
      reached[C_FORMAT_HELD]++;
    if (hold && adc_sof && free && (any_written || joint_go)) begin
      if (pending) reached[C_COMMIT_DEFERRED]++;
      else reached[C_HOLD_NO_FORMAT]++;
      if (m_hold_preset) reached[C_HOLD_THROUGH_PRESET]++;
    end
    if (m_announced && announced_sof && launch && any_written) reached[C_DEFERRED_TOGETHER]++;
    if (m_announced && !frame_lock) reached[C_HOLD_LOCK_LOSS]++;
    if (m_announced && !rst_n) reached[C_HOLD_RST]++;
    if (launch && !preset_n && cycle <= m_removed_until) reached[C_LAUNCH_AFTER_RST]++;

    m_announced = frame_lock && (announce || (m_announced && !announced_sof));
    if (!m_announced) m_hold_preset = 1'b0;
    else if (!preset_n) m_hold_preset = 1'b1;

    if (launch) begin
      if (frame_lock) reached[C_COMMIT_LOCKED]++;
      else reached[C_COMMIT_UNLOCKED]++;
      if (format_go && frame_lock && adc_sof_announced && !force_format)
        reached[C_FORMAT_ANNOUNCED]++;
      if (format_go && frame_lock && force_format) reached[C_FORMAT_FORCED]++;
      if (format_go && !frame_lock) reached[C_FORMAT_UNLOCKED]++;
      if (pending && !format_go && any_written) reached[C_OTHERS_WITHOUT_FORMAT]++;
      if (format_go && (m_written[R_SBPS] || m_written[R_SPREAD]) && frame_lock)
        reached[C_FORMAT_TOGETHER]++;
      if (format_go) m_com_mode[0] = m_word[R_MODE][0];
      if (joint_go && !m_written[R_MODE]) reached[C_SEQ_GATE_COMMIT]++;
      m_com_mode[4] = joint;
      if (m_written[R_SBPS]) m_com_sbps = m_word[R_SBPS];
      if (m_written[R_SPREAD]) m_com_spread = m_word[R_SPREAD];
      m_written[R_MODE]   = 1'b0;
      m_written[R_SBPS]   = 1'b0;
      m_written[R_SPREAD] = 1'b0;
      m_busy_until        = cycle + longint'(L_SPEC);
      m_armed             = 1'b1;
      m_format_flight     = format_go;
    end

    expected = cr_from_words(m_com_mode, m_com_sbps, m_com_spread);
    check(commit == launch, $sformatf("o_commit %0b, expected %0b", commit, launch));
    if (launch)
      check(commit_slot == slot, $sformatf("o_commit_slot %0d, expected %0d", commit_slot, slot));
    check(cr_cfg == expected, $sformatf("o_cr_cfg %h, expected %h", cr_cfg, expected));
  endfunction


  // Sequencer model, from the state, transition and loss tables of the
  // sequencer document
  localparam int S_IDLE = 0;
  localparam int S_RESTART = 1;
  localparam int S_SETTLE = 2;
  localparam int S_CMA = 3;
  localparam int S_RDE = 4;
  localparam int S_FREQ = 5;
  localparam int S_SPREAD = 6;
  localparam int S_FRAME = 7;
  localparam int S_ROWS = 8;
  localparam int S_TRACK = 9;
  localparam int S_ROTATE = 10;
  localparam int S_JOINT = 11;
  localparam int FRAME_CYCLES = 4096 / PARALLEL;

  int        q_state;
  int        q_timer;
  int        q_settle;
  int        q_window;
  int        q_err_x;
  int        q_err_y;
  int        q_discards;
  int        q_rows;
  bit        q_over;
  bit        q_loss;
  bit        q_fest_req;
  bit        q_swap_req;
  bit        q_shift_req;
  bit        q_rot_req;
  bit [ 7:0] q_offset;
  bit [15:0] q_angle;
  bit        q_offset_known;
  bit        q_angle_known;
  bit        w_restart_req;

  function automatic void seq_reset();
    q_state     = S_IDLE;
    q_timer     = 0;
    q_settle    = 0;
    q_window    = 0;
    q_err_x     = 0;
    q_err_y     = 0;
    q_discards  = 0;
    q_rows      = 0;
    q_over      = 1'b0;
    q_loss      = 1'b0;
    q_fest_req  = 1'b0;
    q_swap_req  = 1'b0;
    q_shift_req = 1'b0;
    q_rot_req   = 1'b0;
  endfunction

  function automatic bit seq_locked(int st);
    return st == S_TRACK || st == S_ROTATE || st == S_JOINT;
  endfunction

  function automatic bit seq_gate(int st);
    return st == S_IDLE || st == S_JOINT;
  endfunction

  function automatic bit seq_cr_restart(int st, int timer);
    return st == S_RESTART || (st == S_ROWS && timer == 511);
  endfunction

  // Mode of mrd_eqad before the EQ_CTRL.MODE override
  function automatic bit [1:0] seq_mode(int st, bit qam);
    case (st)
      S_CMA: return 2'd1;
      S_RDE: return 2'd2;
      S_FREQ, S_SPREAD, S_FRAME, S_ROWS: return qam ? 2'd2 : 2'd1;
      S_TRACK, S_ROTATE, S_JOINT: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic int spread_cycles(int avg_log2);
    int cycles = (1 << avg_log2) * 64 / PARALLEL;
    return (cycles < 1) ? 1 : cycles;
  endfunction

  function automatic int abs_int(int v);
    return (v < 0) ? -v : v;
  endfunction

  // Raw slot difference of mrd_pilot wrapped to -32..31
  function automatic bit [7:0] slot_offset(bit [7:0] raw);
    int wrapped = int'(raw) % 64;
    return 8'((wrapped >= 32) ? wrapped - 64 : wrapped);
  endfunction

  // Outputs of this cycle against the DUT
  function automatic void seq_check(bit [31:0] eq_word, bit fest_enable_bit, bit qam);
    bit [1:0] mode, ted;
    mode = (eq_word[5:4] != 0) ? eq_word[5:4] : seq_mode(q_state, qam);
    ted = (eq_word[5:4] != 0) ? eq_word[5:4] : (q_state == S_RESTART || q_state == S_SETTLE) ?
        2'd1 : seq_mode(q_state, qam);
    check(eq_cfg.mode == mode, $sformatf(
          "o_eq_cfg.mode %0d, expected %0d in state %0d", eq_cfg.mode, mode, q_state));
    check(ted_mode == ted, $sformatf(
          "o_ted_mode %0d, expected %0d in state %0d", ted_mode, ted, q_state));
    check(ted_freeze == (q_state == S_RESTART || q_state == S_SETTLE), $sformatf(
          "o_ted_freeze %0b in state %0d", ted_freeze, q_state));
    check(fest_cfg[2] == (fest_enable_bit && !(q_state inside {[S_RESTART : S_FREQ]})), $sformatf(
          "FEST.ENABLE to mrd_fest %0b in state %0d", fest_cfg[2], q_state));
    check(fest_req == q_fest_req, $sformatf("o_fest_req %0b in state %0d", fest_req, q_state));
    check(swap_req == q_swap_req, $sformatf("o_swap_req %0b", swap_req));
    check(shift_req == q_shift_req, $sformatf("o_shift_req %0b", shift_req));
    if (q_offset_known)
      check(shift_offset == q_offset, $sformatf(
            "o_xy_offset %0d, expected %0d", $signed(shift_offset), $signed(q_offset)));
    check(rot_req == q_rot_req, $sformatf("o_rot_req %0b", rot_req));
    if (q_angle_known)
      check(rot_angle == q_angle, $sformatf(
            "o_rot_angle %0d, expected %0d", rot_angle, $signed(q_angle)));
  endfunction

  // Next state from this cycle's inputs
  function automatic void seq_step(bit acquire, bit eq_freeze, bit nco_manual, bit joint_pol,
                                   bit qam, int avg_log2);
    int next, spread_len;
    bit give_up, locked, counted, over, retry, again, rows_wanted, fits, swap_go, shift_go;
    bit rows_fail, rotate_go, frame_loss, err_over;
    int sum_x, sum_y, offset;

    next = q_state;
    give_up = 1'b0;
    locked = seq_locked(q_state);

    // Pilot errors within the current window
    sum_x = ((q_window == 0) ? 0 : q_err_x) + int'(perr_x);
    sum_y = ((q_window == 0) ? 0 : q_err_y) + int'(perr_y);
    err_over = sum_x > 16 || sum_y > 16;
    frame_loss = loss || !frame_lock;

    retry = q_state == S_FREQ && fest_floor_event && q_discards < 2;
    again = q_state == S_SPREAD && fest_valid && !nco_manual;
    spread_len = spread_cycles(avg_log2);

    offset = int'($signed(slot_offset(xy_offset)));
    fits = abs_int(offset) <= 5;
    rows_wanted = q_state == S_FRAME && framed_x && framed_y && !frame_lock;
    swap_go = rows_wanted && swap && q_rows < 3;
    shift_go = rows_wanted && !swap && !same_pol && offset != 0 && fits && q_rows < 3;
    rows_fail = rows_wanted && (swap || (!same_pol && offset != 0)) && (q_rows == 3 || (!swap && !fits));

    counted = xy_phase_valid && q_timer >= 4096;
    over = int'(xy_phase) > 2048 || int'(xy_phase) < -2048;
    rotate_go = q_state == S_TRACK && joint_pol && counted;

    case (q_state)
      S_IDLE: next = S_RESTART;
      S_RESTART: next = S_SETTLE;
      S_SETTLE: if (q_settle == 4096) next = S_CMA;
      S_CMA: if (eq_freeze || q_timer == 65535) next = qam ? S_RDE : S_FREQ;
      S_RDE: if (eq_freeze || q_timer == 16383) next = S_FREQ;
      S_FREQ: begin
        if (nco_manual || fest_valid) next = S_SPREAD;
        else if (fest_floor_event) give_up = !retry;
        else if (q_timer == 16383) give_up = 1'b1;
      end
      S_SPREAD: if (q_timer >= spread_len - 1 && !again) next = S_FRAME;
      S_FRAME: begin
        if (frame_lock) next = S_TRACK;
        else if (swap_go || shift_go) next = S_ROWS;
        else if (rows_fail || q_timer == 32 * FRAME_CYCLES - 1) give_up = 1'b1;
      end
      S_ROWS: if (q_timer == 511) next = S_SPREAD;
      S_TRACK: if (rotate_go) next = S_ROTATE;
      S_ROTATE: begin
        if (!joint_pol) next = S_TRACK;
        else if (q_timer == 511) next = S_JOINT;
      end
      S_JOINT: if (!joint_pol || (counted && over && q_over)) next = S_TRACK;
      default: ;
    endcase
    if (locked && (frame_loss || !adc_valid || err_over || pol_guard)) give_up = 1'b1;
    if (give_up || w_restart_req) next = S_RESTART;
    if (!acquire) next = S_IDLE;

    // Coverage of what this cycle does
    if (acquire) begin
      if (q_state == S_IDLE) reached[C_SEQ_START]++;
      if (q_state == S_SETTLE && next == S_SETTLE) reached[C_SEQ_SETTLE_WAIT]++;
      if (q_state == S_CMA && next != S_CMA && !give_up && !w_restart_req)
        reached[eq_freeze?C_SEQ_CMA_FROZEN : C_SEQ_CMA_TIME]++;
      if (q_state == S_RDE && next == S_FREQ && !eq_freeze) reached[C_SEQ_RDE_TIME]++;
      if (q_state == S_FREQ && next == S_SPREAD)
        reached[nco_manual?C_SEQ_FREQ_MANUAL : C_SEQ_FREQ_VALID]++;
      if (retry) reached[C_SEQ_FREQ_RETRY]++;
      if (q_state == S_FREQ && fest_floor_event && !retry && !fest_valid && !nco_manual)
        reached[C_SEQ_FREQ_DISCARDS]++;
      if (q_state == S_FREQ && !fest_floor_event && !fest_valid && !nco_manual && q_timer == 16383)
        reached[C_SEQ_FREQ_TIMEOUT]++;
      if (again) reached[C_SEQ_SPREAD_AGAIN]++;
      if (q_state == S_SPREAD && next == S_FRAME) reached[C_SEQ_SPREAD_DONE]++;
      if (q_state == S_SPREAD && next == S_FRAME && q_timer > spread_len - 1)
        reached[C_SEQ_SPREAD_SHORTENED]++;
      if (q_state == S_FRAME && next == S_TRACK) reached[C_SEQ_FRAME_LOCK]++;
      if (swap_go && next == S_ROWS) reached[C_SEQ_SWAP]++;
      if (shift_go && next == S_ROWS) reached[C_SEQ_SHIFT]++;
      if (rows_fail && !swap && !fits && q_rows < 3) reached[C_SEQ_SHIFT_FAR]++;
      if (rows_fail && q_rows == 3) reached[C_SEQ_ROW_LIMIT]++;
      if (q_state == S_FRAME && !frame_lock && !rows_fail && !swap_go && !shift_go &&
          q_timer == 32 * FRAME_CYCLES - 1)
        reached[C_SEQ_FRAME_TIMEOUT]++;
      if (q_state == S_ROWS && next == S_SPREAD) reached[C_SEQ_ROWS_DONE]++;
      if (rotate_go && next == S_ROTATE) reached[C_SEQ_ROTATE]++;
      if (q_state == S_ROTATE && next == S_JOINT) reached[C_SEQ_JOINT]++;
      if (q_state == S_ROTATE && next == S_TRACK) reached[C_SEQ_ROTATE_CLEARED]++;
      if (q_state == S_JOINT && next == S_TRACK && !joint_pol) reached[C_SEQ_JOINT_CLEARED]++;
      if (q_state == S_JOINT && next == S_TRACK && joint_pol) reached[C_SEQ_FALLBACK]++;
      if (locked && loss) reached[C_SEQ_LOSS_FRAME]++;
      if (locked && !frame_lock) reached[C_SEQ_LOSS_FRAME_LOCK]++;
      if (locked && !adc_valid) reached[C_SEQ_LOSS_GAP]++;
      if (locked && err_over) reached[C_SEQ_LOSS_PERR]++;
      if (locked && pol_guard) reached[C_SEQ_LOSS_GUARD]++;
      if (w_restart_req && q_state != S_IDLE) reached[C_SEQ_ACTION_RESTART]++;
    end else if (q_state != S_IDLE) begin
      reached[C_SEQ_ACQUIRE_CLEAR]++;
    end

    // Registered pulses
    q_loss      = give_up && acquire;
    q_fest_req  = next == S_FREQ && !nco_manual && (q_state != S_FREQ || retry);
    q_swap_req  = next == S_ROWS && swap_go;
    q_shift_req = next == S_ROWS && shift_go;
    q_rot_req   = next == S_ROTATE && rotate_go;
    // The offset and angle change only with their requests and hold after
    if (q_shift_req && rst_n) begin
      q_offset       = slot_offset(xy_offset);
      q_offset_known = 1'b1;
    end
    if (q_rot_req && rst_n) begin
      q_angle       = xy_phase;
      q_angle_known = 1'b1;
    end
    if (shift_go && !(q_shift_req && rst_n) && q_offset_known && slot_offset(xy_offset) != q_offset)
      reached[C_SEQ_OFFSET_HELD]++;

    // Counts
    if (q_state != S_FREQ) q_discards = 0;
    else if (retry) q_discards++;
    if (q_state == S_RESTART) q_rows = 0;
    else if (q_state == S_FRAME && next == S_ROWS) q_rows++;
    if (q_state != S_JOINT) q_over = 1'b0;
    else if (counted) q_over = over;
    if (locked) begin
      q_window = (q_window == FRAME_CYCLES - 1) ? 0 : q_window + 1;
      q_err_x  = (sum_x > 63) ? 63 : sum_x;
      q_err_y  = (sum_y > 63) ? 63 : sum_y;
    end else begin
      q_window = 0;
      q_err_x  = 0;
      q_err_y  = 0;
    end
    if (q_settle < 4096) q_settle++;
    if (next != q_state || again || retry) q_timer = 0;
    else if (q_timer < 65535) q_timer++;
    q_state = next;
  endfunction

  // Register view of this cycle
  function automatic bit [31:0] view(reg_e r);
    bit lock, busy, pending;
    case (r)
      R_ID: return reg_reset[R_ID];
      R_BUILD: return reg_reset[R_BUILD];
      R_STATUS: begin
        lock    = seq_locked(q_state);
        busy    = cycle <= m_busy_until;
        pending = m_word[R_MODE][0] != m_com_mode[0];
        return {
          8'd0,
          (framed_x && framed_y) ? slot_offset(xy_offset) : 8'd0,
          4'(q_state),
          3'd0,
          m_com_mode[0],
          pending,
          busy,
          same_pol,
          swap,
          framed_y,
          framed_x,
          frame_lock,
          lock
        };
      end
      R_ACTION: return 0;
      R_FREQ_EST: return {8'd0, nco_freq};
      R_FE_DC_X: return {fe_est_x.dc_q, fe_est_x.dc_i};
      R_FE_DC_Y: return {fe_est_y.dc_q, fe_est_y.dc_i};
      R_FE_IQ_X: return {fe_est_x.ortho, fe_est_x.gain};
      R_FE_IQ_Y: return {fe_est_y.ortho, fe_est_y.gain};
      R_RESID_FREQ: return {m_resid_y, m_resid_x};
      R_EVM_X: return m_evm_x;
      R_EVM_Y: return m_evm_y;
      R_SLIPS: return {m_slips_y[15:0], m_slips_x[15:0]};
      R_PILOT_ERR: return {m_perr_y[15:0], m_perr_x[15:0]};
      R_LOL_COUNT: return m_lol;
      R_IRQ_STATUS: return {24'd0, m_irq};
      R_NONE, R_TAP: return 0;
      default: return m_word[r];
    endcase
  endfunction

  // Effects of an accepted APB transfer on this cycle's events
  bit [7:0] w_irq_clear;
  bit       w_counter_clear;

  function automatic void apply_write(reg_e r, bit [31:0] merged, bit [31:0] wdata,
                                      bit [31:0] mask);
    bit [31:0] action;
    case (reg_kind[r])
      K_DIRECT, K_SHADOW: begin
        m_word[r] = merged & reg_mask[r];
        if (reg_kind[r] == K_SHADOW) begin
          if (m_launch_now) reached[C_WRITE_AT_LAUNCH]++;
          m_written[r] = 1'b1;
        end
        if (r == R_NCO_CTRL || r == R_NCO_FREQ) m_nco_wr_next = 1'b1;
      end
      K_W1C:   w_irq_clear = 8'(wdata & mask);
      K_ACTION: begin
        action          = wdata & mask;
        m_restart_next  = action[0];
        w_restart_req   = action[0];
        w_counter_clear = action[1];
        m_tap_load_next = action[2];
      end
      K_TAP:   m_tap[int'(x_addr[9:2])] = merged[19:0];
      default: ;
    endcase
  endfunction

  function automatic void apb_step();
    reg_e r;
    bit tap, partial, expect_ready, error;
    bit [31:0] old, mask, merged, expected;
    int need;

    w_irq_clear     = '0;
    w_counter_clear = 1'b0;
    w_restart_req   = 1'b0;

    if (!psel) begin
      check(!pready, "PREADY without PSEL");
      x_active = 1'b0;
      return;
    end

    if (!x_active) begin
      check(!penable, "TB: access phase without setup");
      x_active      = 1'b1;
      x_eligible    = 0;
      x_rst         = 1'b0;
      x_short       = 1'b0;
      x_addr        = paddr;
      x_write       = pwrite;
      x_preset_seen = 1'b0;
    end
    check(paddr == x_addr && pwrite == x_write, "TB: address or direction changed in a transfer");

    r       = decode(paddr);
    tap     = (r == R_TAP);
    partial = pwrite && (pstrb[2:0] != 3'b111);

    if (!preset_n) begin
      x_eligible    = 0;
      x_rst         = !rst_n;
      x_short       = 1'b0;
      x_preset_seen = 1'b1;
      check(!pready, "PREADY during i_preset_n");
      return;
    end

    x_eligible++;
    x_rst = x_rst || !rst_n;
    if (x_eligible == 1 && x_rst) x_short = 1'b1;
    if (x_eligible == 2 && !rst_n) x_short = 1'b1;
    need = (partial && !x_short) ? 4 : 3;
    expect_ready = penable && (!tap || x_eligible == need);
    check(pready == expect_ready, $sformatf(
          "PREADY %0b, expected %0b (%s, %0d eligible cycles)",
          pready,
          expect_ready,
          reg_name[r],
          x_eligible
          ));
    if (!pready) return;

    // Completion
    if (tap) old = {{12{m_tap_prev[int'(paddr[9:2])][19]}}, m_tap_prev[int'(paddr[9:2])]};
    else old = m_word[r];
    mask = strobe_mask(pstrb);
    merged = (old & ~mask) | (pwdata & mask);
    error = (r == R_NONE) || (pwrite && reg_kind[r] == K_STATUS) || (rst_domain(r) && x_rst) ||
        (pwrite && !legal(r, merged));
    check(pslverr == error, $sformatf(
          "PSLVERR %0b, expected %0b (%s %s 0x%03h data %h strobes %b)",
          pslverr,
          error,
          pwrite ? "write" : "read",
          reg_name[r],
          paddr,
          pwdata,
          pstrb
          ));

    if (error || pwrite) expected = 0;
    else if (tap) expected = old;
    else expected = m_view_prev[r];
    if (!error && !pwrite && !tap && !m_view_prev_exact[r]) begin
      expected = prdata;
    end else if (!error && !pwrite && (r == R_EVM_X || r == R_EVM_Y)) begin
      reached[C_EVM_READ]++;
    end
    check(prdata == expected, $sformatf(
          "PRDATA %h, expected %h (%s 0x%03h)", prdata, expected, reg_name[r], paddr));

    // Coverage
    if (pwrite) reached[C_WRITE]++;
    else reached[C_READ]++;
    if (pwrite && pstrb != 4'hF && !error) reached[C_PARTIAL]++;
    if (r == R_NONE) reached[C_ERR_UNMAPPED]++;
    if (pwrite && reg_kind[r] == K_STATUS) reached[C_ERR_READ_ONLY]++;
    if (pwrite && !legal(r, merged) && r != R_NONE) reached[C_ERR_ILLEGAL]++;
    if (rst_domain(r) && x_rst) reached[C_ERR_RST]++;
    if (!rst_domain(r) && r != R_NONE && x_rst) reached[C_CONFIG_IN_RST]++;
    if (x_preset_seen) reached[C_PRESET_WAIT]++;
    if (tap && !error && !pwrite) reached[C_TAP_READ]++;
    if (tap && !error && !pwrite && old[31]) reached[C_TAP_NEGATIVE]++;
    if (tap && !error && pwrite && !partial) reached[C_TAP_WRITE]++;
    if (tap && !error && pwrite && partial) reached[C_TAP_RMW]++;

    if (!error && pwrite) apply_write(r, merged, pwdata, mask);
    x_active = 1'b0;
  endfunction

  // Monitors, counters and interrupt events of this cycle
  function automatic void event_step(bit lock, bit [4:0] evm_log2, bit counting);
    bit lock_rise;
    bit slip_x_on, slip_y_on;
    bit [4:0] perr_x_on, perr_y_on;
    bit [7:0] events;
    longint limit;

    // Counters, an increment in the clearing cycle counts after the clear.
    // With the sequencer out of IDLE, slips and pilot errors count in lock only.
    slip_x_on = slip_x && counting;
    slip_y_on = slip_y && counting;
    perr_x_on = counting ? perr_x : 5'd0;
    perr_y_on = counting ? perr_y : 5'd0;
    if ((slip_x || slip_y || perr_x != 0 || perr_y != 0) && !counting) reached[C_COUNT_HELD]++;
    if (w_counter_clear) begin
      if (slip_x_on || slip_y_on || perr_x_on != 0 || perr_y_on != 0 || q_loss)
        reached[C_CLEAR_COLLIDE]++;
      m_slips_x = 32'(slip_x_on);
      m_slips_y = 32'(slip_y_on);
      m_perr_x  = 32'(perr_x_on);
      m_perr_y  = 32'(perr_y_on);
      m_lol     = 32'(q_loss);
    end else begin
      if (m_slips_x == x_max(R_SLIPS) && slip_x_on) reached[C_SATURATE]++;
      m_slips_x = saturate(longint'(m_slips_x) + longint'(slip_x_on), x_max(R_SLIPS));
      m_slips_y = saturate(longint'(m_slips_y) + longint'(slip_y_on), y_max(R_SLIPS));
      m_perr_x  = saturate(longint'(m_perr_x) + longint'(perr_x_on), x_max(R_PILOT_ERR));
      m_perr_y  = saturate(longint'(m_perr_y) + longint'(perr_y_on), y_max(R_PILOT_ERR));
      if (m_lol == reg_mask[R_LOL_COUNT] && q_loss) reached[C_SEQ_LOL_SATURATE]++;
      m_lol = saturate(longint'(m_lol) + longint'(q_loss), reg_mask[R_LOL_COUNT]);
    end

    // Newest spread, block 1 is the newer one
    for (int b = 0; b < BLOCKS; b++) begin
      if (spread_blk[b]) begin
        if (b == 1 && spread_blk[0]) reached[C_RESID_NEWER]++;
        m_resid_x = theta_x[b];
        m_resid_y = theta_y[b];
      end
    end

    // EVM over 2^LOG2 symbols, closed by the batch that reaches the count. A
    // restart empties the open window before the batch of its cycle.
    if (q_state == S_RESTART) begin
      if (m_evm_cnt != 0) reached[C_EVM_RESTART]++;
      m_evm_sum_x = 0;
      m_evm_sum_y = 0;
      m_evm_cnt   = 0;
    end
    if (err_valid) begin
      limit = longint'(1) << evm_log2;
      m_evm_sum_x += longint'(err_x);
      m_evm_sum_y += longint'(err_y);
      m_evm_cnt += longint'(err_count);
      if (m_evm_cnt >= limit) begin
        m_evm_x = saturate(m_evm_sum_x >> evm_log2, reg_mask[R_EVM_X]);
        m_evm_y = saturate(m_evm_sum_y >> evm_log2, reg_mask[R_EVM_Y]);
        if (m_evm_x == reg_mask[R_EVM_X] || m_evm_y == reg_mask[R_EVM_Y])
          reached[C_EVM_SATURATED]++;
        reached[C_EVM_PUBLISHED]++;
        m_evm_sum_x = 0;
        m_evm_sum_y = 0;
        m_evm_cnt   = 0;
      end
    end

    // Interrupt status, an event wins over a clear
    lock_rise   = lock && !m_lock_prev;
    m_lock_prev = lock;
    if (lock_rise) reached[C_LOCK_RISE]++;
    events    = '0;
    events[0] = lock_rise;
    events[1] = q_loss;
    events[4] = pol_guard;
    events[5] = fest_floor_event;
    events[2] = slip_x;
    events[3] = slip_y;
    events[6] = ev_commit_done;
    events[7] = ev_format_change;
    if ((events & w_irq_clear) != 0) reached[C_W1C_COLLIDE]++;
    if (ev_commit_done) reached[C_COMMIT_DONE_IRQ]++;
    if (ev_format_change) reached[C_FORMAT_CHANGE_IRQ]++;
    m_irq = (m_irq & ~w_irq_clear) | events;
  endfunction

  // One model cycle, sampled after the stimulus of the cycle has settled
  function automatic void step();
    bit [31:0] view_now      [  R_COUNT];
    bit        view_exact    [  R_COUNT];
    bit        lock_now;
    bit [ 4:0] evm_log2_now;
    bit [31:0] ctrl_now;
    bit [31:0] eq_now;
    bit [31:0] nco_now;
    bit [31:0] mode_now;
    bit [31:0] fest_now;
    bit        qam_held;
    int        avg_log2_held;
    bit [19:0] tap_now       [TAP_WORDS];
    bit        tap_spike;

    cycle++;
    tap_now   = m_tap;
    tap_spike = q_state == S_RESTART && m_word[R_EQ_CTRL][5:4] == 2'd0;

    // Pulses from writes of the cycle before
    check(restart == (q_state == S_RESTART), $sformatf(
          "o_restart %0b in state %0d", restart, q_state));
    check(cr_restart == (m_restart_next || seq_cr_restart(q_state, q_timer)), $sformatf(
          "o_cr_restart %0b in state %0d", cr_restart, q_state));
    check(tap_load == m_tap_load_next, $sformatf("o_tap_load %0b", tap_load));
    check(nco_cfg_wr == m_nco_wr_next, $sformatf("o_nco_cfg_wr %0b", nco_cfg_wr));
    if (restart) reached[C_RESTART]++;
    if (cr_restart && !restart) reached[C_CR_RESTART_ONLY]++;
    if (tap_load) reached[C_TAP_LOAD]++;
    if (nco_cfg_wr) reached[C_NCO_WR]++;
    m_restart_next  = 1'b0;
    m_tap_load_next = 1'b0;
    m_nco_wr_next   = 1'b0;

    // Resets act at once. A commit due in the first preset cycle is still
    // launched from the registers as they were, and gives no events.
    if (!preset_n) begin
      commit_step();
      if (m_launch_now) reached[C_PRESET_COMMIT]++;
      if (cycle <= m_busy_until) reached[C_PRESET_IN_FLIGHT]++;
      ev_commit_done   = 1'b0;
      ev_format_change = 1'b0;
      preset_model();
    end
    if (!rst_n) rst_model();
    if (!rst_n && cycle <= m_busy_until) reached[C_RST_IN_FLIGHT]++;
    if (!rst_n && !preset_n && m_launch_now) reached[C_RESETS_AT_LAUNCH]++;

    // The sequencer sees the committed set of the cycle before
    qam_held      = m_com_mode[0];
    avg_log2_held = int'(m_com_spread[3:0]);

    if (preset_n) begin
      commit_step();
      check(
          fe_cfg.dc_en == m_word[R_FE_CTRL][0] && fe_cfg.iq_en == m_word[R_FE_CTRL][1] &&
                fe_cfg.skew_en == m_word[R_FE_CTRL][2] && fe_cfg.freeze == m_word[R_FE_CTRL][3] &&
                fe_cfg.dc_shift == m_word[R_FE_CTRL][11:8] &&
                fe_cfg.iq_shift == m_word[R_FE_CTRL][15:12] &&
                fe_cfg.skew_x == m_word[R_FE_SKEW][5:0] && fe_cfg.skew_y == m_word[R_FE_SKEW][13:8],
          "o_fe_cfg");
      check(
          eq_cfg.freeze == m_word[R_EQ_CTRL][0] && eq_cfg.mu_shift == m_word[R_EQ_CTRL][11:8] &&
                eq_cfg.leak_shift == m_word[R_EQ_CTRL][15:12],
          "o_eq_cfg");
      check(nco_cfg.manual == m_word[R_NCO_CTRL][0] && nco_cfg.freq == m_word[R_NCO_FREQ][23:0],
            "o_nco_cfg");
      check(pi_code == m_word[R_TED_CTRL][15:8], "o_pi_code");
      check(
          ted_manual == m_word[R_TED_CTRL][0] && ted_kp == m_word[R_TED_CTRL][19:16] &&
                ted_ki == m_word[R_TED_CTRL][23:20],
          "o_ted_*");
    end

    // Register values that the sequencer sees in this cycle
    ctrl_now = m_word[R_CTRL];
    eq_now   = m_word[R_EQ_CTRL];
    nco_now  = m_word[R_NCO_CTRL];
    mode_now = m_word[R_MODE];
    fest_now = m_word[R_FEST];
    if (preset_n && rst_n) seq_check(eq_now, fest_now[4], qam_held);

    if (preset_n && rst_n) begin
      check(irq == ((m_irq & m_word[R_IRQ_ENABLE][7:0]) != 0), $sformatf(
            "o_irq %0b, status %h enable %h", irq, m_irq, m_word[R_IRQ_ENABLE][7:0]));
      if (irq) reached[C_IRQ_LINE]++;
    end

    // Read view, taken by the completer one cycle ahead of completion
    for (int r = 0; r < R_COUNT; r++) begin
      view_now[r]   = view(reg_e'(r));
      view_exact[r] = 1'b1;
    end
    // EVM is published a few cycles after its last batch
    view_exact[R_EVM_X] = m_evm_quiet >= 3;
    view_exact[R_EVM_Y] = m_evm_quiet >= 3;

    lock_now            = seq_locked(q_state);
    evm_log2_now        = m_word[R_EVM_LEN][4:0];
    if (tap_spike) for (int w = 0; w < TAP_WORDS; w++) m_tap[w] = spike(w);
    apb_step();
    m_tap_prev = tap_now;

    if (rst_n) event_step(lock_now, evm_log2_now, lock_now || q_state == S_IDLE);
    seq_step(ctrl_now[0], eq_now[0], nco_now[0], mode_now[4], qam_held, avg_log2_held);
    if (!rst_n) seq_reset();
    if (err_valid) m_evm_quiet = 0;
    else m_evm_quiet++;

    m_view_prev       = view_now;
    m_view_prev_exact = view_exact;

    // Tap device response for the coming edge. Like mrd_eqad, the device
    // drops a write under either reset.
    dev_ack_nxt       = tap_req && rst_n;
    dev_we_nxt        = tap_req && tap_we && rst_n && preset_n;
    dev_addr_nxt      = int'(tap_addr);
    dev_wdata_nxt     = tap_wdata;
    dev_rdata_nxt     = (tap_req && int'(tap_addr) < TAP_WORDS) ? dev_tap[tap_addr] : 20'h0;
    dev_reset_nxt     = !rst_n;
    dev_spike_nxt     = restart && eq_cfg.mode == 2'd0;
    // i_rst_n removes the marker in flight and drops an announced boundary,
    // both from the next cycle on
    if (!rst_n) begin
      if (m_busy_until > m_removed_until) m_removed_until = m_busy_until;
      m_busy_until  = -1;
      m_announced   = 1'b0;
      m_hold_preset = 1'b0;
    end
    if (tap_req) begin
      check(tap_addr == 7'((paddr - 12'h400) >> 2), "o_tap_addr");
      check(int'(tap_addr) < TAP_WORDS, "o_tap_addr out of range");
      if (tap_we && pstrb[2:0] == 3'b111) check(tap_wdata == pwdata[19:0], "o_tap_wdata");
    end
  endfunction

  always begin
    @(negedge clk);
    #2;
    step();
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // Bus driver, called at a falling edge and returning at one
  bit     [31:0] last_rdata;
  bit            last_err;
  int            last_waits;
  longint        last_done;

  task automatic apb(bit write, bit [11:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hF);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'($urandom);
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    forever begin
      #3;
      if (pready) break;
      last_waits++;
      @(negedge clk);
    end
    last_done  = cycle;
    last_rdata = prdata;
    last_err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
  endtask

  task automatic rd(bit [11:0] addr);
    apb(1'b0, addr);
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // Literal checks against the document, beside the model
  task automatic expect_read(bit [11:0] addr, bit [31:0] value, string what);
    rd(addr);
    check(!last_err && last_rdata == value, $sformatf(
          "%s: read %h err %0b, expected %h", what, last_rdata, last_err, value));
  endtask

  task automatic expect_error(bit write, bit [11:0] addr, bit [31:0] data, string what);
    apb(write, addr, data);
    check(last_err && last_rdata == 0, $sformatf(
          "%s: PSLVERR %0b data %h", what, last_err, last_rdata));
  endtask

  // Background stimulus
  bit bg_monitors;
  bit bg_events;
  bit bg_evm;
  bit sof_run;
  int sof_period;
  int sof_count;
  int sof_slot;
  bit sof_announce_next;
  bit sof_random;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  initial
    forever begin
      @(negedge clk);
      if (bg_monitors) begin
        fe_est_x   = {$urandom, $urandom};
        fe_est_y   = {$urandom, $urandom};
        nco_freq   = 24'($urandom);
        spread_blk = 2'($urandom);
        theta_x    = $urandom;
        theta_y    = $urandom;
        framed_x   = chance(70);
        framed_y   = chance(70);
        swap       = chance(20);
        same_pol   = chance(20);
        xy_offset  = 8'($urandom);
        announce   = chance(5);
        if (chance(2)) frame_lock = !frame_lock;
      end
      if (bg_events) begin
        slip_x = chance(5);
        slip_y = chance(5);
        perr_x = chance(10) ? 5'($urandom) : 5'd0;
        perr_y = chance(10) ? 5'($urandom) : 5'd0;
        loss = chance(2);
        adc_valid = !chance(1);
        fest_valid = chance(1);
        fest_floor_event = !fest_valid && chance(1);
        pol_guard = chance(1);
        xy_phase_valid = chance(3);
        xy_phase = chance(50) ? 16'($urandom_range(4096) - 2048) : 16'($urandom);
      end
      if (bg_evm) begin
        err_valid = chance(60);
        err_x     = chance(3) ? 32'hFFFF_FFFF : 32'($urandom_range(200000));
        err_y     = 32'($urandom_range(200000));
        err_count = 8'($urandom_range(PARALLEL));
      end
      if (sof_random || sof_run) begin
        adc_sof           = 1'b0;
        adc_sof_announced = 1'b0;
      end
      if (sof_random) begin
        if (chance(4)) begin
          adc_sof           = 1'b1;
          adc_sof_slot      = 7'($urandom_range(PARALLEL - 1));
          adc_sof_announced = chance(30);
        end
      end else if (sof_run) begin
        sof_count++;
        if (sof_count >= sof_period) begin
          sof_count         = 0;
          adc_sof           = 1'b1;
          adc_sof_slot      = 7'(sof_slot);
          adc_sof_announced = sof_announce_next;
          sof_announce_next = 1'b0;
        end
      end
    end

  task automatic quiet_inputs();
    bg_monitors      = 1'b0;
    bg_events        = 1'b0;
    bg_evm           = 1'b0;
    sof_run          = 1'b0;
    sof_random       = 1'b0;
    fe_est_x         = '{dc_i: 16'sd0, dc_q: 16'sd0, gain: 16'sd16384, ortho: 16'sd0};
    fe_est_y         = '{dc_i: 16'sd0, dc_q: 16'sd0, gain: 16'sd16384, ortho: 16'sd0};
    nco_freq         = '0;
    spread_blk       = '0;
    theta_x          = '0;
    theta_y          = '0;
    framed_x         = 1'b0;
    framed_y         = 1'b0;
    frame_lock       = 1'b0;
    swap             = 1'b0;
    same_pol         = 1'b0;
    xy_offset        = '0;
    slip_x           = 1'b0;
    slip_y           = 1'b0;
    perr_x           = '0;
    perr_y           = '0;
    loss             = 1'b0;
    announce         = 1'b0;
    err_valid        = 1'b0;
    err_x            = '0;
    err_y            = '0;
    err_count        = '0;
    adc_valid        = 1'b1;
    fest_valid       = 1'b0;
    fest_floor_event = 1'b0;
    pol_guard        = 1'b0;
    xy_phase         = '0;
    xy_phase_valid   = 1'b0;
  endtask

  // A preset at every offset d = 0 to L + 1 of a marker's trip, then a write
  // and the next commit. Expected values from the interface document,
  // Resets: the marker stays counted through the preset, so the next commit
  // is launched at max(w + 1, t + L + 1) for a write that completes in cycle
  // w (a boundary in every cycle here). o_cr_cfg shows the first commit's
  // settings to the first preset cycle, the defaults from the next one to
  // the launch, STATUS.COMMIT_BUSY is set from t to t + L, and the first
  // commit raises its events only when the preset comes after t + L.
  typedef struct {
    longint      cyc;
    bit          commit;
    bit [6:0]    slot;
    mrd_cr_cfg_t cfg;
    bit          preset;
    bit [6:0]    sof_slot;
  } pl_entry_t;

  pl_entry_t pl_log              [$];
  bit        pl_on = 1'b0;
  bit        pl_sof_every = 1'b0;

  initial
    forever begin
      @(negedge clk);
      if (pl_sof_every) begin
        adc_sof           = 1'b1;
        adc_sof_announced = 1'b0;
        adc_sof_slot      = 7'($urandom_range(PARALLEL - 1));
      end
      #3;
      if (pl_on) pl_log.push_back('{cycle, commit, commit_slot, cr_cfg, !preset_n, adc_sof_slot});
    end

  task automatic t_commit_preset();
    localparam longint L = longint'(L_SPEC);
    mrd_cr_cfg_t cfg_a, cfg_b, cfg_def;
    bit [31:0] first_word, spread_word;
    longint t, p, q, w0, w, c, v, n_commits;
    longint busy_done[$];
    bit [31:0] busy_data[$];
    bit through, busy_exp;
    int plen;

    cfg_def = cr_from_words(reg_reset[R_MODE], reg_reset[R_SBPS], reg_reset[R_SPREAD]);
    for (int pass = 0; pass < 2; pass++) begin
      for (int d = 0; d <= L_SPEC + 1; d++) begin
        quiet_inputs();
        frame_lock   = (pass == 1);
        pl_sof_every = (pass == 1);
        if (pass == 0) adc_sof = 1'b0;
        settle_commits();
        // From the defaults, with no marker in flight
        preset_n = 1'b0;
        idle(2);
        preset_n = 1'b1;
        wr(12'h0A0, 32'hFF);
        case (d % 4)
          0: plen = 1;
          1: plen = 2;
          2: plen = L_SPEC + 3 - d;  // outlasts the marker
          default: plen = $urandom_range(8, 1);
        endcase
        if (plen < 1) plen = 1;
        through = (d % 3 == 1);
        // First commit: a format change without lock, SBPS with lock
        first_word = (pass == 0) ? 32'h0000_0001 : 32'h0000_0015;
        cfg_a = (pass == 0) ? cr_from_words(first_word, reg_reset[R_SBPS], reg_reset[R_SPREAD]) :
            cr_from_words(reg_reset[R_MODE], first_word, reg_reset[R_SPREAD]);
        spread_word = random_word(R_SPREAD);
        spread_word[3:0] = 4'($urandom_range(9));
        spread_word[6:4] = 3'($urandom_range(4, 1));
        spread_word[10:8] = 3'($urandom_range(4));
        cfg_b = cr_from_words(reg_reset[R_MODE], reg_reset[R_SBPS], spread_word);
        busy_done.delete();
        busy_data.delete();
        pl_log.delete();
        pl_on = 1'b1;
        wr((pass == 0) ? 12'h020 : 12'h024, first_word);
        w0 = last_done;
        // The launch is in the cycle that starts now, t = w0 + 1
        repeat (d) @(negedge clk);
        preset_n = 1'b0;
        if (through) begin
          // A STATUS read set up in the first preset cycle takes its data in
          // the last one
          fork
            rd(12'h014);
            begin
              repeat (plen) @(negedge clk);
              preset_n = 1'b1;
            end
          join
          busy_done.push_back(last_done);
          busy_data.push_back(last_rdata);
          wr(12'h028, spread_word);
        end else begin
          // The write is set up in the last preset cycle and completes in
          // the first cycle after it
          repeat (plen - 1) @(negedge clk);
          fork
            wr(12'h028, spread_word);
            begin
              @(negedge clk);
              preset_n = 1'b1;
            end
          join
        end
        w = last_done;
        t = w0 + 1;
        c = (w + 1 > t + L + 1) ? w + 1 : t + L + 1;
        while (cycle < c + 3) begin
          rd(12'h014);
          busy_done.push_back(last_done);
          busy_data.push_back(last_rdata);
        end
        // Events of the first commit only, then of the second
        while (cycle < t + L + 3) @(negedge clk);
        rd(12'h0A0);
        check(last_rdata[6] == (d > L_SPEC) && last_rdata[7] == (d > L_SPEC && pass == 0),
              $sformatf(
              "preset at offset %0d of the marker (pass %0d): IRQ_STATUS %h", d, pass, last_rdata));
        wr(12'h0A0, 32'hFF);
        while (cycle < c + L + 3) @(negedge clk);
        rd(12'h0A0);
        check(last_rdata[7:6] == 2'b01, $sformatf(
              "commit after a preset at offset %0d (pass %0d): IRQ_STATUS %h", d, pass, last_rdata
              ));
        wr(12'h0A0, 32'hFF);
        pl_on = 1'b0;

        // The log against the expectation
        p = -1;
        q = -1;
        n_commits = 0;
        foreach (pl_log[i]) begin
          if (pl_log[i].preset) begin
            if (p < 0) p = pl_log[i].cyc;
            q = pl_log[i].cyc;
          end
        end
        check(p == t + longint'(d) && q == p + longint'(plen) - 1, $sformatf(
              "TB: preset at %0d to %0d, launch at %0d, offset %0d length %0d", p, q, t, d, plen));
        check(w >= q + 1 && w == q + (through ? 3 : 1), $sformatf(
              "TB: SPREAD write done at %0d after a preset ending at %0d", w, q));
        foreach (pl_log[i]) begin
          if (pl_log[i].cyc < t) continue;
          check(pl_log[i].commit == (pl_log[i].cyc == t || pl_log[i].cyc == c), $sformatf(
                "preset at offset %0d (pass %0d, length %0d): o_commit %0b in cycle t + %0d, launches expected at t and t + %0d",
                d,
                pass,
                plen,
                pl_log[i].commit,
                pl_log[i].cyc - t,
                c - t
                ));
          if (pl_log[i].commit)
            check(pl_log[i].slot == ((pass == 1) ? pl_log[i].sof_slot : 7'd0), $sformatf(
                  "o_commit_slot %0d after a preset at offset %0d", pl_log[i].slot, d));
          if (pl_log[i].cyc <= p) begin
            check(pl_log[i].cfg == cfg_a, $sformatf(
                  "o_cr_cfg %h in cycle t + %0d, up to the first preset cycle (offset %0d), expected %h",
                  pl_log[i].cfg,
                  pl_log[i].cyc - t,
                  d,
                  cfg_a
                  ));
          end else if (pl_log[i].cyc < c) begin
            check(pl_log[i].cfg == cfg_def, $sformatf(
                  "o_cr_cfg %h in cycle t + %0d, after the first preset cycle (offset %0d), expected the defaults",
                  pl_log[i].cfg,
                  pl_log[i].cyc - t,
                  d
                  ));
          end else begin
            check(pl_log[i].cfg == cfg_b, $sformatf(
                  "o_cr_cfg %h in cycle t + %0d, from the next launch (offset %0d), expected %h",
                  pl_log[i].cfg,
                  pl_log[i].cyc - t,
                  d,
                  cfg_b
                  ));
          end
          if (pl_log[i].commit) n_commits++;
        end
        check(n_commits == 2, $sformatf("%0d launches around a preset at offset %0d", n_commits, d
              ));
        // A read returns STATUS of the cycle before its completion
        foreach (busy_done[i]) begin
          v = busy_done[i] - 1;
          busy_exp = (v >= t && v <= t + L) || (v >= c && v <= c + L);
          check(busy_data[i][6] == busy_exp, $sformatf(
                "STATUS.COMMIT_BUSY %0b in cycle t + %0d, preset at offset %0d to t + %0d, next launch at t + %0d",
                busy_data[i][6],
                v - t,
                d,
                q - t,
                c - t
                ));
          if (v >= p && v <= q && busy_exp) reached[C_BUSY_THROUGH_PRESET]++;
        end
      end
    end
    pl_sof_every = 1'b0;
    adc_sof      = 1'b0;
    quiet_inputs();
    settle_commits();
  endtask

  // Launches logged from cycle `from` to cycle `upto`, against a list
  function automatic void expect_launches(longint from, longint upto, longint launches[$],
                                          string what);
    bit due;
    foreach (pl_log[i]) begin
      if (pl_log[i].cyc < from || pl_log[i].cyc > upto) continue;
      due = 1'b0;
      foreach (launches[k]) if (launches[k] == pl_log[i].cyc) due = 1'b1;
      check(pl_log[i].commit == due, $sformatf(
            "%s: o_commit %0b in cycle %0d, launches expected at %p",
            what,
            pl_log[i].commit,
            pl_log[i].cyc,
            launches
            ));
    end
  endfunction

  function automatic mrd_cr_cfg_t logged_cfg(longint at);
    foreach (pl_log[i]) if (pl_log[i].cyc == at) return pl_log[i].cfg;
    fail($sformatf("TB: cycle %0d not logged", at));
    return '0;
  endfunction

  task automatic to_cycle(longint at);
    while (cycle < at - 1) @(negedge clk);
  endtask

  task automatic from_defaults();
    quiet_inputs();
    settle_commits();
    preset_n = 1'b0;
    idle(2);
    preset_n = 1'b1;
    wr(12'h0A0, 32'hFF);
  endtask

  // Resets around a commit without frame lock, expected values from the
  // interface document (Resets). i_rst_n removes the marker, so the next
  // commit does not wait for t + L + 1, and a preset alone keeps it.
  task automatic t_commit_resets();
    localparam longint L = longint'(L_SPEC);
    mrd_cr_cfg_t cfg_def, cfg_a, cfg_b, cfg_after;
    longint t, r, launches[$];

    cfg_def = cr_from_words(reg_reset[R_MODE], reg_reset[R_SBPS], reg_reset[R_SPREAD]);
    cfg_a   = cr_from_words(reg_reset[R_MODE], 32'h0000_0015, reg_reset[R_SPREAD]);
    cfg_b   = cr_from_words(reg_reset[R_MODE], reg_reset[R_SBPS], 32'h0207_0135);

    // i_rst_n alone, ten cycles into the flight, with a SPREAD write that
    // completes in the reset cycle
    from_defaults();
    pl_log.delete();
    pl_on = 1'b1;
    wr(12'h024, 32'h0000_0015);
    t = last_done + 1;
    r = t + 10;
    to_cycle(r - 1);
    fork
      wr(12'h028, 32'h0207_0135);
      begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(last_done == r && !last_err, $sformatf(
          "TB: SPREAD write done at %0d err %0b, i_rst_n at %0d", last_done, last_err, r));
    to_cycle(t + L + 2);
    rd(12'h0A0);
    check(!last_rdata[6], $sformatf("no COMMIT_DONE for a marker removed by i_rst_n: %h", last_rdata
          ));
    to_cycle(r + L + 3);
    rd(12'h0A0);
    check(last_rdata[6], $sformatf("COMMIT_DONE of the commit after i_rst_n: %h", last_rdata));
    pl_on = 1'b0;
    launches = '{t, r + 1};
    expect_launches(t, r + L + 2, launches, "i_rst_n in flight");
    cfg_after = logged_cfg(r + 1);
    check(logged_cfg(r) == cfg_a && cfg_after.avg_log2 == cfg_b.avg_log2,
          "o_cr_cfg around i_rst_n in flight");

    // Both resets in the launch cycle, then a SPREAD write set up in the
    // first cycle after them
    from_defaults();
    pl_log.delete();
    pl_on = 1'b1;
    wr(12'h024, 32'h0000_0015);
    t = last_done + 1;
    rst_n    = 1'b0;
    preset_n = 1'b0;
    @(negedge clk);
    rst_n    = 1'b1;
    preset_n = 1'b1;
    wr(12'h028, 32'h0207_0135);
    check(last_done == t + 2, $sformatf("TB: SPREAD write done at t + %0d", last_done - t));
    rd(12'h014);
    check(last_rdata[6] && last_done == t + 4, $sformatf(
          "STATUS.COMMIT_BUSY in the launch after both resets: %h", last_rdata));
    to_cycle(t + L + 1);
    rd(12'h0A0);
    check(!last_rdata[6], $sformatf("no COMMIT_DONE for a launch under both resets: %h", last_rdata
          ));
    to_cycle(t + L + 6);
    rd(12'h0A0);
    check(last_rdata[6], $sformatf("COMMIT_DONE after both resets: %h", last_rdata));
    pl_on = 1'b0;
    launches = '{t, t + 3};
    expect_launches(t, t + L + 5, launches, "both resets at a launch");
    check(logged_cfg(t) == cfg_a, "o_cr_cfg in the launch cycle under both resets");
    check(logged_cfg(t + 1) == cfg_def && logged_cfg(t + 2) == cfg_def,
          "o_cr_cfg after both resets");
    check(logged_cfg(t + 3) == cfg_b, "o_cr_cfg of the commit after both resets");

    // A preset in the launch cycle and a write set up in the first cycle
    // after it: the marker stays counted
    from_defaults();
    pl_log.delete();
    pl_on = 1'b1;
    wr(12'h024, 32'h0000_0015);
    t = last_done + 1;
    preset_n = 1'b0;
    @(negedge clk);
    preset_n = 1'b1;
    wr(12'h028, 32'h0207_0135);
    to_cycle(t + 2 * L + 4);
    rd(12'h0A0);
    check(last_rdata[7:6] == 2'b01, $sformatf(
          "COMMIT_DONE of the second commit only: %h", last_rdata));
    pl_on = 1'b0;
    launches = '{t, t + L + 1};
    expect_launches(t, t + 2 * L + 3, launches, "preset at a launch, write right after");

    // A format launched in a one-cycle preset, with STATUS read through it
    from_defaults();
    wr(12'h020, 32'h0000_0001);
    t = last_done + 1;
    fork
      rd(12'h014);
      begin
        preset_n = 1'b0;
        @(negedge clk);
        preset_n = 1'b1;
      end
    join
    check(last_rdata[8:6] == 3'b001, $sformatf(
          "STATUS through a one-cycle preset at a launch: %h, expected COMMIT_BUSY only", last_rdata
          ));
    settle_commits();

    // Shadow registers read through a one-cycle preset give the defaults
    for (int n = 0; n < 3; n++) begin
      wr(12'h020 + 12'(4 * n), (n == 0) ? 32'h0000_0011 : (n == 1) ? 32'h0000_0015 : 32'h0207_0135);
      fork
        rd(12'h020 + 12'(4 * n));
        begin
          preset_n = 1'b0;
          @(negedge clk);
          preset_n = 1'b1;
        end
      join
      check(last_rdata == reg_reset[R_MODE+n], $sformatf(
            "%s read through a one-cycle preset: %h", reg_name[R_MODE+n], last_rdata));
    end
    settle_commits();

    // i_rst_n removes the marker ten cycles into its flight, and a SPREAD
    // write completed in the reset cycle launches in a preset right after it.
    // The next write waits for that launch's marker.
    from_defaults();
    pl_log.delete();
    pl_on = 1'b1;
    wr(12'h024, 32'h0000_0015);
    t = last_done + 1;
    r = t + 10;
    to_cycle(r - 1);
    fork
      wr(12'h028, 32'h0207_0135);
      begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n    = 1'b1;
        preset_n = 1'b0;
        @(negedge clk);
        preset_n = 1'b1;
      end
    join
    check(last_done == r, $sformatf("TB: SPREAD write done at %0d, i_rst_n at %0d", last_done, r));
    to_cycle(r + 2);
    wr(12'h024, 32'h0000_0016);
    rd(12'h014);
    check(last_rdata[8:6] == 3'b001, $sformatf(
          "STATUS after a launch in the preset that follows i_rst_n: %h", last_rdata));
    to_cycle(r + 2 * L + 6);
    rd(12'h0A0);
    check(last_rdata[7:6] == 2'b01, $sformatf(
          "COMMIT_DONE of the commit after the preset only: %h", last_rdata));
    pl_on = 1'b0;
    launches = '{t, r + 1, r + L + 2};
    expect_launches(t, r + 2 * L + 4, launches, "launch in a preset right after i_rst_n");
    check(logged_cfg(r + 1) == cr_from_words(reg_reset[R_MODE], 32'h0000_0015, 32'h0207_0135),
          "o_cr_cfg of a launch in a preset right after i_rst_n");
    check(logged_cfg(r + 2) == cfg_def && logged_cfg(r + L + 1) == cfg_def,
          "o_cr_cfg after a launch in a preset right after i_rst_n");
    check(logged_cfg(r + L + 2) == cr_from_words(
          reg_reset[R_MODE], 32'h0000_0016, reg_reset[R_SPREAD]),
          "o_cr_cfg of the commit after the preset");
    settle_commits();
  endtask

  // A commit of the sequencer's joint gate waits behind a software commit.
  // A preset in the flight leaves nothing to commit, one in the due cycle
  // launches it from the registers as they were, and one after its launch
  // cancels its events.
  task automatic t_commit_seq_preset();
    localparam longint L = longint'(L_SPEC);
    longint t, p, launches[$];
    mrd_cr_cfg_t gate_cfg;
    for (int k = 0; k < 3; k++) begin
      from_defaults();
      wr(12'h020, 32'h0000_0010);
      settle_commits();
      check(cr_cfg.joint_pol, "TB: joint cost committed in IDLE");
      wr(12'h0A0, 32'hFF);
      pl_log.delete();
      pl_on = 1'b1;
      wr(12'h024, 32'h0000_0015);
      t = last_done + 1;
      // The sequencer leaves IDLE and closes the gate in the flight
      wr(12'h010, 32'h0000_0001);
      case (k)
        0: p = t + 20;
        1: p = t + L + 1;
        default: p = t + L + 3;
      endcase
      to_cycle(p);
      preset_n = 1'b0;
      @(negedge clk);
      preset_n = 1'b1;
      to_cycle(t + L + 2);
      rd(12'h0A0);
      check(last_rdata[6] == (k != 0), $sformatf(
            "COMMIT_DONE of the software commit, preset at t + %0d: %h", p - t, last_rdata));
      wr(12'h0A0, 32'hFF);
      to_cycle(t + 2 * L + 8);
      rd(12'h0A0);
      check(last_rdata[6] == 1'b0, $sformatf(
            "no COMMIT_DONE for the gate commit, preset at t + %0d: %h", p - t, last_rdata));
      pl_on = 1'b0;
      if (k == 0) launches = '{t};
      else launches = '{t, t + L + 1};
      expect_launches(t, t + 2 * L + 6, launches, $sformatf("gate commit, preset at t + %0d", p - t
                      ));
      gate_cfg = logged_cfg(t + L + 1);
      if (k != 0)
        check(!gate_cfg.joint_pol && gate_cfg.stages == 3'd5, $sformatf(
              "o_cr_cfg %h of the gate commit", gate_cfg));
    end
    from_defaults();
  endtask

  // Cycles from the ADC start of frame F to the announce word of F: pilot 15
  // of F reaches the pilot input, and the announce leaves a word later
  function automatic longint announce_offset();
    return longint'(int'(((WORD_LEN - 1) * BLOCK_LEN) / PARALLEL)) +
        longint'(lat_to_pilot(PARALLEL)) + 1;
  endfunction

  // Frame starts of F to F + 4 from cycle f with F + 3 announced, and the
  // announce word of F
  task automatic frames_with_announce(longint f, bit [6:0] slot);
    fork
      for (int i = 0; i < 5; i++) begin
        to_cycle(f + longint'(i) * longint'(FRAME_WORDS));
        adc_sof           = 1'b1;
        adc_sof_slot      = slot;
        adc_sof_announced = (i == 3);
        @(negedge clk);
        adc_sof           = 1'b0;
        adc_sof_announced = 1'b0;
      end
      begin
        to_cycle(f + announce_offset());
        announce = 1'b1;
        @(negedge clk);
        announce = 1'b0;
      end
    join
  endtask

  function automatic bit [6:0] random_sof_slot();
    return 7'($urandom_range(((PARALLEL < 64) ? PARALLEL : 64) - 1));
  endfunction

  // Launches, their slot and settings, and the events of the last one
  task automatic expect_hold_result(string what, longint from, longint upto, longint launches[$],
                                    bit [6:0] slot, mrd_cr_cfg_t cfg, bit format_change,
                                    int errors_before);
    longint last;
    last = launches[launches.size()-1];
    to_cycle(last + longint'(L_SPEC) + 2);
    rd(12'h0A0);
    check(last_rdata[7:6] == {format_change, 1'b1}, $sformatf(
          "%s: IRQ_STATUS %h after the launch at %0d", what, last_rdata, last));
    pl_on = 1'b0;
    expect_launches(from, upto, launches, what);
    foreach (pl_log[i]) begin
      if (pl_log[i].cyc != last) continue;
      check(pl_log[i].slot == slot, $sformatf(
            "%s: o_commit_slot %0d, expected %0d", what, pl_log[i].slot, slot));
      check(pl_log[i].cfg == cfg, $sformatf(
            "%s: o_cr_cfg %h at the launch, expected %h", what, pl_log[i].cfg, cfg));
    end
    $display("tb_mrd_ctl: %s, launch expected at %0d: %0s", what, last,
             (errors == errors_before) ? "pass" : $sformatf("FAIL, %0d mismatches",
                                                            errors - errors_before));
  endtask

  // A format change announced in frame F and the commits around it. At 128 a
  // frame (32 cycles) is shorter than a marker's flight, so a commit launched
  // at the start of F + 2 would still be in flight at the announced start of
  // F + 3. In the first pass a preset in the cycle of the announce drops the
  // pending format, and MODE is written again in the cycle after it. In the
  // second SBPS is written just before the start of F + 2 and the format just
  // after it. The announce holds both to the start of F + 3, where one commit
  // carries everything.
  task automatic t_format_late();
    localparam longint FW = longint'(FRAME_WORDS);
    longint f, launches[$];
    string what;
    bit [6:0] slot;
    mrd_cr_cfg_t cfg;
    int errors_before;

    for (int n = 0; n < 2; n++) begin
      from_defaults();
      errors_before = errors;
      frame_lock = 1'b1;
      slot = random_sof_slot();
      if (n == 0) begin
        // 16QAM pending, with the MODE commit of the write made and gone
        wr(12'h020, 32'h0000_0001);
        adc_sof           = 1'b1;
        adc_sof_slot      = slot;
        adc_sof_announced = 1'b0;
        @(negedge clk);
        adc_sof = 1'b0;
        settle_commits();
        rd(12'h014);
        check(last_rdata[7] && !last_rdata[6], $sformatf("TB: format pending, STATUS %h", last_rdata
              ));
      end
      pl_log.delete();
      pl_on = 1'b1;
      f = cycle + 4;
      fork
        frames_with_announce(f, slot);
        if (n == 0) begin
          to_cycle(f + announce_offset());
          fork
            wr(12'h020, 32'h0000_0001);
            begin
              preset_n = 1'b0;
              @(negedge clk);
              preset_n = 1'b1;
            end
          join
        end else begin
          to_cycle(f + 2 * FW - 3);
          wr(12'h024, 32'h0000_0015);
          to_cycle(f + 2 * FW + 1);
          wr(12'h020, 32'h0000_0001);
        end
      join
      what = (n == 0) ? "MODE written again after a preset" : "format written behind SBPS";
      rd(12'h014);
      check(last_rdata[8:7] == 2'b10, $sformatf(
            "%s: STATUS %h after the announced start, expected 16QAM committed", what, last_rdata));
      cfg = cr_from_words(32'h0000_0001, (n == 0) ? reg_reset[R_SBPS] : 32'h0000_0015,
                          reg_reset[R_SPREAD]);
      launches = '{f + 3 * FW};
      expect_hold_result(what, f, f + 4 * FW, launches, slot, cfg, 1'b1, errors_before);
      settle_commits();
      frame_lock = 1'b0;
    end
    from_defaults();
  endtask

  // Commits after an announce word, with frame lock throughout unless the
  // case drops it. The last launch is at the announced start of F + 3 while
  // the hold lasts, and at the start of F + 2 once it has ended.
  //   0  no format pending, SBPS just before F + 2 and SPREAD just after it
  //   1  the format written in the last cycle before F + 3
  //   2  a two-cycle preset that ends in the announce cycle, MODE.FORMAT
  //      written in its last cycle and completed in the cycle after it
  //   3  frame lock lost for the cycle before F + 2, SBPS completed in it
  //   4  i_rst_n in the cycle before F + 2, SBPS completed in it
  //   5  as 4 with 16QAM pending from before F. SBPS goes alone at F + 2,
  //      and the format at F + 3 unless that marker is still in flight.
  task automatic t_announce_hold();
    localparam longint FW = longint'(FRAME_WORDS);
    longint f, a, launches[$];
    bit [6:0] slot;
    mrd_cr_cfg_t cfg;
    bit format_change;
    int errors_before;
    string names[6] = '{
        "announce with no format pending",
        "format written before the announced start",
        "preset over the announce",
        "frame lock lost after the announce",
        "i_rst_n after the announce",
        "i_rst_n after the announce with the format pending"
    };

    a = announce_offset();
    for (int k = 0; k < 6; k++) begin
      from_defaults();
      errors_before = errors;
      frame_lock = 1'b1;
      slot = random_sof_slot();
      if (k == 5) begin
        wr(12'h020, 32'h0000_0001);
        adc_sof           = 1'b1;
        adc_sof_slot      = slot;
        adc_sof_announced = 1'b0;
        @(negedge clk);
        adc_sof = 1'b0;
        settle_commits();
      end
      pl_log.delete();
      pl_on = 1'b1;
      f = cycle + 4;
      fork
        frames_with_announce(f, slot);
        case (k)
          0: begin
            to_cycle(f + 2 * FW - 2);
            wr(12'h024, 32'h0000_0015);
            to_cycle(f + 2 * FW + 1);
            wr(12'h028, 32'h0207_0135);
          end
          1: begin
            to_cycle(f + 3 * FW - 2);
            wr(12'h020, 32'h0000_0001);
          end
          2: begin
            to_cycle(f + a - 1);
            preset_n = 1'b0;
            @(negedge clk);
            fork
              wr(12'h020, 32'h0000_0001);
              begin
                @(negedge clk);
                preset_n = 1'b1;
              end
            join
          end
          default: begin
            to_cycle(f + 2 * FW - 2);
            fork
              wr(12'h024, 32'h0000_0015);
              begin
                @(negedge clk);
                if (k == 3) frame_lock = 1'b0;
                else rst_n = 1'b0;
                @(negedge clk);
                frame_lock = 1'b1;
                rst_n      = 1'b1;
              end
            join
          end
        endcase
      join
      format_change = k inside {1, 2};
      case (k)
        0: cfg = cr_from_words(reg_reset[R_MODE], 32'h0000_0015, 32'h0207_0135);
        1, 2: cfg = cr_from_words(32'h0000_0001, reg_reset[R_SBPS], reg_reset[R_SPREAD]);
        default: cfg = cr_from_words(reg_reset[R_MODE], 32'h0000_0015, reg_reset[R_SPREAD]);
      endcase
      if (k < 3) launches = '{f + 3 * FW};
      else launches = '{f + 2 * FW};
      if (k == 5 && FW > longint'(L_SPEC)) begin
        launches.push_back(f + 3 * FW);
        cfg.format    = FMT_16QAM;
        format_change = 1'b1;
      end
      expect_hold_result(names[k], f, f + 4 * FW, launches, slot, cfg, format_change,
                         errors_before);
      settle_commits();
      frame_lock = 1'b0;
    end
    from_defaults();
  endtask

  // Wait until no commit is in flight and nothing is waiting to commit
  task automatic settle_commits();
    int guard = 0;
    while ((cycle <= m_busy_until || m_written[R_MODE] || m_written[R_SBPS] ||
            m_written[R_SPREAD]) && guard < 4 * FRAME_WORDS + 4 * L_SPEC) begin
      @(negedge clk);
      guard++;
    end
    idle(2);
  endtask

  // Random legal or illegal word for a register
  function automatic bit [31:0] random_word(reg_e r);
    bit [31:0] w;
    w = $urandom;
    if (chance(75)) begin
      case (r)
        R_SBPS: begin
          w[2:0] = 3'($urandom_range(7, 4));
          w[5:4] = 2'($urandom_range(2));
        end
        R_SPREAD: begin
          w[3:0]  = 4'($urandom_range(9));
          w[6:4]  = 3'($urandom_range(4, 1));
          w[10:8] = 3'($urandom_range(4));
        end
        R_FEST: begin
          w[1:0]   = 2'($urandom_range(2));
          w[31:16] = 16'($urandom_range(65535, 32));
        end
        R_FE_CTRL: begin
          w[11:8]  = 4'($urandom_range(15, 4));
          w[15:12] = 4'($urandom_range(15, 4));
        end
        R_EVM_LEN: w[4:0] = 5'($urandom_range(20, 8));
        default:   ;
      endcase
    end
    return w;
  endfunction

  function automatic bit [11:0] random_addr(bit with_evm_len);
    int   pick;
    reg_e r;
    pick = $urandom_range(99);
    if (pick < 15) return 12'(('h400 + 4 * $urandom_range(TAP_WORDS - 1)) | $urandom_range(3));
    if (pick < 20) return 12'($urandom);
    do r = reg_e'($urandom_range(R_TAP - 1, 1)); while (r == R_EVM_LEN && !with_evm_len);
    return 12'(reg_addr[r] | $urandom_range(3));
  endfunction

  // Header and package agree with the document
  task automatic t_header();
    for (int r = 1; r < R_COUNT; r++) begin
      check(tb_hdr_addr(reg_name[r]) == 32'(reg_addr[r]), $sformatf(
            "mrd_regs.h address of %s is %h", reg_name[r], tb_hdr_addr(reg_name[r])));
    end
    foreach (reg_name[r]) begin
      if (r == R_NONE || r == R_TAP || r == R_ID || r == R_FE_DC_X || r == R_FE_DC_Y ||
          r == R_FE_IQ_X || r == R_FE_IQ_Y || r == R_IRQ_ENABLE)
        continue;
      check(tb_hdr_value(reg_name[r]) == reg_mask[r], $sformatf(
            "mrd_regs.h fields of %s are %h, expected %h",
            reg_name[r],
            tb_hdr_value(
                reg_name[r]
            ),
            reg_mask[r]
            ));
    end
    check(tb_hdr_value("IRQ_BITS") == 32'hFF, "mrd_regs.h interrupt bits");
    check(tb_hdr_value("ID_VALUE") == reg_reset[R_ID], "mrd_regs.h ID value");
    check(tb_hdr_value("TAP_LAST") == 32'h55C, "mrd_regs.h last tap");
    check(tb_hdr_value("TAP_COUNT") == 44, "mrd_regs.h tap count");
    check(tb_hdr_value("TAP_ONE") == 32'h4_0000, "mrd_regs.h tap one");
    check(tb_hdr_value("TAP_RE_3_7") == 32'h400 + 8 * (3 * 11 + 7), "mrd_regs.h tap address");
    check(tb_hdr_value("TAP_IM_3_7") == 32'h404 + 8 * (3 * 11 + 7), "mrd_regs.h tap address");
    check(tb_hdr_value("DEADZONE_0P1RAD") == 1043, "mrd_regs.h deadzone");
    check(
        ADDR_ID == 12'(reg_addr[R_ID]) && ADDR_STATUS == 12'(reg_addr[R_STATUS]) &&
              ADDR_SPREAD == 12'(reg_addr[R_SPREAD]) && ADDR_EVM_LEN == 12'(reg_addr[R_EVM_LEN]) &&
              ADDR_IRQ_ENABLE == 12'(reg_addr[R_IRQ_ENABLE]) && ADDR_TAP_LAST == 12'h55C,
        "mrd_reg_pkg addresses");
    check(lat_total(PARALLEL) == L_SPEC, "lat_total differs from the latency table");
  endtask

  task automatic t_reset_values();
    for (int r = 1; r < R_TAP; r++) rd(12'(reg_addr[r]));
    expect_read(12'h000, 32'h4D52_4443, "ID");
    expect_read(12'h004, reg_reset[R_BUILD], "BUILD");
    expect_read(12'h024, 32'h0000_0026, "SBPS reset");
    expect_read(12'h028, 32'h0413_0239, "SPREAD reset");
    expect_read(12'h040, 32'h0000_CC07, "FE_CTRL reset");
    expect_read(12'h050, 32'h0000_4000, "FE_IQ_X reset");
    expect_read(12'h017, 32'h0, "STATUS reset with address bits [1:0] set");
    expect_read(12'h400 + 8 * 5, 32'h0004_0000, "tap xx 5 spike");
    expect_read(12'h400 + 8 * 38, 32'h0004_0000, "tap yy 5 spike");
    expect_read(12'h404 + 8 * 38, 32'h0, "tap yy 5 imaginary");
  endtask

  task automatic t_config_rw();
    reg_e regs[$] = '{
        R_CTRL,
        R_MODE,
        R_SBPS,
        R_SPREAD,
        R_FEST,
        R_NCO_CTRL,
        R_NCO_FREQ,
        R_FE_CTRL,
        R_FE_SKEW,
        R_EQ_CTRL,
        R_TED_CTRL,
        R_EVM_LEN,
        R_IRQ_ENABLE
    };
    foreach (regs[i]) begin
      for (int n = 0; n < 24; n++) begin
        wr(12'(reg_addr[regs[i]]), random_word(regs[i]), (n < 8) ? 4'hF : 4'($urandom));
        if (chance(50)) idle(1);
        rd(12'(reg_addr[regs[i]]));
      end
      settle_commits();
    end
    // Named illegal values
    expect_error(1'b1, 12'h024, 32'h0000_0003, "SBPS.STAGES 3");
    expect_error(1'b1, 12'h024, 32'h0000_0034, "SBPS.WINDOW 3");
    expect_error(1'b1, 12'h028, 32'h0413_023A, "SPREAD.AVG_LOG2 10");
    expect_error(1'b1, 12'h028, 32'h0413_0209, "SPREAD.RING_L 0");
    expect_error(1'b1, 12'h028, 32'h0413_0539, "SPREAD.SECTIONS 5");
    expect_error(1'b1, 12'h030, 32'h0007_0000, "FEST.INTERVAL_US 7 at SIZE 0");
    expect_error(1'b1, 12'h030, 32'h001F_0002, "FEST.INTERVAL_US 31 at SIZE 2");
    expect_error(1'b1, 12'h030, 32'h0064_0003, "FEST.SIZE 3");
    expect_error(1'b1, 12'h040, 32'h0000_C307, "FE_CTRL.DC_SHIFT 3");
    expect_error(1'b1, 12'h08C, 32'h0000_0007, "EVM_LEN 7");
    expect_error(1'b1, 12'h08C, 32'h0000_0015, "EVM_LEN 21");
    // The merged word decides: a legal byte over an illegal neighbour
    wr(12'h030, 32'h0000_0000, 4'b0001);
    wr(12'h030, 32'h0008_0000, 4'b0100);
    wr(12'h030, 32'h0000_0002, 4'b0001);
    rd(12'h030);
    wr(12'h030, 32'h0020_0000, 4'b1100);
    wr(12'h030, 32'h0000_0002, 4'b0001);
    expect_read(12'h030, 32'h0020_0002, "FEST after strobed writes");
    wr(12'h08C, 32'h0000_0010);
  endtask

  task automatic t_errors();
    int unmapped[$] = '{
        'h008,
        'h00C,
        'h01C,
        'h02C,
        'h058,
        'h05C,
        'h064,
        'h074,
        'h09C,
        'h0A8,
        'h0FC,
        'h3FC,
        'h560,
        'h7FC,
        'h800,
        'hFFC
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, 12'(unmapped[i]), 0, $sformatf("read of unmapped 0x%03h", unmapped[i]));
      expect_error(1'b1, 12'(unmapped[i]) | 12'($urandom_range(3)), $urandom, "write unmapped");
    end
    for (int r = 1; r < R_TAP; r++) begin
      if (reg_kind[r] == K_STATUS) expect_error(1'b1, 12'(reg_addr[r]), $urandom, reg_name[r]);
    end
    expect_read(12'h018, 32'h0, "ACTION reads zero");
  endtask

  task automatic t_taps();
    for (int n = 0; n < 300; n++) begin
      bit [11:0] addr;
      addr = 12'('h400 + 4 * $urandom_range(TAP_WORDS - 1));
      case ($urandom_range(
          3
      ))
        0: wr(addr, $urandom, 4'hF);
        1: wr(addr, $urandom, 4'($urandom));
        default: rd(addr);
      endcase
    end
    wr(12'h400, 32'hFFF8_0001);
    expect_read(12'h400, 32'hFFF8_0001, "negative tap sign-extended");
    wr(12'h400, 32'h0000_0012, 4'b0001);
    expect_read(12'h400, 32'hFFF8_0012, "tap low byte written alone");
    check(last_waits == 1, $sformatf("tap read took %0d wait states", last_waits));
    wr(12'h55C, 32'h0007_FFFF);
    check(last_waits == 1, $sformatf("tap write took %0d wait states", last_waits));
    expect_read(12'h55C, 32'h0007_FFFF, "last tap");
    rd(12'h014);
    check(last_waits == 0, $sformatf("register read took %0d wait states", last_waits));
    wr(12'h018, 32'h0000_0004);
    idle(3);
  endtask

  // Write IRQ_STATUS or ACTION while events arrive in the completing cycle
  task automatic collide(bit [11:0] addr, bit [31:0] data, bit [4:0] inc);
    fork
      wr(addr, data);
      begin
        @(negedge clk);
        slip_x = 1'b1;
        slip_y = 1'b1;
        loss   = 1'b1;
        perr_x = inc;
        perr_y = 5'd31;
        @(negedge clk);
        slip_x = 1'b0;
        slip_y = 1'b0;
        loss   = 1'b0;
        perr_x = '0;
        perr_y = '0;
      end
    join
  endtask

  task automatic t_irq_counters();
    wr(12'h010, 32'h0);
    wr(12'h018, 32'h2);
    wr(12'h0A4, 32'h0000_00FF);
    slip_x = 1'b1;
    idle(1);
    slip_x = 1'b0;
    idle(2);
    rd(12'h0A0);
    check(irq, "o_irq after SLIP_X with all events enabled");
    collide(12'h0A0, 32'hFF, 5'd3);
    expect_read(12'h0A0, 32'h0000_000C, "IRQ_STATUS event against its clear");
    wr(12'h0A0, 32'h0000_000E, 4'b0010);
    rd(12'h0A0);
    wr(12'h0A0, 32'h0000_000E);
    rd(12'h0A0);
    check(!irq, "o_irq after clearing");
    collide(12'h018, 32'h2, 5'd7);
    expect_read(12'h090, 32'h0001_0001, "SLIPS after clear with an increment");
    expect_read(12'h094, 32'h001F_0007, "PILOT_ERR after clear with an increment");
    expect_read(12'h098, 32'h0000_0000, "LOL_COUNT ignores a loss of frame without CTRL.ACQUIRE");
    // Saturation
    slip_x = 1'b1;
    slip_y = 1'b1;
    loss   = 1'b1;
    perr_x = 5'd31;
    perr_y = 5'd17;
    idle(int'(x_max(R_SLIPS) > y_max(R_SLIPS) ? x_max(R_SLIPS) : y_max(R_SLIPS)) + 5);
    expect_read(12'h090, reg_mask[R_SLIPS], "SLIPS saturated");
    expect_read(12'h094, reg_mask[R_PILOT_ERR], "PILOT_ERR saturated");
    rd(12'h098);
    check(last_rdata == 32'h0000_0000, "LOL_COUNT counts no loss of frame without CTRL.ACQUIRE");
    slip_x = 1'b0;
    slip_y = 1'b0;
    loss   = 1'b0;
    perr_x = '0;
    perr_y = '0;
    wr(12'h018, 32'h2, 4'b0001);
    expect_read(12'h090, 32'h0, "SLIPS after COUNTER_CLEAR");
    expect_read(12'h094, 32'h0, "PILOT_ERR after COUNTER_CLEAR");
    wr(12'h0A0, 32'hFF);
    wr(12'h0A4, 32'h0);
  endtask

  task automatic t_monitors();
    bg_monitors = 1'b1;
    for (int n = 0; n < 400; n++) begin
      rd(12'(reg_addr[reg_e'($urandom_range(R_IRQ_ENABLE, R_ID))]));
    end
    bg_monitors = 1'b0;
    frame_lock  = 1'b0;
    idle(2);
    // EVM windows of 2^8 symbols
    wr(12'h08C, 32'd8);
    for (int n = 0; n < 20; n++) begin
      err_valid = 1'b1;
      err_count = 8'(PARALLEL);
      err_x     = 32'($urandom_range(5000));
      err_y     = 32'($urandom_range(5000));
      idle(1);
    end
    err_valid = 1'b0;
    idle(4);
    rd(12'h084);
    rd(12'h088);
    // Saturated mean
    for (int n = 0; n < 3; n++) begin
      err_valid = 1'b1;
      err_count = 8'd100;
      err_x     = 32'hFFFF_FFFF;
      err_y     = 32'h0000_1000;
      idle(1);
    end
    err_valid = 1'b0;
    idle(4);
    expect_read(12'h084, reg_mask[R_EVM_X], "EVM_X saturated");
    rd(12'h088);
    // Longest window with a saturated sum
    wr(12'h08C, 32'd20);
    err_valid = 1'b1;
    err_count = 8'd255;
    err_x     = 32'hFFFF_FFFF;
    err_y     = 32'h0000_0100;
    idle(4200);
    err_valid = 1'b0;
    idle(4);
    expect_read(12'h084, reg_mask[R_EVM_X], "EVM_X with a saturated window sum");
    expect_read(12'h088, 32'(((((1 << 20) + 254) / 255) * 256) >> 20),
                "EVM_Y of the longest window");
    wr(12'h08C, 32'd16);
    // Spread of the newest block
    for (int n = 0; n < 50; n++) begin
      spread_blk = 2'($urandom);
      theta_x    = $urandom;
      theta_y    = $urandom;
      idle(1);
      spread_blk = '0;
      rd(12'h080);
    end
  endtask

  task automatic t_rst_domain();
    wr(12'h010, 32'h1);
    fork
      begin
        rst_n = 1'b0;
        idle(30);
        rst_n = 1'b1;
      end
      begin
        repeat (8) begin
          rd(random_addr(1'b0));
          wr(random_addr(1'b0), $urandom, 4'($urandom));
        end
      end
    join
    // Setup in the first cycle after i_rst_n is released
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    reached[C_FIRST_AFTER_RST]++;
    rd(12'h090);
    check(!last_err, "read in the first cycle after i_rst_n");
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    rd(12'h40C);
    check(!last_err, "tap read in the first cycle after i_rst_n");
    // i_rst_n during the setup phase only
    fork
      rd(12'h090);
      begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(last_err, "status read with i_rst_n in its setup phase");
    // i_rst_n in the setup or the first access cycle of tap accesses
    for (int n = 0; n < 6; n++) begin
      fork
        apb(n < 4, 12'h420, 32'h000A_5A5A, (n % 2 == 0) ? 4'b0011 : 4'hF);
        begin
          if (n >= 2) @(negedge clk);
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      check(last_err, $sformatf("tap access %0d with i_rst_n during it", n));
      rd(12'h420);
    end
    // i_rst_n in the completion cycle of tap writes, or in the merge read
    for (int n = 0; n < 3; n++) begin
      fork
        wr(12'h420, 32'h0005_A5A5, (n == 0) ? 4'hF : 4'b0011);
        begin
          repeat ((n == 2) ? 3 : 2) @(negedge clk);
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      check(last_err && last_waits == ((n == 0) ? 1 : 2), $sformatf(
            "tap write %0d with i_rst_n at its end: PSLVERR %0b after %0d waits",
            n,
            last_err,
            last_waits
            ));
      rd(12'h420);
    end
    idle(2);
  endtask

  task automatic t_preset();
    wr(12'h070, 32'h00AB_CD01);
    wr(12'h0A4, 32'h0000_0040);
    // A transfer started during i_preset_n waits for its end
    preset_n = 1'b0;
    fork
      rd(12'h070);
      begin
        idle(5);
        preset_n = 1'b1;
      end
    join
    check(!last_err && last_rdata == 32'h00C6_0000 && last_waits == 4, $sformatf(
          "TED_CTRL read through i_preset_n: %h after %0d waits", last_rdata, last_waits));
    // One reset cycle under a pending read of a written register
    wr(12'h070, 32'h00AB_CD01);
    fork
      rd(12'h070);
      begin
        preset_n = 1'b0;
        idle(1);
        preset_n = 1'b1;
      end
    join
    reached[C_PRESET_PULSE_READ]++;
    check(last_rdata == 32'h00C6_0000, $sformatf("read over a one-cycle reset: %h", last_rdata));
    wr(12'h070, 32'h00AB_CD01);
    fork
      rd(12'h070);
      begin
        @(negedge clk);
        preset_n = 1'b0;
        @(negedge clk);
        preset_n = 1'b1;
      end
    join
    check(last_rdata == 32'h00C6_0000 && last_waits == 1, $sformatf(
          "read with a reset in its access phase: %h", last_rdata));
    // The merged word of a write waiting through a reset is checked against
    // the reset values (FEST.SIZE back to 2 needs 32 us)
    for (int n = 0; n < 2; n++) begin
      wr(12'h030, 32'h0064_0000);
      fork
        wr(12'h030, (n == 0) ? 32'h000A_0000 : 32'h0028_0000, 4'b1100);
        begin
          preset_n = 1'b0;
          idle(1);
          preset_n = 1'b1;
        end
      join
      check(last_err == (n == 0), $sformatf("FEST interval written through a reset: %0b", last_err
            ));
      rd(12'h030);
    end
    // Setup in the first cycle after i_preset_n is released
    wr(12'h038, 32'h12_3456);
    preset_n = 1'b0;
    idle(3);
    preset_n = 1'b1;
    reached[C_FIRST_AFTER_PRESET]++;
    expect_read(12'h038, 32'h0, "NCO_FREQ in the first cycle after i_preset_n");
    // Taps and writes through the reset
    fork
      wr(12'h410, 32'h0001_2345, 4'b0011);
      begin
        preset_n = 1'b0;
        idle(2);
        preset_n = 1'b1;
      end
    join
    preset_n = 1'b0;
    fork
      begin
        wr(12'h090, 32'h1);
        wr(12'h414, 32'h1);
      end
      begin
        idle(1);
        preset_n = 1'b1;
      end
    join
    rd(12'h410);
    // Tap-window transfers set up in the first cycle of a preset: a read, a
    // write, and a write with a byte strobe clear
    for (int n = 0; n < 3; n++) begin
      longint setup_at;
      setup_at = cycle + 1;
      fork
        apb(n != 0, 12'h41C, 32'h000A_5A5A, (n == 2) ? 4'b0101 : 4'hF);
        begin
          preset_n = 1'b0;
          repeat (n + 1) @(negedge clk);
          preset_n = 1'b1;
        end
      join
      check(!last_err && last_done == setup_at + longint'(n) + ((n == 2) ? 4 : 3), $sformatf(
            "tap transfer %0d through a preset of %0d cycles from %0d: done at %0d err %0b",
            n,
            n + 1,
            setup_at,
            last_done,
            last_err
            ));
    end
    rd(12'h41C);
    // A preset from the completion cycle of a tap transfer, or from the merge
    // read of a partial write, makes the transfer start over
    for (int n = 0; n < 4; n++) begin
      fork
        apb(n != 0, 12'h41C, 32'h0003_3C3C + n, (n >= 2) ? 4'b0101 : 4'hF);
        begin
          repeat ((n == 3) ? 3 : 2) @(negedge clk);
          preset_n = 1'b0;
          @(negedge clk);
          preset_n = 1'b1;
        end
      join
      check(!last_err && last_waits == ((n < 2) ? 4 : n + 3), $sformatf(
            "tap transfer %0d with i_preset_n at its end: PSLVERR %0b after %0d waits",
            n,
            last_err,
            last_waits
            ));
      rd(12'h41C);
    end
    // i_rst_n only in the last cycle of i_preset_n under pending transfers
    for (int n = 0; n < 2; n++) begin
      preset_n = 1'b0;
      fork
        apb(n == 1, (n == 1) ? 12'h418 : 12'h090, 32'h1234_5678);
        begin
          idle(2);
          rst_n = 1'b0;
          @(negedge clk);
          rst_n    = 1'b1;
          preset_n = 1'b1;
        end
      join
      check(last_err, $sformatf("access %0d with i_rst_n at the end of i_preset_n", n));
    end
    rd(12'h418);
    idle(2);
  endtask

  task automatic t_commit_unlocked();
    frame_lock = 1'b0;
    wr(12'h0A4, 32'h0000_00C0);
    wr(12'h024, 32'h0000_0015);
    wr(12'h028, 32'h0020_0111);
    rd(12'h014);
    idle(L_SPEC + 4);
    rd(12'h014);
    rd(12'h0A0);
    check(irq, "COMMIT_DONE raises o_irq");
    wr(12'h0A0, 32'hFF);
    // Writes while a commit is in flight
    wr(12'h024, 32'h0000_0007);
    idle(5);
    wr(12'h028, 32'h0010_0243);
    wr(12'h020, 32'h0000_0010);
    idle(L_SPEC + 10);
    reached[C_COMMIT_AFTER_FLIGHT]++;
    rd(12'h014);
    // Format without frame lock, with STATUS read in the launch cycle
    for (int n = 0; n < 2; n++) begin
      settle_commits();
      wr(12'h020, 32'h0000_0010 | 32'(n));
      rd(12'h014);
      check(last_rdata[8:6] == {n[0], 2'b01}, $sformatf(
            "STATUS in the launch cycle of format %0d: %h", n, last_rdata));
      idle(L_SPEC + 4);
      rd(12'h014);
      rd(12'h0A0);
      wr(12'h0A0, 32'hFF);
    end
    settle_commits();
  endtask

  task automatic t_commit_locked();
    frame_lock = 1'b1;
    sof_period = FRAME_WORDS;
    sof_count  = 0;
    sof_slot   = $urandom_range(PARALLEL - 1);
    sof_run    = 1'b1;
    idle(3);
    wr(12'h024, 32'h0000_0026);
    idle(FRAME_WORDS + 2);
    rd(12'h014);
    wr(12'h028, 32'h0413_0239);
    idle(3);
    wr(12'h024, 32'h0000_0016);
    idle(2 * FRAME_WORDS + 2 * L_SPEC);
    // Format to QPSK, held until an announced boundary
    wr(12'h020, 32'h0000_0000);
    idle(3 * FRAME_WORDS + L_SPEC);
    rd(12'h014);
    check(last_rdata[7], "FORMAT_PENDING while waiting for the announce word");
    // Another register commits on its own
    wr(12'h028, 32'h0413_0349);
    idle(FRAME_WORDS + L_SPEC + 2);
    rd(12'h014);
    sof_announce_next = 1'b1;
    idle(FRAME_WORDS + 2);
    rd(12'h014);
    check(!last_rdata[7] && !last_rdata[8], "format committed at the announced boundary");
    idle(L_SPEC + 2);
    rd(12'h0A0);
    wr(12'h0A0, 32'hFF);
    // Format and another register on one boundary
    settle_commits();
    idle(FRAME_WORDS - sof_count + 2);
    wr(12'h020, 32'h0000_0011);
    wr(12'h024, 32'h0000_0027);
    sof_announce_next = 1'b1;
    idle(FRAME_WORDS + L_SPEC + 4);
    rd(12'h014);
    settle_commits();
    // Forced format change
    wr(12'h010, 32'h0000_0002);
    wr(12'h020, 32'h0000_0000);
    idle(FRAME_WORDS + 4);
    rd(12'h014);
    check(!last_rdata[7], "forced format committed at the next boundary");
    wr(12'h010, 32'h0000_0000);
    settle_commits();
    sof_run = 1'b0;
    // Shadow writes that complete in the launch cycle wait for the next commit
    for (int n = 0; n < 3; n++) begin
      wr(12'h024, 32'h0000_0005 + 32'(n));
      fork
        wr(12'h020 + 12'(4 * n), (n == 2) ? 32'h0412_0239 : 32'h0000_0010 * 32'(n) + 32'h26);
        begin
          @(negedge clk);
          adc_sof      = 1'b1;
          adc_sof_slot = 7'($urandom_range(PARALLEL - 1));
          @(negedge clk);
          adc_sof = 1'b0;
        end
      join
      idle(L_SPEC + 2);
      adc_sof = 1'b1;
      @(negedge clk);
      adc_sof = 1'b0;
      idle(L_SPEC + 2);
    end
    // A frame start in the first cycle of i_preset_n launches the waiting
    // commit, and the defaults follow in the next cycle
    for (int n = 0; n < 2; n++) begin
      if (n == 0) wr(12'h024, 32'h0000_0016);
      else wr(12'h020, 32'h0000_0011);
      idle(2);
      adc_sof           = 1'b1;
      adc_sof_slot      = 7'($urandom_range(PARALLEL - 1));
      adc_sof_announced = (n == 1);
      preset_n          = 1'b0;
      @(negedge clk);
      adc_sof           = 1'b0;
      adc_sof_announced = 1'b0;
      idle(2);
      preset_n = 1'b1;
      expect_read(12'h024, 32'h0000_0026, "SBPS after a commit in the first preset cycle");
      idle(L_SPEC + 2);
    end
    frame_lock = 1'b0;
    idle(2);
  endtask

  // Frame starts at the ADC input between an announce found in frame F and
  // the start of frame F + 3. The announce leaves mrd_pilot one word after
  // pilot 15 of F, and the start of F + 1 reaches the ADC input lat_to_pilot
  // words before its first symbol reaches the pilot input.
  function automatic int starts_before_announced();
    int announce_word = int'(((WORD_LEN - 1) * BLOCK_LEN) / PARALLEL) + 2;
    int next_start = FRAME_WORDS - int'(lat_to_pilot(PARALLEL));
    return (next_start > announce_word) ? 2 : 1;
  endfunction

  task automatic wait_frame_count(int count);
    while (sof_count != count) @(negedge clk);
  endtask

  // SBPS and SPREAD written around an announce, just before a frame start
  // that comes ahead of the announced one
  task automatic t_commit_deferred();
    int                 held;
    bit                 format;
    bit          [31:0] sbps_value;
    bit          [31:0] spread_value;
    mrd_cr_cfg_t        held_cfg;
    held       = starts_before_announced();
    frame_lock = 1'b1;
    sof_period = FRAME_WORDS;
    sof_count  = 0;
    sof_slot   = $urandom_range(PARALLEL - 1);
    sof_run    = 1'b1;
    settle_commits();
    rd(12'h014);
    format = !last_rdata[8];
    wr(12'h020, 32'(format));
    settle_commits();
    held_cfg     = cr_cfg;
    sbps_value   = (held_cfg.stages == 3'd5) ? 32'h0000_0016 : 32'h0000_0025;
    spread_value = (held_cfg.avg_log2 == 4'd4) ? 32'h0207_0135 : 32'h0207_0134;
    rd(12'h014);
    check(last_rdata[7] && !last_rdata[6], $sformatf(
          "format pending and nothing in flight before the announce: STATUS %h", last_rdata));

    wait_frame_count(FRAME_WORDS - 14);
    wr(12'h024, sbps_value);
    announce = 1'b1;
    @(negedge clk);
    announce = 1'b0;
    wr(12'h028, spread_value);
    check(sof_count > FRAME_WORDS - 14, "SPREAD written before the frame start");

    // Held at every start before the announced one
    for (int n = 0; n < held; n++) begin
      wait_frame_count(4);
      rd(12'h014);
      check(last_rdata[7] && !last_rdata[6], $sformatf(
            "commit held at frame start %0d of %0d before the announced one: STATUS %h",
            n + 1,
            held,
            last_rdata
            ));
      check(cr_cfg == held_cfg, $sformatf("SBPS and SPREAD held back: o_cr_cfg %h", cr_cfg));
    end
    sof_announce_next = 1'b1;

    // All of them together with the format
    wait_frame_count(4);
    rd(12'h014);
    check(!last_rdata[7] && last_rdata[8] == format && last_rdata[6], $sformatf(
          "format committed at the announced start: STATUS %h", last_rdata));
    check(
        cr_cfg.format == mrd_format_e'(format) && cr_cfg.stages == sbps_value[2:0] &&
              cr_cfg.window == sbps_value[5:4] && cr_cfg.avg_log2 == spread_value[3:0] &&
              cr_cfg.ring_l == spread_value[6:4] && cr_cfg.sections == spread_value[10:8] &&
              cr_cfg.deadzone == spread_value[28:16],
        $sformatf("format, SBPS and SPREAD in one commit: o_cr_cfg %h", cr_cfg));
    settle_commits();
    sof_run    = 1'b0;
    frame_lock = 1'b0;
    idle(2);
  endtask


  // Frame starts and commit changes, counted at rising edges
  int mon_edge;
  int mon_sofs;
  int mon_announced_edge;
  int mon_format_edge;
  int mon_spread_edge;
  int mon_spread_write_edge;
  int mon_announce_edge;
  int mon_last_sof_edge;
  int mon_base_edge;
  mrd_cr_cfg_t mon_cfg_prev;

  initial begin
    mon_edge = 0;
    mon_sofs = 0;
    forever begin
      @(posedge clk);
      mon_edge++;
      if (adc_sof && frame_lock) begin
        mon_sofs++;
        mon_last_sof_edge = mon_edge;
      end
      if (adc_sof && adc_sof_announced && frame_lock) mon_announced_edge = mon_edge;
      if (announce && frame_lock) mon_announce_edge = mon_edge;
      if (cr_cfg.format != mon_cfg_prev.format) mon_format_edge = mon_edge;
      if (cr_cfg.avg_log2 != mon_cfg_prev.avg_log2) mon_spread_edge = mon_edge;
      if (psel && penable && pready && pwrite && paddr[11:2] == 10'h00A)
        mon_spread_write_edge = mon_edge;
      mon_cfg_prev = cr_cfg;
    end
  end

  // SPREAD written at every position of the three frames before an announced
  // start, with the announce found when mrd_pilot finds it (one cycle before
  // the start of F + 2 at 128). The format must commit at the announced start
  // every time, and SPREAD no later than that when its write landed first.
  task automatic t_commit_sweep();
    int announce_at;
    int offsets[$];
    int base_sofs;
    int first_after;
    bit format;
    bit [3:0] avg_log2;
    announce_at = int'(((WORD_LEN - 1) * BLOCK_LEN) / PARALLEL) + 2 + int'(lat_to_pilot(PARALLEL));
    for (int w = -2; w < 3 * FRAME_WORDS + 4; w++) begin
      if (FRAME_WORDS <= 64 || w % 16 == 0 || (w + 3) % FRAME_WORDS < 6 ||
          (w > announce_at - 4 && w < announce_at + 2))
        offsets.push_back(w);
    end
    frame_lock = 1'b1;
    sof_period = FRAME_WORDS;
    sof_count  = 0;
    sof_slot   = $urandom_range(PARALLEL - 1);
    sof_run    = 1'b1;
    foreach (offsets[n]) begin
      settle_commits();
      rd(12'h014);
      format = !last_rdata[8];
      wr(12'h020, 32'(format));
      settle_commits();
      avg_log2 = (cr_cfg.avg_log2 == 4'd3) ? 4'd4 : 4'd3;
      mon_format_edge = 0;
      mon_spread_edge = 0;
      mon_announced_edge = 0;
      mon_announce_edge = 0;
      mon_spread_write_edge = 0;

      // Frame F starts here
      wait_frame_count(FRAME_WORDS - 3);
      wait_frame_count(0);
      idle(1);
      base_sofs = mon_sofs;
      mon_base_edge = mon_last_sof_edge;
      fork
        begin
          idle(announce_at - 1);
          announce = 1'b1;
          @(negedge clk);
          announce = 1'b0;
          while (mon_sofs < base_sofs + 2) @(negedge clk);
          sof_announce_next = 1'b1;
        end
        begin
          if (offsets[n] > 1) idle(offsets[n] - 1);
          wr(12'h028, {16'h0207, 8'h01, 4'h3, avg_log2});
        end
      join
      while (mon_sofs < base_sofs + 5) @(negedge clk);
      idle(L_SPEC + 2);

      // The first start after the flight of the format commit
      first_after = mon_announced_edge + FRAME_WORDS * ((L_SPEC + FRAME_WORDS) / FRAME_WORDS);
      check(mon_announced_edge == mon_base_edge + 3 * FRAME_WORDS, $sformatf(
            "announced start at edge %0d, expected the start of F + 3 at %0d",
            mon_announced_edge,
            mon_base_edge + 3 * FRAME_WORDS
            ));
      check(mon_announced_edge != 0 && mon_format_edge == mon_announced_edge, $sformatf(
            "SPREAD at %0d: format committed at edge %0d, announced start at %0d",
            offsets[n],
            mon_format_edge,
            mon_announced_edge
            ));
      if (mon_spread_write_edge >= mon_announce_edge && mon_spread_write_edge < mon_announced_edge)
        check(mon_spread_edge == mon_announced_edge, $sformatf(
              "SPREAD written at edge %0d after the announce at %0d committed at %0d, expected the announced start at %0d",
              mon_spread_write_edge,
              mon_announce_edge,
              mon_spread_edge,
              mon_announced_edge
              ));
      else if (mon_spread_write_edge < mon_announced_edge)
        check(mon_spread_edge != 0 && mon_spread_edge <= mon_announced_edge, $sformatf(
              "SPREAD written at edge %0d committed at %0d, after the announced start at %0d",
              mon_spread_write_edge,
              mon_spread_edge,
              mon_announced_edge
              ));
      else
        check(mon_spread_edge == first_after, $sformatf(
              "SPREAD written at edge %0d committed at %0d, expected %0d",
              mon_spread_write_edge,
              mon_spread_edge,
              first_after
              ));
      if (mon_spread_write_edge < mon_announced_edge && mon_spread_edge == mon_announced_edge)
        reached[C_SWEEP_TOGETHER]++;
      if (mon_spread_write_edge >= mon_announced_edge) reached[C_SWEEP_AFTER]++;
    end
    settle_commits();
    sof_run    = 1'b0;
    frame_lock = 1'b0;
    idle(2);
  endtask

  // Sequencer directed tests. Numbers are those of the sequencer document.
  logic [3:0] seq_state_now;
  assign seq_state_now = dut.seq_state;

  bit seq_trace;
  initial seq_trace = $test$plusargs("SEQ_TRACE");
  always @(posedge clk) begin
    if (seq_trace && (dut.u_seq.state_nxt != dut.u_seq.state_r || dut.loss))
      $display(
          "cycle %0d: state %0d -> %0d loss %0b lol %0d",
          cycle,
          dut.u_seq.state_r,
          dut.u_seq.state_nxt,
          dut.loss,
          dut.u_mon.lol_r
      );
  end

  task automatic seq_setup(bit qam, bit freeze, bit nco_manual, int avg_log2);
    wr(12'h010, 32'h0);
    quiet_inputs();
    idle(2);
    wr(12'h020, 32'(qam));
    wr(12'h028, 32'h0413_0230 | 32'(avg_log2));
    wr(12'h060, 32'h0000_FA00 | 32'(freeze));
    wr(12'h034, 32'(nco_manual));
    wr(12'h030, 32'h0064_0012);
    settle_commits();
    wr(12'h018, 32'h2);
    wr(12'h0A0, 32'hFF);
  endtask

  // Cycles until the state is reached, at a falling edge
  task automatic wait_state(int st, int limit, string what, output int waited);
    waited = 0;
    while (seq_state_now != 4'(st) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(seq_state_now == 4'(st), $sformatf(
          "%s: state %0d after %0d cycles, expected %0d", what, seq_state_now, waited, st));
  endtask

  // Cycles spent in the state from now on
  task automatic time_state(int st, int limit, output int spent);
    spent = 0;
    while (seq_state_now == 4'(st) && spent < limit) begin
      @(negedge clk);
      spent++;
    end
  endtask

  task automatic expect_lol(int value, string what);
    idle(2);
    rd(12'h098);
    check(!last_err && last_rdata == 32'(value), $sformatf(
          "%s: LOL_COUNT %0d, expected %0d", what, last_rdata, value));
  endtask

  task automatic expect_seq_state(int st, string what);
    rd(12'h014);
    check(last_rdata[15:12] == 4'(st), $sformatf(
          "%s: STATUS.SEQ_STATE %0d, expected %0d", what, last_rdata[15:12], st));
  endtask

  task automatic pulse(ref logic sig);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  // Into TRACK with every wait skipped (frozen taps, manual NCO, frame lock)
  task automatic seq_to_track(string what);
    int waited;
    frame_lock = 1'b1;
    wr(12'h010, 32'h1);
    wait_state(S_TRACK, 64 + 2 * spread_cycles(0) + 4096, what, waited);
  endtask

  task automatic t_seq_walk();
    int waited, spent, release_cycle, lock_cycle, mark;
    seq_setup(1'b1, 1'b0, 1'b0, 4);

    // Settle counted from the release of i_rst_n
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    release_cycle = int'(cycle) + 1;
    wr(12'h010, 32'h1);
    wait_state(S_RESTART, 8, "start", waited);
    check(restart && eq_cfg.mode == 2'd0 && ted_freeze, "RESTART pulses o_restart and freezes");
    @(negedge clk);
    check(seq_state_now == 4'(S_SETTLE), "RESTART lasts one cycle");
    check(ted_mode == 2'd1 && ted_freeze && eq_cfg.mode == 2'd0 && !fest_cfg[2],
          "SETTLE holds the taps and freezes the timing loop");
    wait_state(S_CMA, 5000, "settle", waited);
    check(int'(cycle) + 1 - release_cycle == 4097, $sformatf(
          "CMA entered %0d cycles after the release, expected 4097", int'(cycle) + 1 - release_cycle
          ));

    // CMA and RDE times, periodic estimates held off
    check(eq_cfg.mode == 2'd1 && ted_mode == 2'd1 && !ted_freeze && !fest_cfg[2], "CMA drives");
    time_state(S_CMA, 70000, spent);
    check(spent == 65536, $sformatf("CMA lasted %0d cycles", spent));
    check(seq_state_now == 4'(S_RDE) && eq_cfg.mode == 2'd2, "RDE after CMA in 16QAM");
    time_state(S_RDE, 20000, spent);
    check(spent == 16384, $sformatf("RDE lasted %0d cycles", spent));

    // FREQ: request, a discard and a new request, then an accepted estimate
    check(seq_state_now == 4'(S_FREQ) && fest_req && eq_cfg.mode == 2'd2, "FREQ requests");
    idle(100);
    pulse(fest_floor_event);
    check(fest_req, "request again after a discarded estimate");
    idle(50);
    pulse(fest_valid);
    check(seq_state_now == 4'(S_SPREAD) && fest_cfg[2], "SPREAD after the estimate");

    // SPREAD: 2^4 blocks, counted again from an estimate
    idle(3);
    pulse(fest_valid);
    time_state(S_SPREAD, 5000, spent);
    check(spent == spread_cycles(4), $sformatf(
          "SPREAD lasted %0d cycles after the new estimate, expected %0d", spent, spread_cycles(4)
          ));
    check(seq_state_now == 4'(S_FRAME), "FRAME after SPREAD");
    expect_seq_state(S_FRAME, "STATUS in FRAME");

    // Format commits in FRAME: the blind mode follows one cycle after o_cr_cfg
    for (int n = 0; n < 2; n++) begin
      bit qam_new;
      bit [1:0] old_mode, new_mode;
      qam_new  = (n == 1);
      old_mode = qam_new ? 2'd1 : 2'd2;
      new_mode = qam_new ? 2'd2 : 2'd1;
      wr(12'h020, 32'(qam_new));
      spent = 0;
      while (cr_cfg.format != mrd_format_e'(qam_new) && spent < 8) begin
        @(negedge clk);
        spent++;
      end
      check(commit && cr_cfg.format == mrd_format_e'(qam_new), "format committed in FRAME");
      check(eq_cfg.mode == old_mode && ted_mode == old_mode, $sformatf(
            "blind mode %0d and %0d in the launch cycle, expected %0d",
            eq_cfg.mode,
            ted_mode,
            old_mode
            ));
      @(negedge clk);
      check(eq_cfg.mode == new_mode && ted_mode == new_mode, $sformatf(
            "blind mode %0d and %0d after the launch cycle, expected %0d",
            eq_cfg.mode,
            ted_mode,
            new_mode
            ));
      settle_commits();
    end
    check(seq_state_now == 4'(S_FRAME), "FRAME kept over the format commits");

    // Swap, then a shift, each followed by ROWS and a restart
    framed_x = 1'b1;
    framed_y = 1'b1;
    swap     = 1'b1;
    @(negedge clk);
    swap = 1'b0;
    check(seq_state_now == 4'(S_ROWS) && swap_req && !shift_req, "swap request in ROWS");
    framed_x = 1'b0;
    framed_y = 1'b0;
    spent = 0;
    mark = 0;
    while (seq_state_now == 4'(S_ROWS) && spent < 600) begin
      if (cr_restart) mark = spent;
      check(!restart, "no loop restart in ROWS");
      @(negedge clk);
      spent++;
    end
    check(spent == 512 && mark == 511, $sformatf(
          "ROWS lasted %0d cycles with the restart in cycle %0d", spent, mark));
    wait_state(S_FRAME, 5000, "back to FRAME", waited);
    framed_x  = 1'b1;
    framed_y  = 1'b1;
    xy_offset = -8'sd3;
    @(negedge clk);
    check(seq_state_now == 4'(S_ROWS) && shift_req && $signed(shift_offset) == -3,
          "shift request of -3 in ROWS");
    xy_offset = 8'd0;
    framed_x  = 1'b0;
    framed_y  = 1'b0;
    wait_state(S_FRAME, 5000, "FRAME after the shift", waited);
    idle(7);

    // Frame lock: TRACK, LOCK and its event
    frame_lock = 1'b1;
    @(negedge clk);
    lock_cycle = int'(cycle);
    check(seq_state_now == 4'(S_TRACK) && eq_cfg.mode == 2'd3 && ted_mode == 2'd3, "TRACK");
    rd(12'h014);
    check(last_rdata[0] && last_rdata[15:12] == 4'(S_TRACK), "STATUS.LOCK in TRACK");
    rd(12'h0A0);
    check(last_rdata[0] && !last_rdata[1], "LOCK event without LOSS_OF_LOCK");

    // Joint cost: measured in TRACK, rotated, committed through the gate
    sof_period = FRAME_WORDS;
    sof_count  = 0;
    sof_slot   = $urandom_range(PARALLEL - 1);
    sof_run    = 1'b1;
    wr(12'h020, 32'h11);
    idle(100);
    xy_phase = 16'sd900;
    pulse(xy_phase_valid);
    check(seq_state_now == 4'(S_TRACK), "a measurement inside 4,096 cycles of TRACK is ignored");
    idle(4096);
    check(!cr_cfg.joint_pol, "joint cost stays off in TRACK");
    xy_phase = 16'sd1000;
    pulse(xy_phase_valid);
    check(seq_state_now == 4'(S_ROTATE) && rot_req && $signed(rot_angle) == 1000,
          "rotation by the measured phase");
    time_state(S_ROTATE, 1000, spent);
    check(spent == 512 && seq_state_now == 4'(S_JOINT), $sformatf("ROTATE lasted %0d", spent));
    idle(FRAME_WORDS + L_SPEC + 4);
    check(cr_cfg.joint_pol, "joint cost committed in JOINT");

    // Fallback after two consecutive offsets over 2,048
    xy_phase = 16'sd5000;
    pulse(xy_phase_valid);
    idle(4100);
    xy_phase = -16'sd3000;
    pulse(xy_phase_valid);
    xy_phase = 16'sd100;
    pulse(xy_phase_valid);
    xy_phase = 16'sd2049;
    pulse(xy_phase_valid);
    check(seq_state_now == 4'(S_JOINT), "JOINT kept after a single offset over the limit");
    xy_phase = -16'sd2049;
    pulse(xy_phase_valid);
    check(seq_state_now == 4'(S_TRACK), "fallback to TRACK after two offsets over the limit");
    idle(FRAME_WORDS + L_SPEC + 4);
    check(!cr_cfg.joint_pol, "joint cost withdrawn after the fallback");
    rd(12'h020);
    check(last_rdata == 32'h11, "MODE reads what was written");
    expect_lol(0, "no loss in the walk");
    check(int'(cycle) > lock_cycle, "TB: lock cycle");
    sof_run = 1'b0;
    wr(12'h010, 32'h0);
    frame_lock = 1'b0;
    idle(2);
  endtask

  task automatic t_seq_failures();
    int waited, spent, lol;
    seq_setup(1'b0, 1'b1, 1'b0, 0);
    lol = 0;

    // No estimate: FREQ times out 16,384 cycles after the request
    wr(12'h010, 32'h1);
    wait_state(S_FREQ, 64, "FREQ with frozen taps", waited);
    time_state(S_FREQ, 20000, spent);
    check(spent == 16384 && seq_state_now == 4'(S_RESTART), $sformatf(
          "FREQ time-out after %0d cycles", spent));
    lol++;
    idle(2);
    expect_lol(lol, "estimator time-out");
    rd(12'h0A0);
    check(last_rdata[1], "LOSS_OF_LOCK on the estimator time-out");

    // Three discarded estimates, the last in the time-out cycle of the second request
    wait_state(S_FREQ, 64, "FREQ again", waited);
    idle(10);
    pulse(fest_floor_event);
    idle(16382);
    check(seq_state_now == 4'(S_FREQ), "FREQ waits 16,384 cycles from the second request");
    pulse(fest_floor_event);
    check(seq_state_now == 4'(S_FREQ) && fest_req, "a discard in the last cycle requests again");
    idle(5);
    pulse(fest_floor_event);
    check(seq_state_now == 4'(S_RESTART), "third discard restarts");
    lol++;
    expect_lol(lol, "three discards");

    // Frame not found within 32 frames
    wr(12'h034, 32'h1);
    wait_state(S_FRAME, 64, "FRAME", waited);
    time_state(S_FRAME, 40 * FRAME_WORDS, spent);
    check(spent == 32 * FRAME_WORDS && seq_state_now == 4'(S_RESTART), $sformatf(
          "FRAME time-out after %0d cycles", spent));
    lol++;

    // An offset beyond the tap span
    framed_x  = 1'b1;
    framed_y  = 1'b1;
    xy_offset = 8'sd6;
    wait_state(S_FRAME, 64, "FRAME with an offset of 6", waited);
    @(negedge clk);
    check(seq_state_now == 4'(S_RESTART) && !shift_req, "an offset of 6 restarts");
    lol++;
    expect_lol(lol, "FRAME failures");

    // Slot differences across the block end. Y 8 late with X in slot 60
    // gives -56 from mrd_pilot, which reads 8 and restarts. SAME_POL holds
    // FRAME while STATUS is read.
    same_pol  = 1'b1;
    xy_offset = -8'sd56;
    wait_state(S_FRAME, 64, "FRAME with a raw offset of -56", waited);
    rd(12'h014);
    check(last_rdata[15:12] == 4'(S_FRAME) && $signed(last_rdata[23:16]) == 8, $sformatf(
          "STATUS %h for a raw offset of -56", last_rdata));
    same_pol = 1'b0;
    @(negedge clk);
    check(seq_state_now == 4'(S_RESTART) && !shift_req, "a raw offset of -56 restarts");
    lol++;

    // Three row requests, then a restart for the fourth. In the first, Y 2
    // late with X in slot 63 gives -62 from mrd_pilot, a shift of 2.
    xy_offset = -8'sd62;
    wait_state(S_ROWS, 700, "ROWS with a raw offset of -62", waited);
    check(shift_req && $signed(shift_offset) == 2, $sformatf(
          "a raw offset of -62 shifts by %0d", $signed(shift_offset)));
    expect_lol(lol, "raw offset of -56");
    time_state(S_ROWS, 600, spent);
    xy_offset = 8'sd2;
    for (int n = 1; n < 3; n++) begin
      wait_state(S_ROWS, 700, $sformatf("row request %0d", n + 1), waited);
      check(shift_req && $signed(shift_offset) == 2, "shift of 2");
      time_state(S_ROWS, 600, spent);
    end
    wait_state(S_FRAME, 700, "FRAME after three requests", waited);
    @(negedge clk);
    check(seq_state_now == 4'(S_RESTART), "the fourth row request restarts");
    lol++;
    // A shift due in the cycle in which i_preset_n clears ACQUIRE is not
    // requested, and the offset of the last request holds
    same_pol  = 1'b1;
    xy_offset = 8'sd3;
    wait_state(S_FRAME, 8192, "FRAME after the row limit", waited);
    same_pol = 1'b0;
    preset_n = 1'b0;
    @(negedge clk);
    preset_n = 1'b1;
    check(seq_state_now == 4'(S_IDLE) && !shift_req && $signed(shift_offset) == 2, $sformatf(
          "offset %0d after a shift cut by i_preset_n", $signed(shift_offset)));
    framed_x  = 1'b0;
    framed_y  = 1'b0;
    xy_offset = 8'd0;
    wr(12'h010, 32'h0);
    expect_lol(lol, "row limit");
    idle(2);
  endtask

  task automatic t_seq_losses();
    int lol;
    seq_setup(1'b0, 1'b1, 1'b1, 0);
    lol = 0;

    seq_to_track("loss of frame");
    pulse(loss);
    check(seq_state_now == 4'(S_RESTART), "mrd_pilot loss of frame restarts");
    lol++;
    seq_to_track("frame lock lost");
    frame_lock = 1'b0;
    @(negedge clk);
    frame_lock = 1'b1;
    check(seq_state_now == 4'(S_RESTART), "frame lock lost restarts");
    lol++;
    seq_to_track("gap");
    adc_valid = 1'b0;
    pol_guard = 1'b1;
    @(negedge clk);
    adc_valid = 1'b1;
    pol_guard = 1'b0;
    check(seq_state_now == 4'(S_RESTART), "gap and guard restart");
    lol++;
    expect_lol(lol, "two causes in one cycle count once");
    seq_to_track("guard");
    pulse(pol_guard);
    check(seq_state_now == 4'(S_RESTART), "polarization guard restarts");
    lol++;
    rd(12'h0A0);
    check(last_rdata[1] && last_rdata[4], "LOSS_OF_LOCK and POL_GUARD events");

    // Pilot errors: 16 in a window are allowed, 17 are not
    seq_to_track("pilot errors");
    idle(FRAME_WORDS - 1);
    perr_x = 5'd16;
    @(negedge clk);
    @(negedge clk);
    perr_x = 5'd0;
    check(seq_state_now == 4'(S_TRACK), "16 errors in each of two windows keep lock");
    perr_y = 5'd16;
    @(negedge clk);
    check(seq_state_now == 4'(S_TRACK), "16 errors of Y keep lock");
    perr_y = 5'd1;
    @(negedge clk);
    perr_y = 5'd0;
    check(seq_state_now == 4'(S_RESTART), "17 errors of Y in one window restart");
    lol++;
    seq_to_track("pilot errors of X");
    perr_x = 5'd9;
    @(negedge clk);
    perr_x = 5'd8;
    @(negedge clk);
    perr_x = 5'd0;
    check(seq_state_now == 4'(S_RESTART), "17 errors of X in one window restart");
    lol++;
    expect_lol(lol, "losses");

    // ACTION.RESTART alone is not counted, with a loss in its cycle it is
    seq_to_track("action");
    wr(12'h018, 32'h1);
    check(seq_state_now == 4'(S_RESTART) && restart && cr_restart,
          "ACTION.RESTART restarts the sequence");
    @(negedge clk);
    check(!restart && !cr_restart, "one restart pulse");
    seq_to_track("action with a loss");
    fork
      wr(12'h018, 32'h1);
      begin
        @(negedge clk);
        adc_valid = 1'b0;
        @(negedge clk);
        adc_valid = 1'b1;
      end
    join
    lol++;
    expect_lol(lol, "ACTION.RESTART with a gap in its cycle");
    wr(12'h010, 32'h0);
    frame_lock = 1'b0;
    idle(2);
  endtask

  task automatic t_seq_acquire();
    int waited;
    seq_setup(1'b0, 1'b0, 1'b1, 0);
    wr(12'h010, 32'h1);
    wait_state(S_CMA, 64, "CMA", waited);
    idle(100);
    wr(12'h010, 32'h0);
    @(negedge clk);
    check(seq_state_now == 4'(S_IDLE) && !restart && eq_cfg.mode == 2'd0 && ted_mode == 2'd0,
          "ACQUIRE cleared in CMA: IDLE at once, no restart, modes back to EQ_CTRL");
    idle(5);
    wr(12'h010, 32'h1);
    @(negedge clk);
    check(seq_state_now == 4'(S_RESTART) && restart, "ACQUIRE set again: RESTART");

    // Cleared in JOINT: the gate opens, lock goes, nothing is counted
    wr(12'h060, 32'h0000_FA01);
    wr(12'h020, 32'h10);
    sof_period = FRAME_WORDS;
    sof_count  = 0;
    sof_run    = 1'b1;
    seq_to_track("JOINT");
    idle(4096);
    xy_phase = -16'sd32768;
    pulse(xy_phase_valid);
    check(rot_req && rot_angle == -16'sd32768, "rotation of a half turn");
    wait_state(S_JOINT, 600, "JOINT", waited);
    wr(12'h020, 32'h00);
    @(negedge clk);
    check(seq_state_now == 4'(S_TRACK), "JOINT_POL cleared in JOINT: TRACK");
    wr(12'h020, 32'h10);
    idle(4100);
    pulse(xy_phase_valid);
    wait_state(S_ROTATE, 4, "ROTATE", waited);
    wr(12'h020, 32'h00);
    @(negedge clk);
    check(seq_state_now == 4'(S_TRACK), "JOINT_POL cleared in ROTATE: TRACK");
    wr(12'h020, 32'h10);
    idle(4100);
    pulse(xy_phase_valid);
    wait_state(S_JOINT, 600, "JOINT again", waited);
    idle(FRAME_WORDS + L_SPEC + 4);
    wr(12'h010, 32'h0);
    @(negedge clk);
    check(seq_state_now == 4'(S_IDLE) && !restart, "ACQUIRE cleared in JOINT");
    idle(FRAME_WORDS + L_SPEC + 4);
    check(cr_cfg.joint_pol, "joint cost follows MODE.JOINT_POL in IDLE");
    rd(12'h014);
    check(!last_rdata[0] && last_rdata[1], "LOCK clear and frame lock kept");
    expect_lol(0, "ACQUIRE cleared");
    sof_run = 1'b0;
    wr(12'h020, 32'h00);
    settle_commits();
    frame_lock = 1'b0;
    idle(2);
  endtask

  task automatic t_seq_overrides();
    int waited, spent;
    seq_setup(1'b0, 1'b0, 1'b1, 0);
    wr(12'h060, 32'h0000_FA30);
    wr(12'h010, 32'h1);
    wait_state(S_SETTLE, 8, "SETTLE", waited);
    check(eq_cfg.mode == 2'd3 && ted_mode == 2'd3 && ted_freeze, "MODE 3 over SETTLE");
    wait_state(S_CMA, 5000, "CMA", waited);
    wr(12'h060, 32'h0000_FA20);
    check(eq_cfg.mode == 2'd2 && ted_mode == 2'd2 && !ted_freeze, "MODE 2 over CMA");
    wr(12'h060, 32'h0000_FA01);
    time_state(S_CMA, 4, spent);
    check(spent == 1 && seq_state_now == 4'(S_FREQ),
          "FREEZE ends CMA in the cycle after it is set");
    time_state(S_FREQ, 4, spent);
    check(spent == 1 && seq_state_now == 4'(S_SPREAD) && !fest_req,
          "NCO_CTRL.MANUAL ends FREQ after one cycle with no request");
    wr(12'h010, 32'h0);
    wr(12'h060, 32'h0000_FA00);
    idle(2);

    // AVG_LOG2 cut from 9 to 4 once SPREAD has counted past the new length,
    // committed at once without frame lock: FRAME follows the commit
    seq_setup(1'b0, 1'b1, 1'b1, 9);
    wr(12'h010, 32'h1);
    wait_state(S_SPREAD, 5000, "SPREAD at AVG_LOG2 9", waited);
    idle(spread_cycles(9) / 2);
    wr(12'h028, 32'h0413_0234);
    time_state(S_SPREAD, spread_cycles(9), spent);
    check(seq_state_now == 4'(S_FRAME) && spent < 4 * L_SPEC, $sformatf(
          "SPREAD left %0d cycles after AVG_LOG2 was cut to 4", spent));
    wr(12'h010, 32'h0);
    wr(12'h060, 32'h0000_FA00);
    settle_commits();
  endtask

  task automatic t_seq_resets();
    int waited, release_cycle;
    seq_setup(1'b0, 1'b0, 1'b1, 0);
    wr(12'h010, 32'h1);
    wait_state(S_CMA, 5000, "CMA before i_rst_n", waited);
    reached[C_SEQ_RST_MID]++;
    rst_n = 1'b0;
    idle(3);
    check(seq_state_now == 4'(S_IDLE) && !restart, "IDLE during i_rst_n");
    rst_n = 1'b1;
    release_cycle = int'(cycle) + 1;
    check(seq_state_now == 4'(S_IDLE), "IDLE in the cycle of the release");
    @(negedge clk);
    check(seq_state_now == 4'(S_RESTART), "RESTART in the first cycle after the release");
    wait_state(S_CMA, 5000, "settle after i_rst_n", waited);
    check(int'(cycle) + 1 - release_cycle == 4097, "SETTLE counts from the release");

    // i_preset_n clears ACQUIRE: IDLE from the next cycle
    frame_lock = 1'b1;
    wr(12'h060, 32'h0000_FA01);
    wait_state(S_TRACK, 64, "TRACK before i_preset_n", waited);
    reached[C_SEQ_PRESET_MID]++;
    preset_n = 1'b0;
    @(negedge clk);
    check(seq_state_now == 4'(S_IDLE), "IDLE after the first cycle of i_preset_n");
    idle(2);
    preset_n = 1'b1;
    preset_model();
    expect_read(12'h010, 32'h0, "CTRL after i_preset_n");
    expect_lol(0, "i_preset_n counts no loss");
    frame_lock = 1'b0;
    idle(2);
  endtask

  // LOL_COUNT saturates: an offset of 7 fails FRAME on every pass
  task automatic t_seq_saturate();
    seq_setup(1'b0, 1'b1, 1'b1, 0);
    framed_x  = 1'b1;
    framed_y  = 1'b1;
    xy_offset = 8'sd7;
    wr(12'h010, 32'h1);
    while (m_lol != reg_mask[R_LOL_COUNT]) @(negedge clk);
    idle(40);
    expect_lol(int'(reg_mask[R_LOL_COUNT]), "LOL_COUNT saturates");
    wr(12'h010, 32'h0);
    quiet_inputs();
    wr(12'h018, 32'h2);
    expect_lol(0, "LOL_COUNT after COUNTER_CLEAR");
    wr(12'h0A0, 32'hFF);
  endtask

  task automatic t_random(int cycles);
    longint stop;
    bit evm_segment;
    bit [11:0] addr;
    stop        = cycle + longint'(cycles);
    bg_monitors = 1'b1;
    bg_events   = 1'b1;
    sof_random  = 1'b1;
    while (cycle < stop) begin
      if (chance(2)) begin
        evm_segment = !evm_segment;
        bg_evm      = evm_segment;
        err_valid   = 1'b0;
        idle(4);
      end
      case ($urandom_range(
          99
      )) inside
        [0 : 1]: begin
          rst_n = 1'b0;
          idle($urandom_range(3, 1));
          rst_n = 1'b1;
        end
        [2 : 3]: begin
          fork
            rd(random_addr(1'b0));
            begin
              preset_n = 1'b0;
              idle($urandom_range(3, 1));
              preset_n = 1'b1;
            end
          join
        end
        [4 : 20]:  idle($urandom_range(6));
        [21 : 30]: begin
          addr = 12'h020 + 12'(4 * $urandom_range(2));
          wr(addr, random_word(decode(addr)), chance(80) ? 4'hF : 4'($urandom));
        end
        [31 : 33]: wr(12'h010, 32'($urandom_range(3)));
        default: begin
          addr = random_addr(!evm_segment);
          if (chance(50)) rd(addr);
          else wr(addr, random_word(decode(addr)), chance(70) ? 4'hF : 4'($urandom));
        end
      endcase
    end
    bg_monitors = 1'b0;
    bg_events   = 1'b0;
    bg_evm      = 1'b0;
    sof_random  = 1'b0;
    quiet_inputs();
    idle(4);
  endtask

  // Tap window against the acquisition restart. Expected values follow the
  // interface document: a write lands at the edge that ends its completion
  // cycle, a read returns the tap of the cycle before its completion, and a
  // restart in mode 0 puts the spike in at the end of its cycle, behind a
  // write that completes in it.
  longint tap_restart_at;
  longint tap_frame_at;
  bit     tap_in_frame;

  initial begin
    tap_restart_at = -1;
    tap_frame_at   = -1;
    tap_in_frame   = 1'b0;
    forever begin
      @(negedge clk);
      #3;
      if (restart) tap_restart_at = cycle;
      if (seq_state_now == 4'(S_FRAME) && !tap_in_frame) tap_frame_at = cycle;
      tap_in_frame = seq_state_now == 4'(S_FRAME);
    end
  end

  function automatic bit [31:0] tap_word(bit [19:0] value);
    return {{12{value[19]}}, value};
  endfunction

  // Tap in cycle x, with the old value, a write completing in cycle c and a
  // restart in cycle r
  function automatic bit [19:0] tap_at(longint x, longint c, longint r, bit [19:0] old,
                                       bit [19:0] written, bit [19:0] reset);
    if (c < r) return (x <= c) ? old : (x <= r) ? written : reset;
    return (x <= r) ? old : (x <= c) ? reset : written;
  endfunction

  task automatic t_tap_order();
    longint timeout, acquired, restart_at, done, first_done, offset;
    bit [31:0] first_read;
    int waited, word;
    bit partial;
    bit [3:0] strobes;
    bit [11:0] addr;
    bit [19:0] old, data, mask, base, written, reset, first_tap, last_tap;

    timeout = 32 * longint'(FRAME_WORDS);
    seq_setup(1'b0, 1'b1, 1'b1, 0);
    idle(4);

    // Input 1: a tap write that follows CTRL.ACQUIRE lands after the restart
    wr(12'h498, 32'h0001_2345);
    tap_restart_at = -1;
    wr(12'h010, 32'h1);
    acquired = last_done;
    wr(12'h498, 32'h000E_EEEE);
    check(tap_restart_at == acquired + 2 && last_done == acquired + 3, $sformatf(
          "CTRL done in %0d, restart in %0d, tap write done in %0d",
          acquired,
          tap_restart_at,
          last_done
          ));
    expect_read(12'h498, 32'hFFFE_EEEE, "tap written across the restart it follows");

    // Input 2: FRAME time-outs, one write completing in R - 6 to R + 6 each
    for (longint n = 0; n < 26; n++) begin
      partial = n >= 13;
      offset  = n % 13 - 6;
      strobes = partial ? 4'(1 + n % 6) : 4'hF;
      word    = (n % 2 == 0) ? 2 * 5 : 20 + int'(n);
      addr    = 12'h400 + 12'(4 * word);
      reset   = spike(word);
      do begin
        old  = 20'($urandom);
        data = 20'($urandom);
      end while (old == reset || data == reset || data == old);

      waited = 0;
      while (tap_frame_at <= tap_restart_at && waited < 8192 + 256) begin
        @(negedge clk);
        waited++;
      end
      check(tap_frame_at > tap_restart_at, $sformatf("write %0d: FRAME not reached", n));
      restart_at = tap_frame_at + timeout;
      to_cycle(restart_at - 16);
      wr(addr, 32'(old));
      to_cycle(restart_at + offset - (partial ? 3 : 2));
      wr(addr, {12'($urandom), data}, strobes);
      done = last_done;
      rd(addr);
      first_read = last_rdata;
      first_done = last_done;
      to_cycle(restart_at + 12);
      rd(addr);
      check(tap_restart_at == restart_at && done == restart_at + offset, $sformatf(
            "write %0d: restart in %0d, expected %0d, write done in %0d",
            n,
            tap_restart_at,
            restart_at,
            done
            ));

      mask    = 20'(strobe_mask(strobes));
      base    = (done - 1 <= restart_at) ? old : reset;
      written = (base & ~mask) | (data & mask);
      first_tap = tap_at(first_done - 1, done, restart_at, old, written, reset);
      last_tap = tap_at(restart_at + 20, done, restart_at, old, written, reset);
      check(first_read == tap_word(first_tap) && last_rdata == tap_word(last_tap), $sformatf(
            "%s write %0d with strobes %b done in R %0d: read %h in R %0d and %h later",
            partial ? "partial" : "full",
            n,
            strobes,
            offset,
            first_read,
            first_done - restart_at,
            last_rdata
            ));
    end
    wr(12'h010, 32'h0);
    idle(4);

    // Wait states, and completion after a preset ending in cycle q. Byte 3
    // holds no tap bits, so its strobe alone makes no merge.
    for (int n = 0; n < 4; n++) begin
      longint last_preset;
      strobes = (n == 2) ? 4'b0111 : (n == 3) ? 4'b1011 : 4'hF;
      apb(n != 0, 12'h424, 32'h000C_3C3C + 32'(n), strobes);
      check(last_waits == ((n == 3) ? 2 : 1), $sformatf(
            "tap transfer %0d with strobes %b: %0d wait states", n, strobes, last_waits));
      preset_n = 1'b0;
      fork
        apb(n != 0, 12'h424, 32'h0003_3333 + 32'(n), strobes);
        begin
          idle(2);
          last_preset = cycle;
          preset_n    = 1'b1;
        end
      join
      check(!last_err && last_done == last_preset + ((n == 3) ? 4 : 3), $sformatf(
            "tap transfer %0d with strobes %b done in q + %0d", n, strobes, last_done - last_preset
            ));
    end
    rd(12'h424);
  endtask

  // Every case in turn, then the cover points
  task automatic t_all();
    cover_e case_name;
    $display("tb_mrd_ctl: header at cycle %0d", cycle);
    t_header();
    $display("tb_mrd_ctl: reset_values at cycle %0d", cycle);
    t_reset_values();
    $display("tb_mrd_ctl: config_rw at cycle %0d", cycle);
    t_config_rw();
    $display("tb_mrd_ctl: errors at cycle %0d", cycle);
    t_errors();
    $display("tb_mrd_ctl: taps at cycle %0d", cycle);
    t_taps();
    $display("tb_mrd_ctl: irq_counters at cycle %0d", cycle);
    t_irq_counters();
    $display("tb_mrd_ctl: monitors at cycle %0d", cycle);
    t_monitors();
    $display("tb_mrd_ctl: rst_domain at cycle %0d", cycle);
    t_rst_domain();
    $display("tb_mrd_ctl: preset at cycle %0d", cycle);
    t_preset();
    $display("tb_mrd_ctl: commit_unlocked at cycle %0d", cycle);
    t_commit_unlocked();
    $display("tb_mrd_ctl: commit_locked at cycle %0d", cycle);
    t_commit_locked();
    $display("tb_mrd_ctl: commit_deferred at cycle %0d", cycle);
    t_commit_deferred();
    $display("tb_mrd_ctl: commit_sweep at cycle %0d", cycle);
    t_commit_sweep();
    $display("tb_mrd_ctl: commit_preset at cycle %0d", cycle);
    t_commit_preset();
    $display("tb_mrd_ctl: commit_resets at cycle %0d", cycle);
    t_commit_resets();
    $display("tb_mrd_ctl: commit_seq_preset at cycle %0d", cycle);
    t_commit_seq_preset();
    $display("tb_mrd_ctl: format_late at cycle %0d", cycle);
    t_format_late();
    $display("tb_mrd_ctl: announce_hold at cycle %0d", cycle);
    t_announce_hold();
    $display("tb_mrd_ctl: seq_walk at cycle %0d", cycle);
    t_seq_walk();
    $display("tb_mrd_ctl: seq_failures at cycle %0d", cycle);
    t_seq_failures();
    $display("tb_mrd_ctl: seq_losses at cycle %0d", cycle);
    t_seq_losses();
    $display("tb_mrd_ctl: seq_acquire at cycle %0d", cycle);
    t_seq_acquire();
    $display("tb_mrd_ctl: seq_overrides at cycle %0d", cycle);
    t_seq_overrides();
    $display("tb_mrd_ctl: seq_resets at cycle %0d", cycle);
    t_seq_resets();
    $display("tb_mrd_ctl: seq_saturate at cycle %0d", cycle);
    t_seq_saturate();
    $display("tb_mrd_ctl: random at cycle %0d", cycle);
    t_random(RANDOM_CYCLES);

    for (int c = 0; c < C_COUNT; c++) begin
      case_name = cover_e'(c);
      if (reached[c] == 0 && !(c == C_RESID_NEWER && BLOCKS == 1))
        fail($sformatf("case never reached: %s", case_name.name()));
    end
  endtask

  // Main sequence
  initial begin
    int    seed;
    string only;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mrd_ctl: PARALLEL %0d, seed %0d", PARALLEL, seed);

    rst_n             = 1'b0;
    preset_n          = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    sof_announce_next = 1'b0;
    sof_period        = FRAME_WORDS;
    sof_count         = 0;
    sof_slot          = 0;
    adc_sof_slot      = '0;
    quiet_inputs();
    m_busy_until = -1;
    m_removed_until = -1;
    m_announced = 1'b0;
    m_hold_preset = 1'b0;
    preset_model();
    rst_model();
    m_tap_prev = m_tap;
    seq_reset();
    @(negedge clk);
    idle(4);
    rst_n    = 1'b1;
    preset_n = 1'b1;
    idle(2);

    // One directed case alone, without the cover points of the full run
    if ($value$plusargs("CASE=%s", only)) begin
      $display("tb_mrd_ctl: case %s alone, cover points not checked", only);
      case (only)
        "commit_resets": t_commit_resets();
        "commit_seq_preset": t_commit_seq_preset();
        "format_late": t_format_late();
        "announce_hold": t_announce_hold();
        "tap_order": t_tap_order();
        default: fail($sformatf("unknown case %s", only));
      endcase
    end else begin
      t_all();
    end
    $display("tb_mrd_ctl: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
