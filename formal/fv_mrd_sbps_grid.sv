// Formal harness of the block tracking of mrd_sbps below 64 symbols per word.
// Every input of the engines and the block flags out are checked against the
// block grid. The engines' data path is cut in the .sby, because nothing in it
// feeds back into the tracking.
module fv_mrd_sbps_grid
  import mrd_pkg::*;
  import mrd_sbps_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned WPB      = words_per_block(PARALLEL),
    localparam int unsigned WORD_W   = sbps_word_w(PARALLEL)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input mrd_side_t                  i_side,
    input mrd_cr_cfg_t                i_blk_cfg,
    input mrd_sym_t    [PARALLEL-1:0] i_x,
    input mrd_sym_t    [PARALLEL-1:0] i_y
);

  if (WPB < 2) begin : g_size_error
    $error("fv_mrd_sbps_grid covers blocks of several words only");
  end

  logic                       blk;
  logic                       est_valid;
  logic          [WORD_W-1:0] gather_word;
  mrd_sbps_cfg_t              gather_cfg;
  logic                       chain_blk;
  logic                       chain_est;
  logic                       chain_format;
  logic                       chain_joint;
  logic          [       2:0] chain_stages;

  fv_mrd_sbps_probe u_probe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_side        (i_side),
      .i_blk_cfg     (i_blk_cfg),
      .i_x           (i_x),
      .i_y           (i_y),
      .o_blk         (blk),
      .o_est_valid   (est_valid),
      .o_gather_word (gather_word),
      .o_gather_cfg  (gather_cfg),
      .o_chain_blk   (chain_blk),
      .o_chain_est   (chain_est),
      .o_chain_format(chain_format),
      .o_chain_joint (chain_joint),
      .o_chain_stages(chain_stages)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Block grid. Words are counted from the release of i_rst_n, one a cycle
  // whether valid or not, and only first follows the count. The count is
  // held at zero in reset as in mrd_top, because the settings register of
  // mrd_sbps also takes the words of reset cycles.
  logic [WORD_W-1:0] grid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grid_r <= '0;
    else if (grid_r == WORD_W'(WPB - 1)) grid_r <= '0;
    else grid_r <= grid_r + 1'b1;
  end

  always_comb begin
    assume (i_side.first == (grid_r == '0));
  end

  // Reference block of the current word. A block is valid when all its
  // words are, and it takes the settings of its first word.
  logic          ref_valid;
  logic          ref_valid_r;
  mrd_sbps_cfg_t ref_cfg;
  mrd_sbps_cfg_t ref_cfg_r;
  logic          ref_last;

  always_comb begin
    if (grid_r == '0) begin
      ref_valid = i_side.valid;
      ref_cfg = '{
          format: i_blk_cfg.format,
          joint_pol: i_blk_cfg.joint_pol,
          stages: i_blk_cfg.stages,
          window: i_blk_cfg.window
      };
    end else begin
      ref_valid = i_side.valid && ref_valid_r;
      ref_cfg   = ref_cfg_r;
    end
    ref_last = (grid_r == WORD_W'(WPB - 1));
  end

  always_ff @(posedge i_clk) begin
    ref_valid_r <= ref_valid;
    ref_cfg_r   <= ref_cfg;
  end

  // The gather takes the word one cycle on, and the chain the block flags
  // and settings two cycles on. The flags leave LAT_SBPS cycles after the
  // block's last word and are cleared by the reset on their way.
  logic [WORD_W-1:0] ref_word_r1;
  mrd_sbps_cfg_t ref_cfg_r1;
  mrd_sbps_cfg_t ref_cfg_r2;
  logic [LAT_SBPS-1:0] ref_blk_r;
  logic [LAT_SBPS-1:0] ref_est_r;

  always_ff @(posedge i_clk) begin
    ref_word_r1 <= grid_r;
    ref_cfg_r1  <= ref_cfg;
    ref_cfg_r2  <= ref_cfg_r1;
    if (!i_rst_n) begin
      ref_blk_r <= '0;
      ref_est_r <= '0;
    end else begin
      ref_blk_r <= {ref_blk_r[LAT_SBPS-2:0], ref_last};
      ref_est_r <= {ref_est_r[LAT_SBPS-2:0], ref_last && ref_valid};
    end
  end

  // Checks, from the first value that the reset cycle decides on. The
  // settings registers have no reset, so those of the chain are checked one
  // cycle later than the gather's.
  logic [1:0] checked_r = '0;

  always_ff @(posedge i_clk) checked_r <= {checked_r[0], started_r};

  always_ff @(posedge i_clk) begin
    if (checked_r[0]) begin
      f_gather_word : assert (gather_word == ref_word_r1);
      f_gather_cfg : assert (gather_cfg == ref_cfg_r1);
      f_chain_blk : assert (chain_blk == ref_blk_r[1] && chain_est == ref_est_r[1]);
      f_blk : assert (blk == ref_blk_r[LAT_SBPS-1] && est_valid == ref_est_r[LAT_SBPS-1]);
    end
    if (checked_r[1]) begin
      f_chain_cfg :
      assert (chain_format == ref_cfg_r2.format && chain_joint == ref_cfg_r2.joint_pol
          && chain_stages == ref_cfg_r2.stages);
    end
  end

endmodule
