// Adaptation testbench: mrd_eq and mrd_eqad in a loop behind a behavioural
// channel, with an ideal carrier path and slicer standing in for the NCO,
// carrier recovery and mrd_pilot
module tb_mrd_eqad_loop;
  import mrd_pkg::*;
  import mrd_eqad_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam real PI = 3.14159265358979323846;
  localparam int TAPS = 44;
  localparam int WORDS = 2 * TAPS;
  localparam int FILTER_LEN = 11;
  localparam int CENTRE = 5;
  localparam int ONE = 262144;
  localparam int SAMPLE_MAX = 511;
  localparam int SLC_MAX = 1023;
  localparam int SLC_DELAY = slicer_delay(PARALLEL);
  // Walk of the step, four cycles a column with its pipeline
  localparam int WALK_CYCLES = 50;
  localparam int UPDATE_MIN_CYCLES = LAT_EQ + SLC_DELAY + WALK_CYCLES;
  // Four guard windows of 64 captures
  localparam int GUARD_SLOT_CYCLES = 4 * 64 * 110;
  localparam int HISTORY = PARALLEL + 8;
  // Sequencer times in cycles
  localparam int SEQ_FRAME_CYCLES = 8192;
  localparam int SEQ_TRACK_CYCLES = 40000;

  // Clock and DUT
  logic clk;
  logic rst_n = 1'b0;
  logic restart = 1'b0;
  mrd_reg_pkg::mrd_eq_cfg_t cfg;
  mrd_format_e format = FMT_QPSK;
  logic load = 1'b0;
  logic tap_req = 1'b0;
  logic tap_we = 1'b0;
  logic [6:0] tap_addr = '0;
  logic signed [19:0] tap_wdata = '0;
  logic tap_ack;
  logic signed [19:0] tap_rdata;
  mrd_side_t side = '0;
  mrd_fe_sym_t [PARALLEL-1:0] in_x = '0;
  mrd_fe_sym_t [PARALLEL-1:0] in_y = '0;
  mrd_sym_t [PARALLEL-1:0] eq_x;
  mrd_sym_t [PARALLEL-1:0] eq_y;
  mrd_side_t eq_side;
  logic slc_valid = 1'b0;
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_x = '0;
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_y = '0;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_x = '0;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_y = '0;
  logic swap_req = 1'b0;
  logic shift_req = 1'b0;
  logic signed [7:0] xy_offset = '0;
  logic rot_req = 1'b0;
  logic signed [ANGLE_W-1:0] rot_angle = '0;
  mrd_tap_t [EQ_TAP_COUNT-1:0] taps;
  logic pol_guard;
  logic update;
  logic signed [ASYM_W-1:0] asym;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_eq #(
      .PARALLEL(PARALLEL)
  ) u_eq (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_side (side),
      .i_x    (in_x),
      .i_y    (in_y),
      .i_taps (taps),
      .o_side (eq_side),
      .o_x    (eq_x),
      .o_y    (eq_y)
  );

  mrd_eqad #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_preset_n   (1'b1),
      .i_restart    (restart),
      .i_cfg        (cfg),
      .i_format     (format),
      .i_load       (load),
      .i_tap_req    (tap_req),
      .i_tap_we     (tap_we),
      .i_tap_addr   (tap_addr),
      .i_tap_wdata  (tap_wdata),
      .o_tap_ack    (tap_ack),
      .o_tap_rdata  (tap_rdata),
      .i_side       (side),
      .i_x          (in_x),
      .i_y          (in_y),
      .i_eq_x       (eq_x),
      .i_eq_y       (eq_y),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(slc_level_x),
      .i_slc_level_y(slc_level_y),
      .i_slc_err_x  (slc_err_x),
      .i_slc_err_y  (slc_err_y),
      .i_swap_req   (swap_req),
      .i_shift_req  (shift_req),
      .i_xy_offset  (xy_offset),
      .i_rot_req    (rot_req),
      .i_rot_angle  (rot_angle),
      .o_taps       (taps),
      .o_pol_guard  (pol_guard),
      .o_update     (update),
      .o_asym       (asym)
  );

  // Settings
  string test_name = "cma";
  int unsigned seed = 1;
  bit qam = 1'b0;
  real snr_db = 20.0;
  real noise_sigma = 0.0;
  real freq = 0.0;
  real skew = 0.05;
  bit silent = 1'b0;
  // Y input copied from X below this slot and negated from it on (-1: off)
  int mirror_from = -1;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned updates = 0;
  int unsigned guards = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("cycle %0d: %s", cycle, what);
  endtask

  // Random numbers for the channel, independent of $urandom's stream
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic real uniform();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return (real'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  function automatic real normal();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // Channel: ISI per polarization, Jones matrix, frequency offset, IQ skew, noise
  real isi_re[2][3];
  real isi_im[2][3];
  real jones_re[2][2];
  real jones_im[2][2];
  real tx_re[2][$];
  real tx_im[2][$];
  real skew_q_prev[2];
  longint unsigned symbol = 0;

  // Jones angle and its change per symbol, with the phases fixed
  real jones_angle = 0.0;
  real jones_rate = 0.0;
  real jones_alpha = 0.0;
  real jones_beta = 0.0;

  // [[c e^ja, -s e^-jb], [s e^jb, c e^-ja]]
  function automatic void set_jones(real theta);
    real c = $cos(theta);
    real s = $sin(theta);
    jones_re[0][0] = c * $cos(jones_alpha);
    jones_im[0][0] = c * $sin(jones_alpha);
    jones_re[0][1] = -s * $cos(jones_beta);
    jones_im[0][1] = s * $sin(jones_beta);
    jones_re[1][0] = s * $cos(jones_beta);
    jones_im[1][0] = s * $sin(jones_beta);
    jones_re[1][1] = c * $cos(jones_alpha);
    jones_im[1][1] = -c * $sin(jones_alpha);
  endfunction

  task automatic make_channel(real isi, real jones_theta);
    jones_alpha = 2.0 * PI * uniform();
    jones_beta  = 2.0 * PI * uniform();
    for (int p = 0; p < 2; p++) begin
      isi_re[p][0]   = isi * (uniform() - 0.5);
      isi_im[p][0]   = isi * (uniform() - 0.5);
      isi_re[p][1]   = 1.0;
      isi_im[p][1]   = 0.0;
      isi_re[p][2]   = isi * (uniform() - 0.5);
      isi_im[p][2]   = isi * (uniform() - 0.5);
      skew_q_prev[p] = 0.0;
    end
    jones_angle = jones_theta;
    set_jones(jones_angle);
  endtask

  function automatic real level_of(int unsigned bits);
    if (!qam) return (bits[0] ? -1.0 : 1.0) * real'(QPSK_LEVEL);
    return (bits[0] ? -1.0 : 1.0) * (bits[1] ? 1.0 : 3.0) * real'(QAM_S);
  endfunction

  function automatic int clamp_sample(real value);
    int rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > SAMPLE_MAX) return SAMPLE_MAX;
    if (rounded < -SAMPLE_MAX) return -SAMPLE_MAX;
    return rounded;
  endfunction

  // One word of both polarizations
  task automatic channel_word(output mrd_fe_sym_t [PARALLEL-1:0] x,
                              output mrd_fe_sym_t [PARALLEL-1:0] y);
    for (int k = 0; k < int'(PARALLEL); k++) begin
      real u_re[2];
      real u_im[2];
      real v_re[2];
      real v_im[2];
      real c;
      real s;
      for (int p = 0; p < 2; p++) begin
        tx_re[p].push_back(level_of($urandom_range(3)));
        tx_im[p].push_back(level_of($urandom_range(3)));
        if (tx_re[p].size() > HISTORY) begin
          void'(tx_re[p].pop_front());
          void'(tx_im[p].pop_front());
        end
      end
      for (int p = 0; p < 2; p++) begin
        int last = tx_re[p].size() - 1;
        u_re[p] = 0.0;
        u_im[p] = 0.0;
        for (int i = 0; i < 3; i++) begin
          if (last - i >= 0) begin
            u_re[p] += isi_re[p][i] * tx_re[p][last-i] - isi_im[p][i] * tx_im[p][last-i];
            u_im[p] += isi_re[p][i] * tx_im[p][last-i] + isi_im[p][i] * tx_re[p][last-i];
          end
        end
      end
      if (jones_rate != 0.0) begin
        jones_angle += jones_rate;
        set_jones(jones_angle);
      end
      c = $cos(freq * real'(symbol));
      s = $sin(freq * real'(symbol));
      for (int p = 0; p < 2; p++) begin
        real a_re = 0.0;
        real a_im = 0.0;
        real q;
        for (int q_in = 0; q_in < 2; q_in++) begin
          a_re += jones_re[p][q_in] * u_re[q_in] - jones_im[p][q_in] * u_im[q_in];
          a_im += jones_re[p][q_in] * u_im[q_in] + jones_im[p][q_in] * u_re[q_in];
        end
        v_re[p] = a_re * c - a_im * s;
        v_im[p] = a_re * s + a_im * c;
        q = (1.0 - skew) * v_im[p] + skew * skew_q_prev[p];
        skew_q_prev[p] = v_im[p];
        v_im[p] = q;
        v_re[p] += noise_sigma * normal();
        v_im[p] += noise_sigma * normal();
      end
      if (silent) begin
        v_re = '{0.0, 0.0};
        v_im = '{0.0, 0.0};
      end
      x[k].re = FE_W'(clamp_sample(v_re[0]));
      x[k].im = FE_W'(clamp_sample(v_im[0]));
      y[k].re = FE_W'(clamp_sample(v_re[1]));
      y[k].im = FE_W'(clamp_sample(v_im[1]));
      if (mirror_from >= 0) begin
        y[k].re = (k < mirror_from) ? x[k].re : -x[k].re;
        y[k].im = (k < mirror_from) ? x[k].im : -x[k].im;
      end
      symbol++;
    end
  endtask

  // Transmitted symbols kept for judging, indexed by symbol number
  real sent_re[2][longint];
  real sent_im[2][longint];
  bit recording = 1'b0;

  // Carrier path: turn each output back by the channel frequency and a
  // fourth-power phase estimate per output, slice, and present the level and
  // error SLC_DELAY cycles after the equalizer output
  real phase_acc_re[2] = '{1.0, 1.0};
  real phase_acc_im[2] = '{0.0, 0.0};
  // Packed words, because Verilator lost the values of wide unpacked
  // arrays kept in a queue
  typedef mrd_cr_sym_t [PARALLEL-1:0] slc_word_t;
  slc_word_t lvl_x_queue[$];
  slc_word_t lvl_y_queue[$];
  slc_word_t err_x_queue[$];
  slc_word_t err_y_queue[$];
  bit valid_queue[$];
  longint unsigned out_symbol = 0;

  // Outputs in the measurement window, turned back by the channel frequency
  real out_re[2][longint];
  real out_im[2][longint];
  int slc_re[2][longint];
  int slc_im[2][longint];

  function automatic int slice_level(int value);
    int sign = (value < 0) ? -1 : 1;
    if (!qam) return sign * QPSK_LEVEL;
    if (value >= -QAM_THRESH && value < QAM_THRESH) return sign * QAM_S;
    return sign * QAM_OUTER;
  endfunction

  function automatic int clamp_slc(real value);
    int rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > SLC_MAX) return SLC_MAX;
    if (rounded < -SLC_MAX) return -SLC_MAX;
    return rounded;
  endfunction

  task automatic carrier_word();
    slc_word_t lvl[2];
    slc_word_t err[2];
    for (int p = 0; p < 2; p++) begin
      real theta = $atan2(-phase_acc_im[p], -phase_acc_re[p]) / 4.0;
      for (int k = 0; k < int'(PARALLEL); k++) begin
        mrd_sym_t y = (p == 0) ? eq_x[k] : eq_y[k];
        real angle = freq * real'(out_symbol + longint'(k));
        real b_re = real'(y.re) * $cos(angle) + real'(y.im) * $sin(angle);
        real b_im = real'(y.im) * $cos(angle) - real'(y.re) * $sin(angle);
        real z_re = b_re * $cos(theta) + b_im * $sin(theta);
        real z_im = b_im * $cos(theta) - b_re * $sin(theta);
        real b2_re = (b_re * b_re - b_im * b_im) / 65536.0;
        real b2_im = (2.0 * b_re * b_im) / 65536.0;
        int c_re = clamp_slc(z_re);
        int c_im = clamp_slc(z_im);
        int l_re = slice_level(c_re);
        int l_im = slice_level(c_im);
        phase_acc_re[p] += ((b2_re * b2_re - b2_im * b2_im) - phase_acc_re[p]) / 2048.0;
        phase_acc_im[p] += ((2.0 * b2_re * b2_im) - phase_acc_im[p]) / 2048.0;
        lvl[p][k].re = CR_W'(l_re);
        lvl[p][k].im = CR_W'(l_im);
        err[p][k].re = CR_W'(c_re - l_re);
        err[p][k].im = CR_W'(c_im - l_im);
        if (recording && rst_n && eq_side.valid) begin
          out_re[p][out_symbol+longint'(k)] = b_re;
          out_im[p][out_symbol+longint'(k)] = b_im;
          slc_re[p][out_symbol+longint'(k)] = l_re;
          slc_im[p][out_symbol+longint'(k)] = l_im;
        end
      end
    end
    lvl_x_queue.push_back(lvl[0]);
    lvl_y_queue.push_back(lvl[1]);
    err_x_queue.push_back(err[0]);
    err_y_queue.push_back(err[1]);
    // The sideband holds power-up values until the first edge in reset
    valid_queue.push_back(rst_n && eq_side.valid);
    if (rst_n && eq_side.valid) out_symbol += longint'(PARALLEL);
  endtask

  // The channel and the equalizer output count the same symbols, because
  // every word is valid outside the gap test
  task automatic present_slicer();
    if (lvl_x_queue.size() > SLC_DELAY - 1) begin
      slc_level_x <= lvl_x_queue[0];
      slc_level_y <= lvl_y_queue[0];
      slc_err_x   <= err_x_queue[0];
      slc_err_y   <= err_y_queue[0];
      slc_valid   <= valid_queue[0];
      lvl_x_queue.delete(0);
      lvl_y_queue.delete(0);
      err_x_queue.delete(0);
      err_y_queue.delete(0);
      valid_queue.delete(0);
    end
  endtask

  // Per cycle: watch events, run the carrier path and drive the next word
  bit gaps = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n && pol_guard) guards++;
      if (rst_n && update) updates++;
      carrier_word();
      present_slicer();
      drive_word();
    end
  end

  task automatic drive_word();
    mrd_fe_sym_t [PARALLEL-1:0] x;
    mrd_fe_sym_t [PARALLEL-1:0] y;
    mrd_side_t s;
    s = '0;
    s.valid = (rst_n === 1'b1) && (!gaps || $urandom_range(15) != 0);
    if (s.valid) begin
      channel_word(x, y);
      if (recording) begin
        for (int p = 0; p < 2; p++) begin
          for (int k = 0; k < int'(PARALLEL); k++) begin
            int at = tx_re[p].size() - int'(PARALLEL) + k;
            longint n = longint'(symbol) - longint'(PARALLEL) + longint'(k);
            sent_re[p][n] = tx_re[p][at];
            sent_im[p][n] = tx_im[p][at];
          end
        end
      end
    end else begin
      x = '0;
      y = '0;
    end
    side <= s;
    in_x <= x;
    in_y <= y;
  endtask

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Register port and requests change on the falling edge
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Tap window access through the register port
  task automatic write_tap_word(int addr, int value);
    @(negedge clk);
    tap_req   = 1'b1;
    tap_we    = 1'b1;
    tap_addr  = 7'(addr);
    tap_wdata = 20'(value);
    @(negedge clk);
    tap_req = 1'b0;
    tap_we  = 1'b0;
  endtask

  // Whole sets go through work_read and work_write, because Verilator does
  // not pass an unpacked array argument to or from a task that waits
  int work_read [WORDS];
  int work_write[WORDS];

  task automatic read_tap_word(int addr);
    @(negedge clk);
    tap_req  = 1'b1;
    tap_we   = 1'b0;
    tap_addr = 7'(addr);
    @(negedge clk);
    tap_req = 1'b0;
    work_read[addr] = int'(tap_rdata);
  endtask

  task automatic read_work();
    for (int a = 0; a < WORDS; a++) read_tap_word(a);
  endtask

  task automatic write_work();
    for (int a = 0; a < WORDS; a++) write_tap_word(a, work_write[a]);
    pulse(load);
    @(posedge clk);
  endtask

  function automatic int word_at(int filter, int k, int imag);
    return 2 * (filter * FILTER_LEN + k) + imag;
  endfunction

  function automatic int round_tap(int value);
    int scaled = (value + 128) >>> 8;
    if (scaled > 2047) return 2047;
    if (scaled < -2048) return -2048;
    return scaled;
  endfunction

  task automatic check_taps_against(int words[WORDS], string what);
    int mismatches = 0;
    for (int t = 0; t < TAPS; t++) begin
      if (int'(taps[t].re) != round_tap(words[2*t]) || int'(taps[t].im) != round_tap(words[2*t+1]))
        mismatches++;
    end
    if (mismatches != 0) fail($sformatf("%s: %0d taps differ from the model", what, mismatches));
  endtask

  // Judging. Each output is matched to the transmitted polarization and delay
  // with the largest correlation; the complex gain of that match sets the
  // normalized MSE, and decisions after the gain are compared with the
  // transmitted symbols.
  typedef struct {
    int pol;
    longint delay;
    real mse_db;
    int symbol_errors;
    int slicer_errors;
    int count;
    real gain_re;
    real gain_im;
  } judgement_t;

  function automatic judgement_t judge(int out_pol, longint first, longint last);
    judgement_t j;
    real best = -1.0;
    real g_re = 0.0;
    real g_im = 0.0;
    real power = 0.0;
    real err_power = 0.0;
    j.pol = 0;
    j.delay = 0;
    j.symbol_errors = 0;
    j.slicer_errors = 0;
    j.count = 0;
    for (int pol = 0; pol < 2; pol++) begin
      for (longint d = -6; d < longint'(PARALLEL) + 18; d++) begin
        real c_re = 0.0;
        real c_im = 0.0;
        real p = 0.0;
        for (longint n = first; n <= last; n += 7) begin
          real s_re;
          real s_im;
          if (!out_re[out_pol].exists(n) || !sent_re[pol].exists(n - d)) continue;
          s_re = sent_re[pol][n-d];
          s_im = sent_im[pol][n-d];
          c_re += out_re[out_pol][n] * s_re + out_im[out_pol][n] * s_im;
          c_im += out_im[out_pol][n] * s_re - out_re[out_pol][n] * s_im;
          p += s_re * s_re + s_im * s_im;
        end
        if (p > 0.0 && (c_re * c_re + c_im * c_im) / p > best) begin
          best = (c_re * c_re + c_im * c_im) / p;
          j.pol = pol;
          j.delay = d;
          g_re = c_re / p;
          g_im = c_im / p;
        end
      end
    end
    for (longint n = first; n <= last; n++) begin
      real s_re;
      real s_im;
      real e_re;
      real e_im;
      real z_re;
      real z_im;
      real g2 = g_re * g_re + g_im * g_im;
      if (!out_re[out_pol].exists(n) || !sent_re[j.pol].exists(n - j.delay)) continue;
      s_re = sent_re[j.pol][n-j.delay];
      s_im = sent_im[j.pol][n-j.delay];
      e_re = out_re[out_pol][n] - (g_re * s_re - g_im * s_im);
      e_im = out_im[out_pol][n] - (g_re * s_im + g_im * s_re);
      err_power += e_re * e_re + e_im * e_im;
      power += g2 * (s_re * s_re + s_im * s_im);
      z_re = (out_re[out_pol][n] * g_re + out_im[out_pol][n] * g_im) / g2;
      z_im = (out_im[out_pol][n] * g_re - out_re[out_pol][n] * g_im) / g2;
      if (slice_level(
              clamp_slc(z_re)
          ) != $rtoi(
              s_re
          ) || slice_level(
              clamp_slc(z_im)
          ) != $rtoi(
              s_im
          )) begin
        j.symbol_errors++;
      end
      j.count++;
    end
    j.mse_db  = (power > 0.0 && err_power > 0.0) ? 10.0 * $log10(err_power / power) : 0.0;
    j.gain_re = g_re;
    j.gain_im = g_im;
    return j;
  endfunction

  // Slicer decisions against the transmitted symbols, under the quarter turn
  // that fits best
  function automatic int slicer_errors(int out_pol, judgement_t j, longint first, longint last);
    int best = -1;
    for (int r = 0; r < 4; r++) begin
      int wrong = 0;
      for (longint n = first; n <= last; n++) begin
        int  l_re;
        int  l_im;
        real s_re;
        real s_im;
        real t;
        if (!slc_re[out_pol].exists(n) || !sent_re[j.pol].exists(n - j.delay)) continue;
        l_re = slc_re[out_pol][n];
        l_im = slc_im[out_pol][n];
        s_re = sent_re[j.pol][n-j.delay];
        s_im = sent_im[j.pol][n-j.delay];
        for (int i = 0; i < r; i++) begin
          t = s_re;
          s_re = -s_im;
          s_im = t;
        end
        if (l_re != $rtoi(s_re) || l_im != $rtoi(s_im)) wrong++;
      end
      if (best < 0 || wrong < best) best = wrong;
    end
    return best;
  endfunction

  task automatic measure(string phase, real mse_limit, bit use_slicer, output judgement_t j[2]);
    longint first = out_symbol - longint'(64 * PARALLEL) + 64;
    longint last = out_symbol - 1;
    for (int p = 0; p < 2; p++) begin
      j[p] = judge(p, first, last);
      j[p].slicer_errors = use_slicer ? slicer_errors(p, j[p], first, last) : 0;
      $display(
          "%s output %0d: tx pol %0d delay %0d, MSE %0.1f dB, %0d symbol errors, %0d slicer errors in %0d",
          phase, p, j[p].pol, j[p].delay, j[p].mse_db, j[p].symbol_errors, j[p].slicer_errors,
          j[p].count);
      if (j[p].count < 32 * int'(PARALLEL)) fail($sformatf("%s: too few symbols judged", phase));
      if (j[p].mse_db > mse_limit) begin
        fail($sformatf(
             "%s output %0d: MSE %0.1f dB above %0.1f dB", phase, p, j[p].mse_db, mse_limit));
      end
      // Blind phases stop above the MSE where 16QAM decisions are error free
      if (use_slicer && (j[p].symbol_errors != 0 || j[p].slicer_errors != 0)) begin
        fail($sformatf("%s output %0d: decision errors", phase, p));
      end
    end
    if (j[0].pol == j[1].pol)
      fail($sformatf("%s: both outputs carry polarization %0d", phase, j[0].pol));
  endtask

  task automatic start_recording();
    recording = 1'b1;
    foreach (out_re[p]) begin
      out_re[p].delete();
      out_im[p].delete();
      slc_re[p].delete();
      slc_im[p].delete();
      sent_re[p].delete();
      sent_im[p].delete();
    end
  endtask

  // MU_SHIFT for a step of 2^-mu, the blind modes stepping 2 and 1 shifts ahead
  // of the field
  task automatic set_mode(int mode, int mu, int leak);
    cfg.mode = 2'(mode);
    cfg.mu_shift = 4'(mu + ((mode == 1) ? 2 : (mode == 2) ? 1 : 0));
    cfg.leak_shift = 4'(leak);
  endtask

  // Watchdog
  int unsigned max_cycles = 4000000;

  initial begin
    #1;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  // Reset
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick();
  endtask

  // Tests
  int unsigned acquire = 0;
  int unsigned settle = 0;

  task automatic test_convergence(bit with_rde, bit with_dd);
    judgement_t j[2];
    recording = 1'b0;
    set_mode(1, 6, 15);
    run(acquire);
    start_recording();
    run(64 + SLC_DELAY + 8);
    measure("CMA", qam ? -14.0 : -16.0, 1'b0, j);
    recording = 1'b0;
    if (with_rde) begin
      set_mode(2, 7, 15);
      run(settle);
      start_recording();
      run(64 + SLC_DELAY + 8);
      measure("RDE", -17.0, 1'b0, j);
      recording = 1'b0;
    end
    if (with_dd) begin
      set_mode(3, 6, 15);
      run(2 * settle);
      set_mode(3, 8, 15);
      run(settle / 2);
      start_recording();
      run(64 + SLC_DELAY + 8);
      measure("DD", qam ? -21.0 : -17.0, 1'b1, j);
    end
    if (guards != 0) fail($sformatf("the guard fired %0d times on separate outputs", guards));
    if (updates < acquire / 200) fail($sformatf("only %0d updates", updates));
  endtask

  // The sequencer's blind phases with the register default step, then
  // decision-directed tracking. MU_CMA, MU_RDE and MU_DD replace the default
  // of one mode.
  real bringup_jones = 0.3;
  real bringup_isi = 0.1;
  int  seq_cma_cycles = 65536;
  int  seq_rde_cycles = 16384;

  task automatic test_bringup();
    judgement_t j[2];
    int mu_field = int'(mrd_reg_pkg::EQ_CFG_DEFAULT.mu_shift);
    int mu_cma = mu_field - 2;
    int mu_rde = mu_field - 1;
    int mu_dd = mu_field;
    int blind_guards;
    real floor_db = -snr_db;
    if (!$value$plusargs("MU_CMA=%d", mu_cma)) mu_cma = mu_cma;
    if (!$value$plusargs("MU_RDE=%d", mu_rde)) mu_rde = mu_rde;
    if (!$value$plusargs("MU_DD=%d", mu_dd)) mu_dd = mu_dd;
    if (!$value$plusargs("CMA_CYCLES=%d", seq_cma_cycles)) seq_cma_cycles = seq_cma_cycles;
    if (!$value$plusargs("RDE_CYCLES=%d", seq_rde_cycles)) seq_rde_cycles = seq_rde_cycles;
    recording = 1'b0;
    set_mode(1, mu_cma, 15);
    run(seq_cma_cycles - 64 - SLC_DELAY - 8);
    start_recording();
    run(64 + SLC_DELAY + 8);
    measure("CMA", floor_db + (qam ? 6.0 : 3.0), 1'b0, j);
    recording = 1'b0;
    if (qam) begin
      set_mode(2, mu_rde, 15);
      run(seq_rde_cycles - 64 - SLC_DELAY - 8);
      start_recording();
      run(64 + SLC_DELAY + 8);
      measure("RDE", floor_db + 4.5, 1'b0, j);
      recording = 1'b0;
    end
    // Frequency estimate, spread fill and framing, still blind. The guard may
    // fire while blind, but not once decision-directed.
    run(SEQ_FRAME_CYCLES);
    blind_guards = guards;
    guards = 0;
    $display("guard events while blind %0d", blind_guards);
    set_mode(3, mu_dd, 15);
    run(SEQ_TRACK_CYCLES);
    start_recording();
    run(64 + SLC_DELAY + 8);
    measure("DD", floor_db + 1.5, 1'b0, j);
    if (guards != 0) fail($sformatf("the guard fired %0d times on separate outputs", guards));
  endtask

  // Centre spike: 1.0 on xx and yy at the main tap, rounded to the 12-bit set
  function automatic bit is_spike(mrd_tap_t [EQ_TAP_COUNT-1:0] set);
    for (int t = 0; t < TAPS; t++) begin
      int want_re = (t == CENTRE || t == 3 * FILTER_LEN + CENTRE) ? 1024 : 0;
      if (int'(set[t].re) != want_re || set[t].im != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Restarts in the middle of a step walk: under MODE 1 nothing changes, and
  // with MODE 0 both sets hold the spike from the next cycle and the walk
  // writes nothing. CMA then starts again from the spike.
  task automatic test_restart();
    judgement_t j[2];
    int seen;
    int off_spike = 0;
    int words[WORDS];
    set_mode(1, 6, 15);
    run(acquire / 4);

    while (int'(u_dut.state_r) != 3) run(1);
    seen = updates;
    pulse(restart);
    run(400);
    if (updates == seen) fail("no update after a restart under MODE 1");
    if (is_spike(taps)) fail("a restart under MODE 1 brought the spike back");

    while (int'(u_dut.state_r) != 3) run(1);
    @(negedge clk);
    cfg.mode = 2'd0;
    restart  = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    seen = updates;
    repeat (2000) begin
      @(posedge clk);
      if (!is_spike(taps)) off_spike++;
    end
    if (off_spike != 0) fail($sformatf("taps in use off the spike in %0d cycles", off_spike));
    if (updates != seen) fail("an update after the restart with MODE 0");
    read_work();
    words = work_read;
    foreach (words[a]) begin
      int want = (a == 2 * CENTRE || a == 2 * (3 * FILTER_LEN + CENTRE)) ? ONE : 0;
      if (words[a] != want)
        fail($sformatf("working word %0d is %0d after the restart", a, words[a]));
    end

    set_mode(1, 6, 15);
    run(acquire);
    start_recording();
    run(64 + SLC_DELAY + 8);
    measure("CMA after restart", qam ? -14.0 : -16.0, 1'b0, j);
  endtask

  // Both Y rows start as copies of the X rows, so CMA alone would keep the two
  // outputs on one polarization
  task automatic test_guard();
    int words[WORDS];
    judgement_t j[2];
    read_work();
    words = work_read;
    for (int k = 0; k < FILTER_LEN; k++) begin
      for (int part = 0; part < 2; part++) begin
        words[word_at(2, k, part)] = words[word_at(0, k, part)];
        words[word_at(3, k, part)] = words[word_at(1, k, part)];
      end
    end
    work_write = words;
    write_work();
    set_mode(1, 6, 15);
    run(acquire / 4);
    if (guards == 0) fail("the guard did not fire with both outputs on one polarization");
    $display("guard events %0d after %0d updates", guards, updates);
    guards = 0;
    run(acquire);
    start_recording();
    run(64 + SLC_DELAY + 8);
    measure("CMA after guard", qam ? -14.0 : -16.0, 1'b0, j);
    if (guards != 0) fail($sformatf("the guard fired %0d more times after the rebuild", guards));
  endtask

  // The guard reads four capture positions. Y is a copy of X up to the slot
  // of the last guard position, s = 5 + (PARALLEL - 11), and its negative from
  // there on. Three positions then correlate and one anti-correlates, so the
  // lag-0 sum is half of the powers, 2 |C|^2 < Px Py, and no lag hits. With Y
  // a copy of X everywhere the guard must fire. A tiny step keeps the taps
  // near the spike, where an output is its input.
  task automatic test_guard_slots();
    set_mode(1, 13, 15);
    mirror_from = int'(PARALLEL) - 6;
    run(GUARD_SLOT_CYCLES);
    $display("Y negated from slot %0d: %0d guard events after %0d updates", mirror_from, guards,
             updates);
    if (guards != 0)
      fail($sformatf(
           "the guard fired %0d times with the last guard position anti-correlated", guards));
    guards = 0;
    mirror_from = int'(PARALLEL);
    run(GUARD_SLOT_CYCLES);
    $display("Y a copy of X: %0d guard events after %0d updates", guards, updates);
    if (guards == 0) fail("the guard did not fire with Y a copy of X");
    mirror_from = -1;
  endtask

  // Leakage on a silent input: the gradient is zero, so every update takes
  // h >>> LEAK_SHIFT off each tap
  task automatic test_leak();
    int words[WORDS];
    int seen;
    int last_update;
    int spacing;
    int shortest;
    silent = 1'b1;
    for (int a = 0; a < WORDS; a++) words[a] = int'($urandom_range(2 * ONE)) - ONE;
    work_write = words;
    write_work();
    set_mode(1, 8, 4);
    seen = 0;
    last_update = -1;
    shortest = 0;
    for (int c = 0; c < 20000; c++) begin
      tick();
      if (c > 2) check_taps_against(words, "leakage");
      if (update) begin
        for (int a = 0; a < WORDS; a++) words[a] -= words[a] >>> 4;
        seen++;
        if (last_update >= 0) begin
          spacing = c - last_update;
          if (shortest == 0 || spacing < shortest) shortest = spacing;
        end
        last_update = c;
      end
    end
    $display("leakage: %0d updates checked, at least %0d cycles apart", seen, shortest);
    if (seen < 50) fail("too few leakage updates");
    // An update captures, waits LAT_EQ cycles for the outputs and D more for
    // the slicer errors, and walks 11 columns in 50 cycles
    if (shortest < UPDATE_MIN_CYCLES)
      fail($sformatf(
           "updates %0d cycles apart, the capture, wait and walk take %0d",
           shortest,
           UPDATE_MIN_CYCLES
           ));
    silent = 1'b0;
  endtask

  // FREEZE and mode 0 keep the taps, and adaptation resumes after FREEZE
  task automatic test_freeze();
    mrd_tap_t [EQ_TAP_COUNT-1:0] held;
    int updates_then;
    set_mode(1, 6, 15);
    run(5000);
    for (int m = 0; m < 2; m++) begin
      if (m == 0) cfg.freeze = 1'b1;
      else set_mode(0, 6, 15);
      run(200);
      held = taps;
      updates_then = updates;
      run(5000);
      if (taps != held || updates != updates_then) begin
        fail($sformatf("taps moved with %s", (m == 0) ? "FREEZE" : "MODE 0"));
      end
      cfg.freeze = 1'b0;
      set_mode(1, 6, 15);
      updates_then = updates;
      run(2000);
      if (updates == updates_then) fail("no update after adaptation resumed");
    end
  endtask

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Row requests against a model of the working taps
  task automatic test_rows();
    int words[WORDS];
    int got  [WORDS];
    int want [WORDS];
    set_mode(0, 6, 15);
    for (int a = 0; a < WORDS; a++) words[a] = int'($urandom_range(ONE)) - ONE / 2;
    work_write = words;
    write_work();

    // Swap
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < FILTER_LEN; k++) begin
        for (int part = 0; part < 2; part++) begin
          want[word_at(f, k, part)] = words[word_at((f+2)%4, k, part)];
        end
      end
    end
    pulse(swap_req);
    run(20);
    read_work();
    got = work_read;
    if (got != want) begin
      fail("swap: working taps differ from the model");
      for (int a = 0; a < 6; a++)
      $display("word %0d: got %0d want %0d was %0d", a, got[a], want[a], words[a]);
    end
    check_taps_against(want, "swap");
    words = want;

    // Shifts, tap k of the Y rows takes tap k + d
    foreach (want[a]) want[a] = words[a];
    for (int d = -2; d <= 1; d += 3) begin
      for (int f = 2; f < 4; f++) begin
        for (int k = 0; k < FILTER_LEN; k++) begin
          for (int part = 0; part < 2; part++) begin
            want[word_at(f, k, part)] = (k + d >= 0 && k + d < FILTER_LEN) ?
                words[word_at(f, k+d, part)] : 0;
          end
        end
      end
      xy_offset = 8'(d);
      pulse(shift_req);
      run(20);
      read_work();
      got = work_read;
      if (got != want) fail($sformatf("shift by %0d: working taps differ from the model", d));
      check_taps_against(want, "shift");
      words = want;
    end

    // Rotation of the Y rows by e^(-j angle), angle rounded to 1/1024 turn
    for (int r = 0; r < 3; r++) begin
      int  angle = int'($urandom_range(65535));
      real turn = 2.0 * PI * real'(((angle + 32) >> 6) % 1024) / 1024.0;
      int  worst = 0;
      for (int a = 0; a < WORDS; a++) words[a] = int'($urandom_range(ONE)) - ONE / 2;
      work_write = words;
      write_work();
      rot_angle = ANGLE_W'(angle);
      pulse(rot_req);
      run(40);
      read_work();
      got = work_read;
      for (int f = 0; f < 4; f++) begin
        for (int k = 0; k < FILTER_LEN; k++) begin
          real h_re = real'(words[word_at(f, k, 0)]);
          real h_im = real'(words[word_at(f, k, 1)]);
          real w_re = h_re;
          real w_im = h_im;
          if (f >= 2) begin
            w_re = h_re * $cos(turn) + h_im * $sin(turn);
            w_im = h_im * $cos(turn) - h_re * $sin(turn);
          end
          // Table entries are within half an LSB of 4096 cos and 4096 sin
          for (int part = 0; part < 2; part++) begin
            int diff = got[word_at(f, k, part)] - $rtoi((part == 0) ? w_re : w_im);
            int limit = $rtoi((magnitude(h_re) + magnitude(h_im)) / 8192.0) + 1;
            if (diff < 0) diff = -diff;
            if (diff > worst) worst = diff;
            if (diff > limit) begin
              fail($sformatf("rotation by %0d: tap %0d of filter %0d off by %0d", angle, k, f, diff
                   ));
            end
          end
        end
      end
      $display("rotation by %0d: largest difference %0d", angle, worst);
      check_taps_against(got, "rotation");
    end

    // Asymmetry of the X rows of the set in use, counted twice
    begin
      longint total = 0;
      for (int f = 0; f < 2; f++) begin
        for (int part = 0; part < 2; part++) begin
          longint centre = longint'(round_tap(got[word_at(f, CENTRE, part)]));
          longint late = longint'(round_tap(got[word_at(f, CENTRE+1, part)]));
          longint early = longint'(round_tap(got[word_at(f, CENTRE-1, part)]));
          total += centre * (late - early);
        end
      end
      total = (2 * total) >>> 4;
      $display("asymmetry %0d, expected %0d", asym, total);
      if (longint'(asym) != total) fail("asymmetry differs from the model");
    end
  endtask

  // Guard against Y as a copy of X delayed by d symbols, with the X main tap
  // at m. The guard must fire, and the rebuilt Y rows must be the orthogonal
  // of the X rows reversed about the X main tap found in the taps.
  int guard_main[6] = '{5, 5, 5, 5, 10, 0};
  int guard_delay[6] = '{1, 2, -1, -2, 0, 2};
  bit freeze_on_guard;

  always @(posedge clk) begin
    if (freeze_on_guard && pol_guard) cfg.freeze <= 1'b1;
  end

  function automatic int negate_part(int value);
    return (value == -ONE * 2) ? ONE * 2 - 1 : -value;
  endfunction

  task automatic test_guard_lag();
    int words[WORDS];
    int got  [WORDS];
    for (int c = 0; c < 6; c++) begin
      int m = guard_main[c];
      int d = guard_delay[c];
      int found = 0;
      longint best = -1;
      int waited = 0;
      int mismatches = 0;
      cfg.freeze = 1'b1;
      set_mode(1, 6, 15);
      foreach (words[a]) words[a] = 0;
      for (int k = 0; k < FILTER_LEN; k++) begin
        for (int part = 0; part < 2; part++) begin
          words[word_at(0, k, part)] = int'($urandom_range(ONE / 25)) - ONE / 50;
          words[word_at(1, k, part)] = int'($urandom_range(ONE / 25)) - ONE / 50;
        end
      end
      words[word_at(0, m, 0)] = ONE * 4 / 5;
      // Y rows are the X rows moved later by d taps, so y_Y[n] = y_X[n - d]
      for (int k = 0; k < FILTER_LEN; k++) begin
        for (int part = 0; part < 2; part++) begin
          bit fits = k - d >= 0 && k - d < FILTER_LEN;
          words[word_at(2, k, part)] = fits ? words[word_at(0, k-d, part)] : 0;
          words[word_at(3, k, part)] = fits ? words[word_at(1, k-d, part)] : 0;
        end
      end
      work_write = words;
      write_work();
      guards = 0;
      freeze_on_guard = 1'b1;
      cfg.freeze = 1'b0;
      while (guards == 0 && waited < 40000) begin
        tick();
        waited++;
      end
      run(4);
      freeze_on_guard = 1'b0;
      if (guards == 0) begin
        fail($sformatf("main tap %0d, Y delayed by %0d: the guard did not fire", m, d));
        continue;
      end
      // Main tap from the 12-bit X rows, the first of equal energies
      read_work();
      got = work_read;
      for (int k = 0; k < FILTER_LEN; k++) begin
        longint energy = 0;
        for (int f = 0; f < 2; f++) begin
          for (int part = 0; part < 2; part++) begin
            longint t = longint'(round_tap(got[word_at(f, k, part)]));
            energy += t * t;
          end
        end
        if (energy > best) begin
          best  = energy;
          found = k;
        end
      end
      if (found != m) fail($sformatf("main tap moved from %0d to %0d before the guard", m, found));
      for (int k = 0; k < FILTER_LEN; k++) begin
        int j = 2 * found - k;
        int want[4];
        bit bad = 1'b0;
        want = '{0, 0, 0, 0};
        if (j >= 0 && j < FILTER_LEN) begin
          want[0] = negate_part(got[word_at(1, j, 0)]);
          want[1] = got[word_at(1, j, 1)];
          want[2] = got[word_at(0, j, 0)];
          want[3] = negate_part(got[word_at(0, j, 1)]);
        end
        for (int part = 0; part < 2; part++) begin
          if (got[word_at(2, k, part)] != want[part] || got[word_at(3, k, part)] != want[2+part])
            bad = 1'b1;
        end
        if (bad) mismatches++;
      end
      $display("main tap %0d, Y delayed by %0d: guard after %0d cycles, rebuilt about %0d", m, d,
               waited, found);
      if (mismatches != 0) begin
        fail($sformatf(
             "main tap %0d, Y delayed by %0d: %0d rebuilt Y columns differ", m, d, mismatches));
      end
      check_taps_against(got, "rebuild");
    end
  endtask

  // Y rotation in decision-directed mode. Each rotation is checked tap by tap
  // against the working taps it started from, turned by the table entries in
  // the testbench, and the gain of the Y output must turn by the same angle.
  int rot_angles[3] = '{3129, -5215, 0};
  mrd_tap_acc_t [EQ_TAP_COUNT-1:0] rot_from;
  bit rot_seen;

  always @(posedge clk) begin
    if (u_dut.rot_start) begin
      rot_from <= u_dut.work;
      rot_seen <= 1'b1;
    end
  end

  function automatic int round_half_away(real value);
    return (value >= 0.0) ? $rtoi($floor(value + 0.5)) : -$rtoi($floor(-value + 0.5));
  endfunction

  function automatic int turn_part(longint product);
    longint value = (product + 2048) >>> 12;
    if (value > longint'(2 * ONE - 1)) return 2 * ONE - 1;
    if (value < -longint'(2 * ONE)) return -2 * ONE;
    return int'(value);
  endfunction

  task automatic test_rotate();
    judgement_t was[2];
    judgement_t now[2];
    set_mode(1, 6, 15);
    run(acquire);
    set_mode(3, 6, 15);
    run(settle);
    set_mode(3, 8, 15);
    run(settle / 4);
    rot_angles[2] = int'($urandom_range(16383)) - 8192;
    for (int r = 0; r < 3; r++) begin
      int angle = rot_angles[r];
      int index = ((angle + 32) >>> 6) & 1023;
      real turn = 2.0 * PI * real'(index) / 1024.0;
      longint c = longint'(round_half_away(4096.0 * $cos(turn)));
      longint s = longint'(round_half_away(4096.0 * $sin(turn)));
      int updates_then;
      int mismatches = 0;
      real step;
      start_recording();
      run(64 + SLC_DELAY + 8);
      recording = 1'b0;
      for (int p = 0; p < 2; p++) was[p] = judge(p, out_symbol - 64 * PARALLEL, out_symbol - 1);
      rot_seen  = 1'b0;
      rot_angle = ANGLE_W'(angle);
      pulse(rot_req);
      while (!rot_seen) tick();
      updates_then = updates;
      run(24);
      if (updates != updates_then) fail("an update landed within the rotation check");
      for (int t = 0; t < TAPS; t++) begin
        int want_re = int'(rot_from[t].re);
        int want_im = int'(rot_from[t].im);
        if (t >= 2 * FILTER_LEN) begin
          want_re = turn_part(longint'(rot_from[t].re) * c + longint'(rot_from[t].im) * s);
          want_im = turn_part(longint'(rot_from[t].im) * c - longint'(rot_from[t].re) * s);
        end
        if (int'(u_dut.work[t].re) != want_re || int'(u_dut.work[t].im) != want_im ||
            int'(taps[t].re) != round_tap(
                want_re
            ) || int'(taps[t].im) != round_tap(
                want_im
            )) begin
          mismatches++;
          if (mismatches <= 3) begin
            $display("rotation by %0d: tap %0d is (%0d, %0d), want (%0d, %0d)", angle, t,
                     u_dut.work[t].re, u_dut.work[t].im, want_re, want_im);
          end
        end
      end
      if (mismatches != 0) fail($sformatf("rotation by %0d: %0d taps differ", angle, mismatches));
      // Outputs of the rotated taps only
      run(LAT_EQ + 2);
      start_recording();
      run(64 + SLC_DELAY + 8);
      recording = 1'b0;
      for (int p = 0; p < 2; p++) now[p] = judge(p, out_symbol - 64 * PARALLEL, out_symbol - 1);
      for (int p = 0; p < 2; p++) begin
        real want = (p == 1) ? -turn : 0.0;
        step = $atan2(
            now[p].gain_im * was[p].gain_re - now[p].gain_re * was[p].gain_im,
            now[p].gain_re * was[p].gain_re + now[p].gain_im * was[p].gain_im
        );
        step = step - want;
        while (step > PI) step -= 2.0 * PI;
        while (step < -PI) step += 2.0 * PI;
        $display("rotation by %0d (%0.4f rad): output %0d turned %0.4f rad from the expected",
                 angle, turn, p, step);
        if (magnitude(step) > 0.02) begin
          fail($sformatf("rotation by %0d: output %0d gain off by %0.4f rad", angle, p, step));
        end
      end
    end
    if (guards != 0) fail($sformatf("the guard fired %0d times", guards));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cma";
    if (!$value$plusargs("FORMAT=%d", qam)) qam = 1'b0;
    void'($urandom(seed));
    rng_state = rng_state ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15);
    format = qam ? FMT_16QAM : FMT_QPSK;
    snr_db = qam ? 26.0 : 20.0;
    if (test_name == "bringup") snr_db = qam ? 16.5 : 9.8;
    if (!$value$plusargs("SNR=%f", snr_db)) snr_db = snr_db;
    if (!$value$plusargs("SKEW=%f", skew)) skew = skew;
    if (!$value$plusargs("JONES=%f", bringup_jones)) bringup_jones = bringup_jones;
    if (!$value$plusargs("ISI=%f", bringup_isi)) bringup_isi = bringup_isi;
    if (!$value$plusargs("JONES_RATE=%f", jones_rate)) jones_rate = 0.0;
    // Symbol energy over twice the noise variance per component
    noise_sigma = $sqrt(
        (qam ? 10.0 * real'(QAM_S * QAM_S) : 2.0 * real'(QPSK_LEVEL * QPSK_LEVEL)) / (2.0 * $pow(
            10.0, snr_db / 10.0
        ))
    );
    freq = 2.0 * PI * 2.0e-4;
    acquire = qam ? 120000 : 80000;
    settle = 40000;
    if (!$value$plusargs("ACQUIRE=%d", acquire)) acquire = acquire;
    cfg = mrd_reg_pkg::EQ_CFG_DEFAULT;
    if (test_name == "bringup") make_channel(2.0 * bringup_isi, bringup_jones);
    else make_channel(0.4, PI * uniform() / 2.0);
    $display("test %s, PARALLEL %0d, %s, SNR %0.1f dB, seed %0d", test_name, PARALLEL,
             qam ? "16QAM" : "QPSK", snr_db, seed);
    reset_dut();

    case (test_name)
      "cma": test_convergence(1'b0, 1'b0);
      "rde": test_convergence(1'b1, 1'b0);
      "dd": test_convergence(qam, 1'b1);
      "guard": test_guard();
      "leak": test_leak();
      "guard_slots": test_guard_slots();
      "freeze": test_freeze();
      "rows": test_rows();
      "guard_lag": test_guard_lag();
      "rotate": test_rotate();
      "bringup": test_bringup();
      "restart": test_restart();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("cycles %0d, updates %0d, guard events %0d", cycle, updates, guards);
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
