// Mardin-CR shared constants and types
package mrd_pkg;

  // Build range
  localparam int unsigned PARALLEL_MIN = 16;
  localparam int unsigned PARALLEL_MAX = 128;
  localparam int unsigned BLOCK_LEN = 64;
  localparam int unsigned BLOCK_LOG2 = 6;
  localparam int unsigned BLOCKS_MAX = 2;

  function automatic int unsigned blocks_per_word(int unsigned parallel);
    return (parallel >= BLOCK_LEN) ? parallel / BLOCK_LEN : 1;
  endfunction

  function automatic int unsigned words_per_block(int unsigned parallel);
    return (parallel >= BLOCK_LEN) ? 1 : BLOCK_LEN / parallel;
  endfunction

  // Sample and symbol widths
  localparam int unsigned ADC_W = 8;
  localparam int unsigned FE_W = 10;
  localparam int unsigned FE_FRAC = 2;
  localparam int unsigned EQ_W = 10;
  localparam int unsigned SYM_W = 10;
  localparam int unsigned CR_W = 11;

  // Equalizer taps
  localparam int unsigned EQ_TAPS = 11;
  localparam int unsigned EQ_MAIN = 5;
  localparam int unsigned EQ_FILTERS = 4;
  localparam int unsigned EQ_TAP_COUNT = EQ_FILTERS * EQ_TAPS;
  localparam int unsigned TAP_W = 12;
  localparam int unsigned TAP_FRAC = 10;
  localparam int unsigned TAP_ACC_W = 20;
  localparam int unsigned TAP_ACC_FRAC = 18;

  typedef enum logic [1:0] {
    FILT_XX = 2'd0,
    FILT_XY = 2'd1,
    FILT_YX = 2'd2,
    FILT_YY = 2'd3
  } mrd_filt_e;

  // Angles are fractions of a full turn
  localparam int unsigned ANGLE_W = 16;
  localparam int signed ANGLE_QUARTER = 16384;
  localparam int signed ANGLE_EIGHTH = 8192;

  // Largest batch of the unwrap advance, 2^ADV_LOG2_MAX pairs
  localparam int unsigned ADV_LOG2_MAX = 8;

  // NCO phase and frequency, turns per symbol scaled by 2^NCO_W
  localparam int unsigned NCO_W = 24;
  localparam int unsigned NCO_APPLY_DELAY = 4;

  // Shared sine/cosine table
  localparam int unsigned TRIG_ADDR_W = 10;
  localparam int unsigned TRIG_W = 14;
  localparam int unsigned TRIG_FRAC = 12;

  // Constellation, in equalizer output units
  localparam int signed QAM_S = 64;
  localparam int signed QAM_OUTER = 3 * QAM_S;
  localparam int signed QAM_THRESH = 2 * QAM_S;
  localparam int signed QPSK_LEVEL = 143;
  localparam int unsigned R2_MID_LO = 21447;
  localparam int unsigned R2_MID_HI = 56149;
  localparam int unsigned R2_W = 20;

  typedef enum logic {
    FMT_QPSK  = 1'b0,
    FMT_16QAM = 1'b1
  } mrd_format_e;

  typedef enum logic [1:0] {
    RING_INNER  = 2'd0,
    RING_MIDDLE = 2'd1,
    RING_OUTER  = 2'd2
  } mrd_ring_e;

  // SBPS
  localparam int unsigned SBPS_STAGES_MAX = 7;
  localparam int unsigned SBPS_STAGES_MIN = 4;
  localparam int unsigned SBPS_COARSE = 2;
  localparam int unsigned SBPS_ROT_FRAC = 12;
  localparam int unsigned SBPS_FRAC = 2;
  localparam int unsigned SBPS_W = 14;
  localparam int unsigned SBPS_COST_W = 20;

  // Stage m (index m-1) tests +/- pi/2^(m+2), which is 2^(13-m) angle units
  localparam int unsigned SBPS_ROT_COS[SBPS_STAGES_MAX] = '{
      3784,
      4017,
      4076,
      4091,
      4095,
      4096,
      4096
  };
  localparam int unsigned SBPS_ROT_SIN[SBPS_STAGES_MAX] = '{1567, 799, 401, 201, 101, 50, 25};

  // Spread
  localparam int unsigned SPREAD_U_FRAC = 12;
  localparam int unsigned SPREAD_K_FRAC = 16;
  localparam int unsigned SPREAD_K_QPSK = 6554;
  localparam int unsigned SPREAD_K_INNER = 32768;
  localparam int unsigned SPREAD_K_OUTER = 3641;
  localparam int unsigned SPREAD_U_W = 15;
  localparam int unsigned SPREAD_V_W = 16;
  localparam int signed COS_ONE = 4096;
  localparam int unsigned COS_W = 14;
  localparam int unsigned AVG_LOG2_MAX = 9;
  localparam int unsigned SPREAD_SUM_W = COS_W + AVG_LOG2_MAX;
  localparam int unsigned SPREAD_NORM_W = 12;
  localparam int unsigned RSQRT_ADDR_W = 10;
  localparam int unsigned RSQRT_BASE = 256;
  localparam int unsigned RSQRT_SHIFT = 14;
  localparam int unsigned RSQRT_W = 13;
  localparam int unsigned ACOS_ADDR_W = 10;
  localparam int unsigned ACOS_W = 14;
  localparam int unsigned SPREAD_SINE_GAIN = 2608;
  localparam int signed SPREAD_SINE_FROM = 4032;
  localparam int unsigned VOTE_LEN = 1023;
  localparam int unsigned RING_L_MAX = 4;

  // Unwrap
  localparam int unsigned SECTIONS_MAX = 16;

  // Line frame
  localparam int unsigned FRAME_BLOCKS = 64;
  localparam int unsigned FRAME_LEN = FRAME_BLOCKS * BLOCK_LEN;
  localparam int unsigned WORD_LEN = 16;
  localparam int unsigned ANNOUNCE_LEAD = 3;
  localparam int unsigned SLIP_CONFIRM = 8;
  localparam int unsigned FRAME_MISS_LIMIT = 6;

  // Pilot quadrants, symbol 0 of a word in bits [1:0]
  // Quadrant q is the point at angle pi/4 + q*pi/2.
  localparam logic [2*WORD_LEN-1:0] START_WORD_X = 32'hF374_08A7;
  localparam logic [2*WORD_LEN-1:0] START_WORD_Y = 32'h7812_D65B;
  localparam logic [2*WORD_LEN-1:0] ANNOUNCE_WORD_X = 32'hA8E5_C9B0;
  localparam logic [2*WORD_LEN-1:0] ANNOUNCE_WORD_Y = 32'h16CE_1986;

  // Pipeline latency per unit, in cycles
  localparam int unsigned LAT_FE = 6;
  localparam int unsigned LAT_EQ = 8;
  localparam int unsigned LAT_NCO = 4;
  localparam int unsigned LAT_SBPS = 30;
  localparam int unsigned LAT_UNWRAP = 6;
  localparam int unsigned LAT_PILOT = 4;

  function automatic int unsigned lat_cr(int unsigned parallel);
    return words_per_block(parallel) - 1 + LAT_SBPS + LAT_UNWRAP;
  endfunction

  function automatic int unsigned lat_to_pilot(int unsigned parallel);
    return LAT_FE + LAT_EQ + LAT_NCO + lat_cr(parallel);
  endfunction

  function automatic int unsigned lat_total(int unsigned parallel);
    return LAT_FE + LAT_EQ + LAT_NCO + lat_cr(parallel) + LAT_PILOT;
  endfunction

  // Complex samples
  typedef struct packed {
    logic signed [FE_W-1:0] re;
    logic signed [FE_W-1:0] im;
  } mrd_fe_sym_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } mrd_sym_t;

  typedef struct packed {
    logic signed [CR_W-1:0] re;
    logic signed [CR_W-1:0] im;
  } mrd_cr_sym_t;

  typedef struct packed {
    logic signed [COS_W-1:0] c;
    logic signed [COS_W-1:0] s;
  } mrd_spread_pair_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } mrd_tap_t;

  typedef struct packed {
    logic signed [TAP_ACC_W-1:0] re;
    logic signed [TAP_ACC_W-1:0] im;
  } mrd_tap_acc_t;

  // Committed carrier-recovery and pilot configuration
  typedef struct packed {
    mrd_format_e format;
    logic joint_pol;
    logic [2:0] stages;
    logic [1:0] window;
    logic [3:0] avg_log2;
    logic [2:0] ring_l;
    logic [2:0] sections;
    logic [12:0] deadzone;
  } mrd_cr_cfg_t;

  localparam mrd_cr_cfg_t CR_CFG_DEFAULT = '{
      format: FMT_QPSK,
      joint_pol: 1'b0,
      stages: 3'd6,
      window: 2'd2,
      avg_log2: 4'd9,
      ring_l: 3'd3,
      sections: 3'd2,
      deadzone: 13'd1043
  };

  // Sideband that travels with every datapath word
  typedef struct packed {
    logic valid;
    logic first;
    logic [BLOCKS_MAX-1:0] freq_new;
    // With a new-frequency flag: the change of the NCO rotation per block,
    // rnd((f_new - f_old), 2) in angle units wrapped to 14 bits, and whether
    // that change lies outside [-8192, 8191] before the wrap
    logic signed [ANGLE_W-3:0] freq_step;
    logic freq_far;
    logic commit;
    logic [6:0] commit_slot;
  } mrd_side_t;

  function automatic int unsigned window_len(logic [1:0] code);
    return 8 << code;
  endfunction

endpackage
