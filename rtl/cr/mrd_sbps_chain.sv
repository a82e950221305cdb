// SBPS search for one block position, X and Y engines side by side
//
// Seven stage slots follow the input slot. Each turns the window both ways,
// measures the two costs and keeps the winning window. Block flags, settings,
// rings and masks run alongside in delay lines that every slot taps at its own
// offset, so a block's settings travel with it.
module mrd_sbps_chain
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Block entering stage 1
    input  logic                  i_blk,
    input  logic                  i_est,
    input  mrd_format_e           i_format,
    input  logic                  i_joint,
    input  logic            [2:0] i_stages,
    input  mrd_sbps_win_t         i_z     [SBPS_POLS],
    input  mrd_sbps_lanes_t       i_outer [SBPS_POLS],
    input  mrd_sbps_lanes_t       i_win   [SBPS_POLS],
    input  mrd_sbps_lanes_t       i_coarse[SBPS_POLS],
    // Result after the last slot
    output logic                  o_blk,
    output logic                  o_est,
    output mrd_sbps_angle_t       o_phi   [SBPS_POLS]
);

  // Last tap of every delay line, counted in cycles from stage 1 entry
  localparam int unsigned LAST_SLOT = (SBPS_STAGES_MAX - 1) * SBPS_SLOT_CYCLES;
  localparam int unsigned COST_TAP = LAST_SLOT + 1;
  localparam int unsigned COARSE_TAP = (SBPS_COARSE - 1) * SBPS_SLOT_CYCLES + 1;
  localparam int unsigned CMP_TAP = LAST_SLOT + 3;
  localparam int unsigned STAGES_TAP = SBPS_SPAN;

  logic                  blk_r   [      1:SBPS_SPAN];
  logic                  est_r   [      1:SBPS_SPAN];
  mrd_format_e           format_r[       1:COST_TAP];
  logic                  joint_r [        1:CMP_TAP];
  logic            [2:0] stages_r[     1:STAGES_TAP];
  mrd_sbps_lanes_t       outer_r [       1:COST_TAP] [SBPS_POLS];
  mrd_sbps_lanes_t       win_r   [       1:COST_TAP] [SBPS_POLS];
  mrd_sbps_lanes_t       coarse_r[     1:COARSE_TAP] [SBPS_POLS];

  mrd_sbps_win_t         z_r     [  SBPS_STAGES_MAX] [SBPS_POLS];
  mrd_sbps_angle_t       phi_r   [SBPS_STAGES_MAX+1] [SBPS_POLS];

  // Block flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned tap = 1; tap <= SBPS_SPAN; tap++) begin
        blk_r[tap] <= 1'b0;
        est_r[tap] <= 1'b0;
      end
    end else begin
      blk_r[1] <= i_blk;
      est_r[1] <= i_est;
      for (int unsigned tap = 2; tap <= SBPS_SPAN; tap++) begin
        blk_r[tap] <= blk_r[tap-1];
        est_r[tap] <= est_r[tap-1];
      end
    end
  end

  // Settings, rings and masks
  always_ff @(posedge i_clk) begin
    format_r[1] <= i_format;
    joint_r[1]  <= i_joint;
    stages_r[1] <= i_stages;
    outer_r[1]  <= i_outer;
    win_r[1]    <= i_win;
    coarse_r[1] <= i_coarse;
    for (int unsigned tap = 2; tap <= COST_TAP; tap++) begin
      format_r[tap] <= format_r[tap-1];
      outer_r[tap]  <= outer_r[tap-1];
      win_r[tap]    <= win_r[tap-1];
    end
    for (int unsigned tap = 2; tap <= CMP_TAP; tap++) begin
      joint_r[tap] <= joint_r[tap-1];
    end
    for (int unsigned tap = 2; tap <= STAGES_TAP; tap++) begin
      stages_r[tap] <= stages_r[tap-1];
    end
    for (int unsigned tap = 2; tap <= COARSE_TAP; tap++) begin
      coarse_r[tap] <= coarse_r[tap-1];
    end
  end

  assign z_r[0] = i_z;

  always_comb begin
    for (int unsigned pol = 0; pol < SBPS_POLS; pol++) begin
      phi_r[0][pol] = '0;
    end
  end

  // Stage slots
  for (genvar slot = 0; slot < SBPS_STAGES_MAX; slot++) begin : g_slot
    localparam int unsigned STAGE = slot + 1;
    localparam int unsigned ENTRY = slot * SBPS_SLOT_CYCLES;

    mrd_sbps_win_t                     pos       [SBPS_POLS];
    mrd_sbps_win_t                     neg       [SBPS_POLS];
    mrd_sbps_lanes_t                   mask      [SBPS_POLS];
    mrd_sbps_group_t [SBPS_GROUPS-1:0] group     [SBPS_POLS];
    logic            [  SBPS_POLS-1:0] pick;
    logic                              entry_blk;

    if (slot == 0) begin : g_first
      assign entry_blk = i_blk;
    end else begin : g_later
      assign entry_blk = blk_r[ENTRY];
    end

    for (genvar pol = 0; pol < SBPS_POLS; pol++) begin : g_pol
      if (STAGE <= SBPS_COARSE) begin : g_coarse
        assign mask[pol] = coarse_r[ENTRY+1][pol];
      end else begin : g_fine
        assign mask[pol] = win_r[ENTRY+1][pol];
      end

      mrd_sbps_rotate #(
          .STAGE(STAGE)
      ) u_rotate (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_z    (z_r[slot][pol]),
          .i_blk  (entry_blk),
          .o_pos  (pos[pol]),
          .o_neg  (neg[pol])
      );

      mrd_sbps_cost u_cost (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_format(format_r[ENTRY+1]),
          .i_pos   (pos[pol]),
          .i_neg   (neg[pol]),
          .i_outer (outer_r[ENTRY+1][pol]),
          .i_mask  (mask[pol]),
          .o_group (group[pol])
      );
    end

    mrd_sbps_decide u_decide (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_group(group),
        .i_joint(joint_r[ENTRY+3]),
        .o_pick (pick)
    );

    // Angle update, only for the first STAGES stages
    localparam mrd_sbps_angle_t STEP = ANGLE_W'(ANGLE_EIGHTH >>> STAGE);

    mrd_sbps_angle_t angle_r[SBPS_SLOT_CYCLES-1][SBPS_POLS];
    logic            enable;

    assign enable = (STAGE <= 32'(stages_r[ENTRY+3]));

    always_ff @(posedge i_clk) begin
      angle_r[0] <= phi_r[slot];
      for (int unsigned cycle = 1; cycle < SBPS_SLOT_CYCLES - 1; cycle++) begin
        angle_r[cycle] <= angle_r[cycle-1];
      end
      for (int unsigned pol = 0; pol < SBPS_POLS; pol++) begin
        if (!enable) begin
          phi_r[slot+1][pol] <= angle_r[SBPS_SLOT_CYCLES-2][pol];
        end else if (pick[pol]) begin
          phi_r[slot+1][pol] <= angle_r[SBPS_SLOT_CYCLES-2][pol] + STEP;
        end else begin
          phi_r[slot+1][pol] <= angle_r[SBPS_SLOT_CYCLES-2][pol] - STEP;
        end
      end
    end

    // The last stage's window is never used, so it keeps no candidates. A
    // stage beyond STAGES may change the window freely because every later
    // stage is beyond STAGES too and leaves the angle alone.
    if (STAGE < SBPS_STAGES_MAX) begin : g_next
      mrd_sbps_win_t pos_r[2][SBPS_POLS];
      mrd_sbps_win_t neg_r[2][SBPS_POLS];

      always_ff @(posedge i_clk) begin
        pos_r[0] <= pos;
        neg_r[0] <= neg;
        pos_r[1] <= pos_r[0];
        neg_r[1] <= neg_r[0];
        for (int unsigned pol = 0; pol < SBPS_POLS; pol++) begin
          z_r[slot+1][pol] <= pick[pol] ? pos_r[1][pol] : neg_r[1][pol];
        end
      end
    end
  end

  assign o_blk = blk_r[SBPS_SPAN];
  assign o_est = est_r[SBPS_SPAN];
  assign o_phi = phi_r[SBPS_STAGES_MAX];

  // Assertions
  a_est_has_blk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est |-> o_blk);

  // After stage m a valid block's angle is an odd multiple of 2^(13-m), or of
  // 2^(13-STAGES) once the stages run out, and it stays inside [-8192, 8192).
  for (genvar slot = 0; slot < SBPS_STAGES_MAX; slot++) begin : g_check
    localparam int unsigned EXIT = (slot + 1) * SBPS_SLOT_CYCLES;
    for (genvar pol = 0; pol < SBPS_POLS; pol++) begin : g_pol
      a_angle_grid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) est_r[EXIT] |-> angle_on_grid(
          phi_r[slot+1][pol], slot + 1, stages_r[EXIT]
      ));
    end
  end

  function automatic logic angle_on_grid(mrd_sbps_angle_t angle_value, int unsigned stage,
                                         logic [2:0] stages);
    mrd_sbps_angle_t unit;
    if (stage < 32'(stages)) begin
      unit = ANGLE_W'(ANGLE_EIGHTH >>> stage);
    end else begin
      unit = ANGLE_W'(ANGLE_EIGHTH >>> stages);
    end
    return ((angle_value & (unit - 1'b1)) == '0) && ((angle_value & unit) != '0) &&
        (angle_value >= -ANGLE_W'(ANGLE_EIGHTH)) && (angle_value < ANGLE_W'(ANGLE_EIGHTH));
  endfunction

endmodule
