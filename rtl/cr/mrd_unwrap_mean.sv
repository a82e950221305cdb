// Mean block step of one polarization, for blocks without an estimate. A
// leaky sum of the steps of the blocks with an estimate is updated for every
// block with the step of the block eight places back, and a block reads the
// sum as it stood two blocks earlier. Both lags keep the sum and its rounded
// mean in registers at the arrival of a block, also at two blocks per cycle.
module mrd_unwrap_mean
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL),
    localparam int unsigned STEP_W = ANGLE_W + 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Restart, in the cycle of the first blocks it clears
    input  logic                               i_restart,
    // Blocks at arrival
    input  logic        [BPW-1:0]              i_blk,
    // Steps of the blocks one cycle after arrival
    input  logic        [BPW-1:0]              i_step_blk,
    input  logic        [BPW-1:0]              i_step_valid,
    input  logic signed [BPW-1:0][ STEP_W-1:0] i_step,
    // Mean step at arrival of the first block of a word and, at 128, of a
    // block after another one in the same word. Both come from registers and
    // are not cleared by a restart.
    output logic signed [BPW-1:0][ANGLE_W-1:0] o_mean
);

  localparam int unsigned SUM_W = 26;
  localparam int unsigned MEAN_FRAC = 9;
  localparam int unsigned LAG = 8;
  localparam int unsigned LAG_W = $clog2(LAG);
  localparam int unsigned ROUND_W = SUM_W - MEAN_FRAC + 1;
  localparam logic signed [ROUND_W-1:0] MEAN_MAX = ROUND_W'(ANGLE_EIGHTH - 1);
  localparam logic signed [ROUND_W-1:0] MEAN_MIN = -ROUND_W'(ANGLE_EIGHTH);

  if (BPW > 2) begin : g_bpw_check
    $error("mrd_unwrap_mean: at most two blocks per word");
  end

  function automatic logic signed [ANGLE_W-1:0] mean_of(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W:0] rounded;
    logic signed [ROUND_W-1:0] mean;
    rounded = (SUM_W + 1)'(sum) + (SUM_W + 1)'(2 ** (MEAN_FRAC - 1));
    mean = ROUND_W'(rounded >>> MEAN_FRAC);
    if (mean > MEAN_MAX) mean = MEAN_MAX;
    else if (mean < MEAN_MIN) mean = MEAN_MIN;
    return ANGLE_W'(mean);
  endfunction

  // Held steps, newest first
  logic [LAG-1:0] held_valid_r;
  logic signed [LAG-1:0][STEP_W-1:0] held_step_r;

  // Sum after the last block and after the one before it
  logic signed [SUM_W-1:0] sum_last_r;
  logic signed [SUM_W-1:0] sum_before_r;
  logic signed [ANGLE_W-1:0] mean_before_r;

  // Step of the block eight places back. The blocks one cycle past arrival
  // are not held yet, so the index moves back by their count.
  logic [BPW-1:0][LAG_W-1:0] ahead;
  logic [BPW-1:0] oldest_valid;
  logic signed [BPW-1:0][STEP_W-1:0] oldest_step;

  always_comb begin
    ahead[0] = '0;
    for (int b = 0; b < BPW; b++) ahead[0] += LAG_W'(i_step_blk[b]);
  end

  for (genvar b = 0; b < BPW; b++) begin : g_oldest
    logic [LAG_W-1:0] index;
    assign index = LAG_W'(LAG - 1) - ahead[b];
    assign oldest_valid[b] = held_valid_r[index] && !i_restart;
    assign oldest_step[b] = held_step_r[index];
    if (b + 1 < BPW) begin : g_next
      assign ahead[b+1] = ahead[b] + LAG_W'(i_blk[b]);
    end
  end

  // Sum update per block
  logic signed [BPW:0][SUM_W-1:0] sum_run;
  logic signed [BPW:0][SUM_W-1:0] sum_before;

  assign sum_run[0] = i_restart ? '0 : sum_last_r;
  assign sum_before[0] = i_restart ? '0 : sum_before_r;

  for (genvar b = 0; b < BPW; b++) begin : g_sum
    logic signed [SUM_W-1:0] run;
    logic signed [SUM_W-1:0] oldest;
    logic signed [SUM_W-1:0] next;
    assign run = sum_run[b];
    assign oldest = SUM_W'($signed(oldest_step[b]));
    assign next = oldest_valid[b] ? run + oldest - (run >>> MEAN_FRAC) : run;
    assign sum_run[b+1] = i_blk[b] ? next : sum_run[b];
    assign sum_before[b+1] = i_blk[b] ? sum_run[b] : sum_before[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_last_r <= '0;
      sum_before_r <= '0;
      mean_before_r <= '0;
    end else begin
      sum_last_r <= sum_run[BPW];
      sum_before_r <= sum_before[BPW];
      mean_before_r <= mean_of(sum_before[BPW]);
    end
  end

  assign o_mean[0] = mean_before_r;

  if (BPW > 1) begin : g_second
    logic signed [ANGLE_W-1:0] mean_last_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mean_last_r <= '0;
      end else begin
        mean_last_r <= mean_of(sum_run[BPW]);
      end
    end

    assign o_mean[1] = mean_last_r;
  end

  // Held steps
  logic [LAG-1:0] held_valid_nxt;
  logic signed [LAG-1:0][STEP_W-1:0] held_step_nxt;

  always_comb begin
    held_valid_nxt = held_valid_r;
    held_step_nxt  = held_step_r;
    for (int b = 0; b < BPW; b++) begin
      if (i_step_blk[b]) begin
        held_valid_nxt = {held_valid_nxt[LAG-2:0], i_step_valid[b]};
        held_step_nxt  = {held_step_nxt[LAG-2:0], i_step[b]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      held_valid_r <= '0;
    end else begin
      held_valid_r <= held_valid_nxt;
    end
    held_step_r <= held_step_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  // The rule with wide arithmetic and its own bookkeeping. Blocks are
  // numbered at arrival, and the step of each is kept under its number once
  // it is known. A step counts when its block came after the last restart.
  localparam int unsigned SVA_RING = 16;

  int unsigned sva_arrive_r;
  int unsigned sva_known_r;
  int unsigned sva_first_r;
  longint sva_sum_r;
  longint sva_before_r;
  longint sva_ring_step_r[SVA_RING];
  logic sva_ring_valid_r[SVA_RING];
  int unsigned sva_arrive;
  int unsigned sva_first;
  longint sva_sum;
  longint sva_before;
  longint sva_mean[BPW];

  always_comb begin
    sva_arrive = sva_arrive_r;
    sva_first = i_restart ? sva_arrive_r : sva_first_r;
    sva_sum = i_restart ? 0 : sva_sum_r;
    sva_before = i_restart ? 0 : sva_before_r;
    for (int b = 0; b < BPW; b++) begin
      longint mean;
      longint next;
      int unsigned oldest;
      mean = (sva_before + 2 ** (MEAN_FRAC - 1)) >>> MEAN_FRAC;
      if (mean > longint'(ANGLE_EIGHTH) - 1) mean = longint'(ANGLE_EIGHTH) - 1;
      if (mean < -longint'(ANGLE_EIGHTH)) mean = -longint'(ANGLE_EIGHTH);
      sva_mean[b] = mean;
      next = sva_sum;
      oldest = sva_arrive - LAG;
      if (i_blk[b]) begin
        if (sva_arrive >= sva_first + LAG && sva_ring_valid_r[oldest&(SVA_RING-1)])
          next = sva_sum + sva_ring_step_r[oldest&(SVA_RING-1)] - (sva_sum >>> MEAN_FRAC);
        sva_before = sva_sum;
        sva_sum = next;
        sva_arrive++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_arrive_r <= 0;
      sva_known_r <= 0;
      sva_first_r <= 0;
      sva_sum_r <= 0;
      sva_before_r <= 0;
    end else begin
      automatic int unsigned known = sva_known_r;
      for (int b = 0; b < BPW; b++) begin
        if (i_step_blk[b]) begin
          sva_ring_step_r[known&(SVA_RING-1)]  <= longint'($signed(i_step[b]));
          sva_ring_valid_r[known&(SVA_RING-1)] <= i_step_valid[b];
          known++;
        end
      end
      sva_known_r <= known;
      sva_arrive_r <= sva_arrive;
      sva_first_r <= sva_first;
      sva_sum_r <= sva_sum;
      sva_before_r <= sva_before;
    end
  end

  a_sum_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (longint'(sum_last_r) == sva_sum_r) && (longint'(sum_before_r) == sva_before_r))
  else $error("mrd_unwrap_mean: sum %0d breaks the update rule (%0d)", sum_last_r, sva_sum_r);

  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sva_sum_r >= -(longint'(1) << (SUM_W - 1))) && (sva_sum_r < (longint'(1) << (SUM_W - 1))))
  else $error("mrd_unwrap_mean: sum %0d out of %0d bits", sva_sum_r, SUM_W);

  a_step_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_known_r + LAG >= sva_arrive)
  else $error("mrd_unwrap_mean: step of the block eight places back not known at arrival");

  for (genvar b = 0; b < BPW; b++) begin : g_sva
    logic signed [ANGLE_W-1:0] mean;
    if (b == 0) begin : g_first
      assign mean = o_mean[0];
    end else begin : g_second
      assign mean = i_blk[0] ? o_mean[1] : o_mean[0];
    end

    a_mean_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk[b] |-> ((i_restart ? 0 : longint'(mean)) == sva_mean[b]))
    else $error("mrd_unwrap_mean: mean of block %0d is not that of the sum two blocks back", b);
  end

  a_restart_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |=> (held_valid_r == '0))
  else $error("mrd_unwrap_mean: restart left a held step");
`endif

  // Cover points
  c_mean_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blk[0] && !i_restart && (o_mean[0] != '0));

endmodule
