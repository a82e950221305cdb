// Section angles of one polarization. Every group of four symbols in the word
// gets the angle of its section, the block angle plus its share of the spread,
// and looks up the cosine and sine of that angle. Sections are never shorter
// than a group, so one lookup per group covers every SECTIONS setting.
module mrd_unwrap_angle
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL),
    localparam int unsigned GROUP_LEN = BLOCK_LEN / SECTIONS_MAX,
    localparam int unsigned GROUPS = PARALLEL / GROUP_LEN
) (
    input  logic                                  i_clk,
    // Word of the block at this stage (0 at 64 and 128)
    input  logic        [       1:0]              i_word,
    input  logic        [   BPW-1:0][        2:0] i_sections,
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_theta,
    // Two cycles later
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_cos,
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_sin
);

  localparam int unsigned SECTIONS_LOG2_MAX = $clog2(SECTIONS_MAX);
  localparam int unsigned BLOCK_GROUPS = ((PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN) / GROUP_LEN;
  localparam int unsigned POS_W = SECTIONS_LOG2_MAX;
  localparam int unsigned TILT_W = SECTIONS_LOG2_MAX + 2;
  localparam int unsigned INDEX_LSB = ANGLE_W - TRIG_ADDR_W + 1;
  localparam int unsigned SUM_W = INDEX_LSB + SECTIONS_LOG2_MAX + TRIG_ADDR_W;
  localparam int unsigned INDEX_ROUND = 2 ** (ANGLE_W - TRIG_ADDR_W) + 1;

  // With N = 2^s sections, section q of the block is turned by
  //   off = (theta*(2q + 1 - N) + N) >>> (s + 1)
  // and the table index is (phi + off + 32) >> 6. Both roundings nest, so we
  // scale phi and the index half-step by 2N and take one add:
  //   idx = (theta*(2q + 1 - N) + ((2*phi + 65) << s)) >> (s + 7)
  // Only the low ten bits of the index matter, so the sum wraps at SUM_W.

  function automatic logic [2:0] section_log2(logic [2:0] code);
    return (code > 3'(SECTIONS_LOG2_MAX)) ? 3'(SECTIONS_LOG2_MAX) : code;
  endfunction

  // 2q + 1 - N for the group at block position pos
  function automatic logic signed [TILT_W-1:0] tilt(logic [POS_W-1:0] pos, logic [2:0] s);
    logic [POS_W-1:0] section;
    section = pos >> (3'(SECTIONS_LOG2_MAX) - s);
    return $signed({1'b0, section, 1'b1}) - $signed(TILT_W'(1) << s);
  endfunction

  // Tilt product and scaled angle
  logic        [   BPW-1:0][      2:0] shift;
  logic signed [   BPW-1:0][SUM_W-1:0] base_nxt;
  logic signed [GROUPS-1:0][SUM_W-1:0] prod_nxt;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      logic signed [SUM_W-1:0] phi_scaled;
      shift[b] = section_log2(i_sections[b]);
      phi_scaled = SUM_W'($signed({i_phi[b], 1'b0})) + SUM_W'(INDEX_ROUND);
      base_nxt[b] = phi_scaled <<< shift[b];
    end
    for (int g = 0; g < GROUPS; g++) begin
      logic [POS_W-1:0] pos;
      logic signed [TILT_W-1:0] weight;
      pos = POS_W'(int'(i_word) * BLOCK_GROUPS + g % BLOCK_GROUPS);
      weight = tilt(pos, shift[g/BLOCK_GROUPS]);
      prod_nxt[g] = $signed(i_theta[g/BLOCK_GROUPS]) * weight;
    end
  end

  logic        [   BPW-1:0][      2:0] shift_r;
  logic signed [   BPW-1:0][SUM_W-1:0] base_r;
  logic signed [GROUPS-1:0][SUM_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    shift_r <= shift;
    base_r  <= base_nxt;
    prod_r  <= prod_nxt;
  end

  // Table index
  logic [GROUPS-1:0][TRIG_ADDR_W-1:0] index_nxt;
  logic [GROUPS-1:0][TRIG_ADDR_W-1:0] index_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [SUM_W-1:0] sum;
      sum = prod_r[g] + base_r[g/BLOCK_GROUPS];
      index_nxt[g] = TRIG_ADDR_W'(sum >> (INDEX_LSB + 32'(shift_r[g/BLOCK_GROUPS])));
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= index_nxt;
  end

  // Table lookup
  logic signed [GROUPS-1:0][TRIG_W-1:0] cos_r;
  logic signed [GROUPS-1:0][TRIG_W-1:0] sin_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_lookup
    mrd_trig_lookup u_lookup (
        .i_clk  (i_clk),
        .i_index(index_r[g]),
        .o_cos  (cos_r[g]),
        .o_sin  (sin_r[g])
    );
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

  // Assertions
`ifndef SYNTHESIS
  a_word_in_block :
  assert property (@(posedge i_clk) 32'(i_word) * BLOCK_GROUPS < SECTIONS_MAX)
  else $error("mrd_unwrap_angle: word %0d beyond the block", i_word);
`endif

endmodule
