// Mueller-Muller timing detector on the slicer output. With decisions d and
// soft symbols y = d + e the error of a pair is Re{d[n-1]* e[n] - d[n]* e[n-1]},
// because Re{d[n-1]* d[n] - d[n]* d[n-1]} is zero. Decisions enter as their
// level index |level| / 64 with the sign, so every product is a short add.
module mrd_ted_mm
  import mrd_pkg::*;
  import mrd_ted_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  mrd_cr_sym_t [ PARALLEL-1:0] i_level_x,
    input  mrd_cr_sym_t [ PARALLEL-1:0] i_level_y,
    input  mrd_cr_sym_t [ PARALLEL-1:0] i_err_x,
    input  mrd_cr_sym_t [ PARALLEL-1:0] i_err_y,
    output logic                        o_valid,
    output logic signed [TED_ERR_W-1:0] o_err
);

  localparam int unsigned PAIRS = 2 * TED_PAIRS;
  localparam int unsigned PROD_W = CR_W + MM_INDEX_W;
  localparam int unsigned PAIR_W = PROD_W + 2;
  localparam int unsigned HALF_W = PAIR_W + 2;

  typedef logic signed [MM_INDEX_W-1:0] index_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    index_t re;
    index_t im;
  } index_sym_t;

  function automatic index_t level_index(logic signed [CR_W-1:0] level);
    logic [CR_W-1:0] mag;
    mag = level[CR_W-1] ? CR_W'(-level) : CR_W'(level);
    mag = mag >> MM_LEVEL_SHIFT;
    return level[CR_W-1] ? -index_t'(mag) : index_t'(mag);
  endfunction

  // Stage 1: pick the pairs, decisions as level indices
  index_sym_t  [PAIRS-1:0] da_r;
  index_sym_t  [PAIRS-1:0] db_r;
  mrd_cr_sym_t [PAIRS-1:0] ea_r;
  mrd_cr_sym_t [PAIRS-1:0] eb_r;
  logic                    valid_s1_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TED_PAIRS; j++) begin
      da_r[j].re           <= level_index(i_level_x[pair_pos(PARALLEL, j)-1].re);
      da_r[j].im           <= level_index(i_level_x[pair_pos(PARALLEL, j)-1].im);
      db_r[j].re           <= level_index(i_level_x[pair_pos(PARALLEL, j)].re);
      db_r[j].im           <= level_index(i_level_x[pair_pos(PARALLEL, j)].im);
      ea_r[j]              <= i_err_x[pair_pos(PARALLEL, j)-1];
      eb_r[j]              <= i_err_x[pair_pos(PARALLEL, j)];
      da_r[TED_PAIRS+j].re <= level_index(i_level_y[pair_pos(PARALLEL, j)-1].re);
      da_r[TED_PAIRS+j].im <= level_index(i_level_y[pair_pos(PARALLEL, j)-1].im);
      db_r[TED_PAIRS+j].re <= level_index(i_level_y[pair_pos(PARALLEL, j)].re);
      db_r[TED_PAIRS+j].im <= level_index(i_level_y[pair_pos(PARALLEL, j)].im);
      ea_r[TED_PAIRS+j]    <= i_err_y[pair_pos(PARALLEL, j)-1];
      eb_r[TED_PAIRS+j]    <= i_err_y[pair_pos(PARALLEL, j)];
    end
  end

  // Stage 2: products with the level indices
  prod_t [PAIRS-1:0][3:0] prod_r;
  logic                   valid_s2_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      prod_r[j][0] <= da_r[j].re * eb_r[j].re;
      prod_r[j][1] <= da_r[j].im * eb_r[j].im;
      prod_r[j][2] <= db_r[j].re * ea_r[j].re;
      prod_r[j][3] <= db_r[j].im * ea_r[j].im;
    end
  end

  // Stage 3: detector per pair
  logic signed [PAIR_W-1:0] pair_r     [PAIRS];
  logic                     valid_s3_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      pair_r[j] <= (PAIR_W'(prod_r[j][0]) + PAIR_W'(prod_r[j][1])) -
          (PAIR_W'(prod_r[j][2]) + PAIR_W'(prod_r[j][3]));
    end
  end

  // Stage 4: two sums of four
  logic signed [HALF_W-1:0] half_r     [2];
  logic                     valid_s4_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      half_r[h] <= (HALF_W'(pair_r[4*h]) + HALF_W'(pair_r[4*h+1])) +
          (HALF_W'(pair_r[4*h+2]) + HALF_W'(pair_r[4*h+3]));
    end
  end

  // Stage 5: word error
  always_ff @(posedge i_clk) begin
    o_err <= TED_ERR_W'(half_r[0]) + TED_ERR_W'(half_r[1]);
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      o_valid    <= 1'b0;
    end else begin
      valid_s1_r <= i_valid;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      o_valid    <= valid_s4_r;
    end
  end

  // Assertions
  a_valid_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* 6] |-> o_valid == $past(
      i_valid, 5
  ));

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_s1_r |-> da_r[0].re != index_t'(-4) && db_r[0].re != index_t'(-4));

endmodule
