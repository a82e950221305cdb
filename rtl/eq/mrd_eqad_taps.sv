// Equalizer tap bank, with the working taps at TAP_ACC_W precision and the
// rounded set handed to mrd_eq. Register writes land in the working taps at
// once and win over the adaptation on the same word. The adaptation writes a
// column of four filters at a time or transforms the rows in one cycle (swap,
// shift of the Y rows, rebuild of Y from X, return to the centre spike). On
// i_handover every tap is rounded to TAP_W and the whole set is registered on
// o_taps, and a spike puts the reset set into both at once. A register write
// in a cycle of i_rst_n or i_preset_n is dropped.
module mrd_eqad_taps
  import mrd_pkg::*;
#(
    localparam int unsigned TAP_WORDS  = 2 * EQ_TAP_COUNT,
    localparam int unsigned TAP_ADDR_W = $clog2(TAP_WORDS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_preset_n,
    // Register window, word 2t is the real part of tap t and 2t+1 the imaginary
    input  logic                            i_req,
    input  logic                            i_we,
    input  logic         [  TAP_ADDR_W-1:0] i_addr,
    input  logic signed  [   TAP_ACC_W-1:0] i_wdata,
    output logic                            o_ack,
    output logic signed  [   TAP_ACC_W-1:0] o_rdata,
    // Hand-over of the rounded working set
    input  logic                            i_handover,
    output mrd_tap_t     [EQ_TAP_COUNT-1:0] o_taps,
    // Adaptation access
    output mrd_tap_acc_t [EQ_TAP_COUNT-1:0] o_work,
    input  logic                            i_col_we,
    input  logic         [             3:0] i_col,
    input  logic         [  EQ_FILTERS-1:0] i_col_mask,
    input  mrd_tap_acc_t [  EQ_FILTERS-1:0] i_col_data,
    input  logic                            i_swap,
    input  logic                            i_shift,
    input  logic signed  [             7:0] i_shift_by,
    input  logic                            i_rebuild,
    input  logic         [             3:0] i_main,
    // Back to the reset set
    input  logic                            i_spike
);

  localparam int unsigned SHIFT = TAP_ACC_FRAC - TAP_FRAC;
  localparam int unsigned SCALED_W = TAP_ACC_W + 1 - SHIFT;
  localparam int unsigned CENTRE_XX = FILT_XX * EQ_TAPS + EQ_MAIN;
  localparam int unsigned CENTRE_YY = FILT_YY * EQ_TAPS + EQ_MAIN;
  localparam logic signed [TAP_ACC_W:0] ROUND_HALF = (TAP_ACC_W + 1)'(2 ** (SHIFT - 1));
  localparam logic signed [TAP_W-1:0] TAP_MAX = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam logic signed [TAP_W-1:0] TAP_MIN = {1'b1, {(TAP_W - 1) {1'b0}}};

  function automatic logic signed [TAP_W-1:0] round_part(logic signed [TAP_ACC_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(((TAP_ACC_W + 1)'(value) + ROUND_HALF) >>> SHIFT);
    if (scaled > SCALED_W'(TAP_MAX)) return TAP_MAX;
    if (scaled < SCALED_W'(TAP_MIN)) return TAP_MIN;
    return scaled[TAP_W-1:0];
  endfunction

  function automatic mrd_tap_t [EQ_TAP_COUNT-1:0] round_set(mrd_tap_acc_t [EQ_TAP_COUNT-1:0] taps);
    mrd_tap_t [EQ_TAP_COUNT-1:0] rounded;
    for (int t = 0; t < EQ_TAP_COUNT; t++) begin
      rounded[t].re = round_part(taps[t].re);
      rounded[t].im = round_part(taps[t].im);
    end
    return rounded;
  endfunction

  // Centre spike, 1.0 on hxx and hyy
  function automatic mrd_tap_acc_t [EQ_TAP_COUNT-1:0] centre_spike();
    mrd_tap_acc_t [EQ_TAP_COUNT-1:0] taps;
    taps = '0;
    taps[CENTRE_XX].re = TAP_ACC_W'(2 ** TAP_ACC_FRAC);
    taps[CENTRE_YY].re = TAP_ACC_W'(2 ** TAP_ACC_FRAC);
    return taps;
  endfunction

  localparam mrd_tap_acc_t [EQ_TAP_COUNT-1:0] WORK_RESET = centre_spike();
  localparam mrd_tap_t [EQ_TAP_COUNT-1:0] TAPS_RESET = round_set(WORK_RESET);

  // Address decode
  logic [TAP_ADDR_W-2:0] tap_index;
  logic                  imag_part;
  logic                  addr_valid;

  assign tap_index  = i_addr[TAP_ADDR_W-1:1];
  assign imag_part  = i_addr[0];
  assign addr_valid = i_addr < TAP_ADDR_W'(TAP_WORDS);

  // Working taps
  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] work_nxt;
  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] work_r;

  localparam logic signed [TAP_ACC_W-1:0] PART_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] PART_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};

  function automatic logic signed [TAP_ACC_W-1:0] negate(logic signed [TAP_ACC_W-1:0] value);
    return (value == PART_MIN) ? PART_MAX : -value;
  endfunction

  function automatic int unsigned at(mrd_filt_e filter, int unsigned k);
    return int'(filter) * EQ_TAPS + k;
  endfunction

  // Row transforms
  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] moved;

  always_comb begin
    moved = work_r;
    if (i_swap) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        moved[at(FILT_XX, k)] = work_r[at(FILT_YX, k)];
        moved[at(FILT_XY, k)] = work_r[at(FILT_YY, k)];
        moved[at(FILT_YX, k)] = work_r[at(FILT_XX, k)];
        moved[at(FILT_YY, k)] = work_r[at(FILT_XY, k)];
      end
    end
    // Y rows advance by i_shift_by symbols, tap k takes tap k + i_shift_by
    if (i_shift) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        moved[at(FILT_YX, k)] = '0;
        moved[at(FILT_YY, k)] = '0;
        for (int j = 0; j < EQ_TAPS; j++) begin
          if (32'(signed'(i_shift_by)) == j - k) begin
            moved[at(FILT_YX, k)] = work_r[at(FILT_YX, j)];
            moved[at(FILT_YY, k)] = work_r[at(FILT_YY, j)];
          end
        end
      end
    end
    // Y rows as the orthogonal of the X rows, reversed about the main tap m:
    // hyx[k] = -conj(hxy[2m - k]) and hyy[k] = conj(hxx[2m - k])
    if (i_rebuild) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        moved[at(FILT_YX, k)] = '0;
        moved[at(FILT_YY, k)] = '0;
        for (int j = 0; j < EQ_TAPS; j++) begin
          if (32'(i_main) * 2 == j + k) begin
            moved[at(FILT_YX, k)].re = negate(work_r[at(FILT_XY, j)].re);
            moved[at(FILT_YX, k)].im = work_r[at(FILT_XY, j)].im;
            moved[at(FILT_YY, k)].re = work_r[at(FILT_XX, j)].re;
            moved[at(FILT_YY, k)].im = negate(work_r[at(FILT_XX, j)].im);
          end
        end
      end
    end
    if (i_col_we) begin
      for (int f = 0; f < EQ_FILTERS; f++) begin
        if (i_col_mask[f]) moved[f*EQ_TAPS+int'(i_col)] = i_col_data[f];
      end
    end
    if (i_spike) moved = WORK_RESET;
  end

  always_comb begin
    work_nxt = moved;
    // mrd_ctl decodes the request without the preset, so it gates the write
    // here
    if (i_req && i_we && i_preset_n && addr_valid) begin
      if (imag_part) begin
        work_nxt[tap_index].im = i_wdata;
      end else begin
        work_nxt[tap_index].re = i_wdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_r <= WORK_RESET;
    end else begin
      work_r <= work_nxt;
    end
  end

  // Read port, data one cycle after the request
  logic signed [TAP_ACC_W-1:0] rdata_nxt;
  logic signed [TAP_ACC_W-1:0] rdata_r;
  logic                        ack_r;

  always_comb begin
    rdata_nxt = '0;
    if (addr_valid) begin
      rdata_nxt = imag_part ? work_r[tap_index].im : work_r[tap_index].re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r <= i_req;
      if (i_req && !i_we) begin
        rdata_r <= rdata_nxt;
      end
    end
  end

  assign o_ack   = ack_r;
  assign o_rdata = rdata_r;

  // Hand-over
  mrd_tap_t [EQ_TAP_COUNT-1:0] taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r <= TAPS_RESET;
    end else if (i_spike) begin
      taps_r <= TAPS_RESET;
    end else if (i_handover) begin
      taps_r <= round_set(work_r);
    end
  end

  assign o_taps = taps_r;
  assign o_work = work_r;

  // Assertions

  a_handover_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_handover && !i_spike |=> $stable(
      o_taps
  ))
  else $error("mrd_eqad_taps: o_taps changed without a hand-over");

  a_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_swap, i_shift, i_rebuild, i_col_we}
  ))
  else $error("mrd_eqad_taps: more than one adaptation change in a cycle");

  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_we |-> i_col < 4'(EQ_TAPS))
  else $error("mrd_eqad_taps: column out of range");

  a_no_write_in_preset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_preset_n && !i_spike && !i_col_we && !i_swap && !i_shift && !i_rebuild |=> $stable(
      work_r
  ))
  else $error("mrd_eqad_taps: working taps changed during i_preset_n");

  a_handover_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handover && !i_spike |=> o_taps == round_set(
      $past(work_r)
  ))
  else $error("mrd_eqad_taps: handed-over set is not the rounded working set");

endmodule
