// Frequency estimator constants and types
package mrd_fest_pkg;
  import mrd_pkg::*;

  // Transform sizes
  localparam int unsigned FEST_LOG2_MIN = 8;
  localparam int unsigned FEST_LOG2_MAX = 10;
  localparam int unsigned FEST_N_MAX = 1 << FEST_LOG2_MAX;
  localparam int unsigned FEST_HALF_MAX = FEST_N_MAX / 2;
  localparam int unsigned ADDR_W = FEST_LOG2_MAX;
  localparam int unsigned ROW_W = ADDR_W - 1;
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned STAGE_W = 4;

  // Fourth power
  localparam int unsigned Z2_SHIFT = 9;
  localparam int unsigned Z2_W = 12;

  // FFT data and twiddles
  localparam int unsigned FFT_W = 22;
  localparam int unsigned TW_W = 18;
  localparam int unsigned TW_FRAC = 16;
  localparam int unsigned TW_ADDR_W = 9;
  localparam int unsigned PROD_W = FFT_W + TW_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned SUM_W = TERM_W + 1;

  // Peak, floor and interpolation
  localparam int unsigned POW_W = 2 * FFT_W + 1;
  localparam int unsigned TOTAL_W = POW_W + FEST_LOG2_MAX + 1;
  localparam int unsigned FLOOR_LOG2 = 4;
  localparam int unsigned ROOT_W = (POW_W + 1) / 2;
  localparam int unsigned FRAC_W = 14;
  localparam int unsigned FRAC_MAX = 1 << (FRAC_W - 1);

  // Capture buffer
  localparam int unsigned CAP_WORD_W = 4 * $bits(mrd_sym_t);
  localparam int unsigned CAP_GROUP_PAIRS = 4;

  // Scheduling in cycles of the 415.04 MHz clock
  localparam int unsigned US_CYCLES = 415;
  localparam int unsigned US_LONG_EVERY = 25;
  localparam int unsigned US_W = 16;
  localparam int unsigned PRESC_W = 9;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } mrd_fest_val_t;

  typedef enum logic [2:0] {
    FEST_IDLE,
    FEST_CAPTURE,
    FEST_LOAD,
    FEST_FFT,
    FEST_NEIGHBOUR,
    FEST_INTERP
  } mrd_fest_state_e;

  function automatic logic [ADDR_W-1:0] bit_reverse(logic [ADDR_W-1:0] value, logic [1:0] size);
    logic [ADDR_W-1:0] reversed;
    for (int i = 0; i < ADDR_W; i++) reversed[i] = value[ADDR_W-1-i];
    return reversed >> (2 - size);
  endfunction

  function automatic logic parity(logic [ADDR_W-1:0] addr);
    return ^addr;
  endfunction

endpackage
