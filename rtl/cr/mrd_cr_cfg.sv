// Per-block carrier-recovery settings from the commit marker
module mrd_cr_cfg
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_preset_n,
    input  logic                  i_commit,
    input  logic        [    6:0] i_commit_slot,
    input  mrd_cr_cfg_t           i_cfg,
    output mrd_cr_cfg_t [BPW-1:0] o_blk_cfg
);

  localparam int unsigned SLOT_W = $clog2(PARALLEL);

  mrd_cr_cfg_t cfg_r;

  // The marker brings the settings of the cycle before. No commit is launched
  // while a marker is in flight, so i_cfg has held them since the launch, and
  // the launch decode of mrd_ctl then ends here instead of running into the
  // carrier-recovery units. The preset clears it like cfg_r.
  mrd_cr_cfg_t marker_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      marker_cfg_r <= CR_CFG_DEFAULT;
    end else begin
      marker_cfg_r <= i_cfg;
    end
  end

  // Block start slots against the marked slot
  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      if (i_commit && (b * BLOCK_LEN >= int'(i_commit_slot[SLOT_W-1:0]))) begin
        o_blk_cfg[b] = marker_cfg_r;
      end else begin
        o_blk_cfg[b] = cfg_r;
      end
    end
  end

  // A reset of the datapath alone adopts the committed settings, so a marker
  // lost in the reset cannot leave stale settings behind.
  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      cfg_r <= CR_CFG_DEFAULT;
    end else if (!i_rst_n) begin
      cfg_r <= i_cfg;
    end else if (i_commit) begin
      cfg_r <= i_cfg;
    end
  end

  // Assertions
  a_slot_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> (int'(i_commit_slot) < PARALLEL));

  // A marker needs i_cfg held from the cycle before, or the defaults right after a preset
  a_cfg_leads_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_preset_n)
    i_commit |-> (i_cfg == marker_cfg_r));

  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_preset_n)
    !i_commit |=> (cfg_r == $past(
      cfg_r
  )));

endmodule
