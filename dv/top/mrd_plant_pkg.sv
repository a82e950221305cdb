// Line and channel models for the top-level testbench
// verilator lint_off DECLFILENAME
// Tags are read one field at a time.
// verilator lint_off UNUSEDSIGNAL
package mrd_plant_pkg;
  import mrd_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SYMBOL_PERIOD = 1.0 / 53.125e9;
  localparam real SQRT5 = 2.23606797749979;
  localparam real ADC_SCALE = real'(QAM_S) / 4.0;
  localparam int unsigned ISI_DELAY = 1;
  localparam int unsigned SKEW_MAX = 16;
  localparam int unsigned PI_CODES = 256;
  localparam int unsigned LINE_RING = 64;
  localparam int unsigned PULSE_HALF = 8;
  localparam int unsigned PULSE_STEPS = 1024;
  localparam real ROLL_OFF = 0.2;
  localparam int unsigned NOISE_KEEP = 4096;

  // What the line carried at one symbol position of one polarization
  typedef struct packed {
    logic        sent;
    logic [19:0] frame;
    logic [11:0] pos;
    logic        format;
    logic [3:0]  nibble;
  } mrd_tx_tag_t;

  typedef enum int {
    JONES_IDENTITY,
    JONES_ROTATE,
    JONES_REFLECT,
    JONES_SWAP
  } mrd_jones_e;

  function automatic bit is_pilot_pos(logic [11:0] pos);
    return pos[BLOCK_LOG2-1:0] == '0;
  endfunction

  // Axis level of a decision or transmitted nibble, in units of S
  function automatic int nibble_level(bit sign, bit inner, bit qam16);
    if (!qam16) return sign ? -1 : 1;
    return (sign ? -1 : 1) * (inner ? 1 : 3);
  endfunction

  function automatic void nibble_point(logic [3:0] nibble, bit qam16, output int re, output int im);
    if (qam16) begin
      re = nibble_level(nibble[3], nibble[2], 1'b1);
      im = nibble_level(nibble[1], nibble[0], 1'b1);
    end else begin
      re = nibble_level(nibble[1], 1'b0, 1'b0);
      im = nibble_level(nibble[0], 1'b0, 1'b0);
    end
  endfunction

  // Quarter turns r with decision = sent * j^r, or -1
  function automatic int nibble_rotation(logic [3:0] sent, logic [3:0] decided, bit qam16);
    int sr, si, dr, di, rr, ri;
    nibble_point(sent, qam16, sr, si);
    nibble_point(decided, qam16, dr, di);
    if (!qam16 && decided[3:2] != 2'b00) return -1;
    rr = sr;
    ri = si;
    for (int r = 0; r < 4; r++) begin
      int turned;
      if (rr == dr && ri == di) return r;
      turned = -ri;
      ri = rr;
      rr = turned;
    end
    return -1;
  endfunction

  // Fibonacci LFSR, one bit per call
  class mrd_prbs;
    local int unsigned order;
    local int unsigned tap;
    local longint unsigned state;

    function new(int unsigned prbs_order, int unsigned prbs_tap, longint unsigned seed);
      order = prbs_order;
      tap   = prbs_tap;
      state = seed & ((64'd1 << order) - 1);
      if (state == 0) state = 1;
    endfunction

    function bit next_bit();
      bit b;
      b = state[order-1] ^ state[tap-1];
      state = ((state << 1) | longint'(b)) & ((64'd1 << order) - 1);
      return b;
    endfunction
  endclass

  // xorshift64* with Box-Muller normals
  class mrd_rng;
    local longint unsigned state;
    local bit have_spare;
    local real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      have_spare = 1'b0;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Uniform on (0, 1]
    function real uniform();
      return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
    endfunction

    function real normal();
      real radius, angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // Framed transmitter of one polarization
  class mrd_tx;
    local bit pol_y;
    local mrd_prbs prbs;
    mrd_format_e format;
    int unsigned pos;
    int unsigned frame;
    int announce_frame;
    mrd_format_e announce_format;
    int switch_frame;
    int unsigned switch_pos;
    mrd_format_e switch_format;

    function new(bit is_y, longint unsigned seed, int unsigned start_pos,
                 mrd_format_e start_format);
      pol_y = is_y;
      if (pol_y) prbs = new(31, 28, seed);
      else prbs = new(23, 18, seed);
      format = start_format;
      pos = start_pos % FRAME_LEN;
      frame = 0;
      announce_frame = -1;
      announce_format = start_format;
      switch_frame = -1;
      switch_pos = 0;
      switch_format = start_format;
    endfunction

    // Announce in the next frame that has not started, switch three frames later
    function int unsigned request_format(mrd_format_e next_format);
      announce_frame  = (pos == 0) ? int'(frame) : int'(frame) + 1;
      announce_format = next_format;
      return announce_frame;
    endfunction

    // Switch at any symbol without an announce word, as a receiver with
    // CTRL.FORCE_FORMAT or a reset to the default format expects
    function void switch_silently(int unsigned at_frame, int unsigned at_pos,
                                  mrd_format_e next_format);
      switch_frame  = int'(at_frame);
      switch_pos    = at_pos;
      switch_format = next_format;
    endfunction

    function int unsigned pilot_quadrant(int unsigned index);
      logic [2*WORD_LEN-1:0] word;
      if (index >= WORD_LEN) return 0;
      if (int'(frame) == announce_frame) word = pol_y ? ANNOUNCE_WORD_Y : ANNOUNCE_WORD_X;
      else word = pol_y ? START_WORD_Y : START_WORD_X;
      return int'(word[2*index+:2]);
    endfunction

    function void next(output real re, output real im, output mrd_tx_tag_t tag);
      int unsigned quadrant;
      real level;
      bit b[4];
      if (pos == 0 && announce_frame >= 0 && int'(frame) == announce_frame + int'(ANNOUNCE_LEAD))
      begin
        format = announce_format;
        announce_frame = -1;
      end
      if (int'(frame) == switch_frame && pos == switch_pos) begin
        format = switch_format;
        switch_frame = -1;
      end

      tag = '0;
      tag.sent = 1'b1;
      tag.frame = frame[19:0];
      tag.pos = pos[11:0];
      tag.format = format;

      if (pos % BLOCK_LEN == 0) begin
        quadrant = pilot_quadrant(pos / BLOCK_LEN);
        level = (format == FMT_16QAM) ? 3.0 : SQRT5;
        re = (quadrant == 0 || quadrant == 3) ? level : -level;
        im = (quadrant < 2) ? level : -level;
      end else if (format == FMT_16QAM) begin
        foreach (b[i]) b[i] = prbs.next_bit();
        tag.nibble = {b[0], b[1], b[2], b[3]};
        re = real'(nibble_level(b[0], b[1], 1'b1));
        im = real'(nibble_level(b[2], b[3], 1'b1));
      end else begin
        b[0] = prbs.next_bit();
        b[1] = prbs.next_bit();
        tag.nibble = {2'b00, b[0], b[1]};
        re = b[0] ? -SQRT5 : SQRT5;
        im = b[1] ? -SQRT5 : SQRT5;
      end

      pos++;
      if (pos == FRAME_LEN) begin
        pos = 0;
        frame++;
      end
    endfunction
  endclass

  // Two transmitters, the fibre and the receiver front end up to the ADC
  class mrd_plant;
    mrd_tx tx[2];
    mrd_rng rng;
    int unsigned start_pos[2];

    // Channel settings
    real dfts;
    real drift;
    real linewidth;
    real snr_db;
    mrd_jones_e jones;
    real jones_angle;
    real jones_rate;
    real isi;
    real skew;
    int unsigned pol_delay[2];

    // Receiver impairments at the ADC: Q sampled q_delay symbols after I, Q
    // lane q_gain (Q cos q_phase + I sin q_phase), and dc ADC LSBs added to
    // the lanes XI, XQ, YI and YQ
    real q_delay;
    real q_gain[2];
    real q_phase[2];
    real dc[4];
    real launch_gain[2];

    // Y launch ahead of X by y_phase rad. With y_copy_lag at 0 or more the Y
    // launch carries the X symbols of y_copy_lag symbols before, and tag_lead
    // reports the tag of a later line symbol, to follow a shift of the tap rows.
    real y_phase;
    int y_copy_lag;
    int tag_lead[2];

    // Transmitter clock above the receiver's in ppm, and the sampling
    // instant of ADC symbol 0 in transmitter symbols
    real clock_ppm;
    real sample_phase;

    // Channel state, index counts line symbols
    longint index;
    real phase;
    longint jump_at[$];
    int jump_quarters[$];

    // Jumps as applied, with the transmitted symbol of each polarization that
    // took the first turned phase, and the jumps that came too late to apply
    longint jump_done_at[$];
    int jump_done_quarters[$];
    mrd_tx_tag_t jump_done_tag[2][$];
    int unsigned jumps_missed;
    local real delay_re[2][$];
    local real delay_im[2][$];
    local mrd_tx_tag_t delay_tag[2][$];
    local real isi_re[2][3];
    local real isi_im[2][3];
    local mrd_tx_tag_t isi_tag[2][2];
    local real skew_q[2][SKEW_MAX];
    local real copy_re[$];
    local real copy_im[$];

    // Line symbols waiting for the interpolator
    local real line_re[2][LINE_RING];
    local real line_im[2][LINE_RING];
    local mrd_tx_tag_t line_tag[2][LINE_RING];
    local real noise_q[$];

    // Sampling state
    longint adc_count;
    longint code_turns;
    real sample_time;
    local int last_code;
    local real pulse[PULSE_STEPS][2*PULSE_HALF];

    function new(longint unsigned seed, int unsigned start_x, int unsigned start_y,
                 mrd_format_e format);
      start_pos[0] = start_x % FRAME_LEN;
      start_pos[1] = start_y % FRAME_LEN;
      tx[0] = new(1'b0, seed * 7 + 1, start_pos[0], format);
      tx[1] = new(1'b1, seed * 13 + 5, start_pos[1], format);
      rng = new(seed);
      dfts = 0.0;
      drift = 0.0;
      linewidth = 0.0;
      snr_db = 200.0;
      jones = JONES_IDENTITY;
      jones_angle = 0.0;
      jones_rate = 0.0;
      isi = 0.0;
      skew = 0.0;
      pol_delay = '{0, 0};
      q_delay = 0.0;
      q_gain = '{1.0, 1.0};
      q_phase = '{0.0, 0.0};
      dc = '{0.0, 0.0, 0.0, 0.0};
      launch_gain = '{1.0, 1.0};
      y_phase = 0.0;
      y_copy_lag = -1;
      tag_lead = '{0, 0};
      clock_ppm = 0.0;
      sample_phase = 0.0;
      index = 0;
      jumps_missed = 0;
      phase = 2.0 * PI * rng.uniform();
      foreach (isi_re[p, i]) begin
        isi_re[p][i] = 0.0;
        isi_im[p][i] = 0.0;
      end
      foreach (isi_tag[p, i]) isi_tag[p][i] = '0;
      foreach (skew_q[p, i]) skew_q[p][i] = 0.0;
      foreach (line_re[p, i]) begin
        line_re[p][i]  = 0.0;
        line_im[p][i]  = 0.0;
        line_tag[p][i] = '0;
      end
      adc_count   = 0;
      code_turns  = 0;
      sample_time = 0.0;
      last_code   = 0;
      foreach (pulse[s, j])
        pulse[s][j] = pulse_at(real'(s) / real'(PULSE_STEPS) - real'(j) + real'(PULSE_HALF - 1));
    endfunction

    // Raised cosine under a cosine-squared window, zero at every nonzero integer
    static function real pulse_at(real t);
      real x, shape, window;
      x = (t < 0.0) ? -t : t;
      if (x >= real'(PULSE_HALF)) return 0.0;
      if (x < 1.0e-9) return 1.0;
      shape = $sin(PI * x) / (PI * x);
      if (2.0 * ROLL_OFF * x - 1.0 < 1.0e-9 && 1.0 - 2.0 * ROLL_OFF * x < 1.0e-9)
        shape = shape * PI / 4.0;
      else shape = shape * $cos(PI * ROLL_OFF * x) / (1.0 - 4.0 * ROLL_OFF * ROLL_OFF * x * x);
      window = $cos(PI * x / (2.0 * real'(PULSE_HALF)));
      return shape * window * window;
    endfunction

    // ADC symbol index that carries position pos of a frame of one polarization,
    // counted in line symbols (the same at zero clock offset and code)
    function longint adc_index(bit pol, longint frame, int unsigned pos);
      return frame * longint'(FRAME_LEN) + longint'(pos) - longint'(start_pos[pol]) +
          longint'(pol_delay[pol]) + longint'(ISI_DELAY);
    endfunction

    // Both transmitters change format from the line symbol that lands on an ADC index
    function void switch_format_at(longint adc, mrd_format_e next_format);
      for (int p = 0; p < 2; p++) begin
        longint line;
        line = adc + longint'(start_pos[p]) - longint'(pol_delay[p]) - longint'(ISI_DELAY);
        tx[p].switch_silently(int'(line / longint'(FRAME_LEN)), int'(line % longint'(FRAME_LEN)),
                              next_format);
      end
    endfunction

    // First frame of a polarization that starts at or after an ADC index
    function longint frame_after(bit pol, longint adc);
      longint frame;
      frame = (adc - adc_index(pol, 0, 0) + longint'(FRAME_LEN) - 1) / longint'(FRAME_LEN);
      return (frame < 0) ? 0 : frame;
    endfunction

    // Kept in order, so that a jump added behind a later one still applies
    function void add_jump(longint at, int quarters);
      int slot;
      slot = jump_at.size();
      while (slot > 0 && jump_at[slot-1] > at) slot--;
      jump_at.insert(slot, at);
      jump_quarters.insert(slot, quarters);
    endfunction

    local function real noise_sigma();
      return (snr_db >= 150.0) ? 0.0 : $sqrt(10.0 / (2.0 * (10.0 ** (snr_db / 10.0))));
    endfunction

    local function logic signed [7:0] adc_sample(real value);
      real scaled;
      int  code;
      scaled = value * ADC_SCALE;
      code   = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
      if (code > 127) code = 127;
      if (code < -128) code = -128;
      return code[7:0];
    endfunction

    // One line symbol of both polarizations on the transmitter clock
    local function void next_line();
      real sr[2], si[2], jr[2], ji[2], c, s, rot_c, rot_s, pn_sigma, out_re[2], out_im[2], re;
      mrd_tx_tag_t tag[2];
      int unsigned skew_int, slot;
      real skew_frac;

      // Transmitters, Y copy and phase, polarization delay
      for (int p = 0; p < 2; p++) tx[p].next(sr[p], si[p], tag[p]);
      copy_re.push_back(sr[0]);
      copy_im.push_back(si[0]);
      while (copy_re.size() > 8) begin
        void'(copy_re.pop_front());
        void'(copy_im.pop_front());
      end
      if (y_copy_lag >= 0 && y_copy_lag < copy_re.size()) begin
        sr[1] = copy_re[copy_re.size()-1-y_copy_lag];
        si[1] = copy_im[copy_im.size()-1-y_copy_lag];
      end
      if (y_phase != 0.0) begin
        re = sr[1];
        sr[1] = re * $cos(y_phase) - si[1] * $sin(y_phase);
        si[1] = re * $sin(y_phase) + si[1] * $cos(y_phase);
      end
      for (int p = 0; p < 2; p++) begin
        if (launch_gain[p] != 1.0) begin
          sr[p] *= launch_gain[p];
          si[p] *= launch_gain[p];
        end
        delay_re[p].push_back(sr[p]);
        delay_im[p].push_back(si[p]);
        delay_tag[p].push_back(tag[p]);
        if (delay_re[p].size() > pol_delay[p]) begin
          sr[p]  = delay_re[p].pop_front();
          si[p]  = delay_im[p].pop_front();
          tag[p] = delay_tag[p].pop_front();
        end else begin
          sr[p]  = 0.0;
          si[p]  = 0.0;
          tag[p] = '0;
        end
      end

      // Jones matrix
      c = $cos(jones_angle);
      s = $sin(jones_angle);
      case (jones)
        JONES_ROTATE: begin
          jr[0] = c * sr[0] - s * sr[1];
          ji[0] = c * si[0] - s * si[1];
          jr[1] = s * sr[0] + c * sr[1];
          ji[1] = s * si[0] + c * si[1];
        end
        JONES_REFLECT: begin
          jr[0] = c * sr[0] + s * sr[1];
          ji[0] = c * si[0] + s * si[1];
          jr[1] = s * sr[0] - c * sr[1];
          ji[1] = s * si[0] - c * si[1];
        end
        JONES_SWAP: begin
          jr[0] = sr[1];
          ji[0] = si[1];
          jr[1] = sr[0];
          ji[1] = si[0];
        end
        default: begin
          jr = sr;
          ji = si;
        end
      endcase
      jones_angle += jones_rate;

      // Symmetric ISI, centred one symbol late
      for (int p = 0; p < 2; p++) begin
        isi_re[p][2] = isi_re[p][1];
        isi_im[p][2] = isi_im[p][1];
        isi_re[p][1] = isi_re[p][0];
        isi_im[p][1] = isi_im[p][0];
        isi_re[p][0] = jr[p];
        isi_im[p][0] = ji[p];
        isi_tag[p][1] = isi_tag[p][0];
        isi_tag[p][0] = tag[p];
        out_re[p] = isi_re[p][1] + isi * (isi_re[p][0] + isi_re[p][2]);
        out_im[p] = isi_im[p][1] + isi * (isi_im[p][0] + isi_im[p][2]);
      end

      // Laser phase: offset, drift, Wiener noise and forced jumps
      while (jump_at.size() > 0 && jump_at[0] <= index) begin
        if (jump_at[0] == index) begin
          phase += real'(jump_quarters[0]) * PI / 2.0;
          jump_done_at.push_back(index);
          jump_done_quarters.push_back(jump_quarters[0]);
          for (int p = 0; p < 2; p++) jump_done_tag[p].push_back(isi_tag[p][1]);
        end else jumps_missed++;
        void'(jump_at.pop_front());
        void'(jump_quarters.pop_front());
      end
      rot_c = $cos(phase);
      rot_s = $sin(phase);
      for (int p = 0; p < 2; p++) begin
        sr[p] = out_re[p] * rot_c - out_im[p] * rot_s;
        si[p] = out_re[p] * rot_s + out_im[p] * rot_c;
      end
      pn_sigma = $sqrt(2.0 * PI * linewidth * SYMBOL_PERIOD);
      phase += 2.0 * PI * dfts + pn_sigma * rng.normal();
      dfts += drift;
      if (phase > PI) phase -= 2.0 * PI;
      if (phase < -PI) phase += 2.0 * PI;

      // IQ skew: the Q lane is late by skew symbols
      skew_int  = int'($floor(skew));
      skew_frac = skew - real'(skew_int);
      if (skew_int > SKEW_MAX - 2) skew_int = SKEW_MAX - 2;
      for (int p = 0; p < 2; p++) begin
        for (int i = SKEW_MAX - 1; i > 0; i--) skew_q[p][i] = skew_q[p][i-1];
        skew_q[p][0] = si[p];
        si[p] = (1.0 - skew_frac) * skew_q[p][skew_int] + skew_frac * skew_q[p][skew_int+1];
      end

      slot = int'(index % longint'(LINE_RING));
      for (int p = 0; p < 2; p++) begin
        line_re[p][slot]  = sr[p];
        line_im[p][slot]  = si[p];
        line_tag[p][slot] = isi_tag[p][1];
      end

      // Draw the noise here to keep the random sequence of a fixed sampling
      // phase the same as one draw per ADC symbol
      if (noise_sigma() > 0.0) begin
        repeat (4) noise_q.push_back(rng.normal());
        while (noise_q.size() > NOISE_KEEP) void'(noise_q.pop_front());
      end
      index++;
    endfunction

    local function bit line_held(longint at);
      return at >= 0 && at < index && index - at <= longint'(LINE_RING);
    endfunction

    // One symbol of both polarizations at the ADC, sampled at the phase of
    // pi_code, where a larger code samples later
    function void next(int unsigned pi_code, output logic signed [7:0] xi,
                       output logic signed [7:0] xq, output logic signed [7:0] yi,
                       output logic signed [7:0] yq, output mrd_tx_tag_t tag_x,
                       output mrd_tx_tag_t tag_y);
      real out_re[2], out_im[2], sigma, weight;
      int step, fraction, slot;
      longint base, at;

      // Unwrapped code, a wrap is one whole symbol
      step = (int'(pi_code % PI_CODES) - last_code) & (PI_CODES - 1);
      if (step >= PI_CODES / 2) step -= PI_CODES;
      code_turns += longint'(step);
      last_code = int'(pi_code % PI_CODES);

      sample_time = real'(adc_count) * (1.0 + clock_ppm * 1.0e-6) + sample_phase +
          real'(code_turns) / real'(PI_CODES);
      base = longint'($floor(sample_time));
      fraction = int'($floor((sample_time - real'(base)) * real'(PULSE_STEPS) + 0.5));
      if (fraction >= PULSE_STEPS) begin
        base++;
        fraction = 0;
      end
      while (index <= base + longint'(PULSE_HALF)) next_line();

      // Band-limited interpolation of the line symbols
      for (int p = 0; p < 2; p++) begin
        out_re[p] = 0.0;
        out_im[p] = 0.0;
        if (fraction == 0) begin
          if (line_held(base)) begin
            slot = int'(base % longint'(LINE_RING));
            out_re[p] = line_re[p][slot];
            out_im[p] = line_im[p][slot];
          end
        end else begin
          for (int j = 0; j < 2 * PULSE_HALF; j++) begin
            at = base + longint'(j) - longint'(PULSE_HALF) + 1;
            if (!line_held(at)) continue;
            slot   = int'(at % longint'(LINE_RING));
            weight = pulse[fraction][j];
            out_re[p] += weight * line_re[p][slot];
            out_im[p] += weight * line_im[p][slot];
          end
        end
      end
      if (q_delay != 0.0) late_q(out_im);
      at = (fraction < PULSE_STEPS / 2) ? base : base + 1;
      tag_x = line_held(at + longint'(tag_lead[0])) ?
          line_tag[0][int'((at+longint'(tag_lead[0]))%longint'(LINE_RING))] : '0;
      tag_y = line_held(at + longint'(tag_lead[1])) ?
          line_tag[1][int'((at+longint'(tag_lead[1]))%longint'(LINE_RING))] : '0;

      // Noise and ADC
      sigma = noise_sigma();
      if (sigma > 0.0) begin
        for (int p = 0; p < 2; p++) begin
          out_re[p] += sigma * ((noise_q.size() > 0) ? noise_q.pop_front() : rng.normal());
          out_im[p] += sigma * ((noise_q.size() > 0) ? noise_q.pop_front() : rng.normal());
        end
      end else begin
        noise_q.delete();
      end
      for (int p = 0; p < 2; p++) begin
        if (q_gain[p] != 1.0 || q_phase[p] != 0.0)
          out_im[p] = q_gain[p] * (out_im[p] * $cos(q_phase[p]) + out_re[p] * $sin(q_phase[p]));
      end
      xi = adc_sample(out_re[0] + dc[0] / ADC_SCALE);
      xq = adc_sample(out_im[0] + dc[1] / ADC_SCALE);
      yi = adc_sample(out_re[1] + dc[2] / ADC_SCALE);
      yq = adc_sample(out_im[1] + dc[3] / ADC_SCALE);
      adc_count++;
    endfunction

    // Q lanes of the ADC symbol sampled q_delay symbols late
    local function void late_q(output real out_im[2]);
      real time_q;
      longint base_q, at;
      int fraction_q, slot;
      time_q = sample_time - q_delay;
      base_q = longint'($floor(time_q));
      fraction_q = int'($floor((time_q - real'(base_q)) * real'(PULSE_STEPS) + 0.5));
      if (fraction_q >= PULSE_STEPS) begin
        base_q++;
        fraction_q = 0;
      end
      for (int p = 0; p < 2; p++) begin
        out_im[p] = 0.0;
        for (int j = 0; j < 2 * PULSE_HALF; j++) begin
          at = base_q + longint'(j) - longint'(PULSE_HALF) + 1;
          if (!line_held(at)) continue;
          slot = int'(at % longint'(LINE_RING));
          out_im[p] += pulse[fraction_q][j] * line_im[p][slot];
        end
      end
    endfunction

    // Sampling instant of the last ADC symbol against the line symbol it carries
    function real timing_error();
      return sample_time - $floor(sample_time + 0.5);
    endfunction
  endclass

  // Complementary error function, Numerical Recipes erfcc (relative error below 1.2e-7)
  function automatic real erfc(real x);
    real z, t, r;
    z = (x < 0.0) ? -x : x;
    t = 1.0 / (1.0 + 0.5 * z);
    r = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277)))))))));
    return (x >= 0.0) ? r : 2.0 - r;
  endfunction

  function automatic real q_function(real x);
    return 0.5 * erfc(x / $sqrt(2.0));
  endfunction

  // Gray-coded AWGN bit error rate at Es/N0 in dB
  function automatic real awgn_ber(bit qam16, real snr_db);
    /*verilator no_inline_task*/
    real snr, sigma;
    snr = 10.0 ** (snr_db / 10.0);
    if (!qam16) return q_function($sqrt(snr));
    // 4-PAM per axis with levels 1 and 3, Es = 10
    sigma = $sqrt(10.0 / (2.0 * snr));
    return 0.25 * (3.0 * q_function(
        1.0 / sigma
    ) + 2.0 * q_function(
        3.0 / sigma
    ) - q_function(
        5.0 / sigma
    ));
  endfunction

endpackage
