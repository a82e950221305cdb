// Direct configuration registers (i_preset_n domain)
module mrd_ctl_cfg
  import mrd_reg_pkg::*;
  import mrd_ctl_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_preset_n,
    // Register access
    input  mrd_ctl_reg_e                  i_sel,
    input  logic                          i_wr,
    input  logic          [   WORD_W-1:0] i_wdata,
    input  logic          [   STRB_W-1:0] i_strb,
    output logic                          o_illegal,
    output logic          [   WORD_W-1:0] o_rdata,
    // Settings
    output mrd_fe_cfg_t                   o_fe_cfg,
    output mrd_eq_cfg_t                   o_eq_cfg,
    output mrd_nco_cfg_t                  o_nco_cfg,
    output logic                          o_nco_cfg_wr,
    output mrd_ctl_fest_t                 o_fest_cfg,
    output logic          [          7:0] o_pi_code,
    output logic                          o_ted_manual,
    output logic          [          3:0] o_ted_kp,
    output logic          [          3:0] o_ted_ki,
    output mrd_ctl_ctrl_t                 o_ctrl,
    output logic          [          4:0] o_evm_log2,
    output logic          [IRQ_COUNT-1:0] o_irq_enable
);

  // Registers
  mrd_ctl_ctrl_t                 ctrl_r;
  mrd_ctl_fest_t                 fest_r;
  mrd_nco_cfg_t                  nco_r;
  mrd_fe_cfg_t                   fe_r;
  mrd_eq_cfg_t                   eq_r;
  mrd_ctl_ted_t                  ted_r;
  logic          [          4:0] evm_log2_r;
  logic          [IRQ_COUNT-1:0] irq_enable_r;
  logic                          nco_wr_r;

  // Views with the reset values during i_preset_n. A read that waits through
  // the reset takes its data in the last reset cycle, so it must see them.
  mrd_ctl_ctrl_t                 ctrl_v;
  mrd_ctl_fest_t                 fest_v;
  mrd_nco_cfg_t                  nco_v;
  mrd_fe_cfg_t                   fe_v;
  mrd_eq_cfg_t                   eq_v;
  mrd_ctl_ted_t                  ted_v;
  logic          [          4:0] evm_log2_v;
  logic          [IRQ_COUNT-1:0] irq_enable_v;

  assign ctrl_v       = i_preset_n ? ctrl_r : CTRL_DEFAULT;
  assign fest_v       = i_preset_n ? fest_r : FEST_DEFAULT;
  assign nco_v        = i_preset_n ? nco_r : NCO_CFG_DEFAULT;
  assign fe_v         = i_preset_n ? fe_r : FE_CFG_DEFAULT;
  assign eq_v         = i_preset_n ? eq_r : EQ_CFG_DEFAULT;
  assign ted_v        = i_preset_n ? ted_r : TED_DEFAULT;
  assign evm_log2_v   = i_preset_n ? evm_log2_r : EVM_LOG2_DEFAULT;
  assign irq_enable_v = i_preset_n ? irq_enable_r : '0;

  // Register words
  logic [WORD_W-1:0] ctrl_w;
  logic [WORD_W-1:0] fest_w;
  logic [WORD_W-1:0] nco_ctrl_w;
  logic [WORD_W-1:0] nco_freq_w;
  logic [WORD_W-1:0] fe_ctrl_w;
  logic [WORD_W-1:0] fe_skew_w;
  logic [WORD_W-1:0] eq_ctrl_w;
  logic [WORD_W-1:0] ted_w;
  logic [WORD_W-1:0] evm_len_w;
  logic [WORD_W-1:0] irq_enable_w;

  assign ctrl_w = {30'd0, ctrl_v.force_format, ctrl_v.acquire};
  assign fest_w = {fest_v.interval_us, 11'd0, fest_v.enable, 2'd0, fest_v.size};
  assign nco_ctrl_w = {31'd0, nco_v.manual};
  assign nco_freq_w = {8'd0, nco_v.freq};
  assign fe_ctrl_w = {
    16'd0, fe_v.iq_shift, fe_v.dc_shift, 4'd0, fe_v.freeze, fe_v.skew_en, fe_v.iq_en, fe_v.dc_en
  };
  assign fe_skew_w = {18'd0, fe_v.skew_y, 2'd0, fe_v.skew_x};
  assign eq_ctrl_w = {16'd0, eq_v.leak_shift, eq_v.mu_shift, 2'd0, eq_v.mode, 3'd0, eq_v.freeze};
  assign ted_w = {8'd0, ted_v.ki_shift, ted_v.kp_shift, ted_v.pi_code, 7'd0, ted_v.manual};
  assign evm_len_w = {27'd0, evm_log2_v};
  assign irq_enable_w = {24'd0, irq_enable_v};

  // Merged words, whose unlisted bits are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W-1:0] ctrl_m;
  logic [WORD_W-1:0] fest_m;
  logic [WORD_W-1:0] nco_ctrl_m;
  logic [WORD_W-1:0] nco_freq_m;
  logic [WORD_W-1:0] fe_ctrl_m;
  logic [WORD_W-1:0] fe_skew_m;
  logic [WORD_W-1:0] eq_ctrl_m;
  logic [WORD_W-1:0] ted_m;
  logic [WORD_W-1:0] evm_len_m;
  logic [WORD_W-1:0] irq_enable_m;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_m       = strobe_merge(ctrl_w, i_wdata, i_strb);
  assign fest_m       = strobe_merge(fest_w, i_wdata, i_strb);
  assign nco_ctrl_m   = strobe_merge(nco_ctrl_w, i_wdata, i_strb);
  assign nco_freq_m   = strobe_merge(nco_freq_w, i_wdata, i_strb);
  assign fe_ctrl_m    = strobe_merge(fe_ctrl_w, i_wdata, i_strb);
  assign fe_skew_m    = strobe_merge(fe_skew_w, i_wdata, i_strb);
  assign eq_ctrl_m    = strobe_merge(eq_ctrl_w, i_wdata, i_strb);
  assign ted_m        = strobe_merge(ted_w, i_wdata, i_strb);
  assign evm_len_m    = strobe_merge(evm_len_w, i_wdata, i_strb);
  assign irq_enable_m = strobe_merge(irq_enable_w, i_wdata, i_strb);

  // Legal ranges
  logic fest_legal;
  logic fe_ctrl_legal;
  logic evm_len_legal;

  assign fest_legal = (fest_m[1:0] <= 2'd2) && (fest_m[31:16] >= (FEST_INTERVAL_MIN << fest_m[1:0]));
  assign fe_ctrl_legal = (fe_ctrl_m[11:8] >= FE_SHIFT_MIN) && (fe_ctrl_m[15:12] >= FE_SHIFT_MIN);
  assign evm_len_legal = (evm_len_m[4:0] >= EVM_LOG2_MIN) && (evm_len_m[4:0] <= EVM_LOG2_MAX);

  always_comb begin
    case (i_sel)
      REG_FEST:    o_illegal = !fest_legal;
      REG_FE_CTRL: o_illegal = !fe_ctrl_legal;
      REG_EVM_LEN: o_illegal = !evm_len_legal;
      default:     o_illegal = 1'b0;
    endcase
  end

  // Writes
  always_ff @(posedge i_clk) begin
    if (!i_preset_n) begin
      ctrl_r       <= CTRL_DEFAULT;
      fest_r       <= FEST_DEFAULT;
      nco_r        <= NCO_CFG_DEFAULT;
      fe_r         <= FE_CFG_DEFAULT;
      eq_r         <= EQ_CFG_DEFAULT;
      ted_r        <= TED_DEFAULT;
      evm_log2_r   <= EVM_LOG2_DEFAULT;
      irq_enable_r <= '0;
      nco_wr_r     <= 1'b0;
    end else begin
      nco_wr_r <= i_wr && (i_sel == REG_NCO_CTRL || i_sel == REG_NCO_FREQ);
      if (i_wr) begin
        case (i_sel)
          REG_CTRL: begin
            ctrl_r.acquire      <= ctrl_m[0];
            ctrl_r.force_format <= ctrl_m[1];
          end
          REG_FEST: begin
            fest_r.size        <= fest_m[1:0];
            fest_r.enable      <= fest_m[4];
            fest_r.interval_us <= fest_m[31:16];
          end
          REG_NCO_CTRL:   nco_r.manual <= nco_ctrl_m[0];
          REG_NCO_FREQ:   nco_r.freq <= nco_freq_m[23:0];
          REG_FE_CTRL: begin
            fe_r.dc_en    <= fe_ctrl_m[0];
            fe_r.iq_en    <= fe_ctrl_m[1];
            fe_r.skew_en  <= fe_ctrl_m[2];
            fe_r.freeze   <= fe_ctrl_m[3];
            fe_r.dc_shift <= fe_ctrl_m[11:8];
            fe_r.iq_shift <= fe_ctrl_m[15:12];
          end
          REG_FE_SKEW: begin
            fe_r.skew_x <= fe_skew_m[5:0];
            fe_r.skew_y <= fe_skew_m[13:8];
          end
          REG_EQ_CTRL: begin
            eq_r.freeze     <= eq_ctrl_m[0];
            eq_r.mode       <= eq_ctrl_m[5:4];
            eq_r.mu_shift   <= eq_ctrl_m[11:8];
            eq_r.leak_shift <= eq_ctrl_m[15:12];
          end
          REG_TED_CTRL: begin
            ted_r.manual   <= ted_m[0];
            ted_r.pi_code  <= ted_m[15:8];
            ted_r.kp_shift <= ted_m[19:16];
            ted_r.ki_shift <= ted_m[23:20];
          end
          REG_EVM_LEN:    evm_log2_r <= evm_len_m[4:0];
          REG_IRQ_ENABLE: irq_enable_r <= irq_enable_m[IRQ_COUNT-1:0];
          default:        ;
        endcase
      end
    end
  end

  // Read back
  always_comb begin
    case (i_sel)
      REG_CTRL:       o_rdata = ctrl_w;
      REG_FEST:       o_rdata = fest_w;
      REG_NCO_CTRL:   o_rdata = nco_ctrl_w;
      REG_NCO_FREQ:   o_rdata = nco_freq_w;
      REG_FE_CTRL:    o_rdata = fe_ctrl_w;
      REG_FE_SKEW:    o_rdata = fe_skew_w;
      REG_EQ_CTRL:    o_rdata = eq_ctrl_w;
      REG_TED_CTRL:   o_rdata = ted_w;
      REG_EVM_LEN:    o_rdata = evm_len_w;
      REG_IRQ_ENABLE: o_rdata = irq_enable_w;
      default:        o_rdata = '0;
    endcase
  end

  // Outputs
  assign o_fe_cfg     = fe_r;
  assign o_eq_cfg     = eq_r;
  assign o_nco_cfg    = nco_r;
  assign o_nco_cfg_wr = nco_wr_r;
  assign o_fest_cfg   = fest_r;
  assign o_pi_code    = ted_r.pi_code;
  assign o_ted_manual = ted_r.manual;
  assign o_ted_kp     = ted_r.kp_shift;
  assign o_ted_ki     = ted_r.ki_shift;
  assign o_evm_log2   = evm_log2_r;
  assign o_irq_enable = irq_enable_r;

  // ACQUIRE drops in the first preset cycle, so the sequencer is in IDLE from
  // the next one. FORCE_FORMAT comes from the register, because it decides a
  // commit launch and i_preset_n must not reach o_cr_cfg.
  always_comb begin
    o_ctrl         = ctrl_r;
    o_ctrl.acquire = ctrl_v.acquire;
  end

  // Assertions
  a_fest_range :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      (fest_r.size <= 2'd2) && (fest_r.interval_us >= (FEST_INTERVAL_MIN << fest_r.size)))
  else $error("mrd_ctl_cfg: FEST out of range");

  a_fe_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      (fe_r.dc_shift >= FE_SHIFT_MIN) && (fe_r.iq_shift >= FE_SHIFT_MIN))
  else $error("mrd_ctl_cfg: FE_CTRL shift out of range");

  a_evm_len_range :
  assert property (@(posedge i_clk) disable iff (!i_preset_n)
      (evm_log2_r >= EVM_LOG2_MIN) && (evm_log2_r <= EVM_LOG2_MAX))
  else $error("mrd_ctl_cfg: EVM_LEN out of range");

  a_write_legal :
  assert property (@(posedge i_clk) i_wr |-> !o_illegal)
  else $error("mrd_ctl_cfg: illegal value written");

endmodule
