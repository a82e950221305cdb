// Per-lane DC removal for one ADC lane.
// We keep a running mean of the lane, updated once per valid word from the full word
// sum with step 2^-shift, and subtract it (rounded to the output LSB) from the samples
// scaled by 2^FE_FRAC. The mean is tracked on the raw input, so the pipelined adder
// tree only delays the estimate and never sits inside a feedback loop.
module mrd_fe_dc
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned SHIFT_W = 4,
    localparam int unsigned EST_W = $bits(mrd_reg_pkg::mrd_fe_est_t) / 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic        [ADC_W*PARALLEL-1:0] i_data,
    input  logic                             i_en,
    input  logic                             i_freeze,
    input  logic        [       SHIFT_W-1:0] i_shift,
    output logic signed [          FE_W-1:0] o_data  [PARALLEL],
    output logic signed [         EST_W-1:0] o_dc
);

  localparam int unsigned LEVELS = $clog2(PARALLEL);
  localparam int unsigned TREE_STAGES = (LEVELS + 1) / 2;

  // The estimate is read out with 4 fraction bits below the output LSB, and the
  // accumulator keeps 15 more so that the largest step still resolves.
  localparam int unsigned EST_FRAC = FE_FRAC + 4;
  localparam int unsigned SHIFT_MAX = (1 << SHIFT_W) - 1;
  localparam int unsigned ACC_FRAC = EST_FRAC + SHIFT_MAX;
  localparam int unsigned ACC_W = ADC_W + ACC_FRAC;
  localparam int unsigned APPLY_DROP = ACC_FRAC - FE_FRAC;
  localparam int unsigned APPLY_W = ADC_W + FE_FRAC + 1;
  localparam int unsigned DIFF_W = APPLY_W + 1;

  localparam logic signed [DIFF_W-1:0] OUT_MAX = DIFF_W'((1 << (FE_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] OUT_MIN = -DIFF_W'(1 << (FE_W - 1));
  localparam logic signed [ACC_W:0] APPLY_ROUND = (ACC_W + 1)'(1 << (APPLY_DROP - 1));

  logic signed [ADC_W-1:0] sample[PARALLEL];
  logic signed [APPLY_W-1:0] apply_r;
  logic signed [FE_W-1:0] data_nxt[PARALLEL];

  logic [TREE_STAGES-1:0] upd_r;
  logic signed [ACC_W-1:0] term_nxt;
  logic signed [ACC_W-1:0] term_r;
  logic [SHIFT_W-1:0] term_shift_r;
  logic term_upd_r;
  logic signed [ACC_W:0] acc_sum;
  logic signed [ACC_W-1:0] acc_nxt;
  logic signed [ACC_W-1:0] acc_r;

  // Masked input samples
  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      sample[k] = i_valid ? $signed(i_data[ADC_W*k+:ADC_W]) : '0;
    end
  end

  // Scale, subtract and saturate
  always_comb begin
    logic signed [DIFF_W-1:0] diff;
    for (int k = 0; k < PARALLEL; k++) begin
      diff = (DIFF_W'(sample[k]) <<< FE_FRAC) - (i_en ? DIFF_W'(apply_r) : '0);
      if (!i_valid) begin
        data_nxt[k] = '0;
      end else if (diff > OUT_MAX) begin
        data_nxt[k] = OUT_MAX[FE_W-1:0];
      end else if (diff < OUT_MIN) begin
        data_nxt[k] = OUT_MIN[FE_W-1:0];
      end else begin
        data_nxt[k] = diff[FE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= data_nxt;
  end

  // Word sum, two adder levels per register
  for (genvar level = 1; level <= LEVELS; level++) begin : g_tree
    localparam int unsigned NODES = PARALLEL >> level;
    localparam int unsigned NODE_W = ADC_W + level;
    logic signed [NODE_W-1:0] node_nxt[NODES];
    logic signed [NODE_W-1:0] node[NODES];

    if (level == 1) begin : g_leaf
      always_comb begin
        for (int n = 0; n < NODES; n++) begin
          node_nxt[n] = NODE_W'(sample[2*n]) + NODE_W'(sample[2*n+1]);
        end
      end
    end else begin : g_inner
      always_comb begin
        for (int n = 0; n < NODES; n++) begin
          node_nxt[n] = NODE_W'(g_tree[level-1].node[2*n]) + NODE_W'(g_tree[level-1].node[2*n+1]);
        end
      end
    end

    if ((LEVELS - level) % 2 == 0) begin : g_reg
      logic signed [NODE_W-1:0] node_r[NODES];

      always_ff @(posedge i_clk) begin
        node_r <= node_nxt;
      end

      assign node = node_r;
    end else begin : g_wire
      assign node = node_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r <= '0;
    end else begin
      upd_r <= TREE_STAGES'({upd_r, i_valid});
    end
  end

  // Word mean in accumulator units, step applied
  assign term_nxt = (ACC_W'(g_tree[LEVELS].node[0]) <<< (ACC_FRAC - LEVELS)) >>> i_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_upd_r <= 1'b0;
    end else begin
      term_upd_r <= upd_r[TREE_STAGES-1];
    end
    term_r <= term_nxt;
    term_shift_r <= i_shift;
  end

  // Mean update: acc + (mean - acc) * 2^-shift
  assign acc_sum = (ACC_W + 1)'(acc_r) - (ACC_W + 1)'(acc_r >>> term_shift_r)
      + (ACC_W + 1)'(term_r);
  assign acc_nxt = acc_sum[ACC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (!i_en) begin
      acc_r <= '0;
    end else if (term_upd_r && !i_freeze) begin
      acc_r <= acc_nxt;
    end
  end

  // Mean rounded to the output LSB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= '0;
    end else begin
      apply_r <= APPLY_W'(((ACC_W + 1)'(acc_r) + APPLY_ROUND) >>> APPLY_DROP);
    end
  end

  assign o_dc = EST_W'($signed(acc_r[ACC_W-1:ACC_FRAC-EST_FRAC]));

  // Checks
  a_acc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_sum[ACC_W] == acc_sum[ACC_W-1]);

  a_invalid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid |=> (o_data[0] == '0) && (o_data[PARALLEL-1] == '0));

  a_invalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##(TREE_STAGES+2) ($stable(
      acc_r
  ) || !$past(
      i_en
  )));

  a_freeze_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_en && i_freeze) |=> $stable(acc_r));

  a_disabled_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> (acc_r == '0));

endmodule
