// APB4 completer of the register file and bridge to the equalizer tap window.
// Registers answer in the first access cycle with read data and decode errors
// taken one cycle earlier, so only the i_rst_n check sits between the bus and
// the completion. The tap window keeps one wait state (two for a write with a
// strobe of bytes 0 to 2 clear) and acts at the end of the transfer: a read is
// sent in the cycle before completion and its data taken in the completion
// cycle, and a write lands at the edge that ends the completion cycle, after a
// read in the cycle before it when it has to merge.
module mrd_ctl_apb
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_preset_n,
    // APB4
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    // Address bits [1:0] are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [        APB_ADDR_W-1:0] i_paddr,
    // verilator lint_on UNUSEDSIGNAL
    // Only the tap bits of the write data are used here
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [            WORD_W-1:0] i_pwdata,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [            STRB_W-1:0] i_pstrb,
    output logic         [            WORD_W-1:0] o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    // Register blocks
    output mrd_ctl_reg_e                          o_sel,
    output logic                                  o_wr,
    input  logic                                  i_illegal,
    input  logic         [            WORD_W-1:0] i_rdata,
    // Tap window
    output logic                                  o_tap_req,
    output logic                                  o_tap_we,
    output logic         [ TAP_WINDOW_ADDR_W-1:0] o_tap_addr,
    output logic signed  [mrd_pkg::TAP_ACC_W-1:0] o_tap_wdata,
    input  logic                                  i_tap_ack,
    input  logic signed  [mrd_pkg::TAP_ACC_W-1:0] i_tap_rdata
);

  localparam int unsigned TAP_W = mrd_pkg::TAP_ACC_W;
  localparam int unsigned TAP_BYTES = (TAP_W + 7) / 8;

  typedef enum logic [1:0] {
    TAP_IDLE,
    TAP_FIRST,
    TAP_MERGE,
    TAP_LAST
  } tap_state_e;

  // Decode
  mrd_ctl_reg_e sel;
  logic         tap_sel;
  logic         access;

  assign sel     = reg_decode(i_paddr[APB_ADDR_W-1:2]);
  assign tap_sel = (sel == REG_TAP);
  assign access  = i_psel && i_penable;
  assign o_sel   = sel;

  // i_rst_n seen low during the transfer. A transfer that waits through
  // i_preset_n keeps only the last reset cycle, where its read data is taken.
  logic complete;
  logic rst_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      rst_hit_r <= i_psel && !i_rst_n;
    end else begin
      rst_hit_r <= i_psel && !complete && (rst_hit_r || !i_rst_n);
    end
  end

  // Tap sequencer. The resets reach the requests only through registers, so
  // a request can go out in a cycle of i_rst_n or in the first cycle of
  // i_preset_n. mrd_eqad drops a write there, and a read there is never used
  // because the transfer ends with PSLVERR or starts over.
  tap_state_e             tap_state_nxt;
  tap_state_e             tap_state_r;
  logic                   tap_full;
  logic                   tap_clear;
  logic                   tap_end;
  logic       [TAP_W-1:0] tap_mask;

  assign tap_full  = &i_pstrb[TAP_BYTES-1:0];
  assign tap_mask  = TAP_W'(strobe_mask(i_pstrb));
  assign tap_clear = !rst_hit_r;
  assign tap_end   = access && (tap_state_r == TAP_LAST);

  always_comb begin
    tap_state_nxt = tap_state_r;
    o_tap_req     = 1'b0;
    o_tap_we      = 1'b0;
    case (tap_state_r)
      TAP_IDLE: begin
        if (i_psel && tap_sel) tap_state_nxt = TAP_FIRST;
      end
      TAP_FIRST: begin
        if (i_psel && !i_pwrite) begin
          o_tap_req     = tap_clear;
          tap_state_nxt = TAP_LAST;
        end else if (i_psel && !tap_full && tap_clear && i_rst_n) begin
          tap_state_nxt = TAP_MERGE;
        end else begin
          tap_state_nxt = TAP_LAST;
        end
      end
      // Read of a partial write
      TAP_MERGE: begin
        o_tap_req     = i_psel && tap_clear;
        tap_state_nxt = TAP_LAST;
      end
      TAP_LAST: begin
        o_tap_req = tap_end && i_pwrite && tap_clear;
        o_tap_we  = o_tap_req;
        if (complete || !i_psel) tap_state_nxt = TAP_IDLE;
      end
      default: tap_state_nxt = TAP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      tap_state_r <= TAP_IDLE;
    end else begin
      tap_state_r <= tap_state_nxt;
    end
  end

  assign o_tap_addr  = i_paddr[2+:TAP_WINDOW_ADDR_W];

  // With every strobe set the merge passes the write data alone
  assign o_tap_wdata = (i_tap_rdata & ~tap_mask) | (i_pwdata[TAP_W-1:0] & tap_mask);

  // Errors known from the address and data, taken with the read data. These
  // flops load in every cycle of a transfer up to its completion, including
  // the cycles under i_preset_n, so they have no reset.
  logic              static_error;
  logic              static_error_r;
  logic              rst_domain_r;
  logic              tap_sel_r;
  logic [WORD_W-1:0] prdata_r;

  assign static_error = (sel == REG_NONE) || (i_pwrite && (reg_read_only(sel) || i_illegal));

  always_ff @(posedge i_clk) begin
    if (i_psel && !complete) begin
      static_error_r <= static_error;
      rst_domain_r   <= reg_rst_domain(sel);
      tap_sel_r      <= tap_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_psel && !tap_sel) begin
      prdata_r <= (static_error || i_pwrite) ? '0 : i_rdata;
    end
  end

  // Completion
  logic              rst_error;
  logic              error;
  logic [WORD_W-1:0] tap_word;

  assign complete  = access && i_preset_n && (!tap_sel_r || tap_state_r == TAP_LAST);
  assign rst_error = rst_domain_r && (!i_rst_n || rst_hit_r);
  assign error     = static_error_r || rst_error;
  assign tap_word  = i_pwrite ? '0 : {{(WORD_W - TAP_W) {i_tap_rdata[TAP_W-1]}}, i_tap_rdata};

  assign o_pready  = complete;
  assign o_pslverr = complete && error;
  assign o_wr      = complete && i_pwrite && !error && !tap_sel_r;
  assign o_prdata  = (complete && !error) ? (tap_sel_r ? tap_word : prdata_r) : '0;

  // Assertions
  a_ready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable)
  else $error("mrd_ctl_apb: PREADY outside an access phase");

  a_no_ready_in_preset :
  assert property (@(posedge i_clk) !i_preset_n |-> !o_pready)
  else $error("mrd_ctl_apb: transfer completed during i_preset_n");

  a_pslverr_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready)
  else $error("mrd_ctl_apb: PSLVERR without PREADY");

  a_tap_ack :
  assert property (@(posedge i_clk) o_tap_req && !o_tap_we && i_rst_n |=> i_tap_ack)
  else $error("mrd_ctl_apb: tap acknowledge missing");

  a_tap_read_at_end :
  assert property (@(posedge i_clk) o_tap_req && !o_tap_we && i_preset_n |=> o_pready || !i_preset_n)
  else $error("mrd_ctl_apb: tap read not in the cycle before completion");

  a_tap_write_at_end :
  assert property (@(posedge i_clk) o_tap_req && o_tap_we && i_preset_n |-> o_pready)
  else $error("mrd_ctl_apb: tap write outside the completion cycle");

  a_tap_req_in_transfer :
  assert property (@(posedge i_clk) o_tap_req |-> i_psel && tap_sel && !rst_hit_r)
  else $error("mrd_ctl_apb: tap request outside a tap transfer");

  a_tap_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      i_psel && !i_penable && tap_sel |=> !o_pready)
  else $error("mrd_ctl_apb: tap access without a wait state");

  a_nothing_in_preset :
  assert property (@(posedge i_clk) !i_preset_n |-> !o_wr)
  else $error("mrd_ctl_apb: register written during i_preset_n");

  a_tap_idle_after_preset :
  assert property (@(posedge i_clk) !i_preset_n |=> !o_tap_req)
  else $error("mrd_ctl_apb: tap request after a cycle of i_preset_n");

  a_register_no_wait :
  assert property (@(posedge i_clk) access && i_preset_n && !tap_sel |-> o_pready)
  else $error("mrd_ctl_apb: register access held in a wait state");

  a_one_answer :
  assert property (@(posedge i_clk) o_pready |=> !o_pready)
  else $error("mrd_ctl_apb: two answers to one transfer");

  a_error_reads_zero :
  assert property (@(posedge i_clk) o_pslverr |-> o_prdata == '0)
  else $error("mrd_ctl_apb: read data with PSLVERR");

  a_write_without_error :
  assert property (@(posedge i_clk) o_wr |-> o_pready && !o_pslverr && i_pwrite)
  else $error("mrd_ctl_apb: register write outside a successful write");

  a_decode_errors :
  assert property (@(posedge i_clk) o_pready && (sel == REG_NONE || (i_pwrite && reg_read_only(
      sel
  ))) |-> o_pslverr)
  else $error("mrd_ctl_apb: unmapped or read-only access without PSLVERR");

  a_reset_error :
  assert property (@(posedge i_clk) o_pready && reg_rst_domain(sel) && !i_rst_n |-> o_pslverr)
  else $error("mrd_ctl_apb: access to an i_rst_n register during the reset without PSLVERR");

  a_tap_one_write :
  assert property (@(posedge i_clk) o_tap_req && o_tap_we |=> !o_tap_req)
  else $error("mrd_ctl_apb: tap written twice in one transfer");

  a_tap_merge_after_read :
  assert property (@(posedge i_clk) o_tap_req && o_tap_we && !tap_full |-> $past(
      o_tap_req && !o_tap_we
  ))
  else $error("mrd_ctl_apb: partial tap write without a read");

  a_strobes_known :
  assert property (@(posedge i_clk) i_psel |-> !$isunknown({i_penable, i_pwrite, i_paddr}))
  else $error("mrd_ctl_apb: unknown APB controls");

endmodule
