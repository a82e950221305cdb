// Cosine and sine of a table index. We keep only the first quadrant of the
// shared table and fold the other three onto it by swapping and negating,
// which gives exactly the entries of the full table at a quarter of its size.
module mrd_trig_lookup
  import mrd_pkg::*;
(
    input  logic                          i_clk,
    input  logic        [TRIG_ADDR_W-1:0] i_index,
    output logic signed [     TRIG_W-1:0] o_cos,
    output logic signed [     TRIG_W-1:0] o_sin
);

  localparam int unsigned OFFSET_W = TRIG_ADDR_W - 2;
  localparam int unsigned QUARTER = 1 << OFFSET_W;

  typedef logic [TRIG_W-2:0] magnitude_t;
  typedef magnitude_t [QUARTER-1:0] quarter_t;

  function automatic quarter_t quarter_cos();
    for (int i = 0; i < QUARTER; i++) begin
      quarter_cos[i] = magnitude_t'(mrd_trig_pkg::COS_TABLE[i]);
    end
  endfunction

  function automatic quarter_t quarter_sin();
    for (int i = 0; i < QUARTER; i++) begin
      quarter_sin[i] = magnitude_t'(mrd_trig_pkg::SIN_TABLE[i]);
    end
  endfunction

  localparam quarter_t COS_QUARTER = quarter_cos();
  localparam quarter_t SIN_QUARTER = quarter_sin();

  // First quadrant
  logic        [         1:0] quadrant;
  logic        [OFFSET_W-1:0] offset;
  logic signed [  TRIG_W-1:0] cos_first;
  logic signed [  TRIG_W-1:0] sin_first;

  assign {quadrant, offset} = i_index;
  assign cos_first = $signed({1'b0, COS_QUARTER[offset]});
  assign sin_first = $signed({1'b0, SIN_QUARTER[offset]});

  // Fold
  logic signed [TRIG_W-1:0] cos_nxt;
  logic signed [TRIG_W-1:0] sin_nxt;

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_nxt = cos_first;
        sin_nxt = sin_first;
      end
      2'd1: begin
        cos_nxt = -sin_first;
        sin_nxt = cos_first;
      end
      2'd2: begin
        cos_nxt = -cos_first;
        sin_nxt = -sin_first;
      end
      default: begin
        cos_nxt = sin_first;
        sin_nxt = -cos_first;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_cos <= cos_nxt;
    o_sin <= sin_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  a_fold_exact :
  assert property (@(posedge i_clk)
      cos_nxt == mrd_trig_pkg::COS_TABLE[i_index] && sin_nxt == mrd_trig_pkg::SIN_TABLE[i_index])
  else $error("mrd_trig_lookup: folded entry differs from the table at %0d", i_index);
`endif

endmodule
