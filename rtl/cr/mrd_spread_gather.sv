// Block assembly for the spread estimator
//
// We count words from reset to find the block boundaries and pick out twelve
// candidate symbols per block and polarization: head symbols 0 to 3, middle
// symbols 32 to 35 and tail symbols 63 down to 60. Below 64 symbols per clock
// the candidates of earlier words are held until the block's last word, and
// the block leaves one cycle after that word with its settings and clear flags.
module mrd_spread_gather
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    localparam int unsigned BPW = blocks_per_word(PARALLEL),
    localparam int unsigned CAND = 3 * RING_L_MAX,
    localparam int unsigned RING_W = $bits(CR_CFG_DEFAULT.ring_l),
    localparam int unsigned AVG_W = $bits(CR_CFG_DEFAULT.avg_log2),
    localparam int unsigned DEADZONE_W = $bits(CR_CFG_DEFAULT.deadzone)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Only the candidate slots and some block fields are read. The commit
    // marker has already been turned into the block settings.
    // verilator lint_off UNUSEDSIGNAL
    input  mrd_side_t                                  i_side,
    input  mrd_cr_cfg_t [     BPW-1:0]                 i_blk_cfg,
    input  mrd_sym_t    [PARALLEL-1:0]                 i_x,
    input  mrd_sym_t    [PARALLEL-1:0]                 i_y,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       i_restart,
    output logic                                       o_tick,
    output logic        [     BPW-1:0]                 o_valid,
    output logic        [     BPW-1:0]                 o_clear,
    output logic                                       o_restart,
    output mrd_format_e [     BPW-1:0]                 o_format,
    output logic        [     BPW-1:0][    RING_W-1:0] o_ring_l,
    output logic        [     BPW-1:0][     AVG_W-1:0] o_avg_log2,
    output logic        [     BPW-1:0][DEADZONE_W-1:0] o_deadzone,
    output mrd_sym_t    [     BPW-1:0][      CAND-1:0] o_cand_x,
    output mrd_sym_t    [     BPW-1:0][      CAND-1:0] o_cand_y
);

  localparam int unsigned WPB = words_per_block(PARALLEL);

  // Block symbol of each candidate, the tail counting down from 63
  function automatic int unsigned cand_symbol(int unsigned c);
    int unsigned i = c % RING_L_MAX;
    case (c / RING_L_MAX)
      0: return i;
      1: return BLOCK_LEN / 2 + i;
      default: return BLOCK_LEN - 1 - i;
    endcase
  endfunction

  logic                            launch;
  logic        [BPW-1:0]           valid_now;
  logic        [BPW-1:0]           freq_now;
  logic                            restart_now;
  mrd_cr_cfg_t [BPW-1:0]           cfg_now;
  mrd_sym_t    [BPW-1:0][CAND-1:0] cand_x_now;
  mrd_sym_t    [BPW-1:0][CAND-1:0] cand_y_now;

  if (WPB == 1) begin : g_word

    // Whole blocks in every word
    assign launch      = 1'b1;
    assign restart_now = i_restart;
    assign cfg_now     = i_blk_cfg;

    for (genvar b = 0; b < int'(BPW); b++) begin : g_blk
      assign valid_now[b] = i_side.valid;
      assign freq_now[b]  = i_side.freq_new[b];
      for (genvar c = 0; c < int'(CAND); c++) begin : g_cand
        assign cand_x_now[b][c] = i_x[b*BLOCK_LEN+cand_symbol(c)];
        assign cand_y_now[b][c] = i_y[b*BLOCK_LEN+cand_symbol(c)];
      end
    end

  end else begin : g_words

    localparam int unsigned WPOS_W = $clog2(WPB);

    logic        [WPOS_W-1:0] wpos_r;
    logic                     start;
    logic                     valid_acc_r;
    logic                     freq_hold_r;
    logic                     restart_hold_r;
    mrd_cr_cfg_t              cfg_hold_r;

    assign start  = wpos_r == '0;
    assign launch = wpos_r == WPOS_W'(WPB - 1);

    // Block in progress
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wpos_r    <= '0;
        valid_acc_r   <= 1'b0;
        freq_hold_r    <= 1'b0;
        restart_hold_r <= 1'b0;
      end else begin
        wpos_r <= wpos_r + 1'b1;
        valid_acc_r <= start ? i_side.valid : valid_acc_r && i_side.valid;
        if (start) freq_hold_r <= i_side.freq_new[0];
        restart_hold_r <= !launch && (restart_hold_r || i_restart);
      end
    end

    always_ff @(posedge i_clk) begin
      if (start) cfg_hold_r <= i_blk_cfg[0];
    end

    // A restart in the middle of a block clears ahead of that block
    assign valid_now[0] = valid_acc_r && i_side.valid;
    assign freq_now[0]  = freq_hold_r;
    assign restart_now  = restart_hold_r || i_restart;
    assign cfg_now[0]   = cfg_hold_r;

    // Candidates of earlier words are held
    for (genvar c = 0; c < int'(CAND); c++) begin : g_cand
      localparam int unsigned WORD = cand_symbol(c) / PARALLEL;
      localparam int unsigned SLOT = cand_symbol(c) % PARALLEL;
      if (WORD == WPB - 1) begin : g_live
        assign cand_x_now[0][c] = i_x[SLOT];
        assign cand_y_now[0][c] = i_y[SLOT];
      end else begin : g_held
        mrd_sym_t x_r;
        mrd_sym_t y_r;
        always_ff @(posedge i_clk) begin
          if (wpos_r == WPOS_W'(WORD)) begin
            x_r <= i_x[SLOT];
            y_r <= i_y[SLOT];
          end
        end
        assign cand_x_now[0][c] = x_r;
        assign cand_y_now[0][c] = y_r;
      end
    end

  end

  // Clears
  logic [AVG_W-1:0] avg_prev_r;
  logic [  BPW-1:0] clear_now;

  always_comb begin
    logic [AVG_W-1:0] prev;
    prev = avg_prev_r;
    for (int b = 0; b < int'(BPW); b++) begin
      clear_now[b] = freq_now[b] || (cfg_now[b].avg_log2 != prev);
      prev = cfg_now[b].avg_log2;
    end
    clear_now[0] = clear_now[0] || restart_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_prev_r <= CR_CFG_DEFAULT.avg_log2;
    end else if (launch) begin
      avg_prev_r <= cfg_now[BPW-1].avg_log2;
    end
  end

  // Block launch
  logic                                  tick_r;
  logic        [BPW-1:0]                 valid_r;
  logic        [BPW-1:0]                 clear_r;
  logic                                  restart_r;
  mrd_format_e [BPW-1:0]                 format_r;
  logic        [BPW-1:0][    RING_W-1:0] ring_l_r;
  logic        [BPW-1:0][     AVG_W-1:0] avg_log2_r;
  logic        [BPW-1:0][DEADZONE_W-1:0] deadzone_r;
  mrd_sym_t    [BPW-1:0][      CAND-1:0] cand_x_r;
  mrd_sym_t    [BPW-1:0][      CAND-1:0] cand_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r    <= 1'b0;
      valid_r   <= '0;
      clear_r   <= '0;
      restart_r <= 1'b0;
    end else begin
      tick_r <= launch;
      if (launch) begin
        valid_r   <= valid_now;
        clear_r   <= clear_now;
        restart_r <= restart_now;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      for (int b = 0; b < int'(BPW); b++) begin
        format_r[b]   <= cfg_now[b].format;
        ring_l_r[b]   <= cfg_now[b].ring_l;
        avg_log2_r[b] <= cfg_now[b].avg_log2;
        deadzone_r[b] <= cfg_now[b].deadzone;
      end
      cand_x_r <= cand_x_now;
      cand_y_r <= cand_y_now;
    end
  end

  assign o_tick     = tick_r;
  assign o_valid    = valid_r;
  assign o_clear    = clear_r;
  assign o_restart  = restart_r;
  assign o_format   = format_r;
  assign o_ring_l   = ring_l_r;
  assign o_avg_log2 = avg_log2_r;
  assign o_deadzone = deadzone_r;
  assign o_cand_x   = cand_x_r;
  assign o_cand_y   = cand_y_r;

  // Assertions
  if (WPB == 1) begin : g_chk_word
    a_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.valid |-> i_side.first)
    else $error("mrd_spread_gather: valid word without first at %0d symbols per word", PARALLEL);
  end else begin : g_chk_words
    a_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.valid |-> (i_side.first == g_words.start))
    else $error("mrd_spread_gather: first does not match the word position");

    a_launch_cadence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |=> !launch [* WPB - 1] ##1 launch);
  end

  for (genvar b = 0; b < int'(BPW); b++) begin : g_chk_blk
    a_avg_log2 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> (cfg_now[b].avg_log2 <= AVG_W'(AVG_LOG2_MAX)))
    else $error("mrd_spread_gather: AVG_LOG2 %0d above %0d", cfg_now[b].avg_log2, AVG_LOG2_MAX);
  end

endmodule
