// Timing loop constants
package mrd_ted_pkg;
  import mrd_pkg::*;

  // Detector pairs per polarization and word
  localparam int unsigned TED_PAIRS = 4;

  // Decision-free detector scaling
  localparam int unsigned DF_PROD_SHIFT = 9;
  localparam int unsigned DF_TERM_W = 2 * SYM_W + 2 - DF_PROD_SHIFT;
  localparam int unsigned DF_OUT_SHIFT = 3;

  // Mueller-Muller level index, |level| / 64 (1, 2 or 3)
  localparam int unsigned MM_LEVEL_SHIFT = 6;
  localparam int unsigned MM_INDEX_W = 3;

  // Word error, and main-tap asymmetry as mrd_eqad states it
  localparam int unsigned TED_ERR_W = 22;
  localparam int unsigned TED_ASYM_W = 24;
  localparam int unsigned ASYM_ERR_SHIFT = 7;

  // Phase accumulator: 8 code bits over PHASE_FRAC fraction bits
  localparam int unsigned TED_CODE_W = 8;
  localparam int unsigned PHASE_FRAC = 22;
  localparam int unsigned PHASE_W = TED_CODE_W + PHASE_FRAC;
  localparam int unsigned GAIN_BASE = 16;
  localparam int unsigned ACQ_KP_BOOST = 1;
  localparam int unsigned ACQ_KI_BOOST = 3;
  localparam int unsigned SHIFT_W = TED_ERR_W + GAIN_BASE + ACQ_KI_BOOST;
  localparam int unsigned INTEG_EXTRA = 4;
  localparam int unsigned INTEG_W = PHASE_FRAC + INTEG_EXTRA + 5;

  // EQ_CTRL.MODE, where 2 selects the decision-free detector as 1 does
  localparam logic [1:0] TED_MODE_HOLD = 2'd0;
  localparam logic [1:0] TED_MODE_DF = 2'd1;
  localparam logic [1:0] TED_MODE_DD = 2'd3;

  // Positions of pair j: symbols pair_pos(j) - 1 and pair_pos(j)
  function automatic int unsigned pair_pos(int unsigned parallel, int unsigned j);
    return j * (parallel / TED_PAIRS) + 1;
  endfunction

endpackage
