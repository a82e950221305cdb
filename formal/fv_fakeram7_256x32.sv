// Model of the ASAP7 fakeram7_256x32 macro for the formal proofs of the RAM
// wrappers: the read word is valid only in the cycle after a read and free in
// every other cycle, as the wrappers assume of the fakeram macros.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem     [256];
  logic [31:0] word_r;
  logic        valid_r;
  (* anyseq *)logic [31:0] free;

  always_ff @(posedge clk) begin
    valid_r <= ce_in && !we_in;
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) word_r <= mem[addr_in];
  end

  assign rd_out = valid_r ? word_r : free;

endmodule
