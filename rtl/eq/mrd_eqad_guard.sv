// Polarization guard. Over GUARD_CAPTURES captures we sum the powers of the
// two outputs and their cross-correlation at lags -2 to 2, one product set
// per cycle. Then each lag is tested for 2|C|^2 >= Px Py, which is a
// normalized correlation of at least 1/sqrt(2). A hit means both outputs
// carry one polarization, possibly a symbol or two apart.
module mrd_eqad_guard
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Restarts the sums
    input  logic                                           i_clear,
    input  logic                                           i_take,
    input  mrd_sym_t [GUARD_POSITIONS-1:0]                 i_out_x,
    input  mrd_sym_t [GUARD_POSITIONS-1:0][GUARD_LAGS-1:0] i_out_y,
    output logic                                           o_hit
);

  localparam int unsigned POS_W = $clog2(GUARD_POSITIONS);
  localparam int unsigned COUNT_W = $clog2(GUARD_CAPTURES + 1);
  localparam int unsigned LAG_W = $clog2(GUARD_LAGS + 1);
  localparam int unsigned PROD_W = 2 * SYM_W;
  localparam int unsigned SQ_W = 2 * GUARD_W;
  localparam logic signed [GUARD_W-1:0] PART_MAX = {1'b0, {(GUARD_W - 1) {1'b1}}};
  localparam logic signed [GUARD_W-1:0] PART_MIN = {1'b1, {(GUARD_W - 1) {1'b0}}};

  function automatic logic signed [GUARD_W-1:0] scale(logic signed [GUARD_ACC_W-1:0] value);
    logic signed [GUARD_ACC_W-1:0] shifted;
    shifted = value >>> GUARD_SHIFT;
    if (shifted > GUARD_ACC_W'(PART_MAX)) return PART_MAX;
    if (shifted < GUARD_ACC_W'(PART_MIN)) return PART_MIN;
    return shifted[GUARD_W-1:0];
  endfunction

  typedef enum logic [1:0] {
    ST_COLLECT,
    ST_PAIRS,
    ST_TEST,
    ST_REPORT
  } state_e;

  // Control
  state_e state_r;
  logic [POS_W-1:0] pos_r;
  logic [LAG_W-1:0] pair_lag_r;
  logic [COUNT_W-1:0] count_r;
  logic [LAG_W-1:0] lag_r;
  logic hit_r;
  logic [2:0] pair_valid_r;
  logic [2:0] test_valid_r;

  logic pairs_done;
  logic hit_nxt;

  assign pairs_done = (pos_r == POS_W'(GUARD_POSITIONS - 1)) && (pair_lag_r == LAG_W'(GUARD_LAGS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r    <= ST_COLLECT;
      pos_r      <= '0;
      pair_lag_r <= '0;
      count_r    <= '0;
      lag_r      <= '0;
      hit_r      <= 1'b0;
    end else begin
      unique case (state_r)
        ST_COLLECT: begin
          pos_r      <= '0;
          pair_lag_r <= '0;
          if (i_take) state_r <= ST_PAIRS;
        end
        ST_PAIRS: begin
          pair_lag_r <= pair_lag_r + 1'b1;
          if (pair_lag_r == LAG_W'(GUARD_LAGS - 1)) begin
            pair_lag_r <= '0;
            pos_r      <= pos_r + 1'b1;
          end
          if (pairs_done) begin
            state_r <= ST_COLLECT;
            count_r <= count_r + 1'b1;
            if (count_r == COUNT_W'(GUARD_CAPTURES - 1)) begin
              state_r <= ST_TEST;
              count_r <= '0;
            end
          end
        end
        // Wait for the last sums, then walk the lags
        ST_TEST: begin
          if (pair_valid_r == '0) lag_r <= lag_r + 1'b1;
          if (lag_r == LAG_W'(GUARD_LAGS)) state_r <= ST_REPORT;
        end
        default: begin
          if (test_valid_r == '0) begin
            state_r <= ST_COLLECT;
            lag_r   <= '0;
            hit_r   <= 1'b0;
          end
        end
      endcase
      if (test_valid_r[1] && hit_nxt) hit_r <= 1'b1;
    end
  end

  // Sums over every position and lag, with the powers added once per position
  // at the middle lag
  mrd_sym_t op_x_r;
  mrd_sym_t op_y_r;
  logic [LAG_W-1:0] op_lag_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] pow_x_r;
  logic signed [PROD_W-1:0] pow_y_r;
  logic [LAG_W-1:0] prod_lag_r;
  logic signed [GUARD_ACC_W-1:0] corr_re_r[GUARD_LAGS];
  logic signed [GUARD_ACC_W-1:0] corr_im_r[GUARD_LAGS];
  logic signed [GUARD_ACC_W-1:0] power_x_r;
  logic signed [GUARD_ACC_W-1:0] power_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= '0;
    end else begin
      pair_valid_r <= {pair_valid_r[1:0], state_r == ST_PAIRS && !i_clear};
    end
  end

  always_ff @(posedge i_clk) begin
    op_x_r   <= i_out_x[pos_r];
    op_y_r   <= i_out_y[pos_r][pair_lag_r];
    op_lag_r <= pair_lag_r;
  end

  // x conj(y) and the powers
  always_ff @(posedge i_clk) begin
    prod_rr_r  <= PROD_W'(op_x_r.re) * PROD_W'(op_y_r.re);
    prod_ii_r  <= PROD_W'(op_x_r.im) * PROD_W'(op_y_r.im);
    prod_ir_r  <= PROD_W'(op_x_r.im) * PROD_W'(op_y_r.re);
    prod_ri_r  <= PROD_W'(op_x_r.re) * PROD_W'(op_y_r.im);
    pow_x_r    <= PROD_W'(op_x_r.re) * PROD_W'(op_x_r.re) + PROD_W'(op_x_r.im) * PROD_W'(op_x_r.im);
    pow_y_r    <= PROD_W'(op_y_r.re) * PROD_W'(op_y_r.re) + PROD_W'(op_y_r.im) * PROD_W'(op_y_r.im);
    prod_lag_r <= op_lag_r;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_COLLECT && count_r == '0) begin
      for (int l = 0; l < GUARD_LAGS; l++) begin
        corr_re_r[l] <= '0;
        corr_im_r[l] <= '0;
      end
      power_x_r <= '0;
      power_y_r <= '0;
    end else if (pair_valid_r[1]) begin
      corr_re_r[prod_lag_r] <= corr_re_r[prod_lag_r] + GUARD_ACC_W'(prod_rr_r) +
          GUARD_ACC_W'(prod_ii_r);
      corr_im_r[prod_lag_r] <= corr_im_r[prod_lag_r] + GUARD_ACC_W'(prod_ir_r) -
          GUARD_ACC_W'(prod_ri_r);
      if (prod_lag_r == LAG_W'(GUARD_REACH)) begin
        power_x_r <= power_x_r + GUARD_ACC_W'(pow_x_r);
        power_y_r <= power_y_r + GUARD_ACC_W'(pow_y_r);
      end
    end
  end

  // Lag test, one lag per cycle
  logic signed [GUARD_W-1:0] c_re_r;
  logic signed [GUARD_W-1:0] c_im_r;
  logic signed [GUARD_W-1:0] p_x_r;
  logic signed [GUARD_W-1:0] p_y_r;
  logic [SQ_W-1:0] c_sq_re_r;
  logic [SQ_W-1:0] c_sq_im_r;
  logic [SQ_W-1:0] p_prod_r;
  logic powered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_valid_r <= '0;
    end else begin
      test_valid_r <= {
        test_valid_r[1:0], state_r == ST_TEST && pair_valid_r == '0 && lag_r < LAG_W'(GUARD_LAGS)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    c_re_r    <= scale(corr_re_r[lag_r]);
    c_im_r    <= scale(corr_im_r[lag_r]);
    p_x_r     <= scale(power_x_r);
    p_y_r     <= scale(power_y_r);
    c_sq_re_r <= SQ_W'(SQ_W'(c_re_r) * SQ_W'(c_re_r));
    c_sq_im_r <= SQ_W'(SQ_W'(c_im_r) * SQ_W'(c_im_r));
    p_prod_r  <= SQ_W'(SQ_W'(p_x_r) * SQ_W'(p_y_r));
    powered_r <= (p_x_r > 0) && (p_y_r > 0);
  end

  // Outputs without power never count as correlated
  assign hit_nxt = powered_r && (({2'b0, c_sq_re_r} + {2'b0, c_sq_im_r}) << 1) >= {2'b0, p_prod_r};

  assign o_hit   = (state_r == ST_REPORT) && test_valid_r == '0 && hit_r;

  // Assertions

  a_take_collecting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_take |-> state_r == ST_COLLECT)
  else $error("mrd_eqad_guard: a capture arrived while the last one was summed");

endmodule
