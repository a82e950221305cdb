// Status, monitors, counters and actions (i_rst_n domain). STATUS and the
// estimate registers read the unit outputs as they are, the counters
// saturate, and the EVM means come from one averager per polarization.
module mrd_ctl_mon
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Register access
    input  mrd_ctl_reg_e                                 i_sel,
    input  logic                                         i_wr,
    input  logic           [    WORD_W-1:0]              i_wdata,
    input  logic           [    STRB_W-1:0]              i_strb,
    output logic           [    WORD_W-1:0]              o_rdata,
    // Settings and commit status
    input  mrd_seq_state_e                               i_seq_state,
    input  logic                                         i_lock,
    input  logic                                         i_loss,
    input  logic           [           4:0]              i_evm_log2,
    input  logic                                         i_seq_restart,
    input  logic                                         i_commit_busy,
    input  logic                                         i_format_pending,
    input  logic                                         i_format,
    // Front end, NCO and spread
    input  mrd_fe_est_t                                  i_fe_est_x,
    input  mrd_fe_est_t                                  i_fe_est_y,
    input  logic signed    [     NCO_W-1:0]              i_nco_freq,
    input  logic                                         i_fest_floor,
    // Below 128 symbols per clock only block 0 is used
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [BLOCKS_MAX-1:0]              i_spread_blk,
    input  logic signed    [BLOCKS_MAX-1:0][ANGLE_W-1:0] i_theta_x,
    input  logic signed    [BLOCKS_MAX-1:0][ANGLE_W-1:0] i_theta_y,
    // verilator lint_on UNUSEDSIGNAL
    // Pilot
    input  logic                                         i_framed_x,
    input  logic                                         i_framed_y,
    input  logic                                         i_frame_lock,
    input  logic                                         i_swap,
    input  logic                                         i_same_pol,
    input  logic           [           7:0]              i_xy_offset,
    input  logic                                         i_slip_x,
    input  logic                                         i_slip_y,
    input  logic           [           4:0]              i_pilot_err_inc_x,
    input  logic           [           4:0]              i_pilot_err_inc_y,
    input  logic                                         i_err_sq_valid,
    input  logic           [          31:0]              i_err_sq_x,
    input  logic           [          31:0]              i_err_sq_y,
    input  logic           [           7:0]              i_err_count,
    // Actions and events
    output logic                                         o_restart,
    output logic                                         o_restart_req,
    output logic                                         o_tap_load,
    output logic                                         o_lock_rise
);

  localparam int unsigned BPW = blocks_per_word(PARALLEL);
  localparam int unsigned LATENCY = lat_total(PARALLEL);

  function automatic logic [COUNT_W-1:0] sat_add(logic [COUNT_W-1:0] count, logic [4:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Lock event
  logic lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else begin
      lock_r <= i_lock;
    end
  end

  assign o_lock_rise = i_lock && !lock_r;

  // Actions, bits above TAP_LOAD are unlisted
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W-1:0] action;
  // verilator lint_on UNUSEDSIGNAL
  logic              action_wr;
  logic              counter_clear;
  logic              restart_r;
  logic              tap_load_r;

  assign action_wr     = i_wr && (i_sel == REG_ACTION);
  assign action        = i_wdata & strobe_mask(i_strb);
  assign counter_clear = action_wr && action[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r  <= 1'b0;
      tap_load_r <= 1'b0;
    end else begin
      restart_r  <= action_wr && action[0];
      tap_load_r <= action_wr && action[2];
    end
  end

  assign o_restart     = restart_r;
  assign o_restart_req = action_wr && action[0];
  assign o_tap_load    = tap_load_r;

  // Counters. An event in the clearing cycle counts after the clear. While
  // the sequencer acquires, the pilot logic corrects quadrants on a carrier
  // that has not settled, so slips and pilot errors count only in lock then.
  logic       count_on;
  logic       slip_x;
  logic       slip_y;
  logic [4:0] pilot_err_x;
  logic [4:0] pilot_err_y;

  assign count_on    = i_lock || (i_seq_state == SEQ_IDLE);
  assign slip_x      = i_slip_x && count_on;
  assign slip_y      = i_slip_y && count_on;
  assign pilot_err_x = count_on ? i_pilot_err_inc_x : '0;
  assign pilot_err_y = count_on ? i_pilot_err_inc_y : '0;

  logic [COUNT_W-1:0] slips_x_r;
  logic [COUNT_W-1:0] slips_y_r;
  logic [COUNT_W-1:0] pilot_err_x_r;
  logic [COUNT_W-1:0] pilot_err_y_r;
  logic [COUNT_W-1:0] lol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slips_x_r     <= '0;
      slips_y_r     <= '0;
      pilot_err_x_r <= '0;
      pilot_err_y_r <= '0;
      lol_r         <= '0;
    end else if (counter_clear) begin
      slips_x_r     <= COUNT_W'(slip_x);
      slips_y_r     <= COUNT_W'(slip_y);
      pilot_err_x_r <= COUNT_W'(pilot_err_x);
      pilot_err_y_r <= COUNT_W'(pilot_err_y);
      lol_r         <= COUNT_W'(i_loss);
    end else begin
      slips_x_r     <= sat_add(slips_x_r, 5'(slip_x));
      slips_y_r     <= sat_add(slips_y_r, 5'(slip_y));
      pilot_err_x_r <= sat_add(pilot_err_x_r, pilot_err_x);
      pilot_err_y_r <= sat_add(pilot_err_y_r, pilot_err_y);
      lol_r         <= sat_add(lol_r, 5'(i_loss));
    end
  end

  // Spread of the newest block, block 1 is the newer one of a word
  logic signed [ANGLE_W-1:0] resid_x_r;
  logic signed [ANGLE_W-1:0] resid_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resid_x_r <= '0;
      resid_y_r <= '0;
    end else begin
      for (int b = 0; b < BPW; b++) begin
        if (i_spread_blk[b]) begin
          resid_x_r <= i_theta_x[b];
          resid_y_r <= i_theta_y[b];
        end
      end
    end
  end

  // EVM
  logic [EVM_W-1:0] evm_x;
  logic [EVM_W-1:0] evm_y;

  mrd_ctl_evm u_evm_x (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_log2  (i_evm_log2),
      .i_clear (i_seq_restart),
      .i_valid (i_err_sq_valid),
      .i_err_sq(i_err_sq_x),
      .i_count (i_err_count),
      .o_evm   (evm_x)
  );

  mrd_ctl_evm u_evm_y (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_log2  (i_evm_log2),
      .i_clear (i_seq_restart),
      .i_valid (i_err_sq_valid),
      .i_err_sq(i_err_sq_y),
      .i_count (i_err_count),
      .o_evm   (evm_y)
  );

  // STATUS
  logic [ 3:0] seq_state;
  logic [ 7:0] xy_offset;
  logic [31:0] status;

  assign seq_state = i_seq_state;
  assign xy_offset = (i_framed_x && i_framed_y) ? i_xy_offset : 8'd0;
  assign status = {
    8'd0,
    xy_offset,
    seq_state,
    3'd0,
    i_format,
    i_format_pending,
    i_commit_busy,
    i_same_pol,
    i_swap,
    i_framed_y,
    i_framed_x,
    i_frame_lock,
    i_lock
  };

  // Read back
  always_comb begin
    case (i_sel)
      REG_ID:         o_rdata = ID_VALUE;
      REG_BUILD:      o_rdata = {16'd0, 8'(LATENCY), 8'(PARALLEL)};
      REG_STATUS:     o_rdata = status;
      REG_FREQ_EST:   o_rdata = {i_fest_floor, 7'd0, i_nco_freq};
      REG_FE_DC_X:    o_rdata = {i_fe_est_x.dc_q, i_fe_est_x.dc_i};
      REG_FE_DC_Y:    o_rdata = {i_fe_est_y.dc_q, i_fe_est_y.dc_i};
      REG_FE_IQ_X:    o_rdata = {i_fe_est_x.ortho, i_fe_est_x.gain};
      REG_FE_IQ_Y:    o_rdata = {i_fe_est_y.ortho, i_fe_est_y.gain};
      REG_RESID_FREQ: o_rdata = {resid_y_r, resid_x_r};
      REG_EVM_X:      o_rdata = {8'd0, evm_x};
      REG_EVM_Y:      o_rdata = {8'd0, evm_y};
      REG_SLIPS:      o_rdata = {slips_y_r, slips_x_r};
      REG_PILOT_ERR:  o_rdata = {pilot_err_y_r, pilot_err_x_r};
      REG_LOL_COUNT:  o_rdata = {16'd0, lol_r};
      default:        o_rdata = '0;
    endcase
  end

  // Assertions
  a_action_only_out_of_reset :
  assert property (@(posedge i_clk) action_wr |-> i_rst_n)
  else $error("mrd_ctl_mon: action written during i_rst_n");

  a_restart_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart || o_tap_load |-> $past(
      action_wr
  ))
  else $error("mrd_ctl_mon: action pulse without a write");

  a_counter_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lol_r == '1) && !counter_clear |=> lol_r == '1)
  else $error("mrd_ctl_mon: LOL_COUNT wrapped");

  a_lol_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !counter_clear && lol_r != '1 |=> lol_r == $past(
      lol_r
  ) + COUNT_W'($past(
      i_loss
  )))
  else $error("mrd_ctl_mon: LOL_COUNT did not count the restart");

  a_lol_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counter_clear |=> lol_r == COUNT_W'($past(
      i_loss
  )))
  else $error("mrd_ctl_mon: LOL_COUNT not cleared");

endmodule
