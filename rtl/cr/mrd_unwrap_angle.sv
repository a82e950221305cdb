// Section angles of one polarization. Every group of four symbols in the word
// gets the angle of its section, the block angle plus its share of the spread,
// and looks up the cosine and sine of that angle. Sections are never shorter
// than a group, so one lookup per group covers every SECTIONS setting. The
// spread arrives with the estimates and the block angle two cycles later, so
// the section offsets are ready when the angle comes.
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
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_theta,
    // Two cycles after the spread
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_phi,
    // Three cycles after the spread
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_cos,
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_sin
);

  localparam int unsigned SECTIONS_LOG2_MAX = $clog2(SECTIONS_MAX);
  localparam int unsigned BLOCK_GROUPS = ((PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN) / GROUP_LEN;
  localparam int unsigned POS_W = SECTIONS_LOG2_MAX;
  localparam int unsigned TILT_W = SECTIONS_LOG2_MAX + 2;
  localparam int unsigned PROD_W = ANGLE_W + TILT_W;
  localparam int unsigned INDEX_LSB = ANGLE_W - TRIG_ADDR_W;
  localparam logic signed [PROD_W-1:0] OFFSET_ROUND = PROD_W'(2 ** INDEX_LSB + 1);

  // With N = 2^s sections, section q of the block is turned by
  //   off = (theta*(2q + 1 - N) + N) >>> (s + 1)
  // and the table index is (phi + off + 32) >> 6. The half index step nests
  // into the offset, off + 32 = (theta*(2q + 1 - N) + (65 << s)) >>> (s + 1),
  // so the angle takes one add. Only the low ten bits of the index matter, so
  // the offset and the sum wrap at ANGLE_W.

  function automatic logic [2:0] section_log2(logic [2:0] code);
    return (code > 3'(SECTIONS_LOG2_MAX)) ? 3'(SECTIONS_LOG2_MAX) : code;
  endfunction

  // 2q + 1 - N for the group at block position pos
  function automatic logic signed [TILT_W-1:0] tilt(logic [POS_W-1:0] pos, logic [2:0] s);
    logic [POS_W-1:0] section;
    section = pos >> (3'(SECTIONS_LOG2_MAX) - s);
    return $signed({1'b0, section, 1'b1}) - $signed(TILT_W'(1) << s);
  endfunction

  // Tilt product
  logic        [   BPW-1:0][       2:0] shift;
  logic signed [GROUPS-1:0][PROD_W-1:0] prod_nxt;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      shift[b] = section_log2(i_sections[b]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      logic [POS_W-1:0] pos;
      logic signed [TILT_W-1:0] weight;
      pos = POS_W'(int'(i_word) * BLOCK_GROUPS + g % BLOCK_GROUPS);
      weight = tilt(pos, shift[g/BLOCK_GROUPS]);
      prod_nxt[g] = PROD_W'($signed(i_theta[g/BLOCK_GROUPS])) * PROD_W'(weight);
    end
  end

  logic        [   BPW-1:0][       2:0] shift_r;
  logic signed [GROUPS-1:0][PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    shift_r <= shift;
    prod_r  <= prod_nxt;
  end

  // Section offset with the half index step
  logic signed [GROUPS-1:0][ANGLE_W-1:0] offset_nxt;
  logic signed [GROUPS-1:0][ANGLE_W-1:0] offset_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [2:0] s;
      s = shift_r[g/BLOCK_GROUPS];
      offset_nxt[g] = ANGLE_W'((prod_r[g] + (OFFSET_ROUND <<< s)) >>> (s + 3'd1));
    end
  end

  always_ff @(posedge i_clk) begin
    offset_r <= offset_nxt;
  end

  // Table index
  logic [GROUPS-1:0][TRIG_ADDR_W-1:0] index;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      index[g] = TRIG_ADDR_W'(ANGLE_W'(i_phi[g/BLOCK_GROUPS] + offset_r[g]) >> INDEX_LSB);
    end
  end

  // Table lookup
  logic signed [GROUPS-1:0][TRIG_W-1:0] cos_r;
  logic signed [GROUPS-1:0][TRIG_W-1:0] sin_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_lookup
    mrd_trig_lookup u_lookup (
        .i_clk  (i_clk),
        .i_index(index[g]),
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
