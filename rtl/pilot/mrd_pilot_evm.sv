// Squared slicer error of a word per polarization, zero for an invalid word
module mrd_pilot_evm
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  mrd_cr_sym_t [1:0][PARALLEL-1:0] i_err,
    output logic                            o_valid,
    output logic        [1:0][        31:0] o_sum,
    output logic        [7:0]               o_count
);

  localparam int unsigned TERMS = 2 * PARALLEL;
  localparam int unsigned STAGES = 4;
  localparam int unsigned WAY = 4;
  localparam int unsigned SQ_W = 2 * (CR_W - 1);

  function automatic int unsigned terms_after(int unsigned stage);
    int unsigned n;
    n = TERMS;
    for (int unsigned s = 0; s < stage; s++) n = (n + WAY - 1) / WAY;
    return n;
  endfunction

  if (terms_after(STAGES) != 1) begin : g_size_check
    $error("mrd_pilot_evm: adder tree too short for PARALLEL");
  end

  // Squares. Errors stay above -1024, so a square fits in 20 bits. Each
  // symbol has its own instance, so synthesis maps one and reuses it.
  logic [1:0][TERMS-1:0][SQ_W-1:0] square_r;
  logic [STAGES:0] valid_r;

  for (genvar o = 0; o < 2; o++) begin : g_square_pol
    for (genvar k = 0; k < PARALLEL; k++) begin : g_square
      mrd_pilot_evm_square u_square (
          .i_clk  (i_clk),
          .i_err  (i_err[o][k]),
          .o_re_sq(square_r[o][2*k]),
          .o_im_sq(square_r[o][2*k+1])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
    end
  end

  // Adder tree
  for (genvar o = 0; o < 2; o++) begin : g_pol
    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      localparam int unsigned N_IN = terms_after(s);
      localparam int unsigned N_OUT = terms_after(s + 1);
      localparam int unsigned W_IN = SQ_W + 2 * s;
      localparam int unsigned W_OUT = W_IN + 2;

      logic [ N_IN-1:0][ W_IN-1:0] term;
      logic [N_OUT-1:0][W_OUT-1:0] sum_r;

      if (s == 0) begin : g_first
        assign term = square_r[o];
      end else begin : g_next
        assign term = g_stage[s-1].sum_r;
      end

      for (genvar g = 0; g < N_OUT; g++) begin : g_add
        logic [WAY-1:0][W_IN-1:0] part;

        for (genvar i = 0; i < WAY; i++) begin : g_part
          if (WAY * g + i < N_IN) begin : g_term
            assign part[i] = term[WAY*g+i];
          end else begin : g_pad
            assign part[i] = '0;
          end
        end

        mrd_pilot_evm_add #(
            .W_IN(W_IN)
        ) u_add (
            .i_clk (i_clk),
            .i_term(part),
            .o_sum (sum_r[g])
        );
      end
    end

    assign o_sum[o] = valid_r[STAGES] ? 32'(g_stage[STAGES-1].sum_r[0]) : '0;
  end

  assign o_valid = valid_r[STAGES];
  assign o_count = valid_r[STAGES] ? 8'(PARALLEL) : '0;

  // Assertions
`ifndef SYNTHESIS
  logic err_min;

  always_comb begin
    err_min = 1'b0;
    for (int o = 0; o < 2; o++) begin
      for (int k = 0; k < PARALLEL; k++) begin
        err_min |= i_err[o][k].re == {1'b1, {(CR_W - 1) {1'b0}}};
        err_min |= i_err[o][k].im == {1'b1, {(CR_W - 1) {1'b0}}};
      end
    end
  end

  a_err_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !err_min)
  else $error("mrd_pilot_evm: slicer error at the negative limit");
`endif

endmodule
