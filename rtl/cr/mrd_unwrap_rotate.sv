// Compensation of one polarization's delayed word
module mrd_unwrap_rotate
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL),
    localparam int unsigned GROUP_LEN = BLOCK_LEN / SECTIONS_MAX,
    localparam int unsigned GROUPS = PARALLEL / GROUP_LEN
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  mrd_sym_t    [PARALLEL-1:0]             i_sym,
    input  logic signed [  GROUPS-1:0][TRIG_W-1:0] i_cos,
    input  logic signed [  GROUPS-1:0][TRIG_W-1:0] i_sin,
    input  logic        [     BPW-1:0][       1:0] i_quad,
    // Three cycles later
    output mrd_cr_sym_t [PARALLEL-1:0]             o_sym
);

  localparam int unsigned BLOCK_SLOTS = (PARALLEL < BLOCK_LEN) ? PARALLEL : BLOCK_LEN;

  // Products and rounding, one slot per symbol
  mrd_cr_sym_t [PARALLEL-1:0] rot_r;

  for (genvar s = 0; s < PARALLEL; s++) begin : g_slot
    mrd_unwrap_slot u_slot (
        .i_clk(i_clk),
        .i_sym(i_sym[s]),
        .i_cos(i_cos[s/GROUP_LEN]),
        .i_sin(i_sin[s/GROUP_LEN]),
        .o_rot(rot_r[s])
    );
  end

  // Quadrant
  logic [BPW-1:0][1:0] quad_e4_r;
  logic [BPW-1:0][1:0] quad_e5_r;
  mrd_cr_sym_t [PARALLEL-1:0] sym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_e4_r <= '0;
      quad_e5_r <= '0;
    end else begin
      quad_e4_r <= i_quad;
      quad_e5_r <= quad_e4_r;
    end
  end

  mrd_cr_sym_t [PARALLEL-1:0] sym_nxt;

  always_comb begin
    for (int s = 0; s < PARALLEL; s++) begin
      unique case (quad_e5_r[s/BLOCK_SLOTS])
        2'd0: sym_nxt[s] = rot_r[s];
        2'd1: sym_nxt[s] = '{re: rot_r[s].im, im: -rot_r[s].re};
        2'd2: sym_nxt[s] = '{re: -rot_r[s].re, im: -rot_r[s].im};
        default: sym_nxt[s] = '{re: -rot_r[s].im, im: rot_r[s].re};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    sym_r <= sym_nxt;
  end

  assign o_sym = sym_r;

  // Assertions
`ifndef SYNTHESIS
  // A symbol of at most 512 x 512 and a table entry give at most 724 after
  // rounding. The products hold uninitialised values for a few cycles after
  // power-up, hence the wait after reset.
  localparam logic signed [CR_W-1:0] ROT_LIMIT = CR_W'(724);

  for (genvar s = 0; s < PARALLEL; s++) begin : g_sva
    a_rot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n [* 3] |-> (rot_r[s].re >= -ROT_LIMIT) && (rot_r[s].re <= ROT_LIMIT) &&
        (rot_r[s].im >= -ROT_LIMIT) && (rot_r[s].im <= ROT_LIMIT))
    else $error("mrd_unwrap_rotate: slot %0d rotated beyond %0d", s, ROT_LIMIT);
  end
`endif

endmodule
