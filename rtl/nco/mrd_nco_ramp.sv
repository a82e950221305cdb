// NCO phase ramp and stage 0. The phase of a slot is its block base plus a
// stored multiple of the block frequency, so the datapath keeps one 24-bit add
// per slot. The multiples are rebuilt only when the plan announces a new
// frequency for the next word, and at 128 symbols a second set follows the
// first one word later because a word can carry two frequencies.
module mrd_nco_ramp
  import mrd_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic signed [   NCO_W-1:0]                  i_next_freq,
    input  logic                                        i_next_load,
    input  logic signed [   NCO_W-1:0]                  i_cur_freq,
    output logic        [PARALLEL-1:0][TRIG_ADDR_W-1:0] o_idx
);

  localparam int unsigned BLOCKS = blocks_per_word(PARALLEL);
  localparam int unsigned SLOTS = PARALLEL / BLOCKS;
  localparam int unsigned IDX_SHIFT = NCO_W - TRIG_ADDR_W;
  localparam logic [NCO_W-1:0] ROUND_HALF = NCO_W'(1) << (IDX_SHIFT - 1);

  // Slot multiples
  // Each product is a constant multiply by the slot number, a few shifted
  // terms. The table rounding offset rides along so stage 0 stays one add.
  logic [NCO_W-1:0] mult_nxt[ SLOTS];
  logic [NCO_W-1:0] mult_r  [BLOCKS] [SLOTS];

  for (genvar j = 0; j < SLOTS; j++) begin : g_mult
    assign mult_nxt[j] = $unsigned(i_next_freq) * NCO_W'(j) + ROUND_HALF;
  end

  // A new frequency lands in the last set. At 128 symbols block 0 of a word
  // runs at the frequency the word before ended with, so set 0 takes over the
  // last set one word later.
  logic [ NCO_W-1:0] mult_src  [BLOCKS][SLOTS];
  logic [BLOCKS-1:0] mult_load;

  assign mult_src[BLOCKS-1]  = mult_nxt;
  assign mult_load[BLOCKS-1] = i_next_load;

  if (BLOCKS > 1) begin : g_lead
    logic lead_load_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lead_load_r <= 1'b0;
      end else begin
        lead_load_r <= i_next_load;
      end
    end

    assign mult_src[0]  = mult_r[BLOCKS-1];
    assign mult_load[0] = lead_load_r;
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BLOCKS; b++) begin
      if (!i_rst_n) begin
        mult_r[b] <= mult_nxt;
      end else if (mult_load[b]) begin
        mult_r[b] <= mult_src[b];
      end
    end
  end

  // Block bases
  // Block b of the next word starts b+1 blocks after the last block start of
  // this word, and all of those blocks run at the current last-block frequency.
  logic [NCO_W-1:0] base_r  [BLOCKS];
  logic [NCO_W-1:0] base_nxt[BLOCKS];

  for (genvar b = 0; b < BLOCKS; b++) begin : g_base
    assign base_nxt[b] = base_r[BLOCKS-1] + $unsigned(i_cur_freq) * NCO_W'((b + 1) * SLOTS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BLOCKS; b++) begin
        base_r[b] <= $unsigned(i_next_freq) * NCO_W'(b * SLOTS);
      end
    end else begin
      base_r <= base_nxt;
    end
  end

  // Stage 0 table address
  for (genvar k = 0; k < PARALLEL; k++) begin : g_slot
    always_ff @(posedge i_clk) begin
      o_idx[k] <= TRIG_ADDR_W'((base_r[k/SLOTS] + mult_r[k/SLOTS][k%SLOTS]) >> IDX_SHIFT);
    end
  end

  // Assertions
  // The first two multiples of a set differ by the frequency that set serves.
  // verilog_format: off
  a_mult_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mult_r[BLOCKS-1][1] - mult_r[BLOCKS-1][0] == $unsigned(i_cur_freq));

  if (BLOCKS > 1) begin : g_lead_check
    a_mult_lead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) |-> mult_r[0][1] - mult_r[0][0] == $unsigned($past(i_cur_freq)));
  end
  // verilog_format: on

endmodule
