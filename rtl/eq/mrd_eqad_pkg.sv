// Equalizer adaptation constants and types
package mrd_eqad_pkg;
  import mrd_pkg::*;

  typedef enum logic [1:0] {
    EQ_MODE_SEQ = 2'd0,
    EQ_MODE_CMA = 2'd1,
    EQ_MODE_RDE = 2'd2,
    EQ_MODE_DD  = 2'd3
  } mrd_eq_mode_e;

  // Capture. The guard sums four of the positions at every PARALLEL.
  localparam int unsigned GUARD_POSITIONS = 4;
  localparam int unsigned SYMBOLS_PER_POSITION = 4;
  // CMA steps on the gradient scaled to this many positions
  localparam int unsigned CMA_POSITIONS = 4;
  localparam int unsigned GUARD_LAGS = 5;
  localparam int unsigned GUARD_REACH = (GUARD_LAGS - 1) / 2;

  // The blind modes step faster than MU_SHIFT says, to acquire within the
  // sequencer's CMA and RDE times
  localparam int unsigned CMA_STEP_LEAD = 2;
  localparam int unsigned RDE_STEP_LEAD = 1;

  // Error and gradient widths
  localparam int unsigned ERR_W = 12;
  localparam int unsigned GRAD_W = 26;
  localparam int unsigned R2_FULL_W = 2 * SYM_W;

  // Constant-modulus radii, |y|^2 in equalizer output units
  localparam int unsigned CMA_R2_QPSK = 40898;
  localparam int unsigned CMA_R2_16QAM = 54067;
  localparam int unsigned RING_R2_INNER = 8192;
  localparam int unsigned RING_R2_MIDDLE = 40960;
  localparam int unsigned RING_R2_OUTER = 73728;

  // The CMA error is y(|y|^2 - R) / 2^(CMA_PRE_SHIFT + CMA_POST_SHIFT)
  localparam int unsigned CMA_PRE_SHIFT = 4;
  localparam int unsigned CMA_POST_SHIFT = 12;
  localparam int unsigned CMA_DIFF_W = 16;

  // Error rotation
  localparam int unsigned CORDIC_STEPS = 12;
  localparam int unsigned CORDIC_FRAC = 3;
  localparam int unsigned CORDIC_Z_W = 24;
  localparam int unsigned CORDIC_E_W = ERR_W + CORDIC_FRAC + 3;
  localparam int unsigned CORDIC_GAIN_FRAC = 12;
  localparam int unsigned CORDIC_INV_GAIN = 2487;

  // Polarization guard
  localparam int unsigned GUARD_CAPTURES = 64;
  localparam int unsigned GUARD_ACC_W = 32;
  localparam int unsigned GUARD_SHIFT = 13;
  localparam int unsigned GUARD_W = 16;

  // X to Y phase: four positions a word over 2^10 words, and the phase
  // constant of each level component c with partner d,
  // round(c 2^(16 + PHASE_COEF_FRAC) / (2 pi (c^2 + d^2)))
  localparam int unsigned PHASE_POSITIONS = 4;
  localparam int unsigned PHASE_WORDS_LOG2 = 10;
  localparam int unsigned PHASE_COEF_FRAC = 6;
  localparam int unsigned PHASE_COEF_W = 13;
  localparam int unsigned PHASE_COEF_QPSK = 2334;
  localparam int unsigned PHASE_COEF_INNER = 5215;
  localparam int unsigned PHASE_COEF_MIDDLE_IN = 1043;
  localparam int unsigned PHASE_COEF_MIDDLE_OUT = 3129;
  localparam int unsigned PHASE_COEF_OUTER = 1738;
  // Carrier angle difference: 2^PHASE_BLOCKS_LOG2 block estimates a window,
  // each wrapped to a quarter turn around the first
  localparam int unsigned PHASE_BLOCKS_LOG2 = 7;
  localparam int unsigned QUARTER_W = ANGLE_W - 2;

  // Main-tap asymmetry
  localparam int unsigned ASYM_W = 24;
  localparam int unsigned ASYM_SHIFT = 4;

  // Positions of one update, one per four symbols of the word
  function automatic int unsigned capture_positions(int unsigned parallel);
    return parallel / SYMBOLS_PER_POSITION;
  endfunction

  // Slot of capture position p. Its input window and its two neighbours on
  // either side at the output all lie in the same word.
  function automatic int unsigned capture_slot(int unsigned parallel, int unsigned p);
    return EQ_MAIN + ((parallel - EQ_TAPS) * p) / (capture_positions(parallel) - 1);
  endfunction

  // Capture position summed by the guard as its position g
  function automatic int unsigned guard_position(int unsigned parallel, int unsigned g);
    return (capture_positions(parallel) - 1) * g / (GUARD_POSITIONS - 1);
  endfunction

  // Slot of phase position p, spread evenly over the word
  function automatic int unsigned phase_slot(int unsigned parallel, int unsigned p);
    return (2 * p + 1) * parallel / (2 * PHASE_POSITIONS);
  endfunction

  // Cycles from the equalizer output of a word to its slicer error
  function automatic int unsigned slicer_delay(int unsigned parallel);
    return LAT_NCO + lat_cr(parallel) + 1;
  endfunction

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } mrd_err_t;

endpackage
