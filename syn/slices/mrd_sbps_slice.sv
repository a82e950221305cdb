// Layout slice of mrd_sbps: the test rotations of one stage slot of one engine,
// which hold the slowest paths of the chain. In the chain the window comes from
// a register, so it is registered here. The cost sums behind the rotations are
// left out, because both together are 84,367 cells.
module mrd_sbps_slice
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter int unsigned STAGE = 2
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_blk,
    input  mrd_sbps_win_t i_z,
    output mrd_sbps_win_t o_pos,
    output mrd_sbps_win_t o_neg
);

  logic          blk_r;
  mrd_sbps_win_t z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_r <= 1'b0;
    end else begin
      blk_r <= i_blk;
    end
    z_r <= i_z;
  end

  mrd_sbps_rotate #(
      .STAGE(STAGE)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_z    (z_r),
      .i_blk  (blk_r),
      .o_pos  (o_pos),
      .o_neg  (o_neg)
  );

endmodule
