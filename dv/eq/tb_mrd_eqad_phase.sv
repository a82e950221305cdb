// X to Y phase testbench: slicer words with a known phase per polarization,
// noise and SBPS block angles, checked bit-exact against a behavioural model
// and against the true offset
module tb_mrd_eqad_phase;
  import mrd_pkg::*;

  parameter int unsigned PARALLEL = 16;
  localparam int BPW = int'(blocks_per_word(PARALLEL));
  localparam int WPB = int'(words_per_block(PARALLEL));
  localparam int BLOCKS = 128;

  localparam real PI = 3.14159265358979323846;
  localparam int POSITIONS = 4;
  localparam int WORDS = 1024;
  localparam int COEF_FRAC = 6;
  localparam int SLC_MAX = 1023;
  localparam real ANGLE_UNIT = 2.0 * PI / 65536.0;

  logic clk;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic slc_valid = 1'b0;
  mrd_cr_sym_t [PARALLEL-1:0] level_x = '0;
  mrd_cr_sym_t [PARALLEL-1:0] level_y = '0;
  mrd_cr_sym_t [PARALLEL-1:0] err_x = '0;
  mrd_cr_sym_t [PARALLEL-1:0] err_y = '0;
  logic [BPW-1:0] blk = '0;
  logic [BPW-1:0] est_valid = '0;
  logic signed [BPW-1:0][ANGLE_W-1:0] est_phi_x = '0;
  logic signed [BPW-1:0][ANGLE_W-1:0] est_phi_y = '0;
  logic out_valid;
  logic signed [ANGLE_W-1:0] xy_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_eqad_phase #(
      .PARALLEL(PARALLEL)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_slc_valid  (slc_valid),
      .i_slc_level_x(level_x),
      .i_slc_level_y(level_y),
      .i_slc_err_x  (err_x),
      .i_slc_err_y  (err_y),
      .i_blk        (blk),
      .i_est_valid  (est_valid),
      .i_phi_x      (est_phi_x),
      .i_phi_y      (est_phi_y),
      .o_valid      (out_valid),
      .o_xy_phase   (xy_phase)
  );

  int unsigned errors = 0;
  bit qam = 1'b0;
  real snr_db;
  real noise_sigma;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%t: %s", $time, what);
  endtask

  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real normal();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int level_of(int unsigned bits);
    if (!qam) return (bits[0] ? -1 : 1) * QPSK_LEVEL;
    return (bits[0] ? -1 : 1) * (bits[1] ? QAM_S : QAM_OUTER);
  endfunction

  function automatic int slice_level(int value);
    int sign = (value < 0) ? -1 : 1;
    if (!qam) return sign * QPSK_LEVEL;
    if (value >= -QAM_THRESH && value < QAM_THRESH) return sign * QAM_S;
    return sign * QAM_OUTER;
  endfunction

  function automatic int clamp_slc(real value);
    int rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > SLC_MAX) return SLC_MAX;
    if (rounded < -SLC_MAX - 1) return -SLC_MAX - 1;
    return rounded;
  endfunction

  // Measured slots, (2p + 1) PARALLEL / 8
  function automatic bit measured(int k);
    for (int p = 0; p < POSITIONS; p++) begin
      if (k == (2 * p + 1) * int'(PARALLEL) / (2 * POSITIONS)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Phase constant of level part c with partner d
  function automatic longint coef(int c, int d);
    real size = real'((c < 0) ? -c : c);
    real ratio = size * real'(1 << (16 + COEF_FRAC)) / (2.0 * PI * real'(c * c + d * d));
    longint rounded = longint'($rtoi(ratio + 0.5));
    return (c < 0) ? -rounded : rounded;
  endfunction

  // Model sums per polarization
  longint sum_fixed[2];
  int words_taken;
  int windows = 0;
  int expected[$];

  // Block angle differences as driven, one entry per cycle with every block
  // estimated, and the first cycle whose estimates count for the window
  typedef struct {
    longint cycle;
    int diff[BPW];
  } estimate_t;
  estimate_t estimates[$];
  longint drive_cycle = 0;
  longint window_start = 0;

  function automatic int wrap_quarter(longint value);
    longint low = value & 64'h3FFF;
    return int'((low >= 8192) ? low - 16384 : low);
  endfunction

  function automatic int wrap_turn(longint value);
    longint low = value & 64'hFFFF;
    return int'((low >= 32768) ? low - 65536 : low);
  endfunction

  // Reference angle scaled by 2^18 plus the wrapped offsets of the window
  function automatic longint model_angle_term(output bit complete);
    int taken = 0;
    int reference = 0;
    longint sum = 0;
    foreach (estimates[i]) begin
      if (estimates[i].cycle < window_start || taken == BLOCKS) continue;
      if (taken == 0) reference = estimates[i].diff[0];
      for (int b = 0; b < BPW; b++)
      sum += longint'(wrap_quarter(longint'(estimates[i].diff[b]) - longint'(reference)));
      taken++;
    end
    complete = (taken == BLOCKS);
    return (longint'(reference) <<< 18) + (sum <<< (18 - $clog2(BLOCKS) - $clog2(BPW)));
  endfunction

  function automatic int model_quarter(longint sum);
    return wrap_quarter((sum + (longint'(1) <<< 17)) >>> 18);
  endfunction

  // One slicer symbol of a polarization turned by phi
  task automatic symbol(real phi, output mrd_cr_sym_t level, output mrd_cr_sym_t err);
    int  s_re = level_of($urandom_range(3));
    int  s_im = level_of($urandom_range(3));
    real r_re = real'(s_re) * $cos(phi) - real'(s_im) * $sin(phi) + noise_sigma * normal();
    real r_im = real'(s_re) * $sin(phi) + real'(s_im) * $cos(phi) + noise_sigma * normal();
    int  c_re = clamp_slc(r_re);
    int  c_im = clamp_slc(r_im);
    int  l_re = slice_level(c_re);
    int  l_im = slice_level(c_im);
    level.re = CR_W'(l_re);
    level.im = CR_W'(l_im);
    err.re   = CR_W'(c_re - l_re);
    err.im   = CR_W'(c_im - l_im);
  endtask

  function automatic void take(int q, mrd_cr_sym_t level, mrd_cr_sym_t err);
    int l_re = int'(level.re);
    int l_im = int'(level.im);
    int e_re = int'(err.re);
    int e_im = int'(err.im);
    sum_fixed[q] += longint'(e_re) * coef(l_im, l_re) - longint'(e_im) * coef(l_re, l_im);
  endfunction

  // Elsewhere the word holds slicer outputs with large random errors, which
  // would spoil a measurement that took them
  task automatic junk(output mrd_cr_sym_t level, output mrd_cr_sym_t err);
    level.re = CR_W'(level_of($urandom_range(3)));
    level.im = CR_W'(level_of($urandom_range(3)));
    err.re   = CR_W'(int'($urandom_range(600)) - 300);
    err.im   = CR_W'(int'($urandom_range(600)) - 300);
  endtask

  // Compensation angles of the carrier recovery and the jitter of a block
  // estimate, in radians
  real comp_x = 0.0;
  real comp_y = 0.0;
  real jitter = 0.0;
  bit  joint = 1'b1;

  function automatic int sbps_angle(real angle);
    return wrap_quarter(longint'($rtoi($floor(angle / ANGLE_UNIT + 0.5))));
  endfunction

  // Block estimates beside a word: every word at 128, every WPB-th at 16, with
  // one block in eight without an estimate
  task automatic block_estimates(output logic [BPW-1:0] b, output logic [BPW-1:0] v,
                                 output logic signed [BPW-1:0][ANGLE_W-1:0] ax,
                                 output logic signed [BPW-1:0][ANGLE_W-1:0] ay);
    estimate_t e;
    b  = '0;
    v  = '0;
    ax = '0;
    ay = '0;
    if (drive_cycle % longint'(WPB) != longint'(WPB) - 1) return;
    for (int k = 0; k < BPW; k++) begin
      real jitter_x = jitter * (uniform() - 0.5);
      real jitter_y = joint ? jitter_x : jitter * (uniform() - 0.5);
      b[k] = 1'b1;
      v[k] = $urandom_range(7) != 0;
      ax[k] = ANGLE_W'(sbps_angle(comp_x + jitter_x));
      ay[k] = ANGLE_W'(sbps_angle(comp_y + jitter_y));
      e.diff[k] = wrap_turn(longint'(ay[k]) - longint'(ax[k]));
    end
    e.cycle = drive_cycle;
    if (v == b) estimates.push_back(e);
  endtask

  // One word, with a gap about one word in eight
  task automatic drive_word(real phi_x, real phi_y);
    mrd_cr_sym_t [PARALLEL-1:0] lx;
    mrd_cr_sym_t [PARALLEL-1:0] ly;
    mrd_cr_sym_t [PARALLEL-1:0] ex;
    mrd_cr_sym_t [PARALLEL-1:0] ey;
    logic [BPW-1:0] b;
    logic [BPW-1:0] v;
    logic signed [BPW-1:0][ANGLE_W-1:0] ax;
    logic signed [BPW-1:0][ANGLE_W-1:0] ay;
    bit valid = $urandom_range(7) != 0;
    block_estimates(b, v, ax, ay);
    for (int k = 0; k < int'(PARALLEL); k++) begin
      if (valid && measured(k)) begin
        symbol(phi_x, lx[k], ex[k]);
        symbol(phi_y, ly[k], ey[k]);
        take(0, lx[k], ex[k]);
        take(1, ly[k], ey[k]);
      end else begin
        junk(lx[k], ex[k]);
        junk(ly[k], ey[k]);
      end
    end
    @(negedge clk);
    slc_valid = valid;
    level_x   = lx;
    level_y   = ly;
    err_x     = ex;
    err_y     = ey;
    blk       = b;
    est_valid = v;
    est_phi_x = ax;
    est_phi_y = ay;
    if (valid) words_taken++;
    if (words_taken == WORDS) begin
      bit complete;
      longint angle_term = model_angle_term(complete);
      if (!complete) fail("the testbench gave too few block estimates in a window");
      expected.push_back(model_quarter(sum_fixed[0] - sum_fixed[1] + angle_term));
      // Estimates in the five cycles after the last word fall between windows
      window_start = drive_cycle + 6;
      estimates.delete();
      sum_fixed   = '{0, 0};
      words_taken = 0;
      windows++;
    end
    drive_cycle++;
  endtask

  // Results against the model and the true phases
  int unsigned results = 0;
  real theta_now;
  real phi_x_now;
  real phi_y_now;

  // Reading minus offset, modulo a quarter turn
  function automatic real quarter_error(real got, real want);
    real error = got - want;
    while (error >= PI / 4.0) error -= PI / 2.0;
    while (error < -PI / 4.0) error += PI / 2.0;
    return error;
  endfunction

  function automatic bit near(real value, real want, real low, real high);
    return value >= want + low && value <= want + high;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && out_valid) begin
        int want;
        automatic real got_xy = real'(xy_phase) * ANGLE_UNIT;
        automatic real limit = 0.012;
        automatic real short_by = 0.0;
        results++;
        if (expected.size() == 0) begin
          fail("a result without a full window");
        end else begin
          want = expected.pop_front();
          if (int'(xy_phase) != want) begin
            fail($sformatf("result %0d: got xy %0d, model xy %0d", results, xy_phase, want));
          end
        end
        $display("%s offset %0.3f rad: xy %0d (%0.4f rad)", joint ? "joint" : "per-pol", theta_now,
                 xy_phase, got_xy);
        // With joint cost the slicer carries the whole offset. In 16QAM the
        // corners leave their decision regions near 0.25 rad from the
        // carrier, and wrong decisions pull the reading toward zero.
        if (joint && qam && (theta_now > 0.45 || theta_now < -0.45)) short_by = 0.15;
        if (!near(
                quarter_error(
                    got_xy, theta_now
                ),
                0.0,
                -limit - ((theta_now > 0.0) ? short_by * theta_now : 0.0),
                limit - ((theta_now < 0.0) ? short_by * theta_now : 0.0)
            )) begin
          fail($sformatf(
               "%s cost: offset %0.3f rad measured as %0.4f rad",
               joint ? "joint" : "per-polarization",
               theta_now,
               got_xy
               ));
        end
      end
    end
  end

  // One offset, two windows after a clear with a word in flight
  int steps = 0;

  task automatic measure_offset(real theta, bit joint_cost);
    real common = 0.04 * (uniform() - 0.5);
    real angle = (PI / 2.0) * (uniform() - 0.5);
    theta_now = theta;
    joint = joint_cost;
    if (joint) begin
      // One compensation angle for both, the offset left on the slicer
      phi_x_now = common - theta / 2.0;
      phi_y_now = common + theta / 2.0;
      comp_x = angle;
      comp_y = angle;
    end else begin
      // Each polarization compensated within ±0.05 rad of its own phase
      phi_x_now = 0.1 * (uniform() - 0.5);
      phi_y_now = 0.1 * (uniform() - 0.5);
      comp_x = angle - theta / 2.0 - phi_x_now;
      comp_y = angle + theta / 2.0 - phi_y_now;
    end
    drive_word(phi_x_now, phi_y_now);
    @(negedge clk);
    clear = 1'b1;
    slc_valid = 1'b0;
    blk = '0;
    est_valid = '0;
    @(negedge clk);
    clear = 1'b0;
    sum_fixed = '{0, 0};
    words_taken = 0;
    windows = 0;
    estimates.delete();
    window_start = drive_cycle;
    while (windows < 2) drive_word(phi_x_now, phi_y_now);
    @(negedge clk);
    slc_valid = 1'b0;
    blk = '0;
    est_valid = '0;
    repeat (12) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("offset %0.3f rad: result missing", theta));
    expected.delete();
    steps++;
  endtask

  // Sweeps of the Y minus X phase. COST 0 runs both, 1 per-polarization cost
  // only and 2 joint cost only.
  int unsigned seed;
  int cost = 0;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FORMAT=%d", qam)) qam = 1'b0;
    if (!$value$plusargs("COST=%d", cost)) cost = 0;
    void'($urandom(seed));
    snr_db = qam ? 26.0 : 20.0;
    if (!$value$plusargs("SNR=%f", snr_db)) snr_db = snr_db;
    noise_sigma = $sqrt(
        (qam ? 10.0 * real'(QAM_S * QAM_S) : 2.0 * real'(QPSK_LEVEL * QPSK_LEVEL)) / (2.0 * $pow(
            10.0, snr_db / 10.0
        ))
    );
    jitter = 0.04;
    $display("PARALLEL %0d, %s, SNR %0.1f dB, seed %0d", PARALLEL, qam ? "16QAM" : "QPSK", snr_db,
             seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (cost != 1) begin
      for (int step = -5; step <= 5; step++) measure_offset(0.1 * real'(step), 1'b1);
    end
    if (cost != 2) begin
      for (int step = -9; step <= 9; step++) measure_offset(0.1 * real'(step), 1'b0);
    end
    if (results != 2 * steps) fail($sformatf("%0d results for %0d steps", results, steps));
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
