// Formal harness of mrd_pilot: every valid word leaves once, LAT_PILOT cycles
// later, with its slots demapped under the word plan or cleared as pilots.
// The search, pick, alignment, EVM and ADC-side blocks are cut in the .sby,
// so the word plan is free and the checks take it from the probe.
module fv_mrd_pilot
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
  import mrd_pilot_ref_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned SEL_W    = $clog2(PARALLEL)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_preset_n,
    input mrd_side_t                  i_side,
    input mrd_cr_sym_t [PARALLEL-1:0] i_x,
    input mrd_cr_sym_t [PARALLEL-1:0] i_y,
    input mrd_format_e                i_format,
    input logic                       i_restart
);

  logic                               dec_valid;
  logic     [8*PARALLEL-1:0]          dec_data;
  logic     [  PARALLEL-1:0]          dec_pilot;
  logic                               dec_sof;
  logic     [     SEL_W-1:0]          dec_sof_slot;
  logic     [           1:0][    1:0] corr_start;
  mrd_seg_t [           1:0][BPW-1:0] seg;
  logic                               loss;
  logic     [    SLOT_W-1:0]          loss_slot;
  logic     [       BPW-1:0]          mark;
  logic     [       BPW-1:0]          sof;
  logic                               format_qam;

  fv_mrd_pilot_probe u_probe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_preset_n    (i_preset_n),
      .i_side        (i_side),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_format      (i_format),
      .i_restart     (i_restart),
      .o_dec_valid   (dec_valid),
      .o_dec_data    (dec_data),
      .o_dec_pilot   (dec_pilot),
      .o_dec_sof     (dec_sof),
      .o_dec_sof_slot(dec_sof_slot),
      .o_corr_start  (corr_start),
      .o_seg         (seg),
      .o_loss        (loss),
      .o_loss_slot   (loss_slot),
      .o_mark        (mark),
      .o_sof         (sof),
      .o_format      (format_qam)
  );

  // Environment: start in reset and preset, commit slots inside the word
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // The format of a marker is on i_format from the cycle before, as mrd_ctl
  // holds it, and a preset leaves QPSK there
  mrd_format_e format_before_r = FMT_QPSK;

  always_ff @(posedge i_clk) format_before_r <= i_preset_n ? i_format : FMT_QPSK;

  always_comb begin
    if (!started_r) assume (!i_rst_n && !i_preset_n);
    if (i_side.commit) assume (i_side.commit_slot < 7'(PARALLEL));
    if (started_r && i_side.commit) assume (i_format == format_before_r);
  end

  // Reference format, taken in reset and at every commit marker
  mrd_format_e                format_r;
  logic        [PARALLEL-1:0] qam;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      format_r <= FMT_QPSK;
    end else if (!i_rst_n || i_side.commit) begin
      format_r <= i_format;
    end
  end

  for (genvar k = 0; k < PARALLEL; k++) begin : g_qam
    assign qam[k] = (i_side.commit && 7'(k) >= i_side.commit_slot) ? (i_format == FMT_16QAM)
                                                                   : (format_r == FMT_16QAM);
  end

  // Words in flight: levels up to the plan, expected bytes after it
  ref_point_t [           1:0][PARALLEL-1:0] point;
  ref_point_t [           1:0][PARALLEL-1:0] point_r   [2];
  logic       [  PARALLEL-1:0]               qam_r     [2];
  logic       [           3:0]               valid_r;
  logic       [8*PARALLEL-1:0]               data_r    [2];
  logic       [  PARALLEL-1:0]               pilot_r   [2];
  logic       [           1:0]               sof_r;
  logic       [     SEL_W-1:0]               sof_slot_r[2];

  for (genvar k = 0; k < PARALLEL; k++) begin : g_point
    assign point[0][k] = '{re: ref_axis(i_x[k].re, qam[k]), im: ref_axis(i_x[k].im, qam[k])};
    assign point[1][k] = '{re: ref_axis(i_y[k].re, qam[k]), im: ref_axis(i_y[k].im, qam[k])};
  end

  // Word plan spread to slots: a pilot's correction holds from the slot after it
  logic [8*PARALLEL-1:0] data_plan;
  logic [  PARALLEL-1:0] pilot_plan;
  logic                  sof_plan;
  logic [     SEL_W-1:0] sof_slot_plan;

  always_comb begin
    for (int k = 0; k < PARALLEL; k++) begin
      logic [1:0][1:0] corr;
      pilot_plan[k] = 1'b0;
      for (int o = 0; o < 2; o++) begin
        corr[o] = corr_start[o];
        for (int b = 0; b < BPW; b++) begin
          if (seg[o][b].present && seg[o][b].slot < SLOT_W'(k)) corr[o] = seg[o][b].corr;
        end
        if (loss && loss_slot < SLOT_W'(k)) corr[o] = 2'd0;
      end
      for (int b = 0; b < BPW; b++) begin
        if (mark[b] && seg[0][b].slot == SLOT_W'(k)) pilot_plan[k] = 1'b1;
      end
      data_plan[8*k+:8] = pilot_plan[k] ?
          8'd0 : {ref_nibble(point_r[1][1][k], corr[1], qam_r[1][k]),
                  ref_nibble(point_r[1][0][k], corr[0], qam_r[1][k])};
    end
    sof_plan = 1'b0;
    sof_slot_plan = '0;
    for (int b = 0; b < BPW; b++) begin
      if (sof[b]) begin
        sof_plan = 1'b1;
        sof_slot_plan = SEL_W'(seg[0][b].slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n ? {valid_r[2:0], i_side.valid} : '0;
    point_r[0] <= point;
    point_r[1] <= point_r[0];
    qam_r[0] <= qam;
    qam_r[1] <= qam_r[0];
    data_r[0] <= data_plan;
    data_r[1] <= data_r[0];
    pilot_r[0] <= pilot_plan;
    pilot_r[1] <= pilot_r[0];
    sof_r <= {sof_r[0], sof_plan};
    sof_slot_r[0] <= sof_slot_plan;
    sof_slot_r[1] <= sof_slot_r[0];
  end

  // Checks
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      // The committed format agrees with the reference's
      f_format : assert (format_qam == (format_r == FMT_16QAM));

      // Each valid word leaves once, LAT_PILOT cycles after it came in
      f_valid : assert (dec_valid == valid_r[LAT_PILOT-1]);
      if (dec_valid) begin
        f_data : assert (dec_data == data_r[1]);
        f_pilot : assert (dec_pilot == pilot_r[1]);
        f_sof : assert (dec_sof == sof_r[1]);
        if (dec_sof) begin
          f_sof_slot : assert (dec_sof_slot == sof_slot_r[1]);
        end
      end else begin
        f_flags_idle : assert (dec_pilot == '0 && !dec_sof);
      end
    end
  end

  // A turned 16QAM word after a commit, a pilot in a valid word, a frame start
  logic turned_qam_r;

  always_ff @(posedge i_clk) begin
    turned_qam_r <= qam_r[1] != '0 && corr_start != '0;
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      c_turned_qam : cover (dec_valid && turned_qam_r && dec_data != '0);
      c_pilot : cover (dec_valid && dec_pilot != '0);
      c_sof : cover (dec_valid && dec_sof && dec_sof_slot != '0);
    end
  end

endmodule
