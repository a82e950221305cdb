// Formal harness of mrd_ctl_apb: an APB4 requester, a tap window that
// acknowledges in the next cycle and drops a write under either reset, as
// mrd_eqad does, and a transfer-level reference of the answer
module fv_mrd_ctl_apb
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_preset_n,
    input logic                                 i_psel,
    input logic                                 i_penable,
    input logic                                 i_pwrite,
    input logic        [        APB_ADDR_W-1:0] i_paddr,
    input logic        [            WORD_W-1:0] i_pwdata,
    input logic        [            STRB_W-1:0] i_pstrb,
    input logic                                 i_illegal,
    input logic        [            WORD_W-1:0] i_rdata,
    input logic signed [mrd_pkg::TAP_ACC_W-1:0] i_tap_rdata
);

  localparam int unsigned TAP_W = mrd_pkg::TAP_ACC_W;

  logic        [WORD_W-1:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic        [       4:0] sel;
  logic                     wr;
  logic                     tap_req;
  logic                     tap_we;
  logic        [       6:0] tap_addr;
  logic signed [ TAP_W-1:0] tap_wdata;
  logic                     tap_ack_r = 1'b0;

  mrd_ctl_apb u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_preset_n (i_preset_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_sel      (sel),
      .o_wr       (wr),
      .i_illegal  (i_illegal),
      .i_rdata    (i_rdata),
      .o_tap_req  (tap_req),
      .o_tap_we   (tap_we),
      .o_tap_addr (tap_addr),
      .o_tap_wdata(tap_wdata),
      .i_tap_ack  (tap_ack_r),
      .i_tap_rdata(i_tap_rdata)
  );

  // Tap window: acknowledge in the next cycle, read data valid with it. The
  // reset of i_rst_n clears the acknowledge.
  logic tap_read_ack_r = 1'b0;
  logic tap_write;

  assign tap_write = tap_req && tap_we && i_rst_n && i_preset_n;

  always_ff @(posedge i_clk) begin
    tap_ack_r      <= tap_req && i_rst_n;
    tap_read_ack_r <= tap_req && !tap_we && i_rst_n;
  end

  // Requester: start in i_preset_n and idle, then follow the APB4 phases
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) begin
      assume (!i_preset_n);
      assume (!i_psel);
    end
    if (i_penable) assume (i_psel);
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      assume (i_penable == ($past(i_psel) && !($past(i_penable) && $past(pready))));
      if (i_penable) begin
        assume (i_pwrite == $past(i_pwrite));
        assume (i_paddr == $past(i_paddr));
        assume (i_pwdata == $past(i_pwdata));
        assume (i_pstrb == $past(i_pstrb));
        // The register blocks judge a write on the shadows, which change only
        // when i_preset_n is asserted
        if (!($past(i_preset_n) && !i_preset_n)) assume (i_illegal == $past(i_illegal));
      end
    end
  end

  // Transfer reference
  logic                     setup;
  logic                     tap_sel;
  logic         [TAP_W-1:0] merge_mask;
  logic                     full_strobes;
  mrd_ctl_reg_e             decoded;
  logic                     in_transfer_r = 1'b0;
  logic                     rst_seen_r;
  logic                     rst_before;
  logic                     err;
  logic         [      2:0] waits_r = '0;
  logic         [      1:0] tap_reads_r = '0;
  logic         [      1:0] tap_writes_r = '0;
  logic         [      2:0] eligible_r = '0;
  logic                     short_r = 1'b0;
  logic         [      2:0] eligible;
  logic                     short_now;
  logic         [      2:0] tap_need;

  assign setup = i_psel && !i_penable;
  assign decoded = reg_decode(i_paddr[APB_ADDR_W-1:2]);
  assign tap_sel = (decoded == REG_TAP);
  assign rst_before = rst_seen_r && !setup;
  assign err = (decoded == REG_NONE) || (i_pwrite && (reg_read_only(
      decoded
  ) || i_illegal)) || (reg_rst_domain(
      decoded
  ) && (rst_before || !i_rst_n));

  always_comb begin
    full_strobes = 1'b1;
    for (int b = 0; b < 3; b++) full_strobes = full_strobes && i_pstrb[b];
    for (int k = 0; k < TAP_W; k++) merge_mask[k] = i_pstrb[k/8];
  end

  // Tap completion: count the cycles of the transfer outside i_preset_n, this
  // one included. A partial write skips its merge read when i_rst_n comes in
  // the first of them (or was seen before) or in the second.
  assign eligible  = setup ? 3'd1 : (eligible_r == 3'd7) ? eligible_r : eligible_r + 3'd1;
  assign short_now = short_r || (eligible == 3'd1 && (rst_before || !i_rst_n)) ||
      (eligible == 3'd2 && !i_rst_n);
  assign tap_need  = (i_pwrite && !full_strobes && !short_now) ? 3'd4 : 3'd3;

  always_ff @(posedge i_clk) begin
    if (!i_preset_n || pready || !i_psel) begin
      eligible_r <= '0;
      short_r    <= 1'b0;
    end else begin
      eligible_r <= eligible;
      short_r    <= short_now;
    end
  end

  // An access counts as made during i_rst_n from setup to completion. Under
  // i_preset_n the transfer starts over.
  always_ff @(posedge i_clk) begin
    if (setup || !i_preset_n) begin
      rst_seen_r <= !i_rst_n;
    end else if (in_transfer_r) begin
      rst_seen_r <= rst_seen_r || !i_rst_n;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pready || !i_psel) begin
      in_transfer_r <= 1'b0;
    end else begin
      in_transfer_r <= 1'b1;
    end
    if (setup || pready || !i_preset_n) begin
      waits_r <= '0;
    end else if (i_penable && waits_r != 3'd7) begin
      waits_r <= waits_r + 1'b1;
    end
    // A transfer held through i_preset_n starts over, and a request in its
    // first cycle is dropped or repeated
    if (!i_preset_n) begin
      tap_reads_r  <= '0;
      tap_writes_r <= '0;
    end else if (setup || pready) begin
      tap_reads_r  <= (tap_req && !tap_we) ? 2'd1 : 2'd0;
      tap_writes_r <= (tap_req && tap_we) ? 2'd1 : 2'd0;
    end else begin
      if (tap_req && !tap_we && tap_reads_r != 2'd3) tap_reads_r <= tap_reads_r + 1'b1;
      if (tap_req && tap_we && tap_writes_r != 2'd3) tap_writes_r <= tap_writes_r + 1'b1;
    end
  end

  // Checks
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      // Nothing is accepted under i_preset_n
      if (!i_preset_n) begin
        f_preset_no_ready : assert (!pready);
        f_preset_no_write : assert (!wr);
      end
      if (!$past(i_preset_n)) begin
        f_tap_idle_after_preset : assert (!tap_req);
      end

      // Answers
      f_ready_in_access : assert (!pready || (i_penable && i_preset_n));
      f_error_with_ready : assert (!pslverr || pready);
      if (pready) begin
        f_error_rules : assert (pslverr == err);
        if (err) begin
          f_error_reads_zero : assert (prdata == '0);
        end else if (!i_pwrite && !tap_sel) begin
          f_read_data : assert (prdata == $past(i_rdata));
        end else if (!i_pwrite) begin
          // Read in the cycle before completion, data taken at completion
          f_tap_read_at_end : assert (tap_read_ack_r);
          f_tap_read_data : assert (prdata == WORD_W'(signed'(i_tap_rdata)));
        end
      end
      f_write_once : assert (wr == (pready && i_pwrite && !err && !tap_sel));

      // A register answers in its first access cycle after i_preset_n, the tap
      // window after at most three wait states
      if (i_penable && i_preset_n && !tap_sel) begin
        f_register_no_wait : assert (pready);
      end
      f_bounded_wait : assert (waits_r <= 3'd3);
      if (pready && tap_sel) begin
        f_tap_wait_state : assert (waits_r != '0);
      end
      if (i_penable && i_preset_n && tap_sel) begin
        f_tap_completion : assert (pready == (eligible == tap_need));
      end

      // Tap requests: at most one read and one write per transfer, none after a
      // cycle of i_rst_n in the transfer
      if (tap_req) begin
        f_tap_in_transfer : assert (i_psel && tap_sel && !rst_before);
        f_tap_write_only_written : assert (!tap_we || i_pwrite);
        f_tap_address : assert (tap_addr == i_paddr[8:2]);
      end
      f_tap_one_read : assert (tap_reads_r <= 2'd1);
      f_tap_one_write : assert (tap_writes_r <= 2'd1);
      // A tap write lands at the edge that ends its completion cycle. Outside
      // i_preset_n it is requested only there.
      if (tap_req && tap_we && i_preset_n) begin
        f_tap_write_at_end : assert (pready);
      end
      if (tap_req && tap_we && full_strobes) begin
        f_tap_full_write : assert (tap_wdata == i_pwdata[TAP_W-1:0]);
      end
      if (tap_req && tap_we && !full_strobes) begin
        f_tap_merge_after_read : assert (tap_read_ack_r);
        f_tap_merge :
        assert (tap_wdata == ((i_tap_rdata & ~merge_mask) | (i_pwdata[TAP_W-1:0] & merge_mask)));
      end
      // A successful tap write was made exactly once
      if (pready && i_pwrite && tap_sel && !err) begin
        f_tap_write_made : assert ((tap_writes_r + (tap_req && tap_we)) == 2'd1);
        f_tap_write_lands : assert (tap_write);
      end
    end
  end

endmodule
