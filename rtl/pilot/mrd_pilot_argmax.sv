// Winner of the 64 slot counters at the end of a search. The highest count
// wins and the lowest slot wins a tie, because candidates stay in slot order
// through the tree.
module mrd_pilot_argmax
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // The counters hold the final counts in the cycle of i_start
    input  logic                              i_start,
    input  logic                              i_split,
    input  logic                              i_cancel,
    input  logic [BLOCK_LEN-1:0][COUNT_W-1:0] i_count,
    // Two cycles after i_start
    output logic                              o_found,
    output logic                              o_split,
    output logic [  PHASE_W-1:0]              o_slot
);

  localparam int unsigned WAY = 4;
  localparam int unsigned ROUND1 = BLOCK_LEN / WAY;
  localparam int unsigned ROUND2 = ROUND1 / WAY;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [PHASE_W-1:0] slot;
  } cand_t;

  // c[0] holds the lowest slots
  function automatic cand_t best4(cand_t [WAY-1:0] c);
    logic [WAY-1:0][WAY-1:0] ge;
    logic [WAY-1:0] win;
    cand_t best;
    for (int i = 0; i < WAY; i++) begin
      for (int j = 0; j < WAY; j++) begin
        ge[i][j] = c[i].count >= c[j].count;
      end
    end
    best = '0;
    for (int i = 0; i < WAY; i++) begin
      win[i] = 1'b1;
      for (int j = 0; j < WAY; j++) begin
        if (j < i) win[i] &= !ge[j][i];
        else if (j > i) win[i] &= ge[i][j];
      end
      if (win[i]) best |= c[i];
    end
    return best;
  endfunction

  // Round one and two
  cand_t [BLOCK_LEN-1:0] leaf;
  cand_t [   ROUND1-1:0] round1;
  cand_t [   ROUND2-1:0] round2_nxt;
  cand_t [   ROUND2-1:0] round2_r;
  logic                  pend_r;
  logic                  split_r;

  for (genvar k = 0; k < BLOCK_LEN; k++) begin : g_leaf
    assign leaf[k].count = i_count[k];
    assign leaf[k].slot  = PHASE_W'(k);
  end

  for (genvar g = 0; g < ROUND1; g++) begin : g_round1
    assign round1[g] = best4(leaf[WAY*g+:WAY]);
  end

  for (genvar g = 0; g < ROUND2; g++) begin : g_round2
    assign round2_nxt[g] = best4(round1[WAY*g+:WAY]);
  end

  always_ff @(posedge i_clk) begin
    round2_r <= round2_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r  <= 1'b0;
      split_r <= 1'b0;
    end else begin
      pend_r  <= i_start && !i_cancel;
      split_r <= i_split;
    end
  end

  // Round three and the threshold
  cand_t winner;

  assign winner = best4(round2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_found <= 1'b0;
      o_split <= 1'b0;
      o_slot  <= '0;
    end else begin
      o_found <= pend_r && !i_cancel && (winner.count >= COUNT_W'(SEARCH_MIN));
      o_split <= split_r;
      o_slot  <= winner.slot;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic count_over;

  always_comb begin
    count_over = 1'b0;
    for (int k = 0; k < BLOCK_LEN; k++) count_over |= i_count[k] > COUNT_W'(SEARCH_BLOCKS);
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !count_over)
  else $error("mrd_pilot_argmax: slot count above the number of blocks");

  a_found_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found |-> $past(i_start, 2))
  else $error("mrd_pilot_argmax: result without a search end");
`endif

endmodule
