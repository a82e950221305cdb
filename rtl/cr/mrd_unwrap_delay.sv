// Delay line of the unwrap unit. Every input word is written, with its
// sideband, into one row of a circular buffer and read back just before its
// rotation stage. The section settings and the new-frequency flag, step and
// far bit of every word go to a narrow buffer beside it, read earlier, when
// the block's estimates arrive.
module mrd_unwrap_delay
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128,
    // Cycles from input to o_x/o_y/o_side and from input to o_sections
    parameter int unsigned DATA_LAT = 33,
    parameter int unsigned SECTIONS_LAT = 30,
    localparam int unsigned BPW = blocks_per_word(PARALLEL)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  mrd_side_t                       i_side,
    input  mrd_cr_cfg_t [     BPW-1:0]      i_blk_cfg,
    input  mrd_sym_t    [PARALLEL-1:0]      i_x,
    input  mrd_sym_t    [PARALLEL-1:0]      i_y,
    output logic        [     BPW-1:0][2:0] o_sections,
    output logic        [     BPW-1:0]      o_freq_new,
    output logic signed [ ANGLE_W-3:0]      o_freq_step,
    output logic                            o_freq_far,
    output mrd_side_t                       o_side,
    output mrd_sym_t    [PARALLEL-1:0]      o_x,
    output mrd_sym_t    [PARALLEL-1:0]      o_y
);

  // One RAM read cycle and one output register
  localparam int unsigned DEPTH = DATA_LAT - 1;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned DATA_AHEAD = 1;
  localparam int unsigned SECTIONS_AHEAD = DEPTH - (SECTIONS_LAT - 1);

  typedef struct packed {
    mrd_side_t side;
    mrd_sym_t [PARALLEL-1:0] y;
    mrd_sym_t [PARALLEL-1:0] x;
  } row_t;

  if (SECTIONS_LAT < 2 || SECTIONS_LAT > DATA_LAT - 2) begin : g_lat_check
    $error("mrd_unwrap_delay: SECTIONS_LAT must lie in [2, DATA_LAT - 2]");
  end

  // Pointers
  logic [ADDR_W-1:0] waddr_r;
  logic [ADDR_W-1:0] data_raddr_r;
  logic [ADDR_W-1:0] sections_raddr_r;
  logic [ADDR_W-1:0] fill_r;
  logic              primed;
  logic              primed_r;

  function automatic logic [ADDR_W-1:0] wrap_inc(logic [ADDR_W-1:0] addr);
    return (32'(addr) == DEPTH - 1) ? '0 : addr + 1'b1;
  endfunction

  // A row is read DEPTH - 1 cycles after its write. Until every row has
  // been written once since reset, the sideband read back is forced to zero
  // so that no stale valid flag leaves the unit.
  assign primed = (32'(fill_r) == DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waddr_r <= '0;
      data_raddr_r <= ADDR_W'(DATA_AHEAD);
      sections_raddr_r <= ADDR_W'(SECTIONS_AHEAD);
      fill_r <= '0;
      primed_r <= 1'b0;
    end else begin
      waddr_r <= wrap_inc(waddr_r);
      data_raddr_r <= wrap_inc(data_raddr_r);
      sections_raddr_r <= wrap_inc(sections_raddr_r);
      if (!primed) fill_r <= fill_r + 1'b1;
      primed_r <= primed;
    end
  end

  // Data rows
  row_t row_in;
  row_t row_out;

  assign row_in = '{side: i_side, y: i_y, x: i_x};

  mrd_ram_1r1w #(
      .WIDTH($bits(row_t)),
      .DEPTH(DEPTH)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_we   (1'b1),
      .i_waddr(waddr_r),
      .i_wdata(row_in),
      .i_re   (1'b1),
      .i_raddr(data_raddr_r),
      .o_rdata(row_out)
  );

  mrd_side_t                side_r;
  mrd_sym_t  [PARALLEL-1:0] x_r;
  mrd_sym_t  [PARALLEL-1:0] y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r <= primed_r ? row_out.side : '0;
    end
  end

  // The RAM output goes through a register before the multipliers, because
  // the macro read path leaves too little of the cycle for a multiply.
  always_ff @(posedge i_clk) begin
    x_r <= row_out.x;
    y_r <= row_out.y;
  end

  assign o_side = side_r;
  assign o_x = x_r;
  assign o_y = y_r;

  // Block settings of every word. The step and far bit belong to the word,
  // and only a block with the flag uses them.
  typedef struct packed {
    logic freq_far;
    logic signed [ANGLE_W-3:0] freq_step;
    logic [BPW-1:0] freq_new;
    logic [BPW-1:0][2:0] sections;
  } settings_t;

  function automatic settings_t settings_of(logic [BPW-1:0] freq_new,
                                            logic signed [ANGLE_W-3:0] freq_step, logic freq_far,
                                            mrd_cr_cfg_t [BPW-1:0] cfg);
    settings_t settings;
    settings.freq_far  = freq_far;
    settings.freq_step = freq_step;
    settings.freq_new  = freq_new;
    for (int b = 0; b < BPW; b++) settings.sections[b] = cfg[b].sections;
    return settings;
  endfunction

  // At 16 and 32 the settings and the new-frequency flag are only meaningful
  // on the first word of a block, so we hold them for the block's later words.
  settings_t hold_r;
  settings_t settings_in;
  settings_t settings_out;

  assign settings_in = i_side.first ? settings_of(
      i_side.freq_new[BPW-1:0], i_side.freq_step, i_side.freq_far, i_blk_cfg
  ) : hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= settings_of('0, '0, 1'b0, {BPW{CR_CFG_DEFAULT}});
    end else begin
      hold_r <= settings_in;
    end
  end

  mrd_ram_1r1w #(
      .WIDTH($bits(settings_t)),
      .DEPTH(DEPTH)
  ) u_settings_ram (
      .i_clk  (i_clk),
      .i_we   (1'b1),
      .i_waddr(waddr_r),
      .i_wdata(settings_in),
      .i_re   (1'b1),
      .i_raddr(sections_raddr_r),
      .o_rdata(settings_out)
  );

  assign o_sections  = settings_out.sections;
  assign o_freq_new  = settings_out.freq_new;
  assign o_freq_step = settings_out.freq_step;
  assign o_freq_far  = settings_out.freq_far;

  // Assertions
`ifndef SYNTHESIS
  a_data_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_raddr_r == wrap_inc(waddr_r))
  else $error("mrd_unwrap_delay: data read pointer lost its distance");

  a_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed |=> !side_r.valid)
  else $error("mrd_unwrap_delay: valid word read before the delay line filled");

  // Every word leaves once, DATA_LAT cycles after it entered, and the
  // section setting of its block SECTIONS_LAT cycles after
  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  a_side_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* DATA_LAT] |=> (o_side == $past(i_side, DATA_LAT)))
  else $error("mrd_unwrap_delay: o_side is not i_side delayed by DATA_LAT");

  a_data_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* DATA_LAT] |=> (o_x == $past(i_x, DATA_LAT) && o_y == $past(i_y, DATA_LAT)))
  else $error("mrd_unwrap_delay: o_x or o_y is not the input word delayed by DATA_LAT");

  a_sections_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* SECTIONS_LAT] |=> (settings_out == $past(settings_in, SECTIONS_LAT)))
  else $error("mrd_unwrap_delay: block settings are not delayed by SECTIONS_LAT");
  // verilog_format: on
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
