// Corrected Gray decisions. The word plan from the trackers is spread to a
// correction per slot, each decision is turned back by its correction with a
// swap and a negate, and marked pilots are cleared. The raw signs of stages
// two to four also serve the HUNT replay.
module mrd_pilot_demap
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned SEL_W    = $clog2(PARALLEL)
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // One cycle after the pilot input
    input  logic                                                  i_valid,
    input  mrd_dec_t [           1:0][PARALLEL-1:0]               i_dec,
    input  logic     [  PARALLEL-1:0]                             i_qam,
    // Word plan, two cycles after the pilot input
    input  logic     [           1:0][         1:0]               i_corr_start,
    input  mrd_seg_t [           1:0][     BPW-1:0]               i_seg,
    input  logic                                                  i_loss,
    input  logic     [    SLOT_W-1:0]                             i_loss_slot,
    input  logic     [       BPW-1:0]                             i_mark,
    input  logic     [       BPW-1:0]                             i_sof,
    // Signs two, three and four cycles after the pilot input, per output
    output logic     [           1:0]                             o_back_valid,
    output logic     [           1:0][         2:0][PARALLEL-1:0] o_back_re_sign,
    output logic     [           1:0][         2:0][PARALLEL-1:0] o_back_im_sign,
    output logic                                                  o_split_valid,
    // Four cycles after the pilot input
    output logic                                                  o_dec_valid,
    output logic     [8*PARALLEL-1:0]                             o_dec_data,
    output logic     [  PARALLEL-1:0]                             o_dec_pilot,
    output logic                                                  o_dec_sof,
    output logic     [     SEL_W-1:0]                             o_dec_sof_slot
);

  function automatic logic [3:0] nibble(mrd_dec_t dec, logic [1:0] corr, logic qam);
    mrd_dec_t turned;
    case (corr)
      2'd1:
      turned = '{
          re_sign: dec.im_sign,
          re_inner: dec.im_inner,
          im_sign: !dec.re_sign,
          im_inner: dec.re_inner
      };
      2'd2:
      turned = '{
          re_sign: !dec.re_sign,
          re_inner: dec.re_inner,
          im_sign: !dec.im_sign,
          im_inner: dec.im_inner
      };
      2'd3:
      turned = '{
          re_sign: !dec.im_sign,
          re_inner: dec.im_inner,
          im_sign: dec.re_sign,
          im_inner: dec.re_inner
      };
      default: turned = dec;
    endcase
    return qam ? turned : {2'b00, turned.re_sign, turned.im_sign};
  endfunction

  // Stage two
  logic                                  valid_s2_r;
  mrd_dec_t [         1:0][PARALLEL-1:0] dec_s2_r;
  logic     [PARALLEL-1:0]               qam_s2_r;

  always_ff @(posedge i_clk) begin
    dec_s2_r <= i_dec;
    qam_s2_r <= i_qam;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s2_r <= 1'b0;
    end else begin
      valid_s2_r <= i_valid;
    end
  end

  // Correction per slot
  logic [         1:0][PARALLEL-1:0][1:0] corr_nxt;
  logic [PARALLEL-1:0]                    pilot_nxt;
  logic                                   sof_nxt;
  logic [   SEL_W-1:0]                    sof_slot_nxt;

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      for (int o = 0; o < 2; o++) begin
        corr_nxt[o][k] = i_corr_start[o];
        for (int b = 0; b < BPW; b++) begin
          if (i_seg[o][b].present && SLOT_W'(k) > i_seg[o][b].slot) begin
            corr_nxt[o][k] = i_seg[o][b].corr;
          end
        end
        if (i_loss && SLOT_W'(k) > i_loss_slot) corr_nxt[o][k] = '0;
      end
      pilot_nxt[k] = 1'b0;
      for (int b = 0; b < BPW; b++) begin
        pilot_nxt[k] |= i_mark[b] && (i_seg[0][b].slot == SLOT_W'(k));
      end
    end
    sof_nxt = 1'b0;
    sof_slot_nxt = '0;
    for (int b = 0; b < BPW; b++) begin
      if (i_sof[b]) begin
        sof_nxt = 1'b1;
        sof_slot_nxt = i_seg[0][b].slot[SEL_W-1:0];
      end
    end
  end

  // Stage three
  logic                                       valid_s3_r;
  mrd_dec_t [         1:0][PARALLEL-1:0]      dec_s3_r;
  logic     [PARALLEL-1:0]                    qam_s3_r;
  logic     [         1:0][PARALLEL-1:0][1:0] corr_s3_r;
  logic     [PARALLEL-1:0]                    pilot_s3_r;
  logic                                       sof_s3_r;
  logic     [   SEL_W-1:0]                    sof_slot_s3_r;

  always_ff @(posedge i_clk) begin
    dec_s3_r <= dec_s2_r;
    qam_s3_r <= qam_s2_r;
    corr_s3_r <= corr_nxt;
    sof_slot_s3_r <= sof_slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s3_r <= 1'b0;
      pilot_s3_r <= '0;
      sof_s3_r   <= 1'b0;
    end else begin
      valid_s3_r <= valid_s2_r;
      pilot_s3_r <= pilot_nxt;
      sof_s3_r   <= sof_nxt;
    end
  end

  // Replay taps
  logic [1:0][PARALLEL-1:0] re_sign_s4_r;
  logic [1:0][PARALLEL-1:0] im_sign_s4_r;
  logic                     valid_s4_r;

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int k = 0; k < PARALLEL; k++) begin
        re_sign_s4_r[o][k] <= dec_s3_r[o][k].re_sign;
        im_sign_s4_r[o][k] <= dec_s3_r[o][k].im_sign;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s4_r <= 1'b0;
    end else begin
      valid_s4_r <= valid_s3_r;
    end
  end

  assign o_back_valid  = {valid_s3_r, valid_s2_r};
  assign o_split_valid = valid_s4_r;

  for (genvar o = 0; o < 2; o++) begin : g_back
    for (genvar k = 0; k < PARALLEL; k++) begin : g_slot
      assign o_back_re_sign[o][0][k] = dec_s2_r[o][k].re_sign;
      assign o_back_im_sign[o][0][k] = dec_s2_r[o][k].im_sign;
      assign o_back_re_sign[o][1][k] = dec_s3_r[o][k].re_sign;
      assign o_back_im_sign[o][1][k] = dec_s3_r[o][k].im_sign;
    end
    assign o_back_re_sign[o][2] = re_sign_s4_r[o];
    assign o_back_im_sign[o][2] = im_sign_s4_r[o];
  end

  // Gray map
  logic [8*PARALLEL-1:0] data_nxt;

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      if (pilot_s3_r[k]) begin
        data_nxt[8*k+:8] = '0;
      end else begin
        data_nxt[8*k+:8] = {
          nibble(dec_s3_r[1][k], corr_s3_r[1][k], qam_s3_r[k]),
          nibble(dec_s3_r[0][k], corr_s3_r[0][k], qam_s3_r[k])
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec_data <= data_nxt;
    o_dec_sof_slot <= sof_slot_s3_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid <= 1'b0;
      o_dec_pilot <= '0;
      o_dec_sof   <= 1'b0;
    end else begin
      o_dec_valid <= valid_s3_r;
      // Flags only on valid words, while pilot slots are cleared in any word
      o_dec_pilot <= valid_s3_r ? pilot_s3_r : '0;
      o_dec_sof   <= sof_s3_r && valid_s3_r;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_flags_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dec_sof || o_dec_pilot != '0) |-> o_dec_valid)
  else $error("mrd_pilot_demap: pilot flag or start of frame on an invalid word");

  a_sof_on_pilot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_sof |-> o_dec_pilot[o_dec_sof_slot])
  else $error("mrd_pilot_demap: start of frame off a pilot slot");

  logic pilot_data;

  always_comb begin
    pilot_data = 1'b0;
    for (int k = 0; k < PARALLEL; k++) begin
      pilot_data |= o_dec_pilot[k] && (o_dec_data[8*k+:8] != '0);
    end
  end

  a_pilot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pilot_data)
  else $error("mrd_pilot_demap: pilot slot with data");
`endif

endmodule
