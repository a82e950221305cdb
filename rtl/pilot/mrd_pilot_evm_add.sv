// Registered sum of four unsigned terms
module mrd_pilot_evm_add #(
    parameter  int unsigned W_IN  = 20,
    localparam int unsigned W_OUT = W_IN + 2
) (
    input  logic                       i_clk,
    input  logic [      3:0][W_IN-1:0] i_term,
    output logic [W_OUT-1:0]           o_sum
);

  always_ff @(posedge i_clk) begin
    o_sum <= (W_OUT'(i_term[0]) + W_OUT'(i_term[1])) + (W_OUT'(i_term[2]) + W_OUT'(i_term[3]));
  end

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] total;

  assign total = 32'(i_term[0]) + 32'(i_term[1]) + 32'(i_term[2]) + 32'(i_term[3]);

  a_sum_exact :
  assert property (@(posedge i_clk) 1'b1 |=> 32'(o_sum) == $past(total))
  else $error("mrd_pilot_evm_add: sum wrapped");
`endif

endmodule
