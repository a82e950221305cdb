// Slicer, frame alignment, quadrant correction and Gray demapping. The word
// at the pilot input is sliced and registered, and the slot searches and
// trackers work on stage one, where the pilots of a word step both trackers
// in the same cycle, so a state change reaches the next word at once. The
// word plan then spreads to a correction per slot in stage two. A search
// result enters HUNT one word after it arrives, and the pilots that passed
// since the search ended are picked back from the decisions still in flight.
module mrd_pilot
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned SEL_W    = $clog2(PARALLEL)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_preset_n,
    // Only valid and the commit marker are read from the sideband
    // verilator lint_off UNUSEDSIGNAL
    input  mrd_side_t                    i_side,
    // verilator lint_on UNUSEDSIGNAL
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_x,
    input  mrd_cr_sym_t [  PARALLEL-1:0] i_y,
    input  mrd_format_e                  i_format,
    // Clears the pilot state for the word on i_x in this cycle and later
    input  logic                         i_restart,
    // Decisions, LAT_PILOT cycles after the word on i_x
    output logic                         o_dec_valid,
    output logic        [8*PARALLEL-1:0] o_dec_data,
    output logic        [  PARALLEL-1:0] o_dec_pilot,
    output logic                         o_dec_sof,
    output logic        [     SEL_W-1:0] o_dec_sof_slot,
    // Slicer levels and errors before correction, one cycle after the word on i_x
    output logic                         o_slc_valid,
    output mrd_cr_sym_t [  PARALLEL-1:0] o_slc_level_x,
    output mrd_cr_sym_t [  PARALLEL-1:0] o_slc_level_y,
    output mrd_cr_sym_t [  PARALLEL-1:0] o_slc_err_x,
    output mrd_cr_sym_t [  PARALLEL-1:0] o_slc_err_y,
    // Squared error sums of the word on i_x six cycles earlier, zero when invalid
    output logic                         o_err_sq_valid,
    output logic        [          31:0] o_err_sq_x,
    output logic        [          31:0] o_err_sq_y,
    output logic        [           7:0] o_err_count,
    // Status after every pilot of the word on i_x two cycles earlier. Pilot
    // marks, o_dec_sof and corrections use the state before each pilot.
    output logic                         o_framed_x,
    output logic                         o_framed_y,
    output logic                         o_frame_lock,
    // Swap, same polarization and offset are set only while both outputs are framed
    output logic                         o_swap,
    output logic                         o_same_pol,
    output logic signed [           7:0] o_xy_offset,
    // Events of the pilots of the word on i_x two cycles earlier
    output logic                         o_slip_x,
    output logic                         o_slip_y,
    output logic        [ ERR_INC_W-1:0] o_pilot_err_inc_x,
    output logic        [ ERR_INC_W-1:0] o_pilot_err_inc_y,
    output logic                         o_loss_of_frame,
    output logic                         o_announce,
    // The ADC word of this cycle holds the first symbol of a frame of X (the
    // word reaches i_x lat_to_pilot(PARALLEL) cycles later), with o_frame_lock
    // set in this cycle. Announced marks the third frame after an announce.
    output logic                         o_adc_sof,
    output logic        [     SEL_W-1:0] o_adc_sof_slot,
    output logic                         o_adc_sof_announced
);

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned WPB = words_per_block(PARALLEL);
  localparam int unsigned WORD_W = (WPB > 1) ? $clog2(WPB) : 1;
  localparam int unsigned WC_W = SUPER_W - SEL_W;
  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;

  // Working copy of the format
  mrd_format_e                format_r;
  logic        [PARALLEL-1:0] before_commit;
  logic        [PARALLEL-1:0] qam;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      format_r <= FMT_QPSK;
    end else if (!i_rst_n || i_side.commit) begin
      format_r <= i_format;
    end
  end

  // The marker brings the format of the cycle before. No commit is launched
  // while a marker is in flight, so i_format has held it since the launch, and
  // the slicers then never see the launch decode of mrd_ctl, which is
  // combinational from its frame inputs. The preset clears it like format_r.
  mrd_format_e marker_format_r;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      marker_format_r <= FMT_QPSK;
    end else begin
      marker_format_r <= i_format;
    end
  end

  assign before_commit = (PARALLEL'(1) << i_side.commit_slot) - 1'b1;

  for (genvar k = 0; k < PARALLEL; k++) begin : g_format
    assign qam[k] = (i_side.commit && !before_commit[k]) ?
        (marker_format_r == FMT_16QAM) : (format_r == FMT_16QAM);
  end

  // Word count from reset
  logic [  WC_W-1:0] word_count_r;
  logic [WORD_W-1:0] word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
    end else begin
      word_count_r <= word_count_r + 1'b1;
    end
  end

  assign word = (WPB > 1) ? WORD_W'(word_count_r) : '0;

  // Slicers
  mrd_cr_sym_t [1:0][PARALLEL-1:0] sym;
  mrd_dec_t    [1:0][PARALLEL-1:0] dec;
  mrd_cr_sym_t [1:0][PARALLEL-1:0] err;

  assign sym[X] = i_x;
  assign sym[Y] = i_y;

  for (genvar o = 0; o < 2; o++) begin : g_slicer
    mrd_pilot_slicer #(
        .PARALLEL(PARALLEL)
    ) u_slicer (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_sym  (sym[o]),
        .i_qam  (qam),
        .o_dec  (dec[o]),
        .o_err  (err[o])
    );
  end

  // Stage one. Acquisition leaves reset one cycle after the input, when the
  // first word reaches this stage.
  logic                                     valid_s1_r;
  mrd_dec_t    [         1:0][PARALLEL-1:0] dec_s1_r;
  logic        [PARALLEL-1:0]               qam_s1_r;
  mrd_cr_sym_t [         1:0][PARALLEL-1:0] err_s1_r;
  logic                                     rst_s1_n_r;
  logic                                     acq_rst_n;
  logic                                     restart_s1_r;
  logic        [    WC_W-1:0]               word_count_s1_r;
  logic        [  WORD_W-1:0]               word_s1;

  always_ff @(posedge i_clk) begin
    dec_s1_r <= dec;
    qam_s1_r <= qam;
    err_s1_r <= err;
    rst_s1_n_r <= i_rst_n;
    word_count_s1_r <= word_count_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r   <= 1'b0;
      restart_s1_r <= 1'b0;
    end else begin
      valid_s1_r   <= i_side.valid;
      restart_s1_r <= i_restart;
    end
  end

  assign acq_rst_n = i_rst_n && rst_s1_n_r;
  assign word_s1 = (WPB > 1) ? WORD_W'(word_count_s1_r) : '0;

  assign o_slc_valid = valid_s1_r;
  assign o_slc_err_x = err_s1_r[X];
  assign o_slc_err_y = err_s1_r[Y];

  for (genvar k = 0; k < PARALLEL; k++) begin : g_level
    assign o_slc_level_x[k].re = axis_level(
        dec_s1_r[X][k].re_sign, dec_s1_r[X][k].re_inner, qam_s1_r[k]
    );
    assign o_slc_level_x[k].im = axis_level(
        dec_s1_r[X][k].im_sign, dec_s1_r[X][k].im_inner, qam_s1_r[k]
    );
    assign o_slc_level_y[k].re = axis_level(
        dec_s1_r[Y][k].re_sign, dec_s1_r[Y][k].re_inner, qam_s1_r[k]
    );
    assign o_slc_level_y[k].im = axis_level(
        dec_s1_r[Y][k].im_sign, dec_s1_r[Y][k].im_inner, qam_s1_r[k]
    );
  end

  // Slot searches
  logic [1:0]              enter;
  logic [1:0][ SLOT_W-1:0] enter_slot;
  logic [1:0]              stop;
  logic [1:0]              found;
  logic [1:0]              found_split;
  logic [1:0][PHASE_W-1:0] found_slot;

  for (genvar o = 0; o < 2; o++) begin : g_search
    mrd_pilot_search #(
        .PARALLEL(PARALLEL)
    ) u_search (
        .i_clk        (i_clk),
        .i_rst_n      (acq_rst_n),
        .i_valid      (valid_s1_r),
        .i_dec        (dec_s1_r[o]),
        .i_qam        (qam_s1_r),
        .i_word       (word_s1),
        .i_restart    (restart_s1_r),
        .i_enter      (enter[o]),
        .i_enter_slot (enter_slot[o]),
        .i_stop       (stop[o]),
        .o_found      (found[o]),
        .o_found_split(found_split[o]),
        .o_found_slot (found_slot[o])
    );
  end

  // HUNT entries. A result is dropped when its output restarts or enters
  // SEARCH in the word where it arrives.
  logic [1:0]              hunt_r;
  logic [1:0][PHASE_W-1:0] hunt_slot_r;
  logic [1:0][PHASE_W-1:0] pick_slot_r;
  logic [1:0][PHASE_W-1:0] pick_slot;

  always_ff @(posedge i_clk) begin
    if (!acq_rst_n) begin
      hunt_r <= '0;
    end else begin
      hunt_r <= found & ~enter & ~{2{restart_s1_r}};
    end
  end

  always_ff @(posedge i_clk) begin
    hunt_slot_r <= found_slot;
    pick_slot_r <= pick_slot;
  end

  for (genvar o = 0; o < 2; o++) begin : g_pick_slot
    assign pick_slot[o] = found[o] ? found_slot[o] : pick_slot_r[o];
  end

  // Pilot picks
  logic        [1:0]                           back_valid;
  logic        [1:0][       2:0][PARALLEL-1:0] back_re_sign;
  logic        [1:0][       2:0][PARALLEL-1:0] back_im_sign;
  logic        [1:0][   BPW-1:0]               present;
  logic        [1:0][   BPW-1:0][  SLOT_W-1:0] slot;
  mrd_pilot_t  [1:0][   BPW-1:0]               pilot;
  mrd_window_t [1:0]                           hunt_window;
  logic        [1:0][HUNT_W-1:0]               hunt_count;
  logic                                        split_valid;

  for (genvar o = 0; o < 2; o++) begin : g_pick
    logic [PARALLEL-1:0] re_sign;
    logic [PARALLEL-1:0] im_sign;
    logic [PARALLEL-1:0] s1_re_sign;
    logic [PARALLEL-1:0] s1_im_sign;

    for (genvar k = 0; k < PARALLEL; k++) begin : g_sign
      assign re_sign[k] = sym[o][k].re[CR_W-1];
      assign im_sign[k] = sym[o][k].im[CR_W-1];
      assign s1_re_sign[k] = dec_s1_r[o][k].re_sign;
      assign s1_im_sign[k] = dec_s1_r[o][k].im_sign;
    end

    mrd_pilot_pick #(
        .PARALLEL(PARALLEL)
    ) u_pick (
        .i_clk         (i_clk),
        .i_rst_n       (acq_rst_n),
        .i_word        (word),
        .i_slot        (pick_slot[o]),
        .i_valid       (i_side.valid),
        .i_re_sign     (re_sign),
        .i_im_sign     (im_sign),
        .i_found       (found[o]),
        .i_found_slot  (found_slot[o]),
        .i_found_split (found_split[o]),
        .i_back_valid  ({split_valid, back_valid, valid_s1_r}),
        .i_back_re_sign({back_re_sign[o], s1_re_sign}),
        .i_back_im_sign({back_im_sign[o], s1_im_sign}),
        .o_present     (present[o]),
        .o_slot        (slot[o]),
        .o_pilot       (pilot[o]),
        .o_hunt_window (hunt_window[o]),
        .o_hunt_count  (hunt_count[o])
    );
  end

  // Frame alignment
  logic     [        1:0][          1:0] corr_start;
  mrd_seg_t [        1:0][      BPW-1:0] seg;
  logic                                  loss;
  logic     [ SLOT_W-1:0]                loss_slot;
  logic     [    BPW-1:0]                mark;
  logic     [    BPW-1:0]                sof;
  logic                                  origin_set;
  logic     [FRAME_W-1:0]                origin_symbol;
  logic     [        1:0]                sched;
  logic     [        1:0][  SUPER_W-1:0] sched_symbol;
  logic     [        1:0]                framed;
  logic     [        1:0]                slip;
  logic     [        1:0][ERR_INC_W-1:0] err_inc;

  mrd_pilot_align #(
      .PARALLEL(PARALLEL)
  ) u_align (
      .i_clk          (i_clk),
      .i_rst_n        (acq_rst_n),
      .i_restart      (restart_s1_r),
      .i_word_count   (word_count_s1_r),
      .i_hunt         (hunt_r),
      .i_hunt_slot    (hunt_slot_r),
      .i_hunt_window  (hunt_window),
      .i_hunt_count   (hunt_count),
      .i_present      (present),
      .i_slot         (slot),
      .i_pilot        (pilot),
      .o_enter        (enter),
      .o_enter_slot   (enter_slot),
      .o_stop         (stop),
      .o_corr_start   (corr_start),
      .o_seg          (seg),
      .o_loss         (loss),
      .o_loss_slot    (loss_slot),
      .o_mark         (mark),
      .o_sof          (sof),
      .o_origin_set   (origin_set),
      .o_origin_symbol(origin_symbol),
      .o_sched        (sched),
      .o_sched_symbol (sched_symbol),
      .o_framed       (framed),
      .o_frame_lock   (o_frame_lock),
      .o_swap         (o_swap),
      .o_same_pol     (o_same_pol),
      .o_xy_offset    (o_xy_offset),
      .o_slip         (slip),
      .o_err_inc      (err_inc),
      .o_loss_of_frame(o_loss_of_frame),
      .o_announce     (o_announce)
  );

  assign o_framed_x = framed[X];
  assign o_framed_y = framed[Y];
  assign o_slip_x = slip[X];
  assign o_slip_y = slip[Y];
  assign o_pilot_err_inc_x = err_inc[X];
  assign o_pilot_err_inc_y = err_inc[Y];

  // Decisions
  mrd_pilot_demap #(
      .PARALLEL(PARALLEL)
  ) u_demap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (valid_s1_r),
      .i_dec         (dec_s1_r),
      .i_qam         (qam_s1_r),
      .i_corr_start  (corr_start),
      .i_seg         (seg),
      .i_loss        (loss),
      .i_loss_slot   (loss_slot),
      .i_mark        (mark),
      .i_sof         (sof),
      .o_back_valid  (back_valid),
      .o_back_re_sign(back_re_sign),
      .o_back_im_sign(back_im_sign),
      .o_split_valid (split_valid),
      .o_dec_valid   (o_dec_valid),
      .o_dec_data    (o_dec_data),
      .o_dec_pilot   (o_dec_pilot),
      .o_dec_sof     (o_dec_sof),
      .o_dec_sof_slot(o_dec_sof_slot)
  );

  // EVM sums
  logic [1:0][31:0] err_sq;

  mrd_pilot_evm #(
      .PARALLEL(PARALLEL)
  ) u_evm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_s1_r),
      .i_err  (err_s1_r),
      .o_valid(o_err_sq_valid),
      .o_sum  (err_sq),
      .o_count(o_err_count)
  );

  assign o_err_sq_x = err_sq[X];
  assign o_err_sq_y = err_sq[Y];

  // ADC-side frame starts
  mrd_pilot_adc #(
      .PARALLEL(PARALLEL)
  ) u_adc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word_count       (word_count_r),
      .i_lock             (o_frame_lock),
      .i_origin_set       (origin_set),
      .i_origin_symbol    (origin_symbol),
      .i_restart          (i_restart),
      .i_sched            (sched),
      .i_sched_symbol     (sched_symbol),
      .o_adc_sof          (o_adc_sof),
      .o_adc_sof_slot     (o_adc_sof_slot),
      .o_adc_sof_announced(o_adc_sof_announced)
  );

  // Assertions
