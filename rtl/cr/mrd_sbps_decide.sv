// SBPS stage compare for one block position
//
// The group sums of each engine are added, across both engines in joint mode,
// and the positive test angle wins when the difference is zero or negative.
module mrd_sbps_decide
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  mrd_sbps_group_t [SBPS_GROUPS-1:0] i_group[SBPS_POLS],
    input  logic                              i_joint,
    output logic            [  SBPS_POLS-1:0] o_pick
);

  logic signed [ SBPS_COST_W-1:0] own  [SBPS_POLS];
  logic signed [SBPS_JOINT_W-1:0] both;

  always_comb begin
    both = '0;
    for (int unsigned pol = 0; pol < SBPS_POLS; pol++) begin
      own[pol] = '0;
      for (int unsigned group = 0; group < SBPS_GROUPS; group++) begin
        own[pol] = own[pol] + SBPS_COST_W'(i_group[pol][group]);
        both = both + SBPS_JOINT_W'(i_group[pol][group]);
      end
    end

    for (int unsigned pol = 0; pol < SBPS_POLS; pol++) begin
      if (i_joint) begin
        o_pick[pol] = (both <= 0);
      end else begin
        o_pick[pol] = (own[pol] <= 0);
      end
    end
  end

  // Assertions
  a_joint_same_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_joint |-> (o_pick[SBPS_POL_X] == o_pick[SBPS_POL_Y]));

endmodule
