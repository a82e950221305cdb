// Layout slice of mrd_sbps: one stage slot of one engine, the test rotations
// of STAGE and the cost sums that follow them. In the chain the window, the
// format, the rings and the cost set all come from registers, so they are
// registered here, and the group sums leave at their own registers.
module mrd_sbps_slice
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter int unsigned STAGE = 2
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_blk,
    input  mrd_format_e                       i_format,
    input  mrd_sbps_win_t                     i_z,
    input  mrd_sbps_lanes_t                   i_outer,
    input  mrd_sbps_lanes_t                   i_mask,
    output mrd_sbps_group_t [SBPS_GROUPS-1:0] o_group
);

  logic            blk_r;
  mrd_format_e     format_r;
  mrd_sbps_win_t   z_r;
  mrd_sbps_lanes_t outer_r;
  mrd_sbps_lanes_t mask_r;
  mrd_sbps_win_t   pos;
  mrd_sbps_win_t   neg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_r <= 1'b0;
    end else begin
      blk_r <= i_blk;
    end
    format_r <= i_format;
    z_r      <= i_z;
    outer_r  <= i_outer;
    mask_r   <= i_mask;
  end

  mrd_sbps_rotate #(
      .STAGE(STAGE)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_z    (z_r),
      .i_blk  (blk_r),
      .o_pos  (pos),
      .o_neg  (neg)
  );

  mrd_sbps_cost u_cost (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_format(format_r),
      .i_pos   (pos),
      .i_neg   (neg),
      .i_outer (outer_r),
      .i_mask  (mask_r),
      .o_group (o_group)
  );

endmodule
