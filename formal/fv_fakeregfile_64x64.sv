// Model of the ASAP7 fakeregfile_64x64 macro for the formal proofs of the RAM
// wrappers: the read word is valid only in the cycle after a read.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem     [64];
  logic [63:0] word_r;
  logic        valid_r;
  (* anyseq *)logic [63:0] free;

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    valid_r <= ren_in;
    if (ren_in) word_r <= mem[raddr_in];
  end

  assign rdata_out = valid_r ? word_r : free;

endmodule
