// Quadrant unwrap and sectioned phase compensation. The symbols of both
// polarizations wait in a delay line until the SBPS angle and spreads of their
// block arrive. Per polarization a quadrant chain carries the history angle,
// the advance and the count from block to block and gives the block angle,
// every group of four symbols gets its section angle from the table, and the
// delayed word is rotated back and turned by the count.
module mrd_unwrap
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  mrd_side_t                               i_side,
    input  mrd_cr_cfg_t [     BPW-1:0]              i_blk_cfg,
    input  mrd_sym_t    [PARALLEL-1:0]              i_x,
    input  mrd_sym_t    [PARALLEL-1:0]              i_y,
    input  logic                                    i_restart,
    // Estimates, LAT_SBPS cycles after the last word of the block
    input  logic        [     BPW-1:0]              i_blk,
    input  logic        [     BPW-1:0]              i_est_valid,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_x,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_phi_y,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_theta_x,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_theta_y,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_track_x,
    input  logic signed [     BPW-1:0][ANGLE_W-1:0] i_track_y,
    // lat_cr(PARALLEL) cycles after the input word
    output mrd_side_t                               o_side,
    output mrd_cr_sym_t [PARALLEL-1:0]              o_x,
    output mrd_cr_sym_t [PARALLEL-1:0]              o_y
);

  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned LAT = lat_cr(PARALLEL);
  localparam int unsigned ANGLE_STAGES = 3;
  localparam int unsigned ROTATE_STAGES = 3;
  localparam int unsigned SECTIONS_LAT = LAT - LAT_UNWRAP;
  localparam int unsigned DATA_LAT = LAT - ROTATE_STAGES;
  localparam int unsigned GROUP_LEN = BLOCK_LEN / SECTIONS_MAX;
  localparam int unsigned GROUPS = PARALLEL / GROUP_LEN;
  localparam logic [1:0] WORD_MASK = 2'(WPB - 1);

  if (ANGLE_STAGES + ROTATE_STAGES != LAT_UNWRAP) begin : g_lat_check
    $error("mrd_unwrap: angle and rotation stages do not add up to LAT_UNWRAP");
  end

  // Word of the block at the input and at the angle stage
  logic [1:0] word_in_r;
  logic [1:0] word_angle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_in_r <= '0;
    end else begin
      word_in_r <= (word_in_r + 1'b1) & WORD_MASK;
    end
  end

  assign word_angle = (word_in_r - 2'(SECTIONS_LAT)) & WORD_MASK;

  // Delay line
  logic        [     BPW-1:0][2:0] sections;
  logic        [     BPW-1:0]      freq_new;
  logic signed [ ANGLE_W-3:0]      freq_step;
  logic                            freq_far;
  mrd_side_t                       side_rot;
  mrd_sym_t    [PARALLEL-1:0]      x_rot;
  mrd_sym_t    [PARALLEL-1:0]      y_rot;

  mrd_unwrap_delay #(
      .PARALLEL    (PARALLEL),
      .DATA_LAT    (DATA_LAT),
      .SECTIONS_LAT(SECTIONS_LAT)
  ) u_delay (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_side     (i_side),
      .i_blk_cfg  (i_blk_cfg),
      .i_x        (i_x),
      .i_y        (i_y),
      .o_sections (sections),
      .o_freq_new (freq_new),
      .o_freq_step(freq_step),
      .o_freq_far (freq_far),
      .o_side     (side_rot),
      .o_x        (x_rot),
      .o_y        (y_rot)
  );

  // Restart, moved to the cycle in which the estimates of the first block it
  // acts on arrive
  logic [LAT_SBPS-1:0] restart_r;
  logic                restart_est;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '0;
    end else begin
      restart_r <= {restart_r[LAT_SBPS-2:0], i_restart};
    end
  end

  assign restart_est = restart_r[LAT_SBPS-1];

  // Quadrant chains
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi_y;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_x;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta_y;
  logic        [BPW-1:0][        1:0] quad_x;
  logic        [BPW-1:0][        1:0] quad_y;

  mrd_unwrap_chain #(
      .PARALLEL(PARALLEL)
  ) u_chain_x (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (restart_est),
      .i_blk      (i_blk),
      .i_est_valid(i_est_valid),
      .i_phi      (i_phi_x),
      .i_theta    (i_theta_x),
      .i_track    (i_track_x),
      .i_freq_new (freq_new),
      .i_freq_step(freq_step),
      .i_freq_far (freq_far),
      .o_theta    (theta_x),
      .o_phi      (phi_x),
      .o_quad     (quad_x)
  );

  mrd_unwrap_chain #(
      .PARALLEL(PARALLEL)
  ) u_chain_y (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (restart_est),
      .i_blk      (i_blk),
      .i_est_valid(i_est_valid),
      .i_phi      (i_phi_y),
      .i_theta    (i_theta_y),
      .i_track    (i_track_y),
      .i_freq_new (freq_new),
      .i_freq_step(freq_step),
      .i_freq_far (freq_far),
      .o_theta    (theta_y),
      .o_phi      (phi_y),
      .o_quad     (quad_y)
  );

  // Section angles
  logic signed [GROUPS-1:0][TRIG_W-1:0] cos_x;
  logic signed [GROUPS-1:0][TRIG_W-1:0] sin_x;
  logic signed [GROUPS-1:0][TRIG_W-1:0] cos_y;
  logic signed [GROUPS-1:0][TRIG_W-1:0] sin_y;

  mrd_unwrap_angle #(
      .PARALLEL(PARALLEL)
  ) u_angle_x (
      .i_clk     (i_clk),
      .i_word    (word_angle),
      .i_sections(sections),
      .i_theta   (theta_x),
      .i_phi     (phi_x),
      .o_cos     (cos_x),
      .o_sin     (sin_x)
  );

  mrd_unwrap_angle #(
      .PARALLEL(PARALLEL)
  ) u_angle_y (
      .i_clk     (i_clk),
      .i_word    (word_angle),
      .i_sections(sections),
      .i_theta   (theta_y),
      .i_phi     (phi_y),
      .o_cos     (cos_y),
      .o_sin     (sin_y)
  );

  // Rotation
  mrd_unwrap_rotate #(
      .PARALLEL(PARALLEL)
  ) u_rotate_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sym  (x_rot),
      .i_cos  (cos_x),
      .i_sin  (sin_x),
      .i_quad (quad_x),
      .o_sym  (o_x)
  );

  mrd_unwrap_rotate #(
      .PARALLEL(PARALLEL)
  ) u_rotate_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sym  (y_rot),
      .i_cos  (cos_y),
      .i_sin  (sin_y),
      .i_quad (quad_y),
      .o_sym  (o_y)
  );

  // Sideband beside the rotation
  mrd_side_t [ROTATE_STAGES-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r <= {side_r[ROTATE_STAGES-2:0], side_rot};
    end
  end

  assign o_side = side_r[ROTATE_STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  // The history behind this check is only a few hundred flops in simulation
  /* verilator lint_off TICKCOUNT */
  a_side_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* LAT] |=> o_side == $past(
      i_side, LAT
  ))
  else $error("mrd_unwrap: o_side is not i_side delayed by lat_cr");
  /* verilator lint_on TICKCOUNT */

  // No valid word leaves before the first word after reset has come through
  logic [$clog2(LAT+1)-1:0] sva_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sva_since_r <= '0;
    else if (32'(sva_since_r) < LAT) sva_since_r <= sva_since_r + 1'b1;
  end

  a_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(sva_since_r) < LAT) |-> !o_side.valid)
  else $error("mrd_unwrap: valid word out within lat_cr of reset");

  a_first_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.first == (word_in_r == '0))
  else $error("mrd_unwrap: first flag off the block grid");

  a_estimate_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_blk != '0) |-> (word_angle == '0))
  else $error("mrd_unwrap: estimates off the block grid");

  a_estimate_every_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* SECTIONS_LAT + 1] ##0 (word_angle == '0) |-> (i_blk == '1))
  else $error("mrd_unwrap: block without an estimate slot");

  for (genvar b = 0; b < BPW; b++) begin : g_sva
    a_sections_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_side.first |-> (i_blk_cfg[b].sections <= 3'($clog2(
        SECTIONS_MAX
    ))))
    else $error("mrd_unwrap: SECTIONS code %0d at position %0d", i_blk_cfg[b].sections, b);
  end
`endif

endmodule
