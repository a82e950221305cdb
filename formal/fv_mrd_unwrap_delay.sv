// Formal harness of the mrd_unwrap delay line: one word, picked by the
// solver, leaves exactly at the latency of the carrier-recovery page with its
// sideband, data, block settings and new-frequency flag, step and far bit,
// and nothing valid leaves before the first word after reset
module fv_mrd_unwrap_delay
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 16,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_pick,
    input mrd_side_t                               i_side,
    input mrd_cr_cfg_t [     BPW-1:0]              i_blk_cfg,
    input mrd_sym_t    [PARALLEL-1:0]              i_x,
    input mrd_sym_t    [PARALLEL-1:0]              i_y,
    input logic                                    i_restart,
    input logic        [     BPW-1:0]              i_blk,
    input logic        [     BPW-1:0]              i_est_valid,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_x,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_y,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_theta_x,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_theta_y,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_track_x,
    input logic signed [     BPW-1:0][ANGLE_W-1:0] i_track_y
);

  // Latency from doc/carrier_recovery.rst (Timing). The rotation takes the
  // last three cycles and the angle stage starts LAT_UNWRAP cycles before
  // the output, which gives the delay line's own two latencies.
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned LAT = (PARALLEL == 16) ? 39 : (PARALLEL == 32) ? 37 : 36;
  localparam int unsigned DATA_LAT = LAT - 3;
  localparam int unsigned SECTIONS_LAT = LAT - 6;
  localparam int unsigned DEPTH = DATA_LAT - 1;
  localparam int unsigned ROW_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(LAT + 2);
  localparam int unsigned SETTINGS_W = 1 + (ANGLE_W - 2) + 4 * BPW;

  // New-frequency flags, step and far bit and the section codes of a word,
  // as the delay line packs them
  function automatic logic [SETTINGS_W-1:0] settings_of(mrd_side_t side,
                                                        mrd_cr_cfg_t [BPW-1:0] cfg);
    logic [BPW-1:0][2:0] sections;
    for (int b = 0; b < BPW; b++) sections[b] = cfg[b].sections;
    return {side.freq_far, side.freq_step, side.freq_new[BPW-1:0], sections};
  endfunction

  // The first and last symbol of a word stand for the data. The others ride
  // in the same rows under the same pointers and are cut from the proof to
  // keep it small.
  typedef struct packed {
    mrd_side_t side;
    mrd_sym_t  y_last;
    mrd_sym_t  x_first;
  } watched_t;

  typedef struct packed {
    mrd_side_t side;
    mrd_sym_t [PARALLEL-1:0] y;
    mrd_sym_t [PARALLEL-1:0] x;
  } row_t;

  function automatic watched_t watched(row_t row);
    return '{side: row.side, y_last: row.y[PARALLEL-1], x_first: row.x[0]};
  endfunction

  mrd_side_t side;

  mrd_unwrap #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_side     (i_side),
      .i_blk_cfg  (i_blk_cfg),
      .i_x        (i_x),
      .i_y        (i_y),
      .i_restart  (i_restart),
      .i_blk      (i_blk),
      .i_est_valid(i_est_valid),
      .i_phi_x    (i_phi_x),
      .i_phi_y    (i_phi_y),
      .i_theta_x  (i_theta_x),
      .i_theta_y  (i_theta_y),
      .i_track_x  (i_track_x),
      .i_track_y  (i_track_y),
      .o_side     (side),
      .o_x        (),
      .o_y        ()
  );

  // Environment: start in reset, the first flag on the block grid counted
  // from the release of reset, legal section codes
  logic started_r = 1'b0;
  logic [1:0] word_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) word_r <= '0;
    else word_r <= (word_r + 1'b1) & 2'(WPB - 1);
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_side.first == (word_r == '0));
    for (int b = 0; b < BPW; b++) begin
      assume (i_blk_cfg[b].sections <= 3'($clog2(SECTIONS_MAX)));
    end
  end

  // Cycles since reset, row written in this cycle, and the settings of the
  // block of this word
  logic [COUNT_W-1:0] since_r;
  logic [ROW_W-1:0] row_r;
  logic [SETTINGS_W-1:0] sections_in;
  logic [SETTINGS_W-1:0] hold_r;

  assign sections_in = i_side.first ? settings_of(i_side, i_blk_cfg) : hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
      row_r   <= '0;
      hold_r  <= settings_of('0, {BPW{CR_CFG_DEFAULT}});
    end else begin
      if (32'(since_r) < LAT) since_r <= since_r + 1'b1;
      row_r  <= (32'(row_r) == DEPTH - 1) ? '0 : row_r + 1'b1;
      hold_r <= sections_in;
    end
  end

  // Tagged word: the first word after reset with i_pick set. Its age counts
  // from 1 in the cycle after it entered and stops past LAT. A reset drops it.
  logic [COUNT_W-1:0] age_r;
  logic               picked_r;
  watched_t           tag_r;
  logic [SETTINGS_W-1:0] tag_sections_r;
  logic [ROW_W-1:0]   tag_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
      age_r    <= '0;
    end else if (!picked_r && i_pick) begin
      picked_r <= 1'b1;
      age_r    <= COUNT_W'(1);
    end else if (picked_r && 32'(age_r) <= LAT) begin
      age_r <= age_r + 1'b1;
    end
    if (i_rst_n && !picked_r && i_pick) begin
      tag_r          <= watched('{side: i_side, y: i_y, x: i_x});
      tag_sections_r <= sections_in;
      tag_row_r      <= row_r;
    end
  end

  // Rows of the tagged word and of the sections read in this cycle
  localparam int unsigned SECTIONS_AHEAD = DEPTH - SECTIONS_LAT + 1;

  logic [ROW_W-1:0] tag_row;
  logic [ROW_W-1:0] sections_row;

  assign tag_row = (age_r <= COUNT_W'(row_r)) ? ROW_W'(COUNT_W'(row_r) - age_r) :
      ROW_W'(COUNT_W'(row_r) + COUNT_W'(DEPTH) - age_r);
  assign sections_row = (32'(row_r) >= DEPTH - SECTIONS_AHEAD) ?
      row_r - ROW_W'(DEPTH - SECTIONS_AHEAD) : row_r + ROW_W'(SECTIONS_AHEAD);

  // Checks
  logic in_flight;

  assign in_flight = picked_r && 32'(age_r) <= LAT;

  always_comb begin
    if (started_r && i_rst_n) begin
      f_side : assert (!in_flight || 32'(age_r) != LAT || side == tag_r.side);
      f_data :
      assert (!in_flight || 32'(age_r) != DATA_LAT ||
          (u_dut.x_rot[0] == tag_r.x_first && u_dut.y_rot[PARALLEL-1] == tag_r.y_last));
      f_sections : assert (!in_flight || 32'(age_r) != SECTIONS_LAT || u_dut.u_delay.settings_out == tag_sections_r);
      f_quiet : assert (32'(since_r) >= LAT || !side.valid);

      // Pointers and fill level
      f_counts : assert (32'(row_r) < DEPTH && 32'(since_r) <= LAT && 32'(age_r) <= LAT + 1);
      f_tag_age : assert (!picked_r || age_r != '0);
      f_tag_since : assert (!in_flight || age_r <= since_r);
      f_tag_row : assert (!in_flight || 32'(age_r) >= DEPTH || tag_row_r == tag_row);
      f_write_pointer : assert (u_dut.u_delay.waddr_r == row_r);
      f_read_pointer :
      assert (32'(u_dut.u_delay.data_raddr_r) == ((32'(row_r) == DEPTH - 1) ? 0 : 32'(row_r) + 1));
      f_sections_pointer : assert (u_dut.u_delay.sections_raddr_r == sections_row);
      f_fill :
      assert (32'(u_dut.u_delay.fill_r) == ((32'(since_r) < DEPTH - 1) ? 32'(since_r) : DEPTH - 1));
      f_primed : assert (u_dut.u_delay.primed_r == (32'(since_r) >= DEPTH));
      f_hold : assert (u_dut.u_delay.hold_r == hold_r);

      // Nothing valid in the pipeline behind the RAM before the first word
      f_quiet_rot : assert (32'(since_r) >= DATA_LAT || !u_dut.side_rot.valid);
      f_quiet_stages :
      assert ((32'(since_r) > DATA_LAT || !u_dut.side_r[0].valid) &&
          (32'(since_r) > DATA_LAT + 1 || !u_dut.side_r[1].valid) &&
          (32'(since_r) > DATA_LAT + 2 || !u_dut.side_r[2].valid));

      // The tagged word on its way behind the RAM
      f_tag_ram_out :
      assert (!in_flight || 32'(age_r) != DEPTH || watched(u_dut.u_delay.row_out) == tag_r);
      f_tag_rot : assert (!in_flight || 32'(age_r) != DATA_LAT || u_dut.side_rot == tag_r.side);
      f_tag_stages :
      assert (!in_flight ||
          (32'(age_r) != DATA_LAT + 1 || u_dut.side_r[0] == tag_r.side) &&
          (32'(age_r) != DATA_LAT + 2 || u_dut.side_r[1] == tag_r.side));
    end
  end

  // The tagged word in its rows, and no stale valid flag in a row that the
  // delay line reads before it is written. read_slang defines SYNTHESIS, so
  // the data RAM is the macro branch of mrd_ram_1r1w, one 64-row tile deep.
  localparam int unsigned TILES = ($bits(row_t) + 63) / 64;

  logic [DEPTH-1:0][TILES*64-1:0] data_rows;
  logic [DEPTH-1:0][SETTINGS_W-1:0] sections_rows;

  for (genvar r = 0; r < DEPTH; r++) begin : g_row
    for (genvar w = 0; w < TILES; w++) begin : g_tile
      assign data_rows[r][64*w+:64] = u_dut.u_delay.u_data_ram.g_macro.g_d[0].g_w[w].g_m.u_m.mem[r];
    end
    assign sections_rows[r] = u_dut.u_delay.u_settings_ram.g_flops.mem[r];

    always_comb begin
      if (started_r && i_rst_n && in_flight && tag_row_r == ROW_W'(r)) begin
        if (32'(age_r) < DEPTH) begin
          f_tag_data_row : assert (watched(data_rows[r][$bits(row_t)-1:0]) == tag_r);
        end
        if (32'(age_r) < SECTIONS_LAT) begin
          f_tag_sections_row : assert (sections_rows[r] == tag_sections_r);
        end
      end
    end
  end

endmodule
