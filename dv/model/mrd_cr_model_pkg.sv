// Carrier recovery reference model, bit exact, transaction level
package mrd_cr_model_pkg;
  import mrd_pkg::*;
  import mrd_trig_pkg::*;
  import mrd_acos_pkg::*;

  typedef struct {
    longint re;
    longint im;
  } cpx_t;

  typedef mrd_sym_t sym_queue_t[$];

  // Constants as 64-bit values for the exact arithmetic
  localparam longint LEVEL_INNER = longint'(QAM_S);
  localparam longint LEVEL_OUTER = longint'(QAM_OUTER);
  localparam longint LEVEL_THRESH = longint'(QAM_THRESH);
  localparam longint LEVEL_QPSK = longint'(QPSK_LEVEL);
  localparam longint COS_UNIT = longint'(COS_ONE);
  localparam longint QUARTER = longint'(ANGLE_QUARTER);
  localparam longint SBPS_LIMIT = longint'(1) << (SBPS_W - 1);
  localparam longint SBPS_SCALE = longint'(1) << SBPS_FRAC;
  localparam longint CR_LIMIT = longint'(1) << (CR_W - 1);
  localparam longint SYM_LIMIT = longint'(1) << (SYM_W - 1);

  // Spread vote
  localparam int unsigned MODEL_VOTE_LEN = 1023;

  // Spread magnitude from the sine near zero
  localparam longint SINE_FROM_COSINE = 4032;
  localparam longint SINE_GAIN = 2608;

  // Arithmetic helpers

  function automatic longint rnd(longint v, int unsigned f);
    return (v + (longint'(1) << (f - 1))) >>> f;
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic longint abs_value(longint v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic cpx_t to_cpx(mrd_sym_t s);
    cpx_t c;
    c.re = longint'(s.re);
    c.im = longint'(s.im);
    return c;
  endfunction

  function automatic mrd_ring_e ring_of(mrd_sym_t s);
    longint r2 = longint'(s.re) * s.re + longint'(s.im) * s.im;
    if (r2 < longint'(R2_MID_LO)) return RING_INNER;
    if (r2 >= longint'(R2_MID_HI)) return RING_OUTER;
    return RING_MIDDLE;
  endfunction

  function automatic bit qualifying(mrd_sym_t s);
    return ring_of(s) != RING_MIDDLE;
  endfunction

  // SBPS

  // SBPS levels carry SBPS_FRAC fraction bits
  function automatic longint qam_level(longint v);
    if (v >= SBPS_SCALE * LEVEL_THRESH) return SBPS_SCALE * LEVEL_OUTER;
    if (v >= 0) return SBPS_SCALE * LEVEL_INNER;
    if (v >= -SBPS_SCALE * LEVEL_THRESH) return -SBPS_SCALE * LEVEL_INNER;
    return -SBPS_SCALE * LEVEL_OUTER;
  endfunction

  function automatic cpx_t sbps_decide(cpx_t u, mrd_format_e format, mrd_ring_e ring);
    cpx_t   d;
    longint qpsk = SBPS_SCALE * LEVEL_QPSK;
    longint outer = SBPS_SCALE * LEVEL_OUTER;
    longint inner = SBPS_SCALE * LEVEL_INNER;
    if (format == FMT_QPSK) begin
      d.re = (u.re >= 0) ? qpsk : -qpsk;
      d.im = (u.im >= 0) ? qpsk : -qpsk;
    end else if (ring == RING_OUTER) begin
      d.re = (u.re >= 0) ? outer : -outer;
      d.im = (u.im >= 0) ? outer : -outer;
    end else begin
      d.re = qam_level(u.re);
      d.im = qam_level(u.im);
      if (abs_value(d.re) == outer && abs_value(d.im) == outer) begin
        if (abs_value(u.re) >= abs_value(u.im)) d.im = (d.im > 0) ? inner : -inner;
        else d.re = (d.re > 0) ? inner : -inner;
      end
    end
    return d;
  endfunction

  function automatic cpx_t sbps_rotate(cpx_t z, int unsigned stage, int sign);
    cpx_t   u;
    longint c = longint'(SBPS_ROT_COS[stage-1]);
    longint s = longint'(SBPS_ROT_SIN[stage-1]);
    u.re = rnd(z.re * c + sign * z.im * s, SBPS_ROT_FRAC);
    u.im = rnd(z.im * c - sign * z.re * s, SBPS_ROT_FRAC);
    return u;
  endfunction

  // One engine: window state, rings and the cost set of the coarse stages
  class mrd_sbps_engine;
    cpx_t z[$];
    mrd_ring_e ring[$];
    bit coarse_set[$];
    mrd_format_e format;
    cpx_t plus[$];
    cpx_t minus[$];

    function new(const ref mrd_sym_t window[$], input mrd_format_e window_format);
      int qualifying_count = 0;
      format = window_format;
      foreach (window[i]) begin
        cpx_t w = to_cpx(window[i]);
        z.push_back('{re: SBPS_SCALE * w.re, im: SBPS_SCALE * w.im});
        ring.push_back(ring_of(window[i]));
        if (ring[i] != RING_MIDDLE) qualifying_count++;
      end
      foreach (window[i]) begin
        if (format == FMT_16QAM && qualifying_count > 0)
          coarse_set.push_back(ring[i] != RING_MIDDLE);
        else coarse_set.push_back(1'b1);
      end
    endfunction

    // Rotate by both test angles and return the two cost sums
    function void try_stage(int unsigned stage, output longint cost_plus,
                            output longint cost_minus);
      bit coarse = (format == FMT_16QAM) && (stage <= SBPS_COARSE);
      plus.delete();
      minus.delete();
      cost_plus  = 0;
      cost_minus = 0;
      foreach (z[i]) begin
        cpx_t u_plus = sbps_rotate(z[i], stage, 1);
        cpx_t u_minus = sbps_rotate(z[i], stage, -1);
        cpx_t d_plus = sbps_decide(u_plus, format, ring[i]);
        cpx_t d_minus = sbps_decide(u_minus, format, ring[i]);
        plus.push_back(u_plus);
        minus.push_back(u_minus);
        if (!coarse || coarse_set[i]) begin
          cost_plus += abs_value(u_plus.re - d_plus.re) + abs_value(u_plus.im - d_plus.im);
          cost_minus += abs_value(u_minus.re - d_minus.re) + abs_value(u_minus.im - d_minus.im);
        end
      end
    endfunction

    function void take(bit positive);
      z = positive ? plus : minus;
      foreach (z[i]) begin
        if (z[i].re < -SBPS_LIMIT || z[i].re >= SBPS_LIMIT || z[i].im < -SBPS_LIMIT ||
            z[i].im >= SBPS_LIMIT)
          $error("mrd_cr_model: SBPS window value out of %0d bits", SBPS_W);
      end
    endfunction
  endclass

  // Block symbols 32-W/2 .. 32+W/2-1
  function automatic sym_queue_t sbps_window(const ref mrd_sym_t block[$],
                                             input logic [1:0] window);
    sym_queue_t  w;
    int unsigned len = window_len(window);
    for (int unsigned i = 0; i < len; i++) w.push_back(block[BLOCK_LEN/2-len/2+i]);
    return w;
  endfunction

  // SBPS angle of one window. In joint mode the partner window of the other
  // polarization adds its sums and both engines share the result.
  function automatic int sbps_angle(const ref mrd_sym_t window[$], const ref mrd_sym_t partner[$],
                                    input mrd_cr_cfg_t cfg);
    mrd_sbps_engine own = new(window, cfg.format);
    mrd_sbps_engine other = new(partner, cfg.format);
    int angle = 0;
    for (int unsigned m = 1; m <= int'(cfg.stages); m++) begin
      longint own_plus, own_minus, other_plus, other_minus;
      bit positive;
      own.try_stage(m, own_plus, own_minus);
      if (cfg.joint_pol) begin
        other.try_stage(m, other_plus, other_minus);
        own_plus += other_plus;
        own_minus += other_minus;
      end
      positive = (own_plus <= own_minus);
      own.take(positive);
      if (cfg.joint_pol) other.take(positive);
      angle += positive ? (1 << (13 - m)) : -(1 << (13 - m));
    end
    return angle;
  endfunction

  // Spread

  function automatic cpx_t fourth_power(mrd_sym_t s, mrd_format_e format);
    cpx_t z2, u, v;
    longint k;
    if (format == FMT_QPSK) k = longint'(SPREAD_K_QPSK);
    else if (ring_of(s) == RING_INNER) k = longint'(SPREAD_K_INNER);
    else k = longint'(SPREAD_K_OUTER);
    z2.re = longint'(s.re) * s.re - longint'(s.im) * s.im;
    z2.im = 2 * longint'(s.re) * s.im;
    u.re  = clamp(rnd(z2.re * k, SPREAD_K_FRAC), -16384, 16383);
    u.im  = clamp(rnd(z2.im * k, SPREAD_K_FRAC), -16384, 16383);
    v.re  = clamp(rnd(u.re * u.re - u.im * u.im, SPREAD_U_FRAC), -32768, 32767);
    v.im  = clamp(rnd(2 * u.re * u.im, SPREAD_U_FRAC), -32768, 32767);
    return v;
  endfunction

  // Head, tail and middle symbol indices, -1 when there is none
  function automatic void spread_picks(const ref mrd_sym_t block[$], input mrd_cr_cfg_t cfg,
                                       output int head, output int tail, output int middle);
    int unsigned ring_l = 32'(cfg.ring_l);
    if (cfg.format == FMT_QPSK) begin
      head   = 0;
      tail   = BLOCK_LEN - 1;
      middle = BLOCK_LEN / 2;
      return;
    end
    head   = -1;
    tail   = -1;
    middle = -1;
    for (int i = int'(ring_l) - 1; i >= 0; i--) if (qualifying(block[i])) head = i;
    for (int i = BLOCK_LEN - int'(ring_l); i < BLOCK_LEN; i++) if (qualifying(block[i])) tail = i;
    for (int i = BLOCK_LEN / 2 + int'(ring_l) - 1; i >= BLOCK_LEN / 2; i--)
    if (qualifying(block[i])) middle = i;
  endfunction

  // Reciprocal square root for the normalization, built here from its formula
  function automatic longint rsqrt_entry(int j);
    real v = 16777216.0 / $sqrt((real'(j) + real'(RSQRT_BASE) + 0.5) * 16384.0);
    return longint'($floor(v + 0.5));
  endfunction

  function automatic int leading_one(longint v);
    int n = -1;
    for (int i = 0; i < 63; i++) if (v[i]) n = i;
    return n;
  endfunction

  // Cosine of the angle of (sc, ss), scaled to 4096, in [-4095, 4095]. The
  // magnitude of its sine comes back in sine, the leading-one position n of
  // max(|sc|, |ss|) in lead (-1 when zero) and the extra shift of the square
  // in k.
  function automatic longint mean_cosine(longint sc, longint ss, output longint sine,
                                         output int lead, output int k);
    longint a = abs_value(sc);
    longint b = abs_value(ss);
    longint m = (a > b) ? a : b;
    longint a1, b1, e, f, r, q0;
    int n;
    lead = -1;
    k = 0;
    sine = 0;
    if (m == 0) return COS_UNIT - 1;
    n = leading_one(m);
    lead = n;
    if (n >= 11) begin
      a1 = a >> (n - 11);
      b1 = b >> (n - 11);
    end else begin
      a1 = a << (11 - n);
      b1 = b << (11 - n);
    end
    e = a1 * a1 + b1 * b1;
    if (e < (longint'(1) << 22) || e >= (longint'(1) << 25))
      $error("mrd_cr_model: normalized square %0d out of range", e);
    k  = (e >= (longint'(1) << 24)) ? 1 : 0;
    f  = e >> (2 * k);
    r  = rsqrt_entry(int'(f >> RSQRT_SHIFT) - int'(RSQRT_BASE));
    q0 = rnd(a1 * r, 12 + k);
    if (q0 > COS_UNIT - 1) q0 = COS_UNIT - 1;
    sine = rnd(b1 * r, 12 + k);
    if (sine > COS_UNIT - 1) sine = COS_UNIT - 1;
    return (sc >= 0) ? q0 : -q0;
  endfunction

  class mrd_cr_spread_state;
    longint sum_c;
    longint sum_s;
    int unsigned count;
    cpx_t samples[$];
    int votes[$];
    int unsigned prev_avg_log2;

    // Last outputs: the tracking spread and the normalization, lead -2 when
    // the average was not full
    int track;
    int vote_sum;
    bit head_vote;
    bit tail_vote;
    int lead;
    int scale_k;
    longint cosine;
    longint sine;
    bit from_sine;

    function new();
      reset();
    endfunction

    function void reset();
      restart();
      prev_avg_log2 = 0;
    endfunction

    function void restart();
      sum_c  = 0;
      sum_s  = 0;
      count  = 0;
      track   = 0;
      vote_sum = 0;
      lead    = -2;
      scale_k = 0;
      cosine  = 0;
      sine    = 0;
      from_sine = 0;
      samples.delete();
      votes.delete();
    endfunction

    function void push_vote(int vote);
      if (votes.size() == MODEL_VOTE_LEN) vote_sum -= votes.pop_front();
      votes.push_back(vote);
      vote_sum += vote;
    endfunction

    // One block in symbol order; returns the block's spread and leaves its
    // tracking spread in track
    function int block(const ref mrd_sym_t symbols[$], input bit valid, input bit freq_new,
                       input mrd_cr_cfg_t cfg);
      int unsigned a = 32'(cfg.avg_log2);
      int head, tail, middle;
      int magnitude;
      logic [ACOS_ADDR_W-1:0] index;

      // Clear
      if (freq_new || a != prev_avg_log2) restart();
      prev_avg_log2 = a;
      head_vote = 1'b0;
      tail_vote = 1'b0;

      if (valid) begin
        spread_picks(symbols, cfg, head, tail, middle);

        // Sum
        if (head >= 0 && tail >= 0) begin
          cpx_t vh = fourth_power(symbols[head], cfg.format);
          cpx_t vt = fourth_power(symbols[tail], cfg.format);
          cpx_t sample;
          sample.re = clamp(rnd(vh.re * vt.re + vh.im * vt.im, SPREAD_U_FRAC), -COS_UNIT, COS_UNIT);
          sample.im = clamp(rnd(vh.im * vt.re - vh.re * vt.im, SPREAD_U_FRAC), -COS_UNIT, COS_UNIT);
          sum_c += sample.re;
          sum_s += sample.im;
          if (count == (1 << a)) begin
            sum_c -= samples[0].re;
            sum_s -= samples[0].im;
          end else begin
            count++;
          end
          samples.push_back(sample);
          if (samples.size() > (1 << a)) void'(samples.pop_front());
          if (sum_c < -(longint'(1) << 22) || sum_c >= (longint'(1) << 22) ||
              sum_s < -(longint'(1) << 22) || sum_s >= (longint'(1) << 22))
            $error("mrd_cr_model: spread sum out of 23 bits");
        end

        // Vote, head sample first
        if (middle >= 0) begin
          cpx_t vm = fourth_power(symbols[middle], cfg.format);
          if (head >= 0) begin
            cpx_t vh = fourth_power(symbols[head], cfg.format);
            push_vote((vm.im * vh.re - vm.re * vh.im >= 0) ? 1 : -1);
            head_vote = 1'b1;
          end
          if (tail >= 0) begin
            cpx_t vt = fourth_power(symbols[tail], cfg.format);
            push_vote((vt.im * vm.re - vt.re * vm.im >= 0) ? 1 : -1);
            tail_vote = 1'b1;
          end
        end
      end

      // Output
      lead = -2;
      track = 0;
      from_sine = 0;
      if (count < (1 << a)) return 0;
      cosine = mean_cosine(sum_c, sum_s, sine, lead, scale_k);
      from_sine = (cosine >= SINE_FROM_COSINE);
      if (from_sine) begin
        magnitude = int'(rnd(sine * SINE_GAIN, 12));
      end else begin
        index = ACOS_ADDR_W'((cosine + COS_UNIT) >> 3);
        magnitude = int'(ACOS_TABLE[index]);
      end

      // Empty vote: no tracking spread, positive spread
      if (votes.size() != 0) track = (vote_sum >= 0) ? magnitude : -magnitude;
      if (magnitude < int'(cfg.deadzone)) return 0;
      return (vote_sum >= 0) ? magnitude : -magnitude;
    endfunction
  endclass

  // Unwrap

  // Low 14 bits read as a signed number
  function automatic int wrap_advance(longint v);
    return int'(((v + 8192) & 16383) - 8192);
  endfunction

  class mrd_cr_unwrap_state;
    // History angle, previous tracking spread and quadrant count
    int history;
    int track_prev;
    int quad;

    // Advance, its batch, and the angle of the last block with an estimate
    int advance;
    longint batch_sum;
    int batch_count;
    int batch_log2;
    int phi_last;
    bit pair;

    // Batches closed at the largest size, kept through resets, for coverage
    int closes_full = 0;

    // Last block: its step, D2 or the prediction a, the advance and batch
    // exponent it took, and the angle and spread its sections are turned by
    int step;
    longint compare;
    int advance_used;
    int batch_log2_used;
    int phi;
    int theta;

    function new();
      reset();
    endfunction

    function void reset();
      restart();
      advance     = 0;
      batch_sum   = 0;
      batch_count = 0;
      batch_log2  = 0;
      phi_last    = 0;
      pair        = 0;
    endfunction

    // A restart keeps the advance and its batch, because the carrier runs on
    // through it
    function void restart();
      history    = 0;
      track_prev = 0;
      quad       = 0;
      step       = 0;
      compare    = 0;
      phi        = 0;
      theta      = 0;
    endfunction

    // New frequency: carry the advance across by the NCO step. A near flag
    // keeps the open batch, because the advance and the carrier move by the
    // same step and the innovations before and after it measure one error.
    function void advance_flag(int freq_step, bit freq_far);
      advance = wrap_advance(longint'(advance) - longint'(freq_step));
      pair = 0;
      if (freq_far) begin
        batch_sum   = 0;
        batch_count = 0;
        batch_log2  = 0;
      end
    endfunction

    // Batch of innovations after the block's comparison or prediction
    function void advance_pair(bit est_valid, int phi_new);
      if (!est_valid) begin
        pair = 0;
        return;
      end
      if (pair) begin
        batch_sum += longint'(wrap_advance(
            longint'(phi_new) - longint'(phi_last) - longint'(advance)
        ));
        batch_count++;
        if (batch_count == (1 << batch_log2)) begin
          advance = wrap_advance(longint'(advance) +
                                 ((batch_sum + ((longint'(1) << batch_log2) >> 1)) >>> batch_log2));
          batch_sum = 0;
          batch_count = 0;
          if (batch_log2 == int'(ADV_LOG2_MAX)) closes_full++;
          if (batch_log2 < int'(ADV_LOG2_MAX)) batch_log2++;
        end
      end
      phi_last = phi_new;
      pair = 1;
      if (batch_sum < -(longint'(1) << 21) || batch_sum >= (longint'(1) << 21))
        $error("mrd_cr_model: batch sum %0d out of 22 bits", batch_sum);
    endfunction

    // One block in symbol order; returns its quadrant step
    function int update(bit est_valid, bit freq_new, int freq_step, bit freq_far, int phi_new,
                        int theta_new, int track_new);
      // The flagged block takes half the step, because the step into it runs
      // half at the old frequency
      advance_used = advance;
      if (freq_new) begin
        advance_used = wrap_advance(longint'(advance) - ((longint'(freq_step) + 1) >>> 1));
        advance_flag(freq_step, freq_far);
      end
      batch_log2_used = batch_log2;

      step = 0;
      if (est_valid) begin
        compare = 2 * (longint'(history) - longint'(phi_new));
        if (track_new != 0) compare += longint'(track_prev) + longint'(track_new);
        else if (batch_log2 >= 2) compare += 2 * longint'(advance_used);
        if (compare < -(longint'(1) << 16) || compare >= (longint'(1) << 16))
          $error("mrd_cr_model: D2 %0d out of 17 bits", compare);
        if (compare > QUARTER) step = 1;
        else if (compare < -QUARTER) step = -1;
        if (track_new != 0) history = phi_new + int'((compare - 2 * QUARTER * step + 2) >>> 2);
        else history = phi_new;
        phi = phi_new;
      end else begin
        compare = longint'(history) + longint'(advance_used);
        if (compare >= longint'(ANGLE_EIGHTH)) step = 1;
        else if (compare < -longint'(ANGLE_EIGHTH)) step = -1;
        history = int'(compare - QUARTER * step);
        phi = history;
      end
      if (history < -32768 || history > 32767)
        $error("mrd_cr_model: history %0d out of 16 bits", history);
      quad = (quad + step) & 3;
      track_prev = track_new;
      theta = theta_new;

      advance_pair(est_valid, phi_new);
      return step;
    endfunction

    // Compensate block symbol j with the angle, spread and count of its block
    function mrd_cr_sym_t compensate(mrd_sym_t r, int unsigned j, int unsigned sections);
      longint n = longint'(1) << sections;
      longint q = longint'(j) >> (BLOCK_LOG2 - sections);
      longint off, alpha, yr, yi, c, s;
      logic [TRIG_ADDR_W-1:0] idx;
      mrd_cr_sym_t y;
      off = (longint'(theta) * (2 * q + 1 - n) + n) >>> (sections + 1);
      alpha = (longint'(phi) + off) & 64'hffff;
      idx = TRIG_ADDR_W'((alpha + 32) >> 6);
      c = longint'(COS_TABLE[idx]);
      s = longint'(SIN_TABLE[idx]);
      yr = rnd(longint'(r.re) * c + longint'(r.im) * s, TRIG_FRAC);
      yi = rnd(longint'(r.im) * c - longint'(r.re) * s, TRIG_FRAC);
      case (quad)
        1: begin
          y.re = CR_W'(yi);
          y.im = CR_W'(-yr);
        end
        2: begin
          y.re = CR_W'(-yr);
          y.im = CR_W'(-yi);
        end
        3: begin
          y.re = CR_W'(-yi);
          y.im = CR_W'(yr);
        end
        default: begin
          y.re = CR_W'(yr);
          y.im = CR_W'(yi);
        end
      endcase
      if (yr < -CR_LIMIT || yr >= CR_LIMIT || yi < -CR_LIMIT || yi >= CR_LIMIT)
        $error("mrd_cr_model: compensated symbol out of %0d bits", CR_W);
      return y;
    endfunction
  endclass

  // Results

  class mrd_cr_block_result;
    int block;
    int position;
    int last_word;
    bit est_valid;
    bit freq_new;
    int freq_step;
    bit freq_far;
    int phi[2];
    int theta[2];
    int track[2];
    int step[2];
    int quad[2];
    int history[2];
    int advance[2];
    int batch_log2[2];
    longint compare[2];
    int angle[2];
    int votes[2];
    int vote_sum[2];
    bit head_vote[2];
    bit tail_vote[2];
    int lead[2];
    int scale_k[2];
    longint cosine[2];
    longint sine[2];
    bit from_sine[2];
    longint sum_c[2];
    longint sum_s[2];
    mrd_cr_cfg_t cfg;
  endclass

  class mrd_cr_word_result;
    int word;
    mrd_side_t side;
    mrd_cr_sym_t x[$];
    mrd_cr_sym_t y[$];
  endclass

  // Carrier recovery from its input words to compensated words
  class mrd_cr_model;
    int unsigned parallel;
    int unsigned blocks;
    int unsigned words;
    mrd_cr_spread_state spread[2];
    mrd_cr_unwrap_state unwrap[2];
    int word_count;

    // Queued estimates replace SBPS and spread while force_estimates is set
    bit force_estimates;
    mrd_cr_block_result forced[$];

    // Words of the block in progress
    mrd_sym_t pending_x[$];
    mrd_sym_t pending_y[$];
    mrd_side_t pending_side[$];
    bit pending_valid;
    bit pending_freq_new;
    int pending_freq_step;
    bit pending_freq_far;
    mrd_cr_cfg_t pending_cfg;

    function new(int unsigned symbols_per_word);
      parallel = symbols_per_word;
      blocks = blocks_per_word(parallel);
      words = words_per_block(parallel);
      for (int p = 0; p < 2; p++) begin
        spread[p] = new();
        unwrap[p] = new();
      end
      force_estimates = 0;
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < 2; p++) begin
        spread[p].reset();
        unwrap[p].reset();
      end
      word_count = 0;
      forced.delete();
      pending_x.delete();
      pending_y.delete();
      pending_side.delete();
    endfunction

    function void restart_spread();
      for (int p = 0; p < 2; p++) spread[p].restart();
    endfunction

    function void restart_unwrap();
      for (int p = 0; p < 2; p++) unwrap[p].restart();
    endfunction

    // SBPS and spread of one complete block
    function mrd_cr_block_result estimate(const ref mrd_sym_t x[$], const ref mrd_sym_t y[$],
                                          input bit valid, input bit freq_new,
                                          input mrd_cr_cfg_t cfg);
      mrd_cr_block_result r = new();
      sym_queue_t window_x = sbps_window(x, cfg.window);
      sym_queue_t window_y = sbps_window(y, cfg.window);
      r.est_valid = valid;
      r.cfg = cfg;
      r.phi[0] = sbps_angle(window_x, window_y, cfg);
      r.phi[1] = cfg.joint_pol ? r.phi[0] : sbps_angle(window_y, window_x, cfg);
      r.theta[0] = spread[0].block(x, valid, freq_new, cfg);
      r.theta[1] = spread[1].block(y, valid, freq_new, cfg);
      for (int p = 0; p < 2; p++) begin
        r.track[p] = spread[p].track;
        r.votes[p] = spread[p].votes.size();
        r.vote_sum[p] = spread[p].vote_sum;
        r.head_vote[p] = spread[p].head_vote;
        r.tail_vote[p] = spread[p].tail_vote;
        r.lead[p] = spread[p].lead;
        r.scale_k[p] = spread[p].scale_k;
        r.cosine[p] = spread[p].cosine;
        r.sine[p] = spread[p].sine;
        r.from_sine[p] = spread[p].from_sine;
        r.sum_c[p] = spread[p].sum_c;
        r.sum_s[p] = spread[p].sum_s;
      end
      return r;
    endfunction

    // Unwrap one block and compensate its symbols
    function void compensate(mrd_cr_block_result r, const ref mrd_sym_t x[$],
                             const ref mrd_sym_t y[$], ref mrd_cr_sym_t out_x[$],
                             ref mrd_cr_sym_t out_y[$]);
      for (int p = 0; p < 2; p++) begin
        r.step[p] = unwrap[p].update(r.est_valid, r.freq_new, r.freq_step, r.freq_far, r.phi[p],
                                     r.theta[p], r.track[p]);
        r.quad[p] = unwrap[p].quad;
        r.history[p] = unwrap[p].history;
        r.advance[p] = unwrap[p].advance_used;
        r.batch_log2[p] = unwrap[p].batch_log2_used;
        r.compare[p] = unwrap[p].compare;
        r.angle[p] = unwrap[p].phi;
      end
      out_x.delete();
      out_y.delete();
      for (int j = 0; j < BLOCK_LEN; j++) begin
        out_x.push_back(unwrap[0].compensate(x[j], j, int'(r.cfg.sections)));
        out_y.push_back(unwrap[1].compensate(y[j], j, int'(r.cfg.sections)));
      end
    endfunction

    // One input word. Returns the blocks this word completes and the
    // compensated words of those blocks, oldest first.
    function void push_word(const ref mrd_sym_t x[$], const ref mrd_sym_t y[$],
                            input mrd_side_t side, input mrd_cr_cfg_t cfg[$],
                            ref mrd_cr_block_result block_results[$],
                            ref mrd_cr_word_result word_results[$]);
      int unsigned phase = word_count % words;
      int word_len = int'(parallel);
      block_results.delete();
      word_results.delete();

      if (phase == 0) begin
        pending_x.delete();
        pending_y.delete();
        pending_side.delete();
        pending_valid = 1'b1;
        pending_freq_new = side.freq_new[0];
        pending_freq_step = int'(side.freq_step);
        pending_freq_far = side.freq_far;
        pending_cfg = cfg[0];
      end
      foreach (x[i]) begin
        pending_x.push_back(x[i]);
        pending_y.push_back(y[i]);
      end
      pending_side.push_back(side);
      pending_valid &= side.valid;

      if (phase == words - 1) begin
        mrd_cr_sym_t all_x[$];
        mrd_cr_sym_t all_y[$];
        for (int b = 0; b < int'(blocks); b++) begin
          mrd_sym_t block_x[$];
          mrd_sym_t block_y[$];
          mrd_cr_sym_t out_x[$];
          mrd_cr_sym_t out_y[$];
          mrd_cr_block_result r;
          bit freq_new = (b == 0) ? pending_freq_new : side.freq_new[b];
          int freq_step = (b == 0) ? pending_freq_step : int'(side.freq_step);
          bit freq_far = (b == 0) ? pending_freq_far : side.freq_far;
          mrd_cr_cfg_t block_cfg = (b == 0) ? pending_cfg : cfg[b];
          for (int j = 0; j < BLOCK_LEN; j++) begin
            block_x.push_back(pending_x[b*BLOCK_LEN+j]);
            block_y.push_back(pending_y[b*BLOCK_LEN+j]);
          end
          if (force_estimates) begin
            if (forced.size() == 0) $fatal(1, "mrd_cr_model: no forced estimate queued");
            r = forced.pop_front();
            r.cfg = block_cfg;
          end else begin
            r = estimate(block_x, block_y, pending_valid, freq_new, block_cfg);
          end
          r.freq_new = freq_new;
          r.freq_step = freq_step;
          r.freq_far = freq_far;
          r.block = (word_count * int'(parallel)) / BLOCK_LEN + b;
          r.position = b;
          r.last_word = word_count;
          compensate(r, block_x, block_y, out_x, out_y);
          block_results.push_back(r);
          foreach (out_x[j]) begin
            all_x.push_back(out_x[j]);
            all_y.push_back(out_y[j]);
          end
        end
        for (int w = 0; w < int'(words); w++) begin
          int base = w * word_len;
          mrd_cr_word_result wr = new();
          wr.word = word_count - int'(words) + 1 + w;
          wr.side = pending_side[w];
          for (int k = 0; k < word_len; k++) begin
            wr.x.push_back(all_x[base+k]);
            wr.y.push_back(all_y[base+k]);
          end
          word_results.push_back(wr);
        end
      end
      word_count++;
    endfunction
  endclass

  // Test symbols

  localparam real PI = 3.14159265358979323846;

  // Angle units per radian
  localparam real ANGLE_PER_RAD = 65536.0 / (2.0 * PI);

  class mrd_cr_channel;
    bit  have_spare;
    real spare;

    function new();
      have_spare = 0;
    endfunction

    function real uniform();
      return (real'($urandom) + 0.5) / 4294967296.0;
    endfunction

    // Box-Muller, one pair per two calls
    function real gaussian();
      real radius, angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction

    function cpx_t point(mrd_format_e format);
      cpx_t s;
      if (format == FMT_QPSK) begin
        s.re = ($urandom_range(1) != 0) ? LEVEL_QPSK : -LEVEL_QPSK;
        s.im = ($urandom_range(1) != 0) ? LEVEL_QPSK : -LEVEL_QPSK;
      end else begin
        s.re = (2 * longint'($urandom_range(3)) - 3) * LEVEL_INNER;
        s.im = (2 * longint'($urandom_range(3)) - 3) * LEVEL_INNER;
      end
      return s;
    endfunction

    // Rotate by the phase in radians, add noise, round and saturate
    function mrd_sym_t receive(cpx_t s, real phase, real sigma);
      mrd_sym_t r;
      real re = s.re * $cos(phase) - s.im * $sin(phase);
      real im = s.re * $sin(phase) + s.im * $cos(phase);
      if (sigma > 0.0) begin
        re += sigma * gaussian();
        im += sigma * gaussian();
      end
      r.re = SYM_W'(clamp(longint'($floor(re + 0.5)), -SYM_LIMIT, SYM_LIMIT - 1));
      r.im = SYM_W'(clamp(longint'($floor(im + 0.5)), -SYM_LIMIT, SYM_LIMIT - 1));
      return r;
    endfunction
  endclass

endpackage
