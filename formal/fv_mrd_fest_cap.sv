// Formal harness of the capture of mrd_fest: in every capture cycle each RAM
// writes its slot pair at the row of the next stored word, the capture ends
// with the N/PARALLEL-th consecutive valid word, and no RAM writes outside a
// capture. The RAMs and the FFT, peak and interpolation blocks are cut in the
// .sby, so the RAM ports are observed through the probe.
module fv_mrd_fest_cap
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    parameter  int unsigned SIZE_MAX = 2,
    localparam int unsigned PAIRS    = PARALLEL / 2,
    localparam int unsigned ROW_W    = $clog2(FEST_N_MAX / PARALLEL)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input mrd_sym_t [PARALLEL-1:0] i_x,
    input mrd_sym_t [PARALLEL-1:0] i_y,
    input logic     [         1:0] i_size,
    input logic                    i_enable,
    input logic     [    US_W-1:0] i_interval_us,
    input logic                    i_req,
    input logic                    i_restart
);

  logic                            busy;
  logic     [PAIRS-1:0]            ram_en;
  logic     [PAIRS-1:0]            ram_we;
  logic     [PAIRS-1:0][ROW_W-1:0] ram_addr;
  mrd_sym_t [PAIRS-1:0][      1:0] ram_x;
  mrd_sym_t [PAIRS-1:0][      1:0] ram_y;

  fv_mrd_fest_probe u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_x          (i_x),
      .i_y          (i_y),
      .i_size       (i_size),
      .i_enable     (i_enable),
      .i_interval_us(i_interval_us),
      .i_req        (i_req),
      .i_restart    (i_restart),
      .o_busy       (busy),
      .o_ram_en     (ram_en),
      .o_ram_we     (ram_we),
      .o_ram_addr   (ram_addr),
      .o_ram_x      (ram_x),
      .o_ram_y      (ram_y)
  );

  // Environment: start in reset, sizes up to SIZE_MAX
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_size <= 2'(SIZE_MAX));
  end

  // Reference capture. An estimate that starts in one cycle raises busy in the
  // next, which is the first capture cycle, with the size of the start cycle.
  logic             busy_r;
  logic [      1:0] size_r;
  logic             run_r;
  logic [ROW_W-1:0] count_r;
  logic [  ROW_W:0] words_r;
  logic             first;
  logic             capture;
  logic [ROW_W-1:0] row;
  logic [  ROW_W:0] words;

  assign first   = busy && !busy_r;
  assign capture = first || run_r;
  assign row     = first ? '0 : count_r;
  assign words   = first ? (ROW_W + 1)'((FEST_N_MAX >> 2) / PARALLEL) << size_r : words_r;

  always_ff @(posedge i_clk) begin
    busy_r <= busy;
    size_r <= i_size;
    if (!started_r || !capture || !i_rst_n || i_restart) begin
      run_r   <= 1'b0;
      count_r <= '0;
    end else if (!i_valid) begin
      run_r   <= 1'b1;
      count_r <= '0;
    end else begin
      run_r   <= (ROW_W + 1)'(row) + 1'b1 != words;
      count_r <= row + 1'b1;
    end
    words_r <= words;
  end

  // Checks, over all RAMs
  logic [PAIRS-1:0] write;
  logic [PAIRS-1:0] at_row;
  logic [PAIRS-1:0] word_ok;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    assign write[p]   = ram_en[p] && ram_we[p];
    assign at_row[p]  = ram_addr[p] == row;
    assign word_ok[p] = ram_x[p] == i_x[2*p+:2] && ram_y[p] == i_y[2*p+:2];
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      if (capture) begin
        // Every capture word is written whole, at the row of the next stored word
        f_write : assert (&write);
        f_row : assert (&at_row);
        f_data : assert (&word_ok);
      end else begin
        // Nothing is written outside a capture
        f_quiet : assert (write == '0);
      end
    end
  end

  // The last word of a capture, and a gap inside one
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      c_last :
      cover (capture && i_valid && i_rst_n && !i_restart && (ROW_W + 1)'(row) + 1'b1 == words);
      c_gap : cover (capture && !i_valid && row != '0);
    end
  end

endmodule
