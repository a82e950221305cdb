// Register decode, field layouts and helpers of mrd_ctl
package mrd_ctl_pkg;
  import mrd_reg_pkg::*;

  // Decoded register of an APB transfer
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_ACTION,
    REG_MODE,
    REG_SBPS,
    REG_SPREAD,
    REG_FEST,
    REG_NCO_CTRL,
    REG_NCO_FREQ,
    REG_FREQ_EST,
    REG_FE_CTRL,
    REG_FE_SKEW,
    REG_FE_DC_X,
    REG_FE_DC_Y,
    REG_FE_IQ_X,
    REG_FE_IQ_Y,
    REG_EQ_CTRL,
    REG_TED_CTRL,
    REG_RESID_FREQ,
    REG_EVM_X,
    REG_EVM_Y,
    REG_EVM_LEN,
    REG_SLIPS,
    REG_PILOT_ERR,
    REG_LOL_COUNT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_TAP
  } mrd_ctl_reg_e;

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned TAP_WINDOW_ADDR_W = 7;
  localparam int unsigned EVM_W = 24;
  localparam int unsigned COUNT_W = 16;

  // Direct registers without a port type of their own
  typedef struct packed {
    logic force_format;
    logic acquire;
  } mrd_ctl_ctrl_t;

  typedef struct packed {
    logic [15:0] interval_us;
    logic        enable;
    logic [1:0]  size;
  } mrd_ctl_fest_t;

  typedef struct packed {
    logic [3:0] ki_shift;
    logic [3:0] kp_shift;
    logic [7:0] pi_code;
    logic       manual;
  } mrd_ctl_ted_t;

  localparam int unsigned FEST_CFG_W = $bits(mrd_ctl_fest_t);

  localparam mrd_ctl_ctrl_t CTRL_DEFAULT = '{force_format: 1'b0, acquire: 1'b0};
  localparam mrd_ctl_fest_t FEST_DEFAULT = '{interval_us: 16'd100, enable: 1'b0, size: 2'd2};
  localparam mrd_ctl_ted_t TED_DEFAULT = '{
      ki_shift: 4'd12,
      kp_shift: 4'd6,
      pi_code: 8'd0,
      manual: 1'b0
  };
  localparam logic [4:0] EVM_LOG2_DEFAULT = 5'd16;
  localparam logic [4:0] EVM_LOG2_MIN = 5'd8;
  localparam logic [4:0] EVM_LOG2_MAX = 5'd20;
  localparam logic [3:0] FE_SHIFT_MIN = 4'd4;
  localparam logic [15:0] FEST_INTERVAL_MIN = 16'd8;

  // Sequencer states, as read in STATUS.SEQ_STATE
  typedef enum logic [3:0] {
    SEQ_IDLE    = 4'd0,
    SEQ_RESTART = 4'd1,
    SEQ_SETTLE  = 4'd2,
    SEQ_CMA     = 4'd3,
    SEQ_RDE     = 4'd4,
    SEQ_FREQ    = 4'd5,
    SEQ_SPREAD  = 4'd6,
    SEQ_FRAME   = 4'd7,
    SEQ_ROWS    = 4'd8,
    SEQ_TRACK   = 4'd9,
    SEQ_ROTATE  = 4'd10,
    SEQ_JOINT   = 4'd11
  } mrd_seq_state_e;

  // Equalizer and timing-loop modes of EQ_CTRL.MODE
  localparam logic [1:0] EQ_MODE_HOLD = 2'd0;
  localparam logic [1:0] EQ_MODE_CMA = 2'd1;
  localparam logic [1:0] EQ_MODE_RDE = 2'd2;
  localparam logic [1:0] EQ_MODE_DD = 2'd3;

  // Sequencer times in cycles, limits and thresholds
  localparam int unsigned SEQ_TIMER_W = 16;
  localparam int unsigned SEQ_SETTLE_CYCLES = 4096;
  localparam int unsigned SEQ_CMA_CYCLES = 65536;
  localparam int unsigned SEQ_RDE_CYCLES = 16384;
  localparam int unsigned SEQ_FEST_TIMEOUT = 16384;
  localparam int unsigned SEQ_FEST_DISCARDS = 3;
  localparam int unsigned SEQ_FRAME_TIMEOUT_FRAMES = 32;
  localparam int unsigned SEQ_ROWS_CYCLES = 512;
  localparam int unsigned SEQ_ROW_REQUESTS = 3;
  localparam logic signed [7:0] SEQ_SHIFT_MAX = 8'sd5;
  localparam int unsigned SEQ_XY_SETTLE = 4096;
  localparam int unsigned SEQ_ROTATE_CYCLES = 512;
  localparam int unsigned SEQ_XY_LIMIT = 2048;
  localparam int unsigned SEQ_PILOT_ERR_LIMIT = 16;

  // Address decode on the word address
  function automatic mrd_ctl_reg_e reg_decode(logic [APB_ADDR_W-3:0] word);
    logic [APB_ADDR_W-1:0] addr;
    addr = {word, 2'b00};
    if (addr >= ADDR_TAP_BASE && addr <= ADDR_TAP_LAST) return REG_TAP;
    case (addr)
      ADDR_ID: return REG_ID;
      ADDR_BUILD: return REG_BUILD;
      ADDR_CTRL: return REG_CTRL;
      ADDR_STATUS: return REG_STATUS;
      ADDR_ACTION: return REG_ACTION;
      ADDR_MODE: return REG_MODE;
      ADDR_SBPS: return REG_SBPS;
      ADDR_SPREAD: return REG_SPREAD;
      ADDR_FEST: return REG_FEST;
      ADDR_NCO_CTRL: return REG_NCO_CTRL;
      ADDR_NCO_FREQ: return REG_NCO_FREQ;
      ADDR_FREQ_EST: return REG_FREQ_EST;
      ADDR_FE_CTRL: return REG_FE_CTRL;
      ADDR_FE_SKEW: return REG_FE_SKEW;
      ADDR_FE_DC_X: return REG_FE_DC_X;
      ADDR_FE_DC_Y: return REG_FE_DC_Y;
      ADDR_FE_IQ_X: return REG_FE_IQ_X;
      ADDR_FE_IQ_Y: return REG_FE_IQ_Y;
      ADDR_EQ_CTRL: return REG_EQ_CTRL;
      ADDR_TED_CTRL: return REG_TED_CTRL;
      ADDR_RESID_FREQ: return REG_RESID_FREQ;
      ADDR_EVM_X: return REG_EVM_X;
      ADDR_EVM_Y: return REG_EVM_Y;
      ADDR_EVM_LEN: return REG_EVM_LEN;
      ADDR_SLIPS: return REG_SLIPS;
      ADDR_PILOT_ERR: return REG_PILOT_ERR;
      ADDR_LOL_COUNT: return REG_LOL_COUNT;
      ADDR_IRQ_STATUS: return REG_IRQ_STATUS;
      ADDR_IRQ_ENABLE: return REG_IRQ_ENABLE;
      default: return REG_NONE;
    endcase
  endfunction

  // Status registers refuse writes
  function automatic logic reg_read_only(mrd_ctl_reg_e sel);
    case (sel)
      REG_ID, REG_BUILD, REG_STATUS, REG_FREQ_EST, REG_FE_DC_X, REG_FE_DC_Y, REG_FE_IQ_X,
      REG_FE_IQ_Y, REG_RESID_FREQ, REG_EVM_X, REG_EVM_Y, REG_SLIPS, REG_PILOT_ERR,
      REG_LOL_COUNT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Status, interrupt-status, action and tap registers live in the i_rst_n domain
  function automatic logic reg_rst_domain(mrd_ctl_reg_e sel);
    case (sel)
      REG_ID, REG_BUILD, REG_STATUS, REG_ACTION, REG_FREQ_EST, REG_FE_DC_X, REG_FE_DC_Y,
      REG_FE_IQ_X, REG_FE_IQ_Y, REG_RESID_FREQ, REG_EVM_X, REG_EVM_Y, REG_SLIPS,
      REG_PILOT_ERR, REG_LOL_COUNT, REG_IRQ_STATUS, REG_TAP:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Byte strobe merge
  function automatic logic [WORD_W-1:0] strobe_mask(logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] mask;
    for (int b = 0; b < STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [WORD_W-1:0] strobe_merge(
      logic [WORD_W-1:0] old, logic [WORD_W-1:0] wdata, logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] mask;
    mask = strobe_mask(strb);
    return (old & ~mask) | (wdata & mask);
  endfunction

endpackage
