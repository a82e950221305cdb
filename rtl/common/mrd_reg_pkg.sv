// Mardin-CR register map and register field types
package mrd_reg_pkg;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Register addresses
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_STATUS = 12'h014;
  localparam logic [11:0] ADDR_ACTION = 12'h018;
  localparam logic [11:0] ADDR_MODE = 12'h020;
  localparam logic [11:0] ADDR_SBPS = 12'h024;
  localparam logic [11:0] ADDR_SPREAD = 12'h028;
  localparam logic [11:0] ADDR_FEST = 12'h030;
  localparam logic [11:0] ADDR_NCO_CTRL = 12'h034;
  localparam logic [11:0] ADDR_NCO_FREQ = 12'h038;
  localparam logic [11:0] ADDR_FREQ_EST = 12'h03C;
  localparam logic [11:0] ADDR_FE_CTRL = 12'h040;
  localparam logic [11:0] ADDR_FE_SKEW = 12'h044;
  localparam logic [11:0] ADDR_FE_DC_X = 12'h048;
  localparam logic [11:0] ADDR_FE_DC_Y = 12'h04C;
  localparam logic [11:0] ADDR_FE_IQ_X = 12'h050;
  localparam logic [11:0] ADDR_FE_IQ_Y = 12'h054;
  localparam logic [11:0] ADDR_EQ_CTRL = 12'h060;
  localparam logic [11:0] ADDR_TED_CTRL = 12'h070;
  localparam logic [11:0] ADDR_RESID_FREQ = 12'h080;
  localparam logic [11:0] ADDR_EVM_X = 12'h084;
  localparam logic [11:0] ADDR_EVM_Y = 12'h088;
  localparam logic [11:0] ADDR_EVM_LEN = 12'h08C;
  localparam logic [11:0] ADDR_SLIPS = 12'h090;
  localparam logic [11:0] ADDR_PILOT_ERR = 12'h094;
  localparam logic [11:0] ADDR_LOL_COUNT = 12'h098;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] ADDR_TAP_BASE = 12'h400;
  localparam logic [11:0] ADDR_TAP_LAST = 12'h55C;

  localparam logic [31:0] ID_VALUE = 32'h4D52_4443;

  // Interrupt events
  localparam int unsigned IRQ_LOCK = 0;
  localparam int unsigned IRQ_LOSS = 1;
  localparam int unsigned IRQ_SLIP_X = 2;
  localparam int unsigned IRQ_SLIP_Y = 3;
  localparam int unsigned IRQ_POL_GUARD = 4;
  localparam int unsigned IRQ_FEST_FLOOR = 5;
  localparam int unsigned IRQ_COMMIT = 6;
  localparam int unsigned IRQ_FORMAT = 7;
  localparam int unsigned IRQ_COUNT = 8;

  // Front end controls, applied at once
  typedef struct packed {
    logic dc_en;
    logic iq_en;
    logic skew_en;
    logic freeze;
    logic [3:0] dc_shift;
    logic [3:0] iq_shift;
    logic signed [5:0] skew_x;
    logic signed [5:0] skew_y;
  } mrd_fe_cfg_t;

  localparam mrd_fe_cfg_t FE_CFG_DEFAULT = '{
      dc_en: 1'b1,
      iq_en: 1'b1,
      skew_en: 1'b1,
      freeze: 1'b0,
      dc_shift: 4'd12,
      iq_shift: 4'd12,
      skew_x: 6'sd0,
      skew_y: 6'sd0
  };

  // Front end estimates, per polarization
  typedef struct packed {
    logic signed [15:0] dc_i;
    logic signed [15:0] dc_q;
    logic signed [15:0] gain;
    logic signed [15:0] ortho;
  } mrd_fe_est_t;

  // Equalizer controls
  typedef struct packed {
    logic freeze;
    logic [1:0] mode;
    logic [3:0] mu_shift;
    logic [3:0] leak_shift;
  } mrd_eq_cfg_t;

  localparam mrd_eq_cfg_t EQ_CFG_DEFAULT = '{
      freeze: 1'b0,
      mode: 2'd0,
      mu_shift: 4'd6,
      leak_shift: 4'd15
  };

  // NCO controls
  typedef struct packed {
    logic manual;
    logic signed [23:0] freq;
  } mrd_nco_cfg_t;

  localparam mrd_nco_cfg_t NCO_CFG_DEFAULT = '{manual: 1'b0, freq: 24'sd0};

endpackage
