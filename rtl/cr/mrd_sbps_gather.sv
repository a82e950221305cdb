// SBPS input slot for one engine
//
// The lane symbols of every word get a ring and go into the window register
// for the lanes this word holds. Below 64 symbols per word a block arrives
// over several words, and the window register collects it until the block's
// last word is in.
module mrd_sbps_gather
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned BLOCK = 0,
    localparam int unsigned WORD_W = sbps_word_w(PARALLEL)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Current word, lane sources already picked
    input  mrd_sym_t        [SBPS_LANES-1:0] i_sym,
    // Word and block settings of the registered word
    input  logic            [    WORD_W-1:0] i_word,
    input  mrd_format_e                      i_format,
    input  logic            [           1:0] i_window,
    // Window for stage 1
    output mrd_sbps_win_t                    o_z,
    output mrd_sbps_lanes_t                  o_outer,
    output mrd_sbps_lanes_t                  o_win,
    output mrd_sbps_lanes_t                  o_coarse
);

  // Word that carries each lane
  function automatic logic [WORD_W-1:0] lane_word(int unsigned lane);
    return WORD_W'((BLOCK * BLOCK_LEN + SBPS_LANE_BASE + lane) / PARALLEL);
  endfunction

  // Lanes inside a window of 8 << code symbols
  function automatic mrd_sbps_lanes_t window_lanes(logic [1:0] code);
    mrd_sbps_lanes_t lanes;
    int unsigned half;
    half = window_len(code) >> 1;
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      lanes[lane] = (lane + half >= SBPS_LANES / 2) && (lane < SBPS_LANES / 2 + half);
    end
    return lanes;
  endfunction

  mrd_sym_t        [SBPS_LANES-1:0]           sym_r;
  logic            [SBPS_LANES-1:0][R2_W-1:0] r2_r;
  mrd_ring_e       [SBPS_LANES-1:0]           ring;
  mrd_ring_e       [SBPS_LANES-1:0]           ring_nxt;
  mrd_ring_e       [SBPS_LANES-1:0]           ring_r;
  mrd_sbps_win_t                              z_nxt;
  mrd_sbps_win_t                              z_r;
  mrd_sbps_lanes_t                            qual;
  mrd_sbps_lanes_t                            win_nxt;
  mrd_sbps_lanes_t                            coarse_nxt;
  mrd_sbps_lanes_t                            win_r;
  mrd_sbps_lanes_t                            coarse_r;

  // Squared radius
  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      sym_r[lane] <= i_sym[lane];
      r2_r[lane] <= R2_W'(i_sym[lane].re * i_sym[lane].re) + R2_W'(i_sym[lane].im * i_sym[lane].im);
    end
  end

  // Ring and window collection
  always_comb begin
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      if (r2_r[lane] < R2_W'(R2_MID_LO)) begin
        ring[lane] = RING_INNER;
      end else if (r2_r[lane] >= R2_W'(R2_MID_HI)) begin
        ring[lane] = RING_OUTER;
      end else begin
        ring[lane] = RING_MIDDLE;
      end

      if (i_word == lane_word(lane)) begin
        ring_nxt[lane] = ring[lane];
        z_nxt[lane].re = SBPS_W'(sym_r[lane].re) <<< SBPS_FRAC;
        z_nxt[lane].im = SBPS_W'(sym_r[lane].im) <<< SBPS_FRAC;
      end else begin
        ring_nxt[lane] = ring_r[lane];
        z_nxt[lane]    = z_r[lane];
      end
    end
  end

  // Cost masks, with the whole window as fallback for the coarse stages
  always_comb begin
    win_nxt = window_lanes(i_window);
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      qual[lane] = (i_format == FMT_QPSK) || (ring_nxt[lane] != RING_MIDDLE);
    end
    coarse_nxt = (|(win_nxt & qual)) ? (win_nxt & qual) : win_nxt;
  end

  always_ff @(posedge i_clk) begin
    z_r      <= z_nxt;
    ring_r   <= ring_nxt;
    win_r    <= win_nxt;
    coarse_r <= coarse_nxt;
  end

  always_comb begin
    o_z      = z_r;
    o_win    = win_r;
    o_coarse = coarse_r;
    for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
      o_outer[lane] = (ring_r[lane] == RING_OUTER);
    end
  end

  // Assertions
  a_coarse_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_coarse & ~o_win) == '0);

  a_coarse_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coarse != '0);

  a_qpsk_whole_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_format == FMT_QPSK
  ) |-> (o_coarse == o_win));

endmodule
