// FFT working memory of one polarization: a ping-pong pair of sets, each two
// single-port banks. An address sits in the bank of its bit parity, so the two
// reads and the two writes of one butterfly always land in different banks.
module mrd_fest_mem
  import mrd_fest_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Reads, data one cycle later
    input  logic                       i_rd_set,
    input  logic          [       1:0] i_rd_en,
    input  logic          [ADDR_W-1:0] i_rd_addr[2],
    output mrd_fest_val_t              o_rd_data[2],
    // Writes
    input  logic                       i_wr_set,
    input  logic          [       1:0] i_wr_en,
    input  logic          [ADDR_W-1:0] i_wr_addr[2],
    input  mrd_fest_val_t              i_wr_data[2]
);

  localparam int unsigned WORD_W = $bits(mrd_fest_val_t);
  localparam int unsigned ROWS = FEST_HALF_MAX;

  // Port of each bank
  logic [1:0] rd_bank;
  logic [1:0] wr_bank;

  assign rd_bank[0] = parity(i_rd_addr[0]);
  assign rd_bank[1] = parity(i_rd_addr[1]);
  assign wr_bank[0] = parity(i_wr_addr[0]);
  assign wr_bank[1] = parity(i_wr_addr[1]);

  logic [1:0][1:0] bank_en;
  logic [1:0][1:0] bank_we;
  logic [1:0][1:0][ROW_W-1:0] bank_row;
  logic [1:0][1:0][WORD_W-1:0] bank_wdata;
  logic [1:0][1:0][WORD_W-1:0] bank_rdata;

  always_comb begin
    bank_en    = '0;
    bank_we    = '0;
    bank_row   = '0;
    bank_wdata = '0;
    for (int p = 0; p < 2; p++) begin
      if (i_rd_en[p]) begin
        bank_en[i_rd_set][rd_bank[p]]  = 1'b1;
        bank_row[i_rd_set][rd_bank[p]] = i_rd_addr[p][ADDR_W-1:1];
      end
      if (i_wr_en[p]) begin
        bank_en[i_wr_set][wr_bank[p]]    = 1'b1;
        bank_we[i_wr_set][wr_bank[p]]    = 1'b1;
        bank_row[i_wr_set][wr_bank[p]]   = i_wr_addr[p][ADDR_W-1:1];
        bank_wdata[i_wr_set][wr_bank[p]] = i_wr_data[p];
      end
    end
  end

  // Banks
  for (genvar s = 0; s < 2; s++) begin : g_set
    for (genvar b = 0; b < 2; b++) begin : g_bank
      mrd_ram_1p #(
          .WIDTH(WORD_W),
          .DEPTH(ROWS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (bank_en[s][b]),
          .i_we   (bank_we[s][b]),
          .i_addr (bank_row[s][b]),
          .i_wdata(bank_wdata[s][b]),
          .o_rdata(bank_rdata[s][b])
      );
    end
  end

  // Read data back in address order
  logic       rd_set_r;
  logic [1:0] rd_bank_r;

  always_ff @(posedge i_clk) begin
    rd_set_r  <= i_rd_set;
    rd_bank_r <= rd_bank;
  end

  assign o_rd_data[0] = bank_rdata[rd_set_r][rd_bank_r[0]];
  assign o_rd_data[1] = bank_rdata[rd_set_r][rd_bank_r[1]];

  // Assertions
  // verilog_format: off
  a_read_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_rd_en |-> rd_bank[0] != rd_bank[1]);

  a_write_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_wr_en |-> wr_bank[0] != wr_bank[1]);

  a_sets_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_rd_en && |i_wr_en) |-> i_rd_set != i_wr_set);
  // verilog_format: on

endmodule
