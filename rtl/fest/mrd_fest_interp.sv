// Floor test and peak interpolation. The two neighbour powers arrive one after
// the other, then one bit-serial unit takes the square roots of the peak and
// of the neighbour on the side given by mrd_fest_side, and the quotient of the
// fraction, one bit a cycle. The fraction and the signed bin give the NCO word.
module mrd_fest_interp
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_restart,
    input  logic        [        1:0] i_size,
    input  logic        [  POW_W-1:0] i_peak_pow,
    input  logic        [ ADDR_W-1:0] i_peak_bin,
    input  logic        [TOTAL_W-1:0] i_total,
    input  logic                      i_nb_valid,
    input  logic        [  POW_W-1:0] i_nb_pow,
    input  logic                      i_right,
    output logic                      o_done,
    output logic                      o_floor,
    output logic signed [  NCO_W-1:0] o_freq
);

  localparam int unsigned RAD_W = 2 * ROOT_W;
  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned DEN_W = ROOT_W + 1;
  localparam int unsigned ITER_W = $clog2(ROOT_W + 1);
  localparam int unsigned BIN_W = ADDR_W + 1;
  localparam int unsigned WORD_W = BIN_W + FRAC_W + 1;

  typedef enum logic [2:0] {
    IP_IDLE,
    IP_LEFT,
    IP_RIGHT,
    IP_ROOT_PEAK,
    IP_ROOT_NEIGHBOUR,
    IP_DIVIDE,
    IP_WORD
  } ip_state_e;

  ip_state_e state_r;
  ip_state_e state_nxt;
  logic [ITER_W-1:0] iter_r;
  logic [ITER_W-1:0] iter_nxt;
  logic last_iter;

  // Operands
  logic [POW_W-1:0] left_r;
  logic [POW_W-1:0] right_pow_r;
  logic right_r;
  logic floor_r;
  logic [1:0] size_r;
  logic [ADDR_W-1:0] bin_r;

  // Bit-serial square root and divider
  logic [RAD_W-1:0] radicand_r;
  logic [REM_W-2:0] rem_r;
  logic [ROOT_W-1:0] root_r;
  logic [ROOT_W-1:0] root_peak_r;
  logic [DEN_W-1:0] denom_r;
  logic [FRAC_W-1:0] quot_r;

  logic [REM_W-1:0] sqrt_rem;
  logic [REM_W-1:0] sqrt_trial;
  logic sqrt_take;
  logic [REM_W-1:0] div_rem;
  logic div_take;

  assign last_iter  = (state_r == IP_DIVIDE) ? (iter_r == ITER_W'(FRAC_W - 1))
                                             : (iter_r == ITER_W'(ROOT_W - 1));

  assign sqrt_rem = {rem_r[REM_W-3:0], radicand_r[RAD_W-1-:2]};
  assign sqrt_trial = {root_r, 2'b01};
  assign sqrt_take = sqrt_rem >= sqrt_trial;

  assign div_rem = {rem_r, 1'b0};
  assign div_take = (denom_r != '0) && (div_rem >= REM_W'(denom_r));

  // Floor: peak * N <= 16 * total
  logic [                      2:0] floor_shift;
  logic [TOTAL_W+FEST_LOG2_MAX-1:0] peak_scaled;
  logic                             floor_hit;

  assign floor_shift = 3'(FEST_LOG2_MIN - FLOOR_LOG2) + 3'(i_size);
  assign peak_scaled = (TOTAL_W + FEST_LOG2_MAX)'(i_peak_pow) << floor_shift;
  assign floor_hit   = peak_scaled <= (TOTAL_W + FEST_LOG2_MAX)'(i_total);

  // Sequence
  always_comb begin
    state_nxt = state_r;
    iter_nxt  = iter_r;
    case (state_r)
      IP_IDLE: if (i_start) state_nxt = IP_LEFT;
      IP_LEFT: if (i_nb_valid) state_nxt = IP_RIGHT;
      IP_RIGHT: begin
        iter_nxt = '0;
        if (i_nb_valid) state_nxt = IP_ROOT_PEAK;
      end
      IP_ROOT_PEAK, IP_ROOT_NEIGHBOUR, IP_DIVIDE: begin
        iter_nxt = last_iter ? '0 : iter_r + 1'b1;
        if (last_iter) begin
          case (state_r)
            IP_ROOT_PEAK:      state_nxt = IP_ROOT_NEIGHBOUR;
            IP_ROOT_NEIGHBOUR: state_nxt = IP_DIVIDE;
            default:           state_nxt = IP_WORD;
          endcase
        end
      end
      default: state_nxt = IP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IP_IDLE;
      iter_r  <= '0;
    end else if (i_restart) begin
      state_r <= IP_IDLE;
      iter_r  <= '0;
    end else begin
      state_r <= state_nxt;
      iter_r  <= iter_nxt;
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    case (state_r)
      IP_IDLE: begin
        size_r  <= i_size;
        bin_r   <= i_peak_bin;
        floor_r <= floor_hit;
      end
      IP_LEFT: left_r <= i_nb_pow;
      IP_RIGHT: begin
        right_pow_r <= i_nb_pow;
        radicand_r  <= RAD_W'(i_peak_pow);
        rem_r       <= '0;
        root_r      <= '0;
      end
      IP_ROOT_PEAK, IP_ROOT_NEIGHBOUR: begin
        radicand_r <= radicand_r << 2;
        rem_r      <= (REM_W - 1)'(sqrt_take ? sqrt_rem - sqrt_trial : sqrt_rem);
        root_r     <= {root_r[ROOT_W-2:0], sqrt_take};
        // The side is settled long before the peak root ends
        if (last_iter && state_r == IP_ROOT_PEAK) begin
          right_r     <= i_right;
          root_peak_r <= {root_r[ROOT_W-2:0], sqrt_take};
          radicand_r  <= RAD_W'(i_right ? right_pow_r : left_r);
          rem_r       <= '0;
          root_r      <= '0;
        end
        if (last_iter && state_r == IP_ROOT_NEIGHBOUR) begin
          denom_r <= DEN_W'(root_peak_r) + DEN_W'({root_r[ROOT_W-2:0], sqrt_take});
          rem_r   <= (REM_W - 1)'({root_r[ROOT_W-2:0], sqrt_take});
          quot_r  <= '0;
        end
      end
      IP_DIVIDE: begin
        rem_r  <= (REM_W - 1)'(div_take ? div_rem - REM_W'(denom_r) : div_rem);
        quot_r <= {quot_r[FRAC_W-2:0], div_take};
      end
      default: ;
    endcase
  end

  // Signed bin and NCO word
  logic signed [BIN_W-1:0] bin_signed;
  logic signed [WORD_W-1:0] word;
  logic signed [WORD_W-1:0] word_half;

  logic [ADDR_W-1:0] half_bin;
  logic upper_half;

  // Bin N/2 counts as +N/2 when the tone leans left and as -N/2 when it leans
  // right, so that a tone within half a bin of either edge stays on its own
  // side of the range.
  assign half_bin = ADDR_W'(FEST_HALF_MAX >> 2) << size_r;
  assign upper_half = (bin_r > half_bin) || (bin_r == half_bin && right_r);
  assign bin_signed = upper_half ? $signed(
      {1'b0, bin_r}
  ) - $signed(
      BIN_W'(FEST_N_MAX >> 2) << size_r
  ) : $signed(
      {1'b0, bin_r}
  );
  assign word = (WORD_W'(bin_signed) <<< FRAC_W) + (right_r ? $signed(
      WORD_W'(quot_r)
  ) : -$signed(
      WORD_W'(quot_r)
  ));
  assign word_half = (size_r == '0) ? '0 : WORD_W'(1) <<< (size_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done  <= 1'b0;
      o_floor <= 1'b0;
    end else begin
      o_done  <= (state_r == IP_WORD) && !i_restart;
      o_floor <= floor_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_freq <= NCO_W'((word + word_half) >>> size_r);
  end

  // Assertions
  // verilog_format: off
  a_neighbours_not_above_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == IP_ROOT_PEAK && iter_r == '0
          |-> left_r <= radicand_r[POW_W-1:0] && right_pow_r <= radicand_r[POW_W-1:0]);

  a_fraction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == IP_WORD |-> quot_r <= FRAC_W'(FRAC_MAX));

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == IP_WORD
          |-> word <= $signed(WORD_W'(half_bin) <<< FRAC_W)
              && word >= -$signed(WORD_W'(half_bin) <<< FRAC_W));
  // verilog_format: on

endmodule
