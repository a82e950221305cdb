// Unit testbench for mrd_fe
module tb_mrd_fe #(
    parameter int unsigned PARALLEL = 16
);
  import mrd_pkg::*;
  import mrd_reg_pkg::*;
  import mrd_skew_pkg::*;

  localparam int HIST = 16;
  localparam int LANES = 4;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int REPORT_LIMIT = 10;
  localparam int OUT_MAX = (1 << (FE_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (FE_W - 1));
  localparam int SCALE = 1 << FE_FRAC;
  localparam int SKEW_ONE = 1024;
  localparam int GAIN_ONE = 16384;
  localparam int ORTHO_ONE = 32768;
  localparam int DC_UNIT = SCALE * 16;

  // Convergence schedule, in words, with the measurement window sized in samples
  localparam int ACQUIRE_WORDS = 1500;
  localparam int SETTLE_WORDS = 3000;
  localparam int TRACK_WORDS = 15000;
  localparam int IDLE_WORDS = 300;
  localparam int FLUSH_WORDS = 30;
  localparam int MEASURE_WORDS = 400000 / PARALLEL;

  // Pass bounds
  localparam real IQ_TOL = 1.0;
  localparam real DC_BOUND = 0.01;
  localparam real CROSS_BOUND = 0.02;
  localparam real POWER_BOUND = 0.02;
  localparam real DC_EST_TOL = 1.0;
  localparam real ORTHO_EST_TOL = 0.02;
  localparam real GAIN_EST_TOL = 0.02;

  typedef enum int {
    STIM_RANDOM,
    STIM_SIGNAL,
    STIM_GARBAGE
  } stim_e;

  // DUT
  logic clk;
  logic rst_n;
  mrd_side_t in_side;
  logic [ADC_W*PARALLEL-1:0] in_lane[LANES];
  mrd_fe_cfg_t cfg;
  mrd_fe_cfg_t cfg_in;
  mrd_fe_sym_t [PARALLEL-1:0] out_x;
  mrd_fe_sym_t [PARALLEL-1:0] out_y;
  mrd_side_t out_side;
  mrd_fe_est_t est_x;
  mrd_fe_est_t est_y;
  mrd_fe_est_t snap_x;
  mrd_fe_est_t snap_y;

  mrd_fe #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_side (in_side),
      .i_xi   (in_lane[0]),
      .i_xq   (in_lane[1]),
      .i_yi   (in_lane[2]),
      .i_yq   (in_lane[3]),
      .i_cfg  (cfg_in),
      .o_x    (out_x),
      .o_y    (out_y),
      .o_side (out_side),
      .o_est_x(est_x),
      .o_est_y(est_y)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus state
  longint unsigned rng_state;
  stim_e stim;
  int valid_pct;
  logic rst_req;
  int cycle;
  int errors;
  int checked_words;

  // Loop bound kept in a variable so that the model loops stay loops
  int slots;

  // Impairments per polarization
  real amp;
  real noise_rms;
  real dc_in[LANES];
  real q_gain[2];
  real q_phase[2];

  // Input history, one entry per driven word
  int hist_sample[HIST][LANES][PARALLEL];
  bit hist_valid[HIST];
  bit hist_rst_n[HIST];
  mrd_side_t hist_side[HIST];
  mrd_fe_cfg_t hist_cfg[HIST];
  bit hist_known[HIST];
  int hist_dc[HIST][LANES];
  int hist_gain[HIST][2];
  int hist_ortho[HIST][2];

  // Estimates the model may rely on while frozen
  bit frozen_known;
  bit watch_frozen;
  int frozen_dc[LANES];
  int frozen_gain[2];
  int frozen_ortho[2];

  // Output statistics
  bit measuring;
  real stat_count[2];
  real stat_sum[LANES];
  real stat_ii[2];
  real stat_qq[2];
  real stat_iq[2];

  // Random numbers
  function automatic longint unsigned rng64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rng32();
    return 32'(rng64() >> 32);
  endfunction

  function automatic int rng_range(int low, int high);
    return low + int'(rng32() % (high - low + 1));
  endfunction

  function automatic real rng_unit();
    return real'(rng32()) / 4294967296.0;
  endfunction

  // Unit-variance noise, sum of four uniforms
  function automatic real rng_noise();
    return (rng_unit() + rng_unit() + rng_unit() + rng_unit() - 2.0) * 1.7320508;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic real clamp_real(real value, real low, real high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int slot(int index);
    return ((index % HIST) + HIST) % HIST;
  endfunction

  // Reference model. Invalid words are zero, the DC estimate is subtracted rounded half up
  // to the output LSB, and the filtered Q lane is rounded half up. The output is checked
  // only while both estimates are known: off, or frozen and read back.
  function automatic int corrected(int h, int lane, int k);
    int dc;
    if (!hist_valid[h]) return 0;
    dc = hist_cfg[h].dc_en ? ((hist_dc[h][lane] + 8) >>> 4) : 0;
    return clamp(SCALE * hist_sample[h][lane][k] - dc, OUT_MIN, OUT_MAX);
  endfunction

  function automatic int skew_sum(int earlier, int h, int later, int lane, int pol, int k);
    int code;
    int total;
    int m;
    int x;
    if (!hist_cfg[h].skew_en) return SKEW_ONE * corrected(h, lane, k);
    code  = (pol == 0) ? int'(hist_cfg[h].skew_x) : int'(hist_cfg[h].skew_y);
    total = 0;
    for (int t = 0; t < 7; t++) begin
      m = k + 3 - t;
      if (m < 0) x = corrected(earlier, lane, PARALLEL + m);
      else if (m >= slots) x = corrected(later, lane, m - PARALLEL);
      else x = corrected(h, lane, m);
      total += int'(SKEW_TABLE[code+32][t]) * x;
    end
    return total;
  endfunction

  function automatic bit usable(int h);
    return hist_known[h] || !hist_valid[h];
  endfunction

  task automatic mismatch(string what, int k, real got, real want);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("  cycle %0d: %s slot %0d got %0.3f expected %0.3f", cycle, what, k, got, want);
    end
  endtask

  task automatic check_outputs();
    int w;
    int earlier;
    int later;
    bit reset_free;
    mrd_side_t side_want;
    w = slot(cycle - LAT_FE);
    earlier = slot(cycle - LAT_FE - 1);
    later = slot(cycle - LAT_FE + 1);

    // Sideband
    reset_free = 1'b1;
    for (int d = 1; d <= int'(LAT_FE); d++) begin
      reset_free &= hist_rst_n[slot(cycle-d)];
    end
    side_want = reset_free ? hist_side[w] : '0;
    if (out_side !== side_want) begin
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("  cycle %0d: sideband got %h expected %h", cycle, out_side, side_want);
      end
    end
    if (!side_want.valid) return;

    // Datapath
    if (hist_known[w] && usable(earlier) && usable(later)) begin
      checked_words++;
      for (int pol = 0; pol < 2; pol++) begin
        for (int k = 0; k < slots; k++) begin
          int i_want;
          int i_got;
          int q_got;
          int total;
          i_want = corrected(w, 2 * pol, k);
          total  = skew_sum(earlier, w, later, 2 * pol + 1, pol, k);
          i_got  = (pol == 0) ? int'(out_x[k].re) : int'(out_y[k].re);
          q_got  = (pol == 0) ? int'(out_x[k].im) : int'(out_y[k].im);
          if (i_got != i_want) mismatch(pol == 0 ? "x.re" : "y.re", k, real'(i_got), real'(i_want));
          if (!hist_cfg[w].iq_en) begin
            int q_want;
            q_want = clamp((total + SKEW_ONE / 2) >>> 10, OUT_MIN, OUT_MAX);
            if (q_got != q_want)
              mismatch(pol == 0 ? "x.im" : "y.im", k, real'(q_got), real'(q_want));
          end else begin
            real q_real;
            q_real = real'(hist_gain[w][pol]) / GAIN_ONE * (real'(total) / SKEW_ONE
                - real'(hist_ortho[w][pol]) / ORTHO_ONE * real'(i_want));
            q_real = clamp_real(q_real, real'(OUT_MIN), real'(OUT_MAX));
            if (abs_real(real'(q_got) - q_real) > IQ_TOL) begin
              mismatch(pol == 0 ? "x.im" : "y.im", k, real'(q_got), q_real);
            end
          end
        end
      end
    end

    // Statistics
    if (measuring) begin
      for (int pol = 0; pol < 2; pol++) begin
        for (int k = 0; k < slots; k++) begin
          real i_val;
          real q_val;
          i_val = (pol == 0) ? real'(out_x[k].re) : real'(out_y[k].re);
          q_val = (pol == 0) ? real'(out_x[k].im) : real'(out_y[k].im);
          stat_sum[2*pol] += i_val;
          stat_sum[2*pol+1] += q_val;
          stat_ii[pol] += i_val * i_val;
          stat_qq[pol] += q_val * q_val;
          stat_iq[pol] += i_val * q_val;
        end
        stat_count[pol] += real'(PARALLEL);
      end
    end
  endtask

  // Stimulus
  function automatic int qam_level();
    int unsigned bits;
    bits = rng32() >> 30;
    return 2 * int'(bits) - 3;
  endfunction

  function automatic int adc(real value);
    return clamp(int'($floor(value + 0.5)), -(1 << (ADC_W - 1)), (1 << (ADC_W - 1)) - 1);
  endfunction

  task automatic drive_inputs();
    int h;
    bit valid;
    h = slot(cycle);
    valid = (stim != STIM_GARBAGE) && (rng_range(0, 99) < valid_pct);
    for (int k = 0; k < slots; k++) begin
      if (stim == STIM_SIGNAL) begin
        for (int pol = 0; pol < 2; pol++) begin
          real a;
          real b;
          a = amp * qam_level() + noise_rms * rng_noise();
          b = amp * qam_level() + noise_rms * rng_noise();
          hist_sample[h][2*pol][k] = adc(a + dc_in[2*pol]);
          hist_sample[h][2*pol+1][k] =
              adc(q_gain[pol] * (b * $cos(q_phase[pol]) + a * $sin(q_phase[pol])) + dc_in[2*pol+1]);
        end
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          int value;
          case (rng_range(
              0, 7
          ))
            0: value = -(1 << (ADC_W - 1));
            1: value = (1 << (ADC_W - 1)) - 1;
            default: value = rng_range(-(1 << (ADC_W - 1)), (1 << (ADC_W - 1)) - 1);
          endcase
          hist_sample[h][lane][k] = value;
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < slots; k++) begin
        in_lane[lane][ADC_W*k+:ADC_W] = ADC_W'(hist_sample[h][lane][k]);
      end
    end
    in_side = mrd_side_t'($bits(mrd_side_t)'(rng32()));
    in_side.valid = valid;
    rst_n = rst_req;
    cfg_in = cfg;

    hist_side[h] = in_side;
    hist_rst_n[h] = rst_req;
    hist_valid[h] = valid && rst_req;
    hist_cfg[h] = cfg;
    hist_known[h] = (!cfg.dc_en || (cfg.freeze && frozen_known))
        && (!cfg.iq_en || (cfg.freeze && frozen_known));
    for (int lane = 0; lane < LANES; lane++) hist_dc[h][lane] = frozen_dc[lane];
    for (int pol = 0; pol < 2; pol++) begin
      hist_gain[h][pol]  = cfg.iq_en ? frozen_gain[pol] : GAIN_ONE;
      hist_ortho[h][pol] = cfg.iq_en ? frozen_ortho[pol] : 0;
    end
  endtask

  // One word per cycle: check the output, then drive the next input
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      snap_x = est_x;
      snap_y = est_y;
      check_outputs();
      if (frozen_known && watch_frozen) check_frozen();
      drive_inputs();
    end
  end

  // The sequence changes cfg and rst_req between negative edges
  task automatic run(int words);
    repeat (words) @(posedge clk);
  endtask

  // Estimates
  function automatic int est_field(int lane_or_pol, int field);
    mrd_fe_est_t est;
    est = (lane_or_pol == 0) ? snap_x : snap_y;
    case (field)
      0: return int'(est.dc_i);
      1: return int'(est.dc_q);
      2: return int'(est.gain);
      default: return int'(est.ortho);
    endcase
  endfunction

  task automatic check_frozen();
    for (int pol = 0; pol < 2; pol++) begin
      if (est_field(
              pol, 0
          ) != frozen_dc[2*pol] || est_field(
              pol, 1
          ) != frozen_dc[2*pol+1] || est_field(
              pol, 2
          ) != frozen_gain[pol] || est_field(
              pol, 3
          ) != frozen_ortho[pol]) begin
        errors++;
        if (errors <= REPORT_LIMIT) $display("  cycle %0d: estimate moved while frozen", cycle);
      end
    end
  endtask

  task automatic capture_estimates();
    for (int pol = 0; pol < 2; pol++) begin
      frozen_dc[2*pol]   = est_field(pol, 0);
      frozen_dc[2*pol+1] = est_field(pol, 1);
      frozen_gain[pol]   = est_field(pol, 2);
      frozen_ortho[pol]  = est_field(pol, 3);
    end
  endtask

  task automatic expect_reset_estimates(string where);
    for (int pol = 0; pol < 2; pol++) begin
      if (est_field(
              pol, 0
          ) != 0 || est_field(
              pol, 1
          ) != 0 || est_field(
              pol, 2
          ) != GAIN_ONE || est_field(
              pol, 3
          ) != 0) begin
        errors++;
        $display("  %s: pol %0d estimates %0d %0d %0d %0d, expected 0 0 %0d 0", where, pol,
                 est_field(pol, 0), est_field(pol, 1), est_field(pol, 2), est_field(pol, 3),
                 GAIN_ONE);
      end
    end
  endtask

  task automatic bound(string what, real value, real limit);
    $display("  %-28s %9.5f  bound %7.4f", what, value, limit);
    if (abs_real(value) >= limit) begin
      errors++;
      $display("  %s out of bound", what);
    end
  endtask

  // Expected rho and g for impaired i.i.d. symbols through the Q-lane filter
  function automatic real tap(int pol, int t);
    int code;
    if (!cfg.skew_en) return (t == 3) ? 1.0 : 0.0;
    code = (pol == 0) ? int'(cfg.skew_x) : int'(cfg.skew_y);
    return real'(SKEW_TABLE[code+32][t]) / SKEW_ONE;
  endfunction

  function automatic real expected_rho(int pol);
    return q_gain[pol] * $sin(q_phase[pol]) * tap(pol, 3);
  endfunction

  function automatic real expected_gain(int pol);
    real energy;
    real rho;
    energy = 0.0;
    for (int t = 0; t < 7; t++) energy += tap(pol, t) * tap(pol, t);
    rho = expected_rho(pol);
    return 1.0 / $sqrt(q_gain[pol] * q_gain[pol] * energy - rho * rho);
  endfunction

  // Statistical convergence on impaired 16QAM, then a frozen measurement window
  task automatic converge_and_measure(string label);
    int idle_est[2][4];
    $display("[%s] convergence, skew codes x %0d y %0d", label, int'(cfg.skew_x), int'(cfg.skew_y));
    stim = STIM_SIGNAL;
    valid_pct = 90;
    frozen_known = 1'b0;
    cfg.dc_en = 1'b1;
    cfg.iq_en = 1'b1;
    cfg.freeze = 1'b0;
    cfg.dc_shift = 4'd6;
    cfg.iq_shift = 4'd8;
    run(ACQUIRE_WORDS);

    cfg.iq_shift = 4'd11;
    run(SETTLE_WORDS);

    cfg.dc_shift = 4'd13;
    cfg.iq_shift = 4'd14;
    run(TRACK_WORDS);

    // Invalid words must leave every estimate alone
    stim = STIM_GARBAGE;
    run(FLUSH_WORDS);
    for (int pol = 0; pol < 2; pol++)
      for (int f = 0; f < 4; f++) idle_est[pol][f] = est_field(pol, f);
    run(IDLE_WORDS - FLUSH_WORDS);
    for (int pol = 0; pol < 2; pol++) begin
      for (int f = 0; f < 4; f++) begin
        if (est_field(pol, f) != idle_est[pol][f]) begin
          errors++;
          $display("  estimate %0d of pol %0d moved on invalid words", f, pol);
        end
      end
    end
    stim = STIM_SIGNAL;
    run(TRACK_WORDS);

    cfg.freeze = 1'b1;
    run(FLUSH_WORDS);
    capture_estimates();
    frozen_known = 1'b1;

    $display("[%s] estimates against the impairments", label);
    for (int pol = 0; pol < 2; pol++) begin
      string name;
      name = (pol == 0) ? "x" : "y";
      bound({name, " dc_i error (ADC LSB)"}, real'(frozen_dc[2*pol]) / DC_UNIT - dc_in[2*pol],
            DC_EST_TOL);
      bound({name, " dc_q error (ADC LSB)"}, real'(frozen_dc[2*pol+1]) / DC_UNIT - dc_in[2*pol+1],
            DC_EST_TOL);
      bound({name, " ortho error"}, real'(frozen_ortho[pol]) / ORTHO_ONE - expected_rho(pol),
            ORTHO_EST_TOL);
      bound({name, " gain error (relative)"}, (real'(frozen_gain[pol]) / GAIN_ONE - expected_gain(
            pol)) / expected_gain(pol), GAIN_EST_TOL);
    end

    for (int lane = 0; lane < LANES; lane++) stat_sum[lane] = 0.0;
    for (int pol = 0; pol < 2; pol++) begin
      stat_count[pol] = 0.0;
      stat_ii[pol] = 0.0;
      stat_qq[pol] = 0.0;
      stat_iq[pol] = 0.0;
    end
    measuring = 1'b1;
    run(MEASURE_WORDS);
    measuring = 1'b0;

    $display("[%s] residuals over %0.0f samples per lane", label, stat_count[0]);
    for (int pol = 0; pol < 2; pol++) begin
      string name;
      name = (pol == 0) ? "x" : "y";
      if (stat_count[pol] < 1.0 || stat_ii[pol] <= 0.0) begin
        errors++;
        $display("  no valid output to measure");
      end else begin
        bound({name, " I mean / full scale"}, stat_sum[2*pol] / stat_count[pol] / (OUT_MAX + 1),
              DC_BOUND);
        bound({name, " Q mean / full scale"}, stat_sum[2*pol+1] / stat_count[pol] / (OUT_MAX + 1),
              DC_BOUND);
        bound({name, " E[I*Q']/E[I^2]"}, stat_iq[pol] / stat_ii[pol], CROSS_BOUND);
        bound({name, " E[Q'^2]/E[I^2]-1"}, stat_qq[pol] / stat_ii[pol] - 1.0, POWER_BOUND);
      end
    end

    // Full-scale words drive the DC subtraction and the IQ output into saturation
    $display("[%s] full-scale words while frozen", label);
    stim = STIM_RANDOM;
    run(200);
    stim = STIM_SIGNAL;

    // Clearing the enables while frozen bypasses from the next word on, and the
    // estimates restart from their reset values
    $display("[%s] enables toggled while frozen", label);
    watch_frozen = 1'b0;
    cfg.dc_en = 1'b0;
    cfg.iq_en = 1'b0;
    for (int lane = 0; lane < LANES; lane++) frozen_dc[lane] = 0;
    frozen_gain  = '{GAIN_ONE, GAIN_ONE};
    frozen_ortho = '{0, 0};
    run(8);
    cfg.dc_en = 1'b1;
    cfg.iq_en = 1'b1;
    run(FLUSH_WORDS);
    watch_frozen = 1'b1;
    run(100);

    cfg.freeze   = 1'b0;
    frozen_known = 1'b0;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    int seed;
    int checked_before;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rng64());
    $display("tb_mrd_fe PARALLEL=%0d SEED=%0d", PARALLEL, seed);
    slots = PARALLEL;

    amp = 22.0;
    noise_rms = 3.0;
    dc_in = '{9.0, -6.0, -5.0, 11.0};
    q_gain = '{0.8, 1.15};
    q_phase = '{10.0 * 3.14159265358979 / 180.0, -7.0 * 3.14159265358979 / 180.0};

    for (int h = 0; h < HIST; h++) begin
      hist_valid[h] = 1'b0;
      hist_rst_n[h] = 1'b0;
      hist_side[h]  = '0;
      hist_known[h] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) frozen_dc[lane] = 0;
    frozen_gain = '{GAIN_ONE, GAIN_ONE};
    frozen_ortho = '{0, 0};
    frozen_known = 1'b0;
    watch_frozen = 1'b1;
    measuring = 1'b0;
    errors = 0;
    checked_words = 0;
    cycle = 0;
    stim = STIM_RANDOM;
    valid_pct = 85;
    cfg = '{
        dc_en: 1'b0,
        iq_en: 1'b0,
        skew_en: 1'b0,
        freeze: 1'b0,
        dc_shift: 4'd12,
        iq_shift: 4'd12,
        skew_x: 6'sd0,
        skew_y: 6'sd0
    };
    rst_req = 1'b0;
    rst_n = 1'b0;
    cfg_in = cfg;
    in_side = '0;
    for (int lane = 0; lane < LANES; lane++) in_lane[lane] = '0;

    run(10);
    rst_req = 1'b1;

    // (a) latency, slot mapping and sideband with everything bypassed
    $display("[a] bypass, latency %0d", LAT_FE);
    run(400);
    if (checked_words < 300) begin
      errors++;
      $display("  only %0d words checked", checked_words);
    end

    // (b) skew filter, every code, then a new code on every word
    $display("[b] skew filter");
    cfg.skew_en = 1'b1;
    for (int code = -32; code < 32; code++) begin
      cfg.skew_x = 6'(code);
      cfg.skew_y = 6'(-code - 1);
      run(24);
    end
    for (int n = 0; n < 300; n++) begin
      cfg.skew_x  = 6'(rng_range(-32, 31));
      cfg.skew_y  = 6'(rng_range(-32, 31));
      cfg.skew_en = rng_range(0, 3) != 0;
      run(1);
    end

    // (c, e) convergence with invalid words mixed in
    cfg.skew_en = 1'b1;
    cfg.skew_x  = 6'sd0;
    cfg.skew_y  = 6'sd9;
    converge_and_measure("c");

    // Clearing the enables returns the estimates to reset and bypasses them
    $display("[c] enables cleared");
    cfg.dc_en = 1'b0;
    cfg.iq_en = 1'b0;
    checked_before = checked_words;
    run(FLUSH_WORDS);
    expect_reset_estimates("enables cleared");
    run(200);
    if (checked_words - checked_before < 150) begin
      errors++;
      $display("  only %0d words checked later clearing the enables",
               checked_words - checked_before);
    end

    // (d) reset in mid-traffic, adapting, then with everything bypassed
    $display("[d] reset in traffic");
    cfg.dc_en = 1'b1;
    cfg.iq_en = 1'b1;
    stim = STIM_SIGNAL;
    run(500);
    rst_req = 1'b0;
    run(3);
    expect_reset_estimates("during reset");
    rst_req = 1'b1;
    run(1);
    expect_reset_estimates("later reset");
    cfg.dc_en = 1'b0;
    cfg.iq_en = 1'b0;
    cfg.skew_x = -6'sd13;
    cfg.skew_y = 6'sd21;
    stim = STIM_RANDOM;
    checked_before = checked_words;
    run(150);
    rst_req = 1'b0;
    run(2);
    rst_req = 1'b1;
    run(150);
    if (checked_words - checked_before < 200) begin
      errors++;
      $display("  only %0d words checked around reset", checked_words - checked_before);
    end
    cfg.skew_x = 6'sd5;
    cfg.skew_y = -6'sd11;
    converge_and_measure("d");
    run(20);

    $display("checked %0d words bit-exact or within %0.1f LSB", checked_words, IQ_TOL);
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