`ifndef SYNTHESIS
  a_dec_valid_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* LAT_PILOT] |=> o_dec_valid == $past(
      i_side.valid, LAT_PILOT
  ))
  else $error("mrd_pilot: o_dec_valid is not the input valid delayed by LAT_PILOT");

  // Status leaves two cycles after its word
  a_pilot_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_pilot != '0 |-> $past(
      o_frame_lock, LAT_PILOT - 1
  ) || $past(
      o_frame_lock, LAT_PILOT - 2
  ))
  else $error("mrd_pilot: pilot marks without frame lock");

  a_sof_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_sof |-> $past(
      o_frame_lock, LAT_PILOT - 1
  ))
  else $error("mrd_pilot: start of frame without frame lock");

  // Reference decision word. Levels are in units of the inner level, and the
  // word plan of the alignment is taken as it comes, two cycles after the word.
  import mrd_pilot_ref_pkg::*;

  mrd_format_e                                sva_format_r;
  logic        [  PARALLEL-1:0]               sva_qam;
  ref_point_t  [           1:0][PARALLEL-1:0] sva_point;
  ref_point_t  [           1:0][PARALLEL-1:0] sva_point_r   [2];
  logic        [  PARALLEL-1:0]               sva_qam_r     [2];
  logic        [8*PARALLEL-1:0]               sva_data;
  logic        [  PARALLEL-1:0]               sva_pilot;
  logic                                       sva_sof;
  logic        [     SEL_W-1:0]               sva_sof_slot;
  logic        [8*PARALLEL-1:0]               sva_data_r    [2];
  logic        [  PARALLEL-1:0]               sva_pilot_r   [2];
  logic        [           1:0]               sva_sof_r;
  logic        [     SEL_W-1:0]               sva_sof_slot_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      sva_format_r <= FMT_QPSK;
    end else if (!i_rst_n || i_side.commit) begin
      sva_format_r <= i_format;
    end
  end

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      sva_qam[k] = (i_side.commit && 7'(k) >= i_side.commit_slot) ?
          (i_format == FMT_16QAM) : (sva_format_r == FMT_16QAM);
      sva_point[X][k] = '{
          re: ref_axis(i_x[k].re, sva_qam[k]),
          im: ref_axis(i_x[k].im, sva_qam[k])
      };
      sva_point[Y][k] = '{
          re: ref_axis(i_y[k].re, sva_qam[k]),
          im: ref_axis(i_y[k].im, sva_qam[k])
      };
    end
  end

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      logic [1:0][1:0] corr;
      sva_pilot[k] = 1'b0;
      for (int o = 0; o < 2; o++) begin
        corr[o] = corr_start[o];
        for (int b = 0; b < BPW; b++) begin
          if (seg[o][b].present && seg[o][b].slot < SLOT_W'(k)) corr[o] = seg[o][b].corr;
        end
        if (loss && loss_slot < SLOT_W'(k)) corr[o] = 2'd0;
      end
      for (int b = 0; b < BPW; b++) begin
        if (mark[b] && seg[X][b].slot == SLOT_W'(k)) sva_pilot[k] = 1'b1;
      end
      sva_data[8*k+:8] = sva_pilot[k] ?
          8'd0 : {ref_nibble(sva_point_r[1][Y][k], corr[Y], sva_qam_r[1][k]),
                  ref_nibble(sva_point_r[1][X][k], corr[X], sva_qam_r[1][k])};
    end
    sva_sof = 1'b0;
    sva_sof_slot = '0;
    for (int b = 0; b < BPW; b++) begin
      if (sof[b]) begin
        sva_sof = 1'b1;
        sva_sof_slot = SEL_W'(seg[X][b].slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sva_point_r[0] <= sva_point;
    sva_point_r[1] <= sva_point_r[0];
    sva_qam_r[0] <= sva_qam;
    sva_qam_r[1] <= sva_qam_r[0];
    sva_data_r[0] <= sva_data;
    sva_data_r[1] <= sva_data_r[0];
    sva_pilot_r[0] <= sva_pilot;
    sva_pilot_r[1] <= sva_pilot_r[0];
    sva_sof_r <= {sva_sof_r[0], sva_sof};
    sva_sof_slot_r[0] <= sva_sof_slot;
    sva_sof_slot_r[1] <= sva_sof_slot_r[0];
  end

  // A valid word leaves with its own symbols, corrected by the plan or cleared as a pilot
  a_dec_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |-> o_dec_data == sva_data_r[1] && o_dec_pilot == sva_pilot_r[1]
      && o_dec_sof == sva_sof_r[1] && (!o_dec_sof || o_dec_sof_slot == sva_sof_slot_r[1]))
  else $error("mrd_pilot: decision word differs from the reference slicer and plan");
`endif

  // Cover points
  c_slip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_slip_x || o_slip_y);

  c_loss_of_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_loss_of_frame);

  // Frame lock excludes a swap, so the swap is covered with both outputs framed
  c_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framed_x && o_framed_y && o_swap);

endmodule
