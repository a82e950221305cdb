// SBPS engine sizes and types
package mrd_sbps_pkg;

  import mrd_pkg::*;

  // Lanes hold block symbols 16 to 47, the widest window
  localparam int unsigned SBPS_LANES = 32;
  localparam int unsigned SBPS_LANE_BASE = BLOCK_LEN / 2 - SBPS_LANES / 2;
  localparam int unsigned SBPS_POLS = 2;
  localparam int unsigned SBPS_POL_X = 0;
  localparam int unsigned SBPS_POL_Y = 1;

  // Pipeline
  localparam int unsigned SBPS_IN_CYCLES = 2;
  localparam int unsigned SBPS_SLOT_CYCLES = 4;
  localparam int unsigned SBPS_SPAN = SBPS_STAGES_MAX * SBPS_SLOT_CYCLES;

  // Cost sums, split into lane groups inside a slot
  localparam int unsigned SBPS_GROUPS = 4;
  localparam int unsigned SBPS_GROUP_LANES = SBPS_LANES / SBPS_GROUPS;
  localparam int unsigned SBPS_GROUP_W = SBPS_COST_W - $clog2(SBPS_GROUPS);
  localparam int unsigned SBPS_JOINT_W = SBPS_COST_W + 1;

  typedef logic signed [SBPS_W-1:0] mrd_sbps_coord_t;

  typedef struct packed {
    mrd_sbps_coord_t re;
    mrd_sbps_coord_t im;
  } mrd_sbps_sym_t;

  // Block settings used by the engines
  typedef struct packed {
    mrd_format_e format;
    logic        joint_pol;
    logic [2:0]  stages;
    logic [1:0]  window;
  } mrd_sbps_cfg_t;

  typedef logic [SBPS_LANES-1:0] mrd_sbps_lanes_t;
  typedef mrd_sbps_sym_t [SBPS_LANES-1:0] mrd_sbps_win_t;
  typedef logic signed [SBPS_GROUP_W-1:0] mrd_sbps_group_t;
  typedef logic signed [ANGLE_W-1:0] mrd_sbps_angle_t;

  function automatic int unsigned sbps_word_w(int unsigned parallel);
    return (words_per_block(parallel) > 1) ? $clog2(words_per_block(parallel)) : 1;
  endfunction

endpackage
