// mrd_nco testbench with a symbol-by-symbol reference model
module tb_mrd_nco;
  import mrd_pkg::*;
  import mrd_reg_pkg::*;

  parameter int unsigned PARALLEL = 16;

  localparam int unsigned WORDS_PER_BLOCK = words_per_block(PARALLEL);
  localparam int RING_W = 3;
  localparam int RING = 1 << RING_W;
  localparam int RANDOM_CYCLES = (PARALLEL >= 64) ? 40000 : 150000;
  localparam int MIN_DIRECTED = 2 * 36 + 4 + 10;
  localparam int WATCHDOG_CYCLES = RANDOM_CYCLES + 20000;
  localparam int PHASE_MASK = (1 << NCO_W) - 1;
  localparam int MAX_REPORTS = 10;
  localparam int SIDE_W = $bits(mrd_side_t);

  // Clock and DUT
  logic                        clk;
  logic                        rst_n;
  mrd_side_t                   side_in;
  mrd_sym_t     [PARALLEL-1:0] x_in;
  mrd_sym_t     [PARALLEL-1:0] y_in;
  mrd_nco_cfg_t                cfg;
  logic                        cfg_wr;
  logic                        fest_valid;
  logic signed  [   NCO_W-1:0] fest_freq;
  logic                        restart;
  mrd_sym_t     [PARALLEL-1:0] x_out;
  mrd_sym_t     [PARALLEL-1:0] y_out;
  mrd_side_t                   side_out;
  logic signed  [   NCO_W-1:0] freq_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mrd_nco #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_side      (side_in),
      .i_x         (x_in),
      .i_y         (y_in),
      .i_cfg       (cfg),
      .i_cfg_wr    (cfg_wr),
      .i_fest_valid(fest_valid),
      .i_fest_freq (fest_freq),
      .i_restart   (restart),
      .o_x         (x_out),
      .o_y         (y_out),
      .o_side      (side_out),
      .o_freq      (freq_out)
  );

  // Watchdog
  int watchdog;

  initial watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

  // Cycle count since reset release, -1 in reset
  int c_now = -1;
  int tb_cycle = 0;

  // Error bookkeeping
  int errors = 0;
  int flag_errors = 0;
  int step_errors = 0;
  int pair_errors = 0;
  int words_checked = 0;
  int tags_checked = 0;
  int directed_checks = 0;
  int restarts_cleared = 0;
  int rewrites_ignored = 0;
  int changes_withdrawn = 0;
  int pair_checks = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR c=%0d: %s", c_now, msg);
  endfunction

  // Pair failures are always shown, whatever came before them
  function automatic void pair_fail(string msg);
    pair_errors++;
    $display("ERROR c=%0d: %s", c_now, msg);
    fail(msg);
  endfunction

  // Reference sine and cosine, rounded half away from zero
  int cos_ref[1024];
  int sin_ref[1024];

  function automatic int round_away(real v);
    return (v >= 0.0) ? $rtoi($floor(v + 0.5)) : -$rtoi($floor(-v + 0.5));
  endfunction

  function automatic void build_tables();
    real angle;
    for (int i = 0; i < 1024; i++) begin
      angle = 2.0 * 3.14159265358979323846 * i / 1024.0;
      cos_ref[i] = round_away(4096.0 * $cos(angle));
      sin_ref[i] = round_away(4096.0 * $sin(angle));
      if (cos_ref[i] != int'(mrd_trig_pkg::COS_TABLE[i]) ||
          sin_ref[i] != int'(mrd_trig_pkg::SIN_TABLE[i]))
        fail($sformatf("trig table entry %0d differs from the formula", i));
    end
  endfunction

  function automatic string sym_str(mrd_sym_t s);
    return $sformatf("%0d,%0d", int'($signed(s.re)), int'($signed(s.im)));
  endfunction

  function automatic int sat10(int v);
    if (v > 511) return 511;
    if (v < -512) return -512;
    return v;
  endfunction

  function automatic mrd_sym_t derotate(mrd_sym_t s, logic [TRIG_ADDR_W-1:0] idx);
    int re;
    int im;
    mrd_sym_t r;
    re   = int'($signed(s.re));
    im   = int'($signed(s.im));
    r.re = SYM_W'(sat10((re * cos_ref[idx] + im * sin_ref[idx] + 2048) >>> 12));
    r.im = SYM_W'(sat10((im * cos_ref[idx] - re * sin_ref[idx] + 2048) >>> 12));
    return r;
  endfunction

  // Reference model state
  // A change made by register writes alone can be withdrawn before its block
  typedef struct {
    int n0;
    int value;
    bit written;
  } change_t;

  typedef enum {
    EXP_NONE,
    EXP_WORD
  } exp_kind_e;

  int        f_init;
  int        phase;
  int        freq;
  change_t   changes  [   $];
  exp_kind_e exp_kind [RING];
  mrd_sym_t  exp_x    [RING] [PARALLEL];
  mrd_sym_t  exp_y    [RING] [PARALLEL];
  mrd_side_t exp_side [RING];
  int        exp_freq [RING];
  mrd_sym_t  in_x_hist[RING] [PARALLEL];
  mrd_sym_t  in_y_hist[RING] [PARALLEL];

  typedef struct {
    int c;
    logic [BLOCKS_MAX-1:0] bits;
    int step;
    bit far;
  } tag_t;
  tag_t tag_log[$];

  // Model for one cycle, fed with the inputs of that cycle
  function automatic void model_cycle();
    logic [RING_W-1:0] slot_out;
    int n_t;
    int ev_value;
    int planned;
    int prior;
    int rounded;
    bit ev;
    int n;
    logic [TRIG_ADDR_W-1:0] idx;
    logic [BLOCKS_MAX-1:0] tags;

    slot_out = RING_W'(tb_cycle + int'(LAT_NCO));

    if (!rst_n) begin
      f_init = cfg.manual ? int'(cfg.freq) : 0;
      for (int i = 0; i < RING; i++) exp_kind[i] = EXP_NONE;
      return;
    end

    if (c_now == 0) begin
      phase = 0;
      freq  = f_init;
      changes.delete();
    end

    // Frequency event
    // An event whose block start still lies beyond this event's look-ahead
    // symbol is pending, so it only takes the new value.
    // A restart sets the estimator frequency back to zero. A register write
    // is new only when it differs from the last frequency given, which may
    // not have taken effect yet.
    planned = (changes.size() > 0) ? changes[$].value : freq;
    ev       = (restart && !cfg.manual) ||
        (cfg.manual ? cfg_wr && int'(cfg.freq) != planned : fest_valid);
    if (cfg.manual && cfg_wr && int'(cfg.freq) == planned) rewrites_ignored++;
    ev_value = (restart && !cfg.manual) ? 0 : cfg.manual ? int'(cfg.freq) : int'(fest_freq);
    if (restart && !cfg.manual && freq != 0) restarts_cleared++;
    // A write that brings a waiting change of writes alone back to the
    // frequency of the block before it withdraws the change.
    if (ev) begin
      n_t = (c_now + int'(NCO_APPLY_DELAY)) * int'(PARALLEL);
      if (changes.size() > 0 && changes[$].n0 > n_t) begin
        prior = (changes.size() > 1) ? changes[$-1].value : freq;
        if (cfg.manual && changes[$].written && ev_value == prior) begin
          void'(changes.pop_back());
          changes_withdrawn++;
        end else begin
          changes[$].value   = ev_value;
          changes[$].written = changes[$].written && cfg.manual;
        end
      end else begin
        changes.push_back('{n0: 64 * (n_t / 64 + 1), value: ev_value, written: cfg.manual});
      end
    end

    // Symbols of word c_now
    tags    = '0;
    rounded = 0;
    for (int k = 0; k < PARALLEL; k++) begin
      n = c_now * int'(PARALLEL) + k;
      if (changes.size() > 0 && changes[0].n0 == n) begin
        rounded = (changes[0].value - freq + 2) >>> 2;
        freq = changes[0].value;
        void'(changes.pop_front());
        tags[(PARALLEL==128)?(k/64) : 0] = 1'b1;
      end
      idx = TRIG_ADDR_W'((phase + 8192) >> 14);
      exp_x[slot_out][k] = derotate(x_in[k], idx);
      exp_y[slot_out][k] = derotate(y_in[k], idx);
      phase = (phase + freq) & PHASE_MASK;
    end

    exp_side[slot_out]           = side_in;
    exp_side[slot_out].freq_new  = tags;
    exp_side[slot_out].freq_step = (tags != '0) ? 14'(rounded) : '0;
    exp_side[slot_out].freq_far  = (tags != '0) && (rounded < -8192 || rounded > 8191);
    exp_freq[slot_out]           = freq;
    exp_kind[slot_out]           = EXP_WORD;
  endfunction

  // Output check for the current cycle
  function automatic void check_outputs();
    logic [RING_W-1:0] slot;
    slot = RING_W'(tb_cycle);

    if (c_now >= int'(LAT_NCO) && side_out.freq_new != '0)
      tag_log.push_back('{c: c_now, bits: side_out.freq_new, step: int'(side_out.freq_step),
                        far: side_out.freq_far});

    // Words that entered during reset come out as empty words
    if (c_now >= 0 && c_now < int'(LAT_NCO)) begin
      if (side_out.valid || side_out.freq_new != '0) fail("sideband not cleared after reset");
      if (int'(freq_out) != f_init)
        fail($sformatf("o_freq %0d after reset, expected %0d", freq_out, f_init));
    end

    if (exp_kind[slot] == EXP_WORD) begin
      for (int k = 0; k < PARALLEL; k++) begin
        if (x_out[k] !== exp_x[slot][k] || y_out[k] !== exp_y[slot][k])
          fail($sformatf(
               "slot %0d: x %s y %s expected x %s y %s",
               k,
               sym_str(
                   x_out[k]
               ),
               sym_str(
                   y_out[k]
               ),
               sym_str(
                   exp_x[slot][k]
               ),
               sym_str(
                   exp_y[slot][k]
               )
               ));
      end
      if (side_out !== exp_side[slot])
        fail($sformatf("sideband %h expected %h", side_out, exp_side[slot]));
      if (side_out.freq_new !== exp_side[slot].freq_new) flag_errors++;
      if (side_out.freq_step !== exp_side[slot].freq_step ||
          side_out.freq_far !== exp_side[slot].freq_far)
        step_errors++;
      if (int'(freq_out) != exp_freq[slot])
        fail($sformatf("o_freq %0d expected %0d", freq_out, exp_freq[slot]));
      words_checked++;
      if (exp_side[slot].freq_new != '0) tags_checked++;
    end
    exp_kind[slot] = EXP_NONE;
  endfunction

  // One clock cycle with the inputs already driven
  task automatic step();
    c_now = rst_n ? c_now + 1 : -1;
    check_outputs();
    for (int k = 0; k < PARALLEL; k++) begin
      in_x_hist[RING_W'(tb_cycle)][k] = x_in[k];
      in_y_hist[RING_W'(tb_cycle)][k] = y_in[k];
    end
    model_cycle();
    @(posedge clk);
    #1;
    tb_cycle++;
  endtask

  // Stimulus
  int rate_wr;
  int rate_fest;
  int rate_ctrl;
  int rate_extreme;
  int rate_reset;
  int rate_restart;

  function automatic bit coin();
    return $urandom_range(1) == 1;
  endfunction

  function automatic logic signed [NCO_W-1:0] rand_freq();
    case ($urandom_range(
        3
    ))
      0: return NCO_W'($urandom);
      1: return NCO_W'(int'($urandom_range(8191)) - 4096);
      2: return NCO_W'((coin() ? 32'h0080_0000 : 32'h007F_F000) + $urandom_range(4095));
      default: return NCO_W'(int'($urandom_range(131071)) - 65536);
    endcase
  endfunction

  function automatic mrd_sym_t rand_sym(bit extreme);
    mrd_sym_t s;
    if (extreme) begin
      s.re = coin() ? SYM_W'(511) : SYM_W'(-512);
      s.im = coin() ? SYM_W'(511) : SYM_W'(-512);
    end else begin
      s.re = SYM_W'($urandom);
      s.im = SYM_W'($urandom);
    end
    return s;
  endfunction

  function automatic void drive_data();
    logic [SIDE_W-1:0] side_bits;
    bit extreme;
    extreme = ($urandom_range(1023) < rate_extreme);
    for (int k = 0; k < PARALLEL; k++) begin
      x_in[k] = rand_sym(extreme);
      y_in[k] = rand_sym(extreme);
    end
    side_bits = SIDE_W'($urandom);
    side_in   = side_bits;
  endfunction

  function automatic void drive_idle();
    drive_data();
    cfg_wr     = 1'b0;
    fest_valid = 1'b0;
    fest_freq  = rand_freq();
    restart    = 1'b0;
  endfunction

  // Some writes go back to the frequency before the last change planned
  function automatic logic signed [NCO_W-1:0] earlier_freq();
    return NCO_W'((changes.size() > 1) ? changes[$-1].value : freq);
  endfunction

  function automatic void drive_random();
    drive_idle();
    if ($urandom_range(1023) < rate_wr) begin
      if ($urandom_range(1023) < rate_ctrl) cfg.manual = coin();
      else if ($urandom_range(1) != 0) cfg.freq = rand_freq();
      else if ($urandom_range(1) != 0) cfg.freq = earlier_freq();
      cfg_wr = 1'b1;
    end
    fest_valid = ($urandom_range(1023) < rate_fest);
    restart    = ($urandom_range(1023) < rate_restart);
  endfunction

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      drive_idle();
      step();
    end
    rst_n = 1'b1;
  endtask

  // Directed: manual clear gives F = 0, so every symbol passes unchanged
  task automatic directed_identity();
    logic [RING_W-1:0] hist;
    cfg.manual = 1'b0;
    cfg.freq   = NCO_W'(24'sd1234567);
    apply_reset(3);
    repeat (40) begin
      drive_idle();
      step();
      if (c_now + 1 >= int'(LAT_NCO)) begin
        hist = RING_W'(tb_cycle - int'(LAT_NCO));
        for (int k = 0; k < PARALLEL; k++) begin
          if (x_out[k] !== in_x_hist[hist][k] || y_out[k] !== in_y_hist[hist][k])
            fail($sformatf("identity: slot %0d changed with F = 0", k));
        end
        directed_checks++;
      end
    end
  endtask

  // Directed: a quarter turn per symbol rotates symbol n by -n*90 degrees
  task automatic directed_quarter();
    logic [RING_W-1:0] hist;
    int re;
    int im;
    int er;
    int ei;
    int n;
    cfg.manual = 1'b1;
    cfg.freq   = NCO_W'(1 << (NCO_W - 2));
    apply_reset(2);
    repeat (40) begin
      drive_idle();
      for (int k = 0; k < PARALLEL; k++) begin
        x_in[k].re = SYM_W'(int'($urandom_range(1022)) - 511);
        x_in[k].im = SYM_W'(int'($urandom_range(1022)) - 511);
        y_in[k]    = x_in[k];
      end
      step();
      if (c_now + 1 >= int'(LAT_NCO)) begin
        hist = RING_W'(tb_cycle - int'(LAT_NCO));
        for (int k = 0; k < PARALLEL; k++) begin
          n  = (c_now + 1 - int'(LAT_NCO)) * int'(PARALLEL) + k;
          re = int'($signed(in_x_hist[hist][k].re));
          im = int'($signed(in_x_hist[hist][k].im));
          case (n % 4)
            0: begin
              er = re;
              ei = im;
            end
            1: begin
              er = im;
              ei = -re;
            end
            2: begin
              er = -re;
              ei = -im;
            end
            default: begin
              er = -im;
              ei = re;
            end
          endcase
          if (int'(x_out[k].re) != er || int'(x_out[k].im) != ei)
            fail($sformatf(
                 "quarter turn: symbol %0d gave %s expected %0d,%0d", n, sym_str(x_out[k]), er, ei
                 ));
        end
        directed_checks++;
      end
    end
  endtask

  // Directed: where a single update lands, for every word position in a block
  task automatic directed_placement();
    int t_event;
    int n_t;
    int n0;
    int word;
    int bit_pos;
    int hits;
    cfg.manual = 1'b1;
    cfg.freq   = rand_freq();
    apply_reset(4);
    repeat (10) begin
      drive_idle();
      step();
    end

    for (int pos = 0; pos < 4; pos++) begin
      // Event in the cycle whose look-ahead word sits at this block position
      while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) !=
             pos % int'(WORDS_PER_BLOCK)) begin
        drive_idle();
        step();
      end
      tag_log.delete();
      t_event = c_now + 1;
      drive_idle();
      cfg.freq = rand_freq();
      cfg_wr   = 1'b1;
      step();

      n_t     = (t_event + int'(NCO_APPLY_DELAY)) * int'(PARALLEL);
      n0      = 64 * (n_t / 64 + 1);
      word    = n0 / int'(PARALLEL);
      bit_pos = (PARALLEL == 128) ? (n0 % int'(PARALLEL)) / 64 : 0;
      if (PARALLEL == 128 && (word != t_event + int'(NCO_APPLY_DELAY) || bit_pos != 1))
        fail("placement: update at 128 must split the look-ahead word");
      if (PARALLEL < 128 && (n0 % 64 != 0 || word <= t_event + int'(NCO_APPLY_DELAY) ||
                             word > t_event + int'(NCO_APPLY_DELAY + WORDS_PER_BLOCK)))
        fail("placement: update must land on the next block start");

      while (c_now < word + int'(LAT_NCO) + 3) begin
        drive_idle();
        step();
      end
      hits = 0;
      foreach (tag_log[i]) begin
        if (tag_log[i].c == word + int'(LAT_NCO) && tag_log[i].bits == BLOCKS_MAX'(1 << bit_pos))
          hits++;
        else
          fail($sformatf(
               "placement: stray tag %b on output cycle %0d", tag_log[i].bits, tag_log[i].c));
      end
      if (hits != 1)
        fail($sformatf("placement: no tag on output cycle %0d bit %0d", word + LAT_NCO, bit_pos));
      if (freq_out != cfg.freq) fail("placement: o_freq did not follow the update");
      directed_checks++;
    end

    // Two updates for the same block start leave one tag and the second value
    if (WORDS_PER_BLOCK >= 4) begin
      while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != 1) begin
        drive_idle();
        step();
      end
      tag_log.delete();
      t_event = c_now + 1;
      drive_idle();
      cfg.freq = rand_freq();
      cfg_wr   = 1'b1;
      step();
      drive_idle();
      cfg.freq = rand_freq();
      cfg_wr   = 1'b1;
      step();
      word = t_event + int'(NCO_APPLY_DELAY) + int'(WORDS_PER_BLOCK) - 1;
      while (c_now < word + int'(LAT_NCO) + 3) begin
        drive_idle();
        step();
      end
      if (tag_log.size() != 1 || tag_log[0].c != word + int'(LAT_NCO))
        fail("replace: expected exactly one tag at the kept block start");
      if (freq_out != cfg.freq) fail("replace: o_freq is not the second value");
      directed_checks++;
    end
  endtask

  // Directed: register writes that keep the frequency last given flag nothing
  localparam int SETTLE_CYCLES = 2 * int'(LAT_NCO) + int'(WORDS_PER_BLOCK) + 8;

  task automatic write_nco(bit manual, logic signed [NCO_W-1:0] value);
    drive_idle();
    cfg.manual = manual;
    cfg.freq   = value;
    cfg_wr     = 1'b1;
    step();
  endtask

  task automatic expect_tags(int count, string what);
    repeat (SETTLE_CYCLES) begin
      drive_idle();
      step();
    end
    if (tag_log.size() != count)
      fail($sformatf("rewrite: %s gave %0d tags, expected %0d", what, tag_log.size(), count));
    tag_log.delete();
    directed_checks++;
  endtask

  task automatic directed_rewrite();
    logic signed [NCO_W-1:0] other;
    logic signed [NCO_W-1:0] third;
    other = NCO_W'(24'sd10066);
    third = NCO_W'(-24'sd5000);

    // First writes after reset, with the frequency kept through the reset
    cfg.manual = 1'b1;
    cfg.freq = other;
    apply_reset(3);
    tag_log.delete();
    write_nco(1'b1, other);
    expect_tags(0, "first write of the frequency in force");
    cfg.manual = 1'b0;
    cfg.freq   = '0;
    apply_reset(3);
    tag_log.delete();
    write_nco(1'b1, '0);
    expect_tags(0, "MANUAL set with zero after a reset with MANUAL clear");

    // NCO_CTRL or NCO_FREQ written again, three times in a row
    write_nco(1'b1, '0);
    write_nco(1'b1, '0);
    write_nco(1'b1, '0);
    expect_tags(0, "three writes of the frequency in force");

    // MANUAL cleared and set again with nothing in between
    write_nco(1'b0, '0);
    expect_tags(0, "MANUAL cleared");
    write_nco(1'b1, '0);
    expect_tags(0, "MANUAL set again");

    // An estimate while MANUAL is clear makes the old value new again
    write_nco(1'b0, '0);
    drive_idle();
    fest_valid = 1'b1;
    fest_freq  = third;
    step();
    expect_tags(1, "estimate with MANUAL clear");
    write_nco(1'b1, '0);
    expect_tags(1, "MANUAL set again after an estimate");

    // A restart flags even at zero, and MANUAL set again at zero does not
    write_nco(1'b0, '0);
    drive_idle();
    restart = 1'b1;
    step();
    write_nco(1'b1, '0);
    expect_tags(1, "restart at zero, then MANUAL set again");

    // The same value again before the first write takes effect
    write_nco(1'b1, other);
    write_nco(1'b1, other);
    expect_tags(1, "two writes of one new value");

    // Back to the value in force before a new one takes effect. At 16 both
    // share one block start, so the change is withdrawn. At 32 the first write
    // reaches the block start before the second, and from 64 each has a block.
    while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != 1 % int'(WORDS_PER_BLOCK))
    begin
      drive_idle();
      step();
    end
    write_nco(1'b1, third);
    write_nco(1'b1, other);
    expect_tags((WORDS_PER_BLOCK >= 4) ? 0 : 2, "a new value and the old one again");
    if (freq_out != other) fail("rewrite: o_freq left the value written last");
  endtask

  // Directed: a new value written and the one in force written back at once
  function automatic int block_start(int cycle);
    return 64 * ((cycle + int'(NCO_APPLY_DELAY)) * int'(PARALLEL) / 64 + 1);
  endfunction

  function automatic int block_step(int f_new, int f_old);
    return (f_new - f_old + 2) >>> 2;
  endfunction

  task automatic check_pair(bit shared, int f_first, int f_back, string what);
    int step_there;
    int step_back;
    repeat (SETTLE_CYCLES) begin
      drive_idle();
      step();
    end
    step_there = block_step(f_first, f_back);
    step_back  = block_step(f_back, f_first);
    if (shared) begin
      if (tag_log.size() != 0)
        pair_fail($sformatf("pair: %s gave %0d tags, expected none", what, tag_log.size()));
    end else if (tag_log.size() != 2) begin
      pair_fail($sformatf("pair: %s gave %0d tags, expected 2", what, tag_log.size()));
    end else if (tag_log[0].step != int'(14'(step_there)) || tag_log[1].step != int'(14'(step_back))
                 || tag_log[0].far != (step_there < -8192 || step_there > 8191)
                 || tag_log[1].far != (step_back < -8192 || step_back > 8191)) begin
      fail($sformatf(
           "pair: %s steps %0d/%b %0d/%b expected %0d %0d",
           what,
           tag_log[0].step,
           tag_log[0].far,
           tag_log[1].step,
           tag_log[1].far,
           step_there,
           step_back
           ));
    end
    if (int'(freq_out) != f_back)
      pair_fail($sformatf("pair: %s left o_freq at %0d", what, freq_out));
    tag_log.delete();
    pair_checks++;
  endtask

  task automatic directed_rewrite_pair();
    logic signed [NCO_W-1:0] held;
    logic signed [NCO_W-1:0] first;
    logic signed [NCO_W-1:0] second;
    int t_first;
    int t_back;
    bit shared;
    cfg.manual = 1'b1;
    cfg.freq   = '0;
    apply_reset(3);
    held = '0;

    // Pairs two cycles apart (one APB write each) and one cycle apart, from
    // every word position of a block
    for (int round = 0; round < 8; round++) begin
      for (int pos = 0; pos < int'(WORDS_PER_BLOCK); pos++) begin
        for (int spacing = 1; spacing <= 2; spacing++) begin
          first = (round == 0) ? NCO_W'(24'h000100) : rand_freq();
          if (first == held) first = held + 1'b1;
          while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != pos) begin
            drive_idle();
            step();
          end
          tag_log.delete();
          t_first = c_now + 1;
          write_nco(1'b1, first);
          repeat (spacing - 1) begin
            drive_idle();
            step();
          end
          t_back = c_now + 1;
          write_nco(1'b1, held);
          shared = (block_start(t_first) == block_start(t_back));
          check_pair(shared, int'(first), int'(held), $sformatf(
                     "round %0d position %0d spacing %0d", round, pos, spacing));
        end
      end
      if (round >= 3) held = rand_freq();
      write_nco(1'b1, held);
      repeat (SETTLE_CYCLES) begin
        drive_idle();
        step();
      end
      tag_log.delete();
    end

    // Three writes that end where they began share one block start at 16
    if (WORDS_PER_BLOCK >= 4) begin
      while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != 0) begin
        drive_idle();
        step();
      end
      first  = held + NCO_W'(24'sd777);
      second = held - NCO_W'(24'sd40000);
      write_nco(1'b1, first);
      write_nco(1'b1, second);
      write_nco(1'b1, held);
      expect_tags(0, "three writes back to the frequency in force");

      // Back and forth again leaves one change with its own step
      while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != 0) begin
        drive_idle();
        step();
      end
      write_nco(1'b1, second);
      write_nco(1'b1, held);
      write_nco(1'b1, second);
      repeat (SETTLE_CYCLES) begin
        drive_idle();
        step();
      end
      if (tag_log.size() != 1 || tag_log[0].step != int'(14'(block_step(
              int'(second), int'(held)
          ))) || !tag_log[0].far)
        pair_fail("pair: back and forth did not leave one far change");
      tag_log.delete();
      held = second;
      pair_checks++;
    end

    // An estimate in the same block start keeps its flag after a write back
    if (WORDS_PER_BLOCK >= 2) begin
      write_nco(1'b0, held);
      expect_tags(0, "MANUAL cleared");
      while ((c_now + 1 + int'(NCO_APPLY_DELAY)) % int'(WORDS_PER_BLOCK) != 0) begin
        drive_idle();
        step();
      end
      drive_idle();
      fest_valid = 1'b1;
      fest_freq  = held + NCO_W'(24'sd5000);
      step();
      write_nco(1'b1, held);
      repeat (SETTLE_CYCLES) begin
        drive_idle();
        step();
      end
      if (tag_log.size() != 1 || tag_log[0].step != 0 || tag_log[0].far)
        pair_fail("pair: an estimate written back must flag once with a zero step");
      tag_log.delete();
      pair_checks++;
    end
  endtask

  // Reset in the middle of traffic, with events and register writes going on
  int mid_resets = 0;

  task automatic mid_reset();
    int hold;
    hold  = 1 + int'($urandom_range(5));
    rst_n = 1'b0;
    repeat (hold) begin
      drive_random();
      step();
    end
    rst_n = 1'b1;
    mid_resets++;
  endtask

  // Random traffic in segments with different event rates
  task automatic random_traffic();
    int remaining;
    int segment;
    int mode;
    remaining  = RANDOM_CYCLES;
    cfg.manual = 1'b1;
    cfg.freq   = rand_freq();
    apply_reset(5);
    while (remaining > 0) begin
      segment = 200 + int'($urandom_range(1800));
      mode    = int'($urandom_range(4));
      case (mode)
        0: begin
          rate_wr   = 8;
          rate_fest = 8;
        end
        1: begin
          rate_wr   = 300;
          rate_fest = 300;
        end
        2: begin
          rate_wr   = 1024;
          rate_fest = 1024;
        end
        3: begin
          rate_wr   = 0;
          rate_fest = 600;
        end
        default: begin
          rate_wr   = 100;
          rate_fest = 40;
        end
      endcase
      rate_ctrl    = int'($urandom_range(300));
      rate_extreme = int'($urandom_range(200));
      rate_reset   = coin() ? 2 : 0;
      rate_restart = coin() ? 6 : 0;
      repeat (segment) begin
        if (int'($urandom_range(4095)) < rate_reset) mid_reset();
        drive_random();
        step();
      end
      if (mid_resets == 0) mid_reset();
      remaining -= segment;
    end
  endtask

  // Main
  int seed;
  string test_name;

  initial begin
    seed = 1;
    test_name = "all";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($urandom(seed));
    $display("tb_mrd_nco: PARALLEL=%0d SEED=%0d TEST=%s", PARALLEL, seed, test_name);

    rst_n        = 1'b0;
    cfg          = '0;
    rate_wr      = 0;
    rate_fest    = 0;
    rate_ctrl    = 0;
    rate_extreme = 100;
    rate_reset   = 0;
    rate_restart = 0;
    drive_idle();
    for (int i = 0; i < RING; i++) exp_kind[i] = EXP_NONE;
    #1;

    build_tables();
    if (test_name == "rewrite_pair") begin
      directed_rewrite_pair();
      if (errors != 0)
        $display(
            "TEST FAILED: %0d mismatches (%0d flags, %0d steps, %0d pairs)",
            errors,
            flag_errors,
            step_errors,
            pair_errors
        );
      else if (pair_checks < 8 * 2 * int'(WORDS_PER_BLOCK) ||
               (WORDS_PER_BLOCK >= 2 && changes_withdrawn < 8))
        $display(
            "TEST FAILED: too little checked (%0d pairs, %0d changes withdrawn)",
            pair_checks,
            changes_withdrawn
        );
      else begin
        $display("checked %0d pairs, %0d words, %0d changes withdrawn", pair_checks, words_checked,
                 changes_withdrawn);
        $display("TEST PASSED");
      end
      $finish;
    end

    directed_identity();
    directed_quarter();
    directed_placement();
    directed_rewrite();
    directed_rewrite_pair();
    random_traffic();

    if (errors != 0)
      $display(
          "TEST FAILED: %0d mismatches (%0d flags, %0d steps, %0d pairs)",
          errors,
          flag_errors,
          step_errors,
          pair_errors
      );
    else if (WORDS_PER_BLOCK >= 2 && changes_withdrawn < 200)
      $display("TEST FAILED: only %0d changes withdrawn", changes_withdrawn);
    else if (words_checked < RANDOM_CYCLES * 9 / 10 || tags_checked < 100 ||
             directed_checks < MIN_DIRECTED || restarts_cleared < 5 || rewrites_ignored < 100)
      $display(
          "TEST FAILED: too little checked (%0d words, %0d tags, %0d directed steps, %0d restarts, %0d rewrites)",
          words_checked,
          tags_checked,
          directed_checks,
          restarts_cleared,
          rewrites_ignored
      );
    else begin
      $display("checked %0d words, %0d tags, %0d directed steps, %0d resets in traffic",
               words_checked, tags_checked, directed_checks, mid_resets);
      $display("%0d restarts cleared a frequency, %0d writes kept it, %0d changes withdrawn",
               restarts_cleared, rewrites_ignored, changes_withdrawn);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
