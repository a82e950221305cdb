// mrd_sbps with the inputs of its engines brought out, for fv_mrd_sbps_grid.
// Read with the RTL, so the hierarchical names resolve.
module fv_mrd_sbps_probe
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned WORD_W   = sbps_word_w(PARALLEL)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  mrd_side_t                         i_side,
    input  mrd_cr_cfg_t   [     BPW-1:0]      i_blk_cfg,
    input  mrd_sym_t      [PARALLEL-1:0]      i_x,
    input  mrd_sym_t      [PARALLEL-1:0]      i_y,
    // Unit outputs that do not come from the engine data path
    output logic          [     BPW-1:0]      o_blk,
    output logic          [     BPW-1:0]      o_est_valid,
    // Gather inputs
    output logic          [  WORD_W-1:0]      o_gather_word,
    output mrd_sbps_cfg_t [     BPW-1:0]      o_gather_cfg,
    // Chain inputs
    output logic          [     BPW-1:0]      o_chain_blk,
    output logic          [     BPW-1:0]      o_chain_est,
    output mrd_format_e   [     BPW-1:0]      o_chain_format,
    output logic          [     BPW-1:0]      o_chain_joint,
    output logic          [     BPW-1:0][2:0] o_chain_stages
);

  mrd_sbps #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_side     (i_side),
      .i_blk_cfg  (i_blk_cfg),
      .i_x        (i_x),
      .i_y        (i_y),
      .o_blk      (o_blk),
      .o_est_valid(o_est_valid),
      .o_phi_x    (),
      .o_phi_y    ()
  );

  assign o_gather_word  = u_dut.word_r1;
  assign o_gather_cfg   = u_dut.cfg_r1;
  assign o_chain_blk    = u_dut.blk_r2;
  assign o_chain_est    = u_dut.est_r2;
  assign o_chain_format = u_dut.format_r2;
  assign o_chain_joint  = u_dut.joint_r2;
  assign o_chain_stages = u_dut.stages_r2;

endmodule
