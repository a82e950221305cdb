// Layout slice of mrd_pilot: the format select and the slicers of both
// polarizations up to their stage-one registers. The sideband, the words and
// the format come from registers in front of the unit, so they are registered
// here. Only the slicer outputs are used, and synthesis removes the searches,
// trackers, alignment, demapper and error sums behind them.
// The word registers are loaded as two chains from one symbol port each, to
// avoid a port per register bit, because each such port path is padded for
// hold across the whole spread of the clock tree (six buffers a bit). A chain
// stage adds the port word, so that no stage copies a bit that a stage-one
// register of the slicer also takes, which synthesis would merge.
module mrd_pilot_slice
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter int unsigned PARALLEL = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_preset_n,
    input  mrd_side_t                  i_side,
    input  mrd_cr_sym_t                i_x,
    input  mrd_cr_sym_t                i_y,
    input  mrd_format_e                i_format,
    input  logic                       i_restart,
    output logic                       o_slc_valid,
    output mrd_cr_sym_t [PARALLEL-1:0] o_slc_level_x,
    output mrd_cr_sym_t [PARALLEL-1:0] o_slc_level_y,
    output mrd_cr_sym_t [PARALLEL-1:0] o_slc_err_x,
    output mrd_cr_sym_t [PARALLEL-1:0] o_slc_err_y
);

  mrd_side_t                  side_r;
  mrd_cr_sym_t [PARALLEL-1:0] x_r;
  mrd_cr_sym_t [PARALLEL-1:0] y_r;
  mrd_format_e                format_r;
  logic                       restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r    <= '0;
      restart_r <= 1'b0;
    end else begin
      side_r    <= i_side;
      restart_r <= i_restart;
    end
    x_r[0] <= i_x;
    y_r[0] <= i_y;
    for (int k = 1; k < PARALLEL; k++) begin
      x_r[k] <= x_r[k-1] ^ i_x;
      y_r[k] <= y_r[k-1] ^ i_y;
    end
    format_r <= i_format;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mrd_pilot #(
      .PARALLEL(PARALLEL)
  ) u_pilot (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_preset_n         (i_preset_n),
      .i_side             (side_r),
      .i_x                (x_r),
      .i_y                (y_r),
      .i_format           (format_r),
      .i_restart          (restart_r),
      .o_dec_valid        (),
      .o_dec_data         (),
      .o_dec_pilot        (),
      .o_dec_sof          (),
      .o_dec_sof_slot     (),
      .o_slc_valid        (o_slc_valid),
      .o_slc_level_x      (o_slc_level_x),
      .o_slc_level_y      (o_slc_level_y),
      .o_slc_err_x        (o_slc_err_x),
      .o_slc_err_y        (o_slc_err_y),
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
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
