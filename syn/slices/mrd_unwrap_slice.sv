// Layout slice of mrd_unwrap: the quadrant chain and section angles of one
// polarization. The estimate ports feed the chain's history-free sums, the
// history chain closes on itself and feeds the block angle into the table
// index, and both ends stay ports and flops here. Restart, word, sections
// and the new-frequency flag, step and far bit come from registers in the
// unit, so they are registered here too.
module mrd_unwrap_slice
  import mrd_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned GROUPS   = PARALLEL / (BLOCK_LEN / SECTIONS_MAX)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_restart,
    input  logic        [    BPW-1:0]              i_blk,
    input  logic        [    BPW-1:0]              i_est_valid,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_phi,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_theta,
    input  logic signed [    BPW-1:0][ANGLE_W-1:0] i_track,
    input  logic        [    BPW-1:0]              i_freq_new,
    input  logic signed [ANGLE_W-3:0]              i_freq_step,
    input  logic                                   i_freq_far,
    input  logic        [        1:0]              i_word,
    input  logic        [    BPW-1:0][        2:0] i_sections,
    output logic        [    BPW-1:0][        1:0] o_quad,
    output logic signed [ GROUPS-1:0][ TRIG_W-1:0] o_cos,
    output logic signed [ GROUPS-1:0][ TRIG_W-1:0] o_sin
);

  logic                                   restart_r;
  logic        [        1:0]              word_r;
  logic        [    BPW-1:0][        2:0] sections_r;
  logic        [    BPW-1:0]              freq_new_r;
  logic signed [ANGLE_W-3:0]              freq_step_r;
  logic                                   freq_far_r;
  logic signed [    BPW-1:0][ANGLE_W-1:0] phi;
  logic signed [    BPW-1:0][ANGLE_W-1:0] theta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
    end else begin
      restart_r <= i_restart;
    end
    word_r      <= i_word;
    sections_r  <= i_sections;
    freq_new_r  <= i_freq_new;
    freq_step_r <= i_freq_step;
    freq_far_r  <= i_freq_far;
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
      .i_track    (i_track),
      .i_freq_new (freq_new_r),
      .i_freq_step(freq_step_r),
      .i_freq_far (freq_far_r),
      .o_theta    (theta),
      .o_phi      (phi),
      .o_quad     (o_quad)
  );

  mrd_unwrap_angle #(
      .PARALLEL(PARALLEL)
  ) u_angle (
      .i_clk     (i_clk),
      .i_word    (word_r),
      .i_sections(sections_r),
      .i_theta   (theta),
      .i_phi     (phi),
      .o_cos     (o_cos),
      .o_sin     (o_sin)
  );

endmodule
