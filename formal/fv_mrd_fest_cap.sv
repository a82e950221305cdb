// Formal harness of the capture of mrd_fest: in every capture cycle each RAM
// writes its slot pair at the row of the next stored word, the capture ends
// with the N/PARALLEL-th consecutive valid word, no RAM writes outside a
// capture, and a closed capture leaves the final valid run in the buffer. The
// RAMs and the FFT, peak and interpolation blocks are cut in the .sby, so the
// RAM ports are observed through the probe.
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

  // Buffer content at one bit of one row of one RAM, all chosen by the
  // solver. After a capture closes with its last word, and until the next one
  // starts, the bit is that of the stored word of its row in the final valid run.
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned WORD_W = 4 * $bits(mrd_sym_t);
  localparam int unsigned BIT_W = $clog2(WORD_W);

  typedef struct packed {
    mrd_sym_t [1:0] y;
    mrd_sym_t [1:0] x;
  } pair_word_t;

  logic       [PAIR_W-1:0] track_pair;
  logic       [ ROW_W-1:0] track_row;
  logic       [ BIT_W-1:0] track_bit;
  pair_word_t              ram_word;
  pair_word_t              in_word;
  logic                    stored_r;
  logic                    expect_r;
  logic                    done;
  logic                    closed_r;

  assign ram_word = '{y: ram_y[track_pair], x: ram_x[track_pair]};
  assign in_word = '{y: i_y[2*track_pair+:2], x: i_x[2*track_pair+:2]};
  assign done = capture && i_rst_n && !i_restart && i_valid && (ROW_W + 1)'(row) + 1'b1 == words;

  always_comb begin
    assume (32'(track_pair) < PAIRS);
    assume (32'(track_bit) < WORD_W);
  end

  always_ff @(posedge i_clk) begin
    track_pair <= track_pair;
    track_row  <= track_row;
    track_bit  <= track_bit;
    if (write[track_pair] && ram_addr[track_pair] == track_row) stored_r <= ram_word[track_bit];
    if (capture && i_valid && row == track_row) expect_r <= in_word[track_bit];
    if (!started_r || !i_rst_n) begin
      closed_r <= 1'b0;
    end else begin
      closed_r <= done || (closed_r && !capture);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && closed_r && (ROW_W + 1)'(track_row) < words_r) begin
      f_buffer : assert (stored_r == expect_r);
    end
  end

  // The last word of a capture, and a gap inside one
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      c_last :
      cover (capture && i_valid && i_rst_n && !i_restart && (ROW_W + 1)'(row) + 1'b1 == words);
      c_gap : cover (capture && !i_valid && row != '0);
      c_closed : cover (closed_r && (ROW_W + 1)'(track_row) + 1'b1 == words_r && expect_r);
    end
  end

endmodule
