// Quadrant chain of one polarization. Every block updates the history angle,
// the previous tracking spread and the quadrant count in symbol order: a block
// with an estimate by the lead/lag rule against the history, one without by
// the history advanced by its own spread, or by the advance of the SBPS angle
// while the tracking spread is zero. While the tracking spread is zero a
// block with an estimate takes its own angle as the history, which is a
// select beside the adder. We add up everything that does not depend on the
// history when the estimates arrive, the advance included, so the next cycle
// holds only the history chain, one add, a threshold and a top-bit adjust per
// block. The count of the blocks is a two-bit add one stage later.
module mrd_unwrap_chain
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    parameter int unsigned GAIN_W = 6,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Restart, in the cycle of the first estimates it clears
    input  logic                               i_restart,
    input  logic        [BPW-1:0]              i_blk,
    input  logic        [BPW-1:0]              i_est_valid,
    input  logic signed [BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [BPW-1:0][ANGLE_W-1:0] i_theta,
    input  logic signed [BPW-1:0][ANGLE_W-1:0] i_track,
    input  logic        [BPW-1:0][ GAIN_W-1:0] i_gain,
    // NCO new-frequency flag of each block
    input  logic        [BPW-1:0]              i_freq_new,
    // Spread per block, one cycle after the estimates, held for the block
    output logic signed [BPW-1:0][ANGLE_W-1:0] o_theta,
    // Angle per block, two cycles after the estimates, held for the block
    output logic signed [BPW-1:0][ANGLE_W-1:0] o_phi,
    // Count per block, three cycles after the estimates, held for the block
    output logic        [BPW-1:0][        1:0] o_quad
);

  localparam int unsigned WIDE_W = ANGLE_W + 3;
  localparam int unsigned GAIN_FRAC = 10;
  localparam int unsigned FACTOR_W = GAIN_FRAC + 2;
  localparam int unsigned PRODUCT_W = ANGLE_W + FACTOR_W;
  localparam int unsigned COAST_W = ANGLE_W + 1;
  localparam int unsigned AHEAD_W = COAST_W + 1;
  localparam int unsigned ADVANCE_W = ANGLE_W - 2;
  localparam int unsigned SUM_W = ADVANCE_W + 4;
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(4);
  localparam logic signed [WIDE_W-1:0] STEP_LIMIT = WIDE_W'(ANGLE_QUARTER);
  localparam logic signed [AHEAD_W-1:0] COAST_LIMIT = AHEAD_W'(ANGLE_EIGHTH);
  localparam logic signed [PRODUCT_W-1:0] GAIN_HALF = PRODUCT_W'(1 << (GAIN_FRAC - 1));

  if (GAIN_W > GAIN_FRAC) begin : g_gain_check
    $error("mrd_unwrap_chain: coast gain of %0d bits does not fit below one", GAIN_W);
  end

  // Advance of the SBPS angle, serial over the blocks of the word. The advance
  // and the step stay within an eighth turn, so 14 bits hold them, and only
  // the low 14 bits of the last angle matter. The pair count sets the weight
  // of a new step, from the whole step on the first pair to 1/8 from the
  // fifth on.
  //   a     = (phi - phil) mod 2^14, signed
  //   delta + ((a - delta + 2^s/2) >>> s) = (a + (2^s - 1)*delta + 2^s/2) >>> s
  // The count is known early, so we form the sum for every shift and select
  // one. We register the advance and count that the last block of a word sees
  // and its step, and add them up at the start of the next cycle, so that a
  // path from the estimate ports passes through one update only.
  function automatic logic signed [ADVANCE_W-1:0] advance_update(
      logic signed [ADVANCE_W-1:0] advance, logic signed [ADVANCE_W-1:0] step,
      logic [COUNT_W-1:0] count);
    logic signed [SUM_W-1:0] delta, half, third, eighth;
    delta  = SUM_W'(advance);
    half   = SUM_W'(step) + delta + SUM_W'(1);
    third  = SUM_W'(step) + delta + (delta <<< 1) + SUM_W'(2);
    eighth = SUM_W'(step) + (delta <<< 3) - delta + SUM_W'(4);
    case (count)
      COUNT_W'(0): return step;
      COUNT_W'(1): return ADVANCE_W'(half >>> 1);
      COUNT_W'(2), COUNT_W'(3): return ADVANCE_W'(third >>> 2);
      default: return ADVANCE_W'(eighth >>> 3);
    endcase
  endfunction

  function automatic logic [COUNT_W-1:0] count_update(logic [COUNT_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  logic signed [ADVANCE_W-1:0]                seen_last_r;
  logic        [  COUNT_W-1:0]                count_last_r;
  logic signed [ADVANCE_W-1:0]                step_last_r;
  logic                                       update_last_r;
  logic signed [ADVANCE_W-1:0]                advance_state;
  logic        [  COUNT_W-1:0]                count_state;
  logic signed [ADVANCE_W-1:0]                last_phi_r;
  logic                                       pair_r;
  logic signed [        BPW:0][ADVANCE_W-1:0] advance;
  logic        [        BPW:0][  COUNT_W-1:0] count;
  logic signed [        BPW:0][ADVANCE_W-1:0] last_phi;
  logic        [        BPW:0]                pair;
  logic signed [      BPW-1:0][ADVANCE_W-1:0] advance_seen;
  logic        [      BPW-1:0][  COUNT_W-1:0] count_seen;
  logic        [      BPW-1:0]                pair_seen;
  logic signed [      BPW-1:0][  COAST_W-1:0] advance_coast;
  logic signed [      BPW-1:0][ADVANCE_W-1:0] advance_step;
  logic        [      BPW-1:0]                advance_update_en;
  logic        [      BPW-1:0]                est;

  // A restart keeps the advance, because the frequency in force stays
  assign advance_state = update_last_r ? advance_update(
      seen_last_r, step_last_r, count_last_r
  ) : seen_last_r;
  assign count_state = update_last_r ? count_update(count_last_r) : count_last_r;
  assign advance[0] = advance_state;
  assign count[0] = count_state;
  assign last_phi[0] = last_phi_r;
  assign pair[0] = pair_r;

  for (genvar b = 0; b < BPW; b++) begin : g_advance
    logic fresh;

    assign est[b] = i_blk[b] && i_est_valid[b];
    assign fresh = i_blk[b] && i_freq_new[b];
    assign advance_seen[b] = fresh ? '0 : advance[b];
    assign count_seen[b] = fresh ? '0 : count[b];
    assign pair_seen[b] = !fresh && pair[b];
    assign advance_coast[b] = COAST_W'($signed(advance_seen[b]));
    assign advance_step[b] = ADVANCE_W'(i_phi[b]) - last_phi[b];
    assign advance_update_en[b] = est[b] && pair_seen[b];

    assign advance[b+1] = advance_update_en[b] ? advance_update(
        advance_seen[b], advance_step[b], count_seen[b]
    ) : advance_seen[b];
    assign count[b+1] = advance_update_en[b] ? count_update(count_seen[b]) : count_seen[b];
    assign last_phi[b+1] = est[b] ? ADVANCE_W'(i_phi[b]) : last_phi[b];
    assign pair[b+1] = i_blk[b] ? est[b] : pair[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_last_r   <= '0;
      count_last_r  <= '0;
      step_last_r   <= '0;
      update_last_r <= 1'b0;
      last_phi_r    <= '0;
      pair_r        <= 1'b0;
    end else begin
      seen_last_r   <= advance_seen[BPW-1];
      count_last_r  <= count_seen[BPW-1];
      step_last_r   <= advance_step[BPW-1];
      update_last_r <= advance_update_en[BPW-1];
      last_phi_r    <= last_phi[BPW];
      pair_r        <= pair[BPW];
    end
  end

  // Arrival: previous tracking spread of each block and the history-free terms
  //   lead  = thp + tht - 2*phi      so that D2 = 2*phih + lead
  //   ahead = thp + tht + 2*phi + 2  so that the new phih = (2*phih + ahead - 32768*step) >>> 2
  //   coast = tht + ((tht*gain + 512) >>> 10) = (tht*(1024 + gain) + 512) >>> 10
  //   coast = delta when tht is zero
  logic signed [ANGLE_W-1:0]              track_prev_r;
  logic signed [      BPW:0][ANGLE_W-1:0] prev_track;
  logic        [    BPW-1:0]              own;
  logic signed [    BPW-1:0][ WIDE_W-1:0] lead_nxt;
  logic signed [    BPW-1:0][ WIDE_W-1:0] ahead_nxt;
  logic signed [    BPW-1:0][COAST_W-1:0] coast_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] theta_r;

  assign prev_track[0] = i_restart ? '0 : track_prev_r;

  for (genvar b = 0; b < BPW; b++) begin : g_arrive
    logic signed [   WIDE_W-1:0] spread_sum;
    logic signed [   WIDE_W-1:0] twice_phi;
    logic        [ FACTOR_W-1:0] factor;
    logic signed [PRODUCT_W-1:0] product;

    assign own[b] = est[b] && (i_track[b] == '0);
    assign prev_track[b+1] = i_blk[b] ? i_track[b] : prev_track[b];
    assign spread_sum = WIDE_W'($signed(prev_track[b])) + WIDE_W'($signed(i_track[b]));
    assign twice_phi = WIDE_W'($signed({i_phi[b], 1'b0}));
    assign lead_nxt[b] = spread_sum - twice_phi;
    assign ahead_nxt[b] = spread_sum + twice_phi + WIDE_W'(2);
    assign factor = {2'b01, (GAIN_FRAC - GAIN_W)'(0), i_gain[b]};
    assign product = PRODUCT_W'($signed(i_track[b])) * PRODUCT_W'($signed(factor));
    assign coast_nxt[b] = (i_track[b] == '0) ? advance_coast[b] :
        COAST_W'((product + GAIN_HALF) >>> GAIN_FRAC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_prev_r <= '0;
      theta_r <= '0;
    end else begin
      track_prev_r <= prev_track[BPW];
      for (int b = 0; b < BPW; b++) begin
        if (i_blk[b]) theta_r[b] <= i_theta[b];
      end
    end
  end

  // History chain
  logic signed [BPW-1:0][ WIDE_W-1:0] lead_r;
  logic signed [BPW-1:0][ WIDE_W-1:0] ahead_r;
  logic signed [BPW-1:0][COAST_W-1:0] coast_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_e1_r;
  logic        [BPW-1:0]              est_e1_r;
  logic        [BPW-1:0]              own_e1_r;
  logic        [BPW-1:0]              blk_e1_r;
  logic                               restart_e1_r;

  always_ff @(posedge i_clk) begin
    lead_r   <= lead_nxt;
    ahead_r  <= ahead_nxt;
    coast_r  <= coast_nxt;
    phi_e1_r <= i_phi;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_e1_r <= '0;
      own_e1_r <= '0;
      blk_e1_r <= '0;
      restart_e1_r <= 1'b0;
    end else begin
      est_e1_r <= est;
      own_e1_r <= own;
      blk_e1_r <= i_blk;
      restart_e1_r <= i_restart;
    end
  end

  logic signed [ANGLE_W-1:0]              hist_r;
  logic signed [      BPW:0][ANGLE_W-1:0] hist;
  logic signed [    BPW-1:0][        1:0] step_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] phi_nxt;
  logic signed [    BPW-1:0][ANGLE_W-1:0] phi_r;

  assign hist[0] = restart_e1_r ? '0 : hist_r;

  for (genvar b = 0; b < BPW; b++) begin : g_chain
    logic signed [ WIDE_W-1:0] twice_hist;
    logic signed [ WIDE_W-1:0] d2;
    logic signed [ WIDE_W-1:0] ahead;
    logic signed [AHEAD_W-1:0] coast;
    logic signed [        1:0] est_step;
    logic signed [        1:0] coast_step;
    logic signed [ANGLE_W-1:0] est_hist;
    logic signed [ANGLE_W-1:0] coast_hist;

    assign twice_hist = WIDE_W'($signed({hist[b], 1'b0}));
    assign d2 = twice_hist + lead_r[b];
    assign ahead = twice_hist + ahead_r[b];
    assign coast = AHEAD_W'($signed(hist[b])) + AHEAD_W'($signed(coast_r[b]));

    always_comb begin
      if (d2 > STEP_LIMIT) est_step = 2'sd1;
      else if (d2 < -STEP_LIMIT) est_step = -2'sd1;
      else est_step = 2'sd0;

      if (coast >= COAST_LIMIT) coast_step = 2'sd1;
      else if (coast < -COAST_LIMIT) coast_step = -2'sd1;
      else coast_step = 2'sd0;
    end

    // Quarter turns only touch the top bits
    assign est_hist = ANGLE_W'(ahead >>> 2) - (ANGLE_W'(est_step) <<< (ANGLE_W - 3));
    assign coast_hist = ANGLE_W'(coast) - (ANGLE_W'(coast_step) <<< (ANGLE_W - 2));

    assign step_nxt[b] = est_e1_r[b] ? est_step : blk_e1_r[b] ? coast_step : 2'sd0;
    assign hist[b+1] = own_e1_r[b] ? phi_e1_r[b] :
        est_e1_r[b] ? est_hist : blk_e1_r[b] ? coast_hist : hist[b];
    assign phi_nxt[b] = est_e1_r[b] ? phi_e1_r[b] : blk_e1_r[b] ? coast_hist : phi_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
      phi_r  <= '0;
    end else begin
      hist_r <= hist[BPW];
      phi_r  <= phi_nxt;
    end
  end

  assign o_theta = theta_r;
  assign o_phi   = phi_r;

  // Quadrant count
  logic signed [BPW-1:0][1:0] step_r;
  logic        [BPW-1:0]      blk_e2_r;
  logic                       restart_e2_r;
  logic        [    1:0]      hist_quad_r;
  logic        [  BPW:0][1:0] run_quad;
  logic        [BPW-1:0][1:0] quad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      blk_e2_r <= '0;
      restart_e2_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
      blk_e2_r <= blk_e1_r;
      restart_e2_r <= restart_e1_r;
    end
  end

  // The restart reaches the count one cycle after the history, which is
  // exactly when the steps of the blocks that saw the cleared history arrive.
  assign run_quad[0] = restart_e2_r ? '0 : hist_quad_r;

  for (genvar b = 0; b < BPW; b++) begin : g_count
    assign run_quad[b+1] = run_quad[b] + step_r[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_quad_r <= '0;
      quad_r <= '0;
    end else begin
      hist_quad_r <= run_quad[BPW];
      for (int b = 0; b < BPW; b++) begin
        if (blk_e2_r[b]) quad_r[b] <= run_quad[b+1];
      end
    end
  end

  assign o_quad = quad_r;

  // Assertions
`ifndef SYNTHESIS
  // Inputs of each block beside the history chain, for the wide shadow below
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_prev_track_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_track_r;
  logic        [BPW-1:0][ GAIN_W-1:0] sva_gain_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_advance_r;

  logic        [BPW-1:0]              est_e2_sva_r;

  always_ff @(posedge i_clk) begin
    sva_prev_track_r <= prev_track[BPW-1:0];
    sva_track_r <= i_track;
    sva_gain_r <= i_gain;
    for (int b = 0; b < BPW; b++) sva_advance_r[b] <= ANGLE_W'($signed(advance_seen[b]));
    est_e2_sva_r <= est_e1_r;
  end

  // Advance rule with wide arithmetic, from the state that each block sees
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_advance;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_advance_out;
  logic        [BPW-1:0][COUNT_W-1:0] sva_count;
  logic        [BPW-1:0]              sva_pair;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      int delta, step, shift, pairs;
      bit paired;
      step   = 0;
      shift  = 0;
      delta  = int'($signed(advance[b]));
      pairs  = int'(count[b]);
      paired = pair[b];
      if (i_freq_new[b]) begin
        delta  = 0;
        pairs  = 0;
        paired = 1'b0;
      end
      if (est[b] && paired) begin
        step  = int'($signed(ADVANCE_W'(int'($signed(i_phi[b])) - int'($signed(last_phi[b])))));
        shift = (pairs == 0) ? 0 : (pairs == 1) ? 1 : (pairs < 4) ? 2 : 3;
        delta = delta + ((step - delta + ((1 << shift) >> 1)) >>> shift);
        if (pairs < 4) pairs++;
      end
      sva_advance[b] = ANGLE_W'(delta);
      sva_advance_out[b] = ANGLE_W'($signed(advance[b+1]));
      sva_count[b] = COUNT_W'(pairs);
      sva_pair[b] = est[b];
    end
  end

  // Unwrap rule with wide arithmetic, from the history that each block sees
  logic signed [BPW-1:0][        1:0] sva_step;
  logic signed [BPW-1:0][ANGLE_W-1:0] sva_hist;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      int history, phi, prev_spread, spread, d2, coast, ahead, step;
      d2 = 0;
      coast = 0;
      ahead = 0;
      step = 0;
      sva_hist[b] = '0;
      history = int'($signed(hist[b]));
      phi = int'($signed(phi_e1_r[b]));
      prev_spread = int'($signed(sva_prev_track_r[b]));
      spread = int'($signed(sva_track_r[b]));
      if (est_e1_r[b]) begin
        d2 = 2 * (history - phi) + prev_spread + spread;
        if (d2 > ANGLE_QUARTER) step = 1;
        else if (d2 < -ANGLE_QUARTER) step = -1;
        else step = 0;
        if (spread == 0) sva_hist[b] = ANGLE_W'(phi);
        else sva_hist[b] = ANGLE_W'(phi + ((d2 - 2 * ANGLE_QUARTER * step + 2) >>> 2));
      end else begin
        if (spread == 0) coast = int'($signed(sva_advance_r[b]));
        else coast = spread + ((spread * int'(sva_gain_r[b]) + 512) >>> 10);
        ahead = history + coast;
        if (ahead >= ANGLE_EIGHTH) step = 1;
        else if (ahead < -ANGLE_EIGHTH) step = -1;
        else step = 0;
        sva_hist[b] = ANGLE_W'(ahead - ANGLE_QUARTER * step);
      end
      sva_step[b] = 2'(step);
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_sva
    a_step_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[b] != 2'b10)
    else $error("mrd_unwrap_chain: step of block %0d out of range", b);

    a_quad_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_quad[b+1] - run_quad[b]) != 2'd2)
    else $error("mrd_unwrap_chain: count of block %0d moved by more than one", b);

    a_step_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        est_e1_r[b] |-> (step_nxt[b] == sva_step[b]) && (hist[b+1] == sva_hist[b]))
    else $error("mrd_unwrap_chain: block %0d breaks the lead/lag rule", b);

    a_step_needs_estimate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e1_r[b] && !est_e1_r[b] |-> (step_nxt[b] == sva_step[b]) && (hist[b+1] == sva_hist[b]))
    else $error("mrd_unwrap_chain: block %0d without an estimate breaks the coast rule", b);

    a_advance_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] |-> (sva_advance_out[b] == sva_advance[b]) && (count[b+1] == sva_count[b]) &&
        (pair[b+1] == sva_pair[b]) &&
        (last_phi[b+1] == (est[b] ? ADVANCE_W'(i_phi[b]) : last_phi[b])))
    else $error("mrd_unwrap_chain: block %0d breaks the advance rule", b);

    a_advance_needs_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_blk[b] |-> (advance[b+1] == advance[b]) && (count[b+1] == count[b]) &&
        (pair[b+1] == pair[b]) && (last_phi[b+1] == last_phi[b]))
    else $error("mrd_unwrap_chain: advance moved in block slot %0d without a block", b);

    a_step_needs_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !blk_e1_r[b] |-> (step_nxt[b] == 2'sd0) && (hist[b+1] == hist[b]))
    else $error("mrd_unwrap_chain: state moved in block slot %0d without a block", b);

    a_angle_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e1_r[b] |=> (phi_r[b] == (est_e2_sva_r[b] ? $past(
        phi_e1_r[b]
    ) : $past(
        hist[b+1]
    ))))
    else $error("mrd_unwrap_chain: angle of block %0d is neither its estimate nor its history", b);
  end

  a_quad_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart_e2_r && (blk_e2_r == '0) |-> (run_quad[BPW] == hist_quad_r))
  else $error("mrd_unwrap_chain: count moved between blocks");

  // Count of each block against the count before it, as seen on o_quad
  for (genvar b = 0; b < BPW; b++) begin : g_sva_block
    a_quad_block_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_e2_r[b] |=> ((quad_r[b] - $past(
        run_quad[b]
    )) != 2'd2))
    else $error("mrd_unwrap_chain: o_quad of block %0d moved by more than one", b);
  end

  if (BPW > 1) begin : g_sva_pair
    a_quad_pair_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        blk_e2_r[1] && blk_e2_r[0] |=> ((quad_r[1] - quad_r[0]) != 2'd2))
    else $error("mrd_unwrap_chain: the two blocks of a word are more than one step apart");
  end
`endif

  // Cover points
  logic advance_e1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_e1_r <= 1'b0;
    end else begin
      advance_e1_r <= i_blk[0] && !est[0] && (i_track[0] == '0) && (advance_seen[0] != '0);
    end
  end

  c_step_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == 2'sd1);

  c_step_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r[0] == -2'sd1);

  c_own_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_e1_r[0] && (step_nxt[0] != 2'sd0));

  c_coast_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_e1_r[0] && !est_e1_r[0] && (step_nxt[0] != 2'sd0));

  c_coast_advance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) advance_e1_r);

  c_coast_advance_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) advance_e1_r && (step_nxt[0] != 2'sd0));

  c_advance_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_state == COUNT_MAX) && (advance_state != '0));

  c_restart_keeps_advance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && (advance_state != '0));

  if (BPW > 1) begin : g_cover_pair
    c_two_steps :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (step_r[0] != 2'sd0) && (step_r[BPW-1] != 2'sd0));
  end

endmodule
