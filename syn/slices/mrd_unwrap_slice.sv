// Layout slice of mrd_unwrap: the quadrant chain and section angles of one
// polarization. The unit's slowest path runs from the estimate ports through the
// chain's block select into the tilt product of mrd_unwrap_angle, and both ends
// stay ports and flops here. Restart, word and sections come from registers in
// the unit, so they are registered here too.
module mrd_unwrap_slice
  import mrd_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned GROUPS   = PARALLEL / (BLOCK_LEN / SECTIONS_MAX)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_restart,
    input  logic        [   BPW-1:0]              i_blk,
    input  logic        [   BPW-1:0]              i_est_valid,
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [   BPW-1:0][ANGLE_W-1:0] i_theta,
    input  logic        [       1:0]              i_word,
    input  logic        [   BPW-1:0][        2:0] i_sections,
    output logic        [   BPW-1:0][        1:0] o_quad,
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_cos,
    output logic signed [GROUPS-1:0][ TRIG_W-1:0] o_sin
);

  logic                               restart_r;
  logic        [    1:0]              word_r;
  logic        [BPW-1:0][        2:0] sections_r;
  logic signed [BPW-1:0][ANGLE_W-1:0] phi;
  logic signed [BPW-1:0][ANGLE_W-1:0] theta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
    end else begin
      restart_r <= i_restart;
    end
    word_r     <= i_word;
    sections_r <= i_sections;
  end

  mrd_unwrap_chain #(
      .PARALLEL(PARALLEL)
  ) u_chain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_restart  (restart_r),
      .i_blk      (i_blk),
      .i_est_valid(i_est_valid),
      .i_phi      (i_phi),
      .i_theta    (i_theta),
      .o_phi      (phi),
      .o_theta    (theta),
      .o_quad     (o_quad)
  );

  mrd_unwrap_angle #(
      .PARALLEL(PARALLEL)
  ) u_angle (
      .i_clk     (i_clk),
      .i_word    (word_r),
      .i_sections(sections_r),
      .i_phi     (phi),
      .i_theta   (theta),
      .o_cos     (o_cos),
      .o_sin     (o_sin)
  );

endmodule
