// Serialized blind phase search engines
//
// Each block position has an X and a Y engine that search the phase of the
// central window of their 64-symbol block in seven halving steps. The input
// slot collects the window and its rings (over several words below 64 symbols
// per word), and the chain of stage slots returns both angles.
module mrd_sbps
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Shared carrier-recovery sideband and settings, only partly read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrd_side_t                               i_side,
    input  mrd_cr_cfg_t [     BPW-1:0]              i_blk_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mrd_sym_t    [PARALLEL-1:0]              i_x,
    input  mrd_sym_t    [PARALLEL-1:0]              i_y,
    // Block results
    output logic        [     BPW-1:0]              o_blk,
    output logic        [     BPW-1:0]              o_est_valid,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_phi_x,
    output logic signed [     BPW-1:0][ANGLE_W-1:0] o_phi_y
);

  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned WORD_W = sbps_word_w(PARALLEL);

  if (SBPS_IN_CYCLES + SBPS_SPAN != LAT_SBPS) begin : g_latency_error
    $error("SBPS pipeline does not add up to LAT_SBPS");
  end

  if (SBPS_LANES != window_len(2'd2)) begin : g_lanes_error
    $error("SBPS lanes do not match the widest window");
  end

  // Block tracking on the current word
  logic          [WORD_W-1:0] word_cur;
  logic                       last_cur;
  logic                       valid_cur;
  mrd_sbps_cfg_t [   BPW-1:0] cfg_cur;

  if (WPB > 1) begin : g_words
    logic          [WORD_W-1:0] word_r;
    logic                       valid_r;
    mrd_sbps_cfg_t              cfg_r;

    always_comb begin
      if (i_side.first) begin
        word_cur = '0;
        valid_cur = i_side.valid;
        cfg_cur[0] = '{
            format: i_blk_cfg[0].format,
            joint_pol: i_blk_cfg[0].joint_pol,
            stages: i_blk_cfg[0].stages,
            window: i_blk_cfg[0].window
        };
      end else begin
        word_cur   = word_r + 1'b1;
        valid_cur  = i_side.valid && valid_r;
        cfg_cur[0] = cfg_r;
      end
      last_cur = (word_cur == WORD_W'(WPB - 1));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        word_r  <= WORD_W'(WPB - 1);
        valid_r <= 1'b0;
      end else begin
        word_r  <= word_cur;
        valid_r <= valid_cur;
      end
    end

    always_ff @(posedge i_clk) begin
      cfg_r <= cfg_cur[0];
    end
  end else begin : g_whole
    assign word_cur  = '0;
    assign last_cur  = 1'b1;
    assign valid_cur = i_side.valid;
    for (genvar blk = 0; blk < BPW; blk++) begin : g_cfg
      assign cfg_cur[blk] = '{
              format: i_blk_cfg[blk].format,
              joint_pol: i_blk_cfg[blk].joint_pol,
              stages: i_blk_cfg[blk].stages,
              window: i_blk_cfg[blk].window
          };
    end
  end

  // Input slot control: squares, then rings
  logic          [   BPW-1:0]      blk_r1;
  logic          [   BPW-1:0]      est_r1;
  mrd_sbps_cfg_t [   BPW-1:0]      cfg_r1;
  logic          [WORD_W-1:0]      word_r1;
  logic          [   BPW-1:0]      blk_r2;
  logic          [   BPW-1:0]      est_r2;
  mrd_format_e   [   BPW-1:0]      format_r2;
  logic          [   BPW-1:0]      joint_r2;
  logic          [   BPW-1:0][2:0] stages_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_r1 <= '0;
      est_r1 <= '0;
      blk_r2 <= '0;
      est_r2 <= '0;
    end else begin
      blk_r1 <= {BPW{last_cur}};
      est_r1 <= {BPW{last_cur && valid_cur}};
      blk_r2 <= blk_r1;
      est_r2 <= est_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r1  <= cfg_cur;
    word_r1 <= word_cur;
    for (int unsigned blk = 0; blk < BPW; blk++) begin
      format_r2[blk] <= cfg_r1[blk].format;
      joint_r2[blk]  <= cfg_r1[blk].joint_pol;
      stages_r2[blk] <= cfg_r1[blk].stages;
    end
  end

  // Engines per block position
  for (genvar blk = 0; blk < BPW; blk++) begin : g_blk
    mrd_sym_t        [SBPS_LANES-1:0] src   [SBPS_POLS];
    mrd_sbps_win_t                    z     [SBPS_POLS];
    mrd_sbps_lanes_t                  outer [SBPS_POLS];
    mrd_sbps_lanes_t                  win   [SBPS_POLS];
    mrd_sbps_lanes_t                  coarse[SBPS_POLS];
    mrd_sbps_angle_t                  phi   [SBPS_POLS];

    // Lane sources, where at 16 a slot feeds two lanes, one per word
    always_comb begin
      for (int unsigned lane = 0; lane < SBPS_LANES; lane++) begin
        src[SBPS_POL_X][lane] = i_x[(blk*BLOCK_LEN+SBPS_LANE_BASE+lane)%PARALLEL];
        src[SBPS_POL_Y][lane] = i_y[(blk*BLOCK_LEN+SBPS_LANE_BASE+lane)%PARALLEL];
      end
    end

    for (genvar pol = 0; pol < SBPS_POLS; pol++) begin : g_pol
      mrd_sbps_gather #(
          .PARALLEL(PARALLEL),
          .BLOCK   (blk)
      ) u_gather (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_sym   (src[pol]),
          .i_word  (word_r1),
          .i_format(cfg_r1[blk].format),
          .i_window(cfg_r1[blk].window),
          .o_z     (z[pol]),
          .o_outer (outer[pol]),
          .o_win   (win[pol]),
          .o_coarse(coarse[pol])
      );
    end

    mrd_sbps_chain u_chain (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_blk   (blk_r2[blk]),
        .i_est   (est_r2[blk]),
        .i_format(format_r2[blk]),
        .i_joint (joint_r2[blk]),
        .i_stages(stages_r2[blk]),
        .i_z     (z),
        .i_outer (outer),
        .i_win   (win),
        .i_coarse(coarse),
        .o_blk   (o_blk[blk]),
        .o_est   (o_est_valid[blk]),
        .o_phi   (phi)
    );

    assign o_phi_x[blk] = phi[SBPS_POL_X];
    assign o_phi_y[blk] = phi[SBPS_POL_Y];
  end

  // Assertions
  for (genvar blk = 0; blk < BPW; blk++) begin : g_check
    a_est_has_blk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_valid[blk] |-> o_blk[blk]);

    if (WPB > 1) begin : g_gathered
      a_blk_cadence :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_blk[blk] |=> !o_blk[blk] [* WPB - 1]);
    end else begin : g_every_word
      a_blk_cadence :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk[blk] |=> o_blk[blk]);
    end
  end

endmodule
