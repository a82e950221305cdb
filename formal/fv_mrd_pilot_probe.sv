// mrd_pilot with the word plan of its alignment brought out, for
// fv_mrd_pilot. Read with the RTL, so the hierarchical names resolve.
module fv_mrd_pilot_probe
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 16,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned SEL_W    = $clog2(PARALLEL)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_preset_n,
    input  mrd_side_t                             i_side,
    input  mrd_cr_sym_t [  PARALLEL-1:0]          i_x,
    input  mrd_cr_sym_t [  PARALLEL-1:0]          i_y,
    input  mrd_format_e                           i_format,
    input  logic                                  i_restart,
    output logic                                  o_dec_valid,
    output logic        [8*PARALLEL-1:0]          o_dec_data,
    output logic        [  PARALLEL-1:0]          o_dec_pilot,
    output logic                                  o_dec_sof,
    output logic        [     SEL_W-1:0]          o_dec_sof_slot,
    output logic        [           1:0][    1:0] o_corr_start,
    output mrd_seg_t    [           1:0][BPW-1:0] o_seg,
    output logic                                  o_loss,
    output logic        [    SLOT_W-1:0]          o_loss_slot,
    output logic        [       BPW-1:0]          o_mark,
    output logic        [       BPW-1:0]          o_sof,
    output mrd_format_e                           o_format
);

  mrd_pilot #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_side             (i_side),
      .i_x                (i_x),
      .i_y                (i_y),
      .i_format           (i_format),
      .i_restart          (i_restart),
      .o_dec_valid        (o_dec_valid),
      .o_dec_data         (o_dec_data),
      .o_dec_pilot        (o_dec_pilot),
      .o_dec_sof          (o_dec_sof),
      .o_dec_sof_slot     (o_dec_sof_slot),
      .o_slc_valid        (),
      .o_slc_level_x      (),
      .o_slc_level_y      (),
      .o_slc_err_x        (),
      .o_slc_err_y        (),
      .o_err_sq_valid     (),
      .o_err_sq_x         (),
      .o_err_sq_y         (),
      .o_err_count        (),
      .o_framed_x         (),
      .o_framed_y         (),
      .o_frame_lock       (),
      .o_swap             (),
      .o_same_pol         (),
      .o_xy_offset        (),
      .o_slip_x           (),
      .o_slip_y           (),
      .o_pilot_err_inc_x  (),
      .o_pilot_err_inc_y  (),
      .o_loss_of_frame    (),
      .o_announce         (),
      .o_adc_sof          (),
      .o_adc_sof_slot     (),
      .o_adc_sof_announced()
  );

  assign o_corr_start = u_dut.corr_start;
  assign o_seg        = u_dut.seg;
  assign o_loss       = u_dut.loss;
  assign o_loss_slot  = u_dut.loss_slot;
  assign o_mark       = u_dut.mark;
  assign o_sof        = u_dut.sof;
  assign o_format     = u_dut.format_r;

endmodule
