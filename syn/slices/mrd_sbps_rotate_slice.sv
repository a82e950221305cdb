// Layout slice of mrd_sbps: the test rotations of one stage for the first LANES
// lanes of one engine, the cost sums of those lanes and the stage compare they
// feed. The other lanes get a zero window and an empty cost set, and synthesis
// removes them. The group sums of the lanes left out and of the other engine
// come from input registers, as they leave registers of the cost slots in the
// chain, and the picks end in registers as they do at the angle update.
module mrd_sbps_rotate_slice
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter int unsigned STAGE = 2,
    parameter int unsigned LANES = 12
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_blk,
    input  mrd_format_e                       i_format,
    input  logic                              i_joint,
    input  mrd_sbps_sym_t   [      LANES-1:0] i_z,
    input  logic            [      LANES-1:0] i_outer,
    input  logic            [      LANES-1:0] i_mask,
    input  mrd_sbps_group_t [SBPS_GROUPS-1:0] i_group [SBPS_POLS],
    output logic            [  SBPS_POLS-1:0] o_pick
);

  // Groups that hold at least one of the lanes
  localparam int unsigned HELD = (LANES + SBPS_GROUP_LANES - 1) / SBPS_GROUP_LANES;

  logic                              blk_r;
  mrd_format_e                       format_r;
  logic                              joint_r;
  mrd_sbps_sym_t   [      LANES-1:0] z_r;
  logic            [      LANES-1:0] outer_r;
  logic            [      LANES-1:0] mask_r;
  mrd_sbps_group_t [SBPS_GROUPS-1:0] group_r  [SBPS_POLS];

  mrd_sbps_win_t                     window;
  mrd_sbps_lanes_t                   outer;
  mrd_sbps_lanes_t                   mask;
  mrd_sbps_win_t                     pos;
  mrd_sbps_win_t                     neg;
  mrd_sbps_group_t [SBPS_GROUPS-1:0] cost;
  mrd_sbps_group_t [SBPS_GROUPS-1:0] group    [SBPS_POLS];
  logic            [  SBPS_POLS-1:0] pick;

  // Input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_r <= 1'b0;
    end else begin
      blk_r <= i_blk;
    end
    format_r <= i_format;
    joint_r  <= i_joint;
    z_r      <= i_z;
    outer_r  <= i_outer;
    mask_r   <= i_mask;
    group_r  <= i_group;
  end

  // Lanes left out
  always_comb begin
    window            = '0;
    outer             = '0;
    mask              = '0;
    window[LANES-1:0] = z_r;
    outer[LANES-1:0]  = outer_r;
    mask[LANES-1:0]   = mask_r;
  end

  mrd_sbps_rotate #(
      .STAGE(STAGE)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_z    (window),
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
      .i_outer (outer),
      .i_mask  (mask),
      .o_group (cost)
  );

  always_comb begin
    group = group_r;
    for (int unsigned index = 0; index < HELD; index++) begin
      group[SBPS_POL_X][index] = cost[index];
    end
  end

  mrd_sbps_decide u_decide (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_group(group),
      .i_joint(joint_r),
      .o_pick (pick)
  );

  always_ff @(posedge i_clk) begin
    o_pick <= pick;
  end

endmodule
