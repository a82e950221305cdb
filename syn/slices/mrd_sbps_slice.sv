// Layout slice of mrd_sbps: the decisions and cost sums of one stage slot of
// one engine. The test rotations in front of them hold the chain's slowest
// paths, but one stage of them alone is 66,623 cells, and in one netlist with
// the stage-2 rotations the cost paths came within 40 ps of theirs. In the
// chain the rotated windows, the format, the rings and the cost set all come
// from registers, so they are registered here.
module mrd_sbps_slice
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  mrd_format_e                       i_format,
    input  mrd_sbps_win_t                     i_pos,
    input  mrd_sbps_win_t                     i_neg,
    input  mrd_sbps_lanes_t                   i_outer,
    input  mrd_sbps_lanes_t                   i_mask,
    output mrd_sbps_group_t [SBPS_GROUPS-1:0] o_group
);

  mrd_format_e     format_r;
  mrd_sbps_win_t   pos_r;
  mrd_sbps_win_t   neg_r;
  mrd_sbps_lanes_t outer_r;
  mrd_sbps_lanes_t mask_r;

  always_ff @(posedge i_clk) begin
    format_r <= i_format;
    pos_r    <= i_pos;
    neg_r    <= i_neg;
    outer_r  <= i_outer;
    mask_r   <= i_mask;
  end

  mrd_sbps_cost u_cost (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_format(format_r),
      .i_pos   (pos_r),
      .i_neg   (neg_r),
      .i_outer (outer_r),
      .i_mask  (mask_r),
      .o_group (o_group)
  );

endmodule
