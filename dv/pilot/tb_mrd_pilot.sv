// mrd_pilot testbench against the pilot model
module tb_mrd_pilot;
  import mrd_pkg::*;
  import mrd_pilot_model_pkg::*;

  parameter int unsigned PARALLEL = 128;

  localparam int unsigned SEL_W = $clog2(PARALLEL);
  localparam int LAT_SLICE = 1;
  localparam int LAT_STATUS = 2;
  localparam int LAT_ERR_SQ = 6;
  localparam int LAT_DEC = int'(LAT_PILOT);
  localparam int AHEAD = int'(lat_to_pilot(PARALLEL));
  localparam int FRAME_WORDS = int'(FRAME_LEN / PARALLEL);
  localparam int MAX_REPORTS = 12;
  localparam int CR_MAX = (1 << (CR_W - 1)) - 1;
  localparam int CR_MIN = -(1 << (CR_W - 1));
  localparam real PI = 3.14159265358979323846;

  // Episodes, acquisition budget and tracking length in frames
  localparam int ACQUIRE_FRAMES = 9;
  localparam int TRACK_FRAMES = 6;
  localparam int CORRUPT_FRAMES = int'(FRAME_MISS_LIMIT) + 1;

  typedef enum int {
    EP_PLAIN,
    EP_NOISE,
    EP_ANNOUNCE,
    EP_LOSS,
    EP_GAPS,
    EP_SWAP,
    EP_OFFSET,
    EP_SAME_POL,
    EP_WORD_ERRORS,
    EP_SEARCH_EDGE,
    EP_HUNT_TIMEOUT,
    EP_RESUME_EDGE,
    EP_COUNT
  } episode_e;

  typedef enum int {
    START_RESET,
    START_RESTART,
    START_PRESET,
    START_NONE
  } episode_start_e;

  typedef enum int {
    WORD_START,
    WORD_ANNOUNCE,
    WORD_CORRUPT
  } frame_word_e;

  typedef struct {
    int re;
    int im;
  } point_t;

  typedef struct {
    int output_index;
    int pilot;
    int delta;
  } slip_plan_t;

  // Reference pilots turned for a while, by one quadrant step and then by another
  typedef struct {
    int output_index;
    int first;
    int length[2];
    int delta[2];
  } burst_plan_t;

  // Damaged start words: pilots turned, and pilots sent in invalid words
  typedef struct {
    logic [WORD_LEN-1:0] turned;
    logic [WORD_LEN-1:0] dropped;
  } damage_t;

  // Word damage patterns, held for a run of frames
  typedef enum int {
    DAMAGE_ONE_TURNED,
    DAMAGE_TWO_TURNED,
    DAMAGE_TURNED_AND_DROPPED,
    DAMAGE_TWO_TURNED_ONE_DROPPED,
    DAMAGE_COUNT
  } damage_e;

  // Slot search scenarios, by the count of the steered slots
  typedef enum int {
    EDGE_BELOW,
    EDGE_AT,
    EDGE_TIE,
    EDGE_RUNNER_UP,
    EDGE_COUNT
  } edge_e;

  // Searches entered after the pilot that lost the frame, steered to the
  // threshold in the last blocks of the first search or in the first blocks
  // of the search after it
  typedef enum int {
    RESUME_LATE,
    RESUME_NEXT,
    RESUME_COUNT
  } resume_e;

  // Clock and DUT
  logic clk;
  logic rst_n;
  logic preset_n;
  mrd_side_t side_in;
  mrd_cr_sym_t [PARALLEL-1:0] x_in;
  mrd_cr_sym_t [PARALLEL-1:0] y_in;
  mrd_format_e format_in;
  logic restart_in;

  logic dec_valid;
  logic [8*PARALLEL-1:0] dec_data;
  logic [PARALLEL-1:0] dec_pilot;
  logic dec_sof;
  logic [SEL_W-1:0] dec_sof_slot;
  logic slc_valid;
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_x;
  mrd_cr_sym_t [PARALLEL-1:0] slc_level_y;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_x;
  mrd_cr_sym_t [PARALLEL-1:0] slc_err_y;
  logic err_sq_valid;
  logic [31:0] err_sq_x;
  logic [31:0] err_sq_y;
  logic [7:0] err_count;
  logic framed_x;
  logic framed_y;
  logic frame_lock;
  logic swap;
  logic same_pol;
  logic signed [7:0] xy_offset;
  logic slip_x;
  logic slip_y;
  logic [4:0] pilot_err_inc_x;
  logic [4:0] pilot_err_inc_y;
  logic loss_of_frame;
  logic announce;
  logic adc_sof;
  logic [SEL_W-1:0] adc_sof_slot;
  logic adc_sof_announced;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mrd_pilot #(
      .PARALLEL(PARALLEL)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_preset_n         (preset_n),
      .i_side             (side_in),
      .i_x                (x_in),
      .i_y                (y_in),
      .i_format           (format_in),
      .i_restart          (restart_in),
      .o_dec_valid        (dec_valid),
      .o_dec_data         (dec_data),
      .o_dec_pilot        (dec_pilot),
      .o_dec_sof          (dec_sof),
      .o_dec_sof_slot     (dec_sof_slot),
      .o_slc_valid        (slc_valid),
      .o_slc_level_x      (slc_level_x),
      .o_slc_level_y      (slc_level_y),
      .o_slc_err_x        (slc_err_x),
      .o_slc_err_y        (slc_err_y),
      .o_err_sq_valid     (err_sq_valid),
      .o_err_sq_x         (err_sq_x),
      .o_err_sq_y         (err_sq_y),
      .o_err_count        (err_count),
      .o_framed_x         (framed_x),
      .o_framed_y         (framed_y),
      .o_frame_lock       (frame_lock),
      .o_swap             (swap),
      .o_same_pol         (same_pol),
      .o_xy_offset        (xy_offset),
      .o_slip_x           (slip_x),
      .o_slip_y           (slip_y),
      .o_pilot_err_inc_x  (pilot_err_inc_x),
      .o_pilot_err_inc_y  (pilot_err_inc_y),
      .o_loss_of_frame    (loss_of_frame),
      .o_announce         (announce),
      .o_adc_sof          (adc_sof),
      .o_adc_sof_slot     (adc_sof_slot),
      .o_adc_sof_announced(adc_sof_announced)
  );

  // Watchdog
  int watchdog_limit;
  int watchdog;

  initial begin
    watchdog_limit = 0;
    watchdog = 0;
  end

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog_limit > 0 && watchdog > watchdog_limit) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

  // Bookkeeping
  int now = 0;
  int errors = 0;
  int words_compared = 0;
  int symbols_compared = 0;
  int slicer_compared = 0;
  int err_sums_compared = 0;
  int status_compared = 0;
  int events_seen = 0;
  int pilots_flagged = 0;
  int sofs_seen = 0;
  int adc_sofs_seen = 0;
  int adc_announced_seen = 0;
  int slips_seen[2];
  int err_inc_seen[2];
  int announces_seen = 0;
  int losses_seen = 0;
  int swaps_seen = 0;
  int same_pol_seen = 0;
  int offsets_seen = 0;
  int locks_by_format[2];
  int invalid_words = 0;
  int restarts_done = 0;
  int resets_done = 0;
  int presets_done = 0;
  int commits_done = 0;
  int format_switches = 0;
  int episodes_seen[EP_COUNT];
  int damage_runs[DAMAGE_COUNT];
  int edge_runs[EDGE_COUNT];
  int edge_hunts = 0;
  int edge_misses = 0;
  int hunt_timeouts = 0;
  int losses_by[3];
  int loss_halves[2];
  int slip_halves[2];
  int announces_by[3];
  int offset_signs[2];
  int offset_wraps = 0;

  mrd_pilot_model model;
  mrd_pilot_result results[int];
  bit reset_cycles[int];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  // A reset between the input cycle and the output cycle clears the word
  function automatic bit cleared(int input_cycle, int output_cycle);
    for (int c = input_cycle; c < output_cycle; c++) if (reset_cycles.exists(c)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int lane(mrd_cr_sym_t value, bit imaginary);
    return imaginary ? int'(value.im) : int'(value.re);
  endfunction

  // Decisions
  task automatic check_decisions();
    int c = now - LAT_DEC;
    mrd_pilot_result r;
    if (!results.exists(c) || cleared(c, now)) begin
      if (dec_valid !== 1'b0) fail("o_dec_valid set with no word due");
      return;
    end
    r = results[c];
    words_compared++;
    if (dec_valid !== r.valid) fail($sformatf("word %0d: o_dec_valid %b", r.word, dec_valid));
    for (int k = 0; k < int'(PARALLEL); k++) begin
      if (dec_data[8*k+:8] !== r.data[8*k+:8] || dec_pilot[k] !== r.pilot[k]) begin
        fail($sformatf(
             "word %0d slot %0d (symbol %0d): data %h pilot %b, expected %h %b (state x %s y %s, c x %0d y %0d, lock %0d)",
             r.word,
             k,
             r.word * PARALLEL + longint'(k),
             dec_data[8*k+:8],
             dec_pilot[k],
             r.data[8*k+:8],
             r.pilot[k],
             r.state[0].name(),
             r.state[1].name(),
             r.correction[0],
             r.correction[1],
             r.frame_lock
             ));
        break;
      end
      symbols_compared++;
    end
    pilots_flagged += $countones(r.pilot[PARALLEL-1:0]);
    if (dec_sof !== r.sof) begin
      fail($sformatf("word %0d: o_dec_sof %b, expected %b", r.word, dec_sof, r.sof));
    end else if (r.sof) begin
      sofs_seen++;
      if (dec_sof_slot !== SEL_W'(r.sof_slot))
        fail($sformatf(
             "word %0d: o_dec_sof_slot %0d, expected %0d", r.word, dec_sof_slot, r.sof_slot));
    end
  endtask

  // Slicer levels and errors
  task automatic check_slicer();
    int c = now - LAT_SLICE;
    mrd_pilot_result r;
    if (!results.exists(c) || cleared(c, now)) begin
      if (slc_valid !== 1'b0) fail("o_slc_valid set with no word due");
      return;
    end
    r = results[c];
    if (slc_valid !== r.valid) fail($sformatf("word %0d: o_slc_valid %b", r.word, slc_valid));
    for (int k = 0; k < int'(PARALLEL); k++) begin
      for (int o = 0; o < 2; o++) begin
        mrd_cr_sym_t level = (o == 0) ? slc_level_x[k] : slc_level_y[k];
        mrd_cr_sym_t err = (o == 0) ? slc_err_x[k] : slc_err_y[k];
        if ($isunknown(
                level
            ) || $isunknown(
                err
            ) || lane(
                level, 0
            ) != r.level_re[o][k] || lane(
                level, 1
            ) != r.level_im[o][k] || lane(
                err, 0
            ) != r.err_re[o][k] || lane(
                err, 1
            ) != r.err_im[o][k]) begin
          fail($sformatf(
               "word %0d slot %0d output %0d: level (%0d, %0d) error (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
               r.word,
               k,
               o,
               lane(
                   level, 0
               ),
               lane(
                   level, 1
               ),
               lane(
                   err, 0
               ),
               lane(
                   err, 1
               ),
               r.level_re[o][k],
               r.level_im[o][k],
               r.err_re[o][k],
               r.err_im[o][k]
               ));
          return;
        end
        slicer_compared++;
      end
    end
  endtask

  // Squared error sums
  task automatic check_err_sq();
    int c = now - LAT_ERR_SQ;
    mrd_pilot_result r;
    if (!results.exists(c) || cleared(c, now)) begin
      if (err_sq_valid !== 1'b0) fail("o_err_sq_valid set with no word due");
      return;
    end
    r = results[c];
    err_sums_compared++;
    if (err_sq_valid !== r.valid || err_sq_x !== 32'(r.err_sq[0]) ||
        err_sq_y !== 32'(r.err_sq[1]) || err_count !== 8'(r.err_count))
      fail($sformatf(
           "word %0d: err_sq valid %b x %0d y %0d count %0d, expected %b %0d %0d %0d",
           r.word,
           err_sq_valid,
           err_sq_x,
           err_sq_y,
           err_count,
           r.valid,
           r.err_sq[0],
           r.err_sq[1],
           r.err_count
           ));
  endtask

  // Status, events and the ADC-side frame
  task automatic check_status();
    int c = now - LAT_STATUS;
    mrd_pilot_result r;
    bit exp_adc_sof;
    if (!results.exists(c) || cleared(c, now)) begin
      if ({framed_x, framed_y, frame_lock, swap, same_pol, slip_x, slip_y, loss_of_frame,
           announce, adc_sof} !== '0 || xy_offset !== '0 || pilot_err_inc_x !== '0 ||
          pilot_err_inc_y !== '0)
        fail("status or events set after reset");
      return;
    end
    r = results[c];
    status_compared++;
    if (framed_x !== r.framed[0] || framed_y !== r.framed[1] || frame_lock !== r.frame_lock ||
        swap !== r.swap || same_pol !== r.same_pol || xy_offset !== 8'(r.xy_offset))
      fail($sformatf(
           "word %0d: framed %b%b lock %b swap %b same %b offset %0d, expected %b%b %b %b %b %0d (states %s %s)",
           r.word,
           framed_x,
           framed_y,
           frame_lock,
           swap,
           same_pol,
           xy_offset,
           r.framed[0],
           r.framed[1],
           r.frame_lock,
           r.swap,
           r.same_pol,
           r.xy_offset,
           r.state[0].name(),
           r.state[1].name()
           ));
    if (slip_x !== r.slip[0] || slip_y !== r.slip[1] || pilot_err_inc_x !== 5'(r.err_inc[0]) ||
        pilot_err_inc_y !== 5'(r.err_inc[1]) || loss_of_frame !== r.loss_of_frame ||
        announce !== r.announce)
      fail($sformatf(
           "word %0d: slip %b%b err_inc %0d %0d loss %b announce %b, expected %b%b %0d %0d %b %b",
           r.word,
           slip_x,
           slip_y,
           pilot_err_inc_x,
           pilot_err_inc_y,
           loss_of_frame,
           announce,
           r.slip[0],
           r.slip[1],
           r.err_inc[0],
           r.err_inc[1],
           r.loss_of_frame,
           r.announce
           ));
    exp_adc_sof = r.adc_sof && r.frame_lock;
    if (adc_sof !== exp_adc_sof) begin
      fail($sformatf("word %0d: o_adc_sof %b, expected %b", r.word, adc_sof, exp_adc_sof));
    end else if (exp_adc_sof) begin
      adc_sofs_seen++;
      if (r.adc_sof_announced) adc_announced_seen++;
      if (adc_sof_slot !== SEL_W'(r.adc_sof_slot) || adc_sof_announced !== r.adc_sof_announced)
        fail($sformatf(
             "word %0d: o_adc_sof_slot %0d announced %b, expected %0d %b",
             r.word,
             adc_sof_slot,
             adc_sof_announced,
             r.adc_sof_slot,
             r.adc_sof_announced
             ));
    end

    // Coverage
    for (int o = 0; o < 2; o++) begin
      if (r.slip[o]) slips_seen[o]++;
      if (r.err_inc[o] > 0) err_inc_seen[o]++;
    end
    if (r.announce) announces_seen++;
    if (r.loss_of_frame) losses_seen++;
    if (r.swap) swaps_seen++;
    if (r.same_pol) same_pol_seen++;
    if (r.xy_offset != 0) offsets_seen++;
    if (r.xy_offset != 0) offset_signs[(r.xy_offset>0)?0 : 1]++;
    if (r.xy_offset > int'(BLOCK_LEN) / 2 || r.xy_offset < -int'(BLOCK_LEN) / 2) offset_wraps++;
    if (r.loss_of_frame) begin
      losses_by[int'(r.lost_by[1])*2+int'(r.lost_by[0])-1]++;
      loss_halves[r.loss_slot/BLOCK_LEN%2]++;
    end
    if (r.announce) announces_by[int'(r.announce_by[1])*2+int'(r.announce_by[0])-1]++;
    for (int o = 0; o < 2; o++) if (r.slip[o]) slip_halves[r.slip_slot[o]/BLOCK_LEN%2]++;
    if (r.slip[0] || r.slip[1] || r.loss_of_frame || r.announce || r.err_inc[0] > 0 ||
        r.err_inc[1] > 0)
      events_seen++;
  endtask

  // Line source and channel

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  bit  gauss_spare_valid = 1'b0;
  real gauss_spare;

  function automatic real gaussian();
    real radius, angle;
    if (gauss_spare_valid) begin
      gauss_spare_valid = 1'b0;
      return gauss_spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * PI * uniform();
    gauss_spare = radius * $sin(angle);
    gauss_spare_valid = 1'b1;
    return radius * $cos(angle);
  endfunction

  function automatic point_t corner(int q, mrd_format_e format);
    point_t p;
    int level = (format == FMT_QPSK) ? QPSK_LEVEL : QAM_OUTER;
    p.re = (q == 0 || q == 3) ? level : -level;
    p.im = (q == 0 || q == 1) ? level : -level;
    return p;
  endfunction

  function automatic point_t data_point(mrd_format_e format);
    point_t p;
    if (format == FMT_QPSK) return corner(int'($urandom_range(3)), format);
    p.re = (2 * int'($urandom_range(3)) - 3) * QAM_S;
    p.im = (2 * int'($urandom_range(3)) - 3) * QAM_S;
    return p;
  endfunction

  // Multiply by j^r
  function automatic point_t turn(point_t p, int r);
    point_t t;
    case (r & 3)
      1: begin
        t.re = -p.im;
        t.im = p.re;
      end
      2: begin
        t.re = -p.re;
        t.im = -p.im;
      end
      3: begin
        t.re = p.im;
        t.im = -p.re;
      end
      default: t = p;
    endcase
    return t;
  endfunction

  function automatic int noisy(int v, real sigma);
    real value = real'(v);
    int  rounded;
    if (sigma > 0.0) value += sigma * gaussian();
    rounded = int'($floor(value + 0.5));
    return (rounded > CR_MAX) ? CR_MAX : (rounded < CR_MIN) ? CR_MIN : rounded;
  endfunction

  // Transmitter state
  longint line = 0;
  mrd_format_e tx_format = FMT_QPSK;
  longint switch_at = -1;
  mrd_format_e switch_format = FMT_QPSK;
  frame_word_e frame_kind[longint];
  int word_pols[longint];
  damage_t damage[longint];
  bit drop_word;
  slip_plan_t slip_plans[longint];
  burst_plan_t burst_plans[longint];
  point_t line_now[2];
  point_t line_before[2];

  // Channel state per output
  int source_pol[2];
  int delay[2];
  int rotation[2];
  real sigma = 0.0;
  longint line_of[2];

  // A frame word other than the start word goes on the polarizations of its mask, both by default
  function automatic frame_word_e kind_of(longint frame, int pol);
    if (word_pols.exists(frame) && ((word_pols[frame] >> pol) & 1) == 0) return WORD_START;
    return frame_kind.exists(frame) ? frame_kind[frame] : WORD_START;
  endfunction

  function automatic point_t line_symbol(int pol, longint index, mrd_format_e format);
    longint position = index % FRAME_SYMBOLS;
    int j = int'(position / BLOCK_SYMBOLS);
    int q;
    if (position % BLOCK_SYMBOLS != 0) return data_point(format);
    if (j >= int'(WORD_LEN)) return corner(0, format);
    case (kind_of(
        index / FRAME_SYMBOLS, pol
    ))
      WORD_ANNOUNCE: q = word_quadrant(announce_word(pol), j);
      WORD_CORRUPT: q = int'($urandom_range(3));
      default: q = word_quadrant(start_word(pol), j);
    endcase
    if (damage.exists(index / FRAME_SYMBOLS) && damage[index/FRAME_SYMBOLS].turned[j])
      q += int'($urandom_range(3, 1));
    return corner(q & 3, format);
  endfunction

  // Next line symbol of both polarizations, and what each output receives
  function automatic void next_symbol(output point_t received[2]);
    if (switch_at >= 0 && line == switch_at) begin
      tx_format = switch_format;
      switch_at = -1;
    end
    line_before = line_now;
    for (int pol = 0; pol < 2; pol++) line_now[pol] = line_symbol(pol, line, tx_format);
    for (int o = 0; o < 2; o++) begin
      longint index = line - longint'(delay[o]);
      point_t p = (delay[o] != 0) ? line_before[source_pol[o]] : line_now[source_pol[o]];
      line_of[o] = index;
      if (index % BLOCK_SYMBOLS == 0 && damage.exists(
              index / FRAME_SYMBOLS
          ) && damage[index/FRAME_SYMBOLS].dropped[4'((index%FRAME_SYMBOLS)/BLOCK_SYMBOLS)])
        drop_word = 1'b1;
      if (index % BLOCK_SYMBOLS == 0 && slip_plans.exists(index / FRAME_SYMBOLS)) begin
        slip_plan_t plan = slip_plans[index/FRAME_SYMBOLS];
        if (plan.output_index == o && plan.pilot == int'((index % FRAME_SYMBOLS) / BLOCK_SYMBOLS))
          rotation[o] += plan.delta;
      end
      if (index % BLOCK_SYMBOLS == 0 && burst_plans.exists(index / FRAME_SYMBOLS)) begin
        burst_plan_t burst = burst_plans[index/FRAME_SYMBOLS];
        int j = int'((index % FRAME_SYMBOLS) / BLOCK_SYMBOLS) - burst.first;
        if (burst.output_index == o && j >= 0 && j < burst.length[0]) p = turn(p, burst.delta[0]);
        else if (burst.output_index == o && j >= burst.length[0] &&
                 j < burst.length[0] + burst.length[1])
          p = turn(p, burst.delta[1]);
      end
      p = turn(p, rotation[o]);
      received[o].re = noisy(p.re, sigma);
      received[o].im = noisy(p.im, sigma);
    end
    line++;
  endfunction

  // Receiver format bus and scheduled commit
  mrd_format_e committed = FMT_QPSK;
  longint commit_line = -1;
  mrd_format_e commit_format = FMT_QPSK;
  int commit_lead = 0;
  int commit_now_slot = -1;
  mrd_format_e marker_format = FMT_QPSK;

  // Episode state
  episode_e episode;
  int episode_cycles = 0;
  int episode_budget = 0;
  int lock_cycle = -1;
  int framed_cycle = -1;
  int gap_left = 0;
  int gap_permille = 3;
  damage_e damage_kind;
  int damage_count = 0;
  edge_e edge_kind;
  int edge_count = 0;
  int edge_slot[2];
  int edge_target[2];
  int edge_first[2];
  resume_e resume_kind;
  int resume_count = 0;
  int resume_hunts[RESUME_COUNT];
  longint resume_loss = -1;
  bit resume_done = 1'b0;
  longint steer_first = -1;
  longint steer_last = -1;
  int pilot_slot = 0;
  int resume_pilot = 0;
  bit hunt_seen = 1'b0;
  bit timeout_seen = 1'b0;
  mrd_cr_sym_t sent[2][BLOCK_LEN];
  int slip_percent = 0;
  int burst_percent = 0;
  int bursts_planned = 0;
  int slips_planned = 0;
  bit corrupt_done = 1'b0;
  int episode_losses = 0;
  bit announce_done = 1'b0;
  int restart_at = -1;
  int loss_count = 0;
  int announce_count = 0;
  int offset_count = 0;
  int offset_kind = 0;
  bit hunt_drop_done = 1'b0;

  function automatic void start_episode(episode_e kind);
    episode = kind;
    episodes_seen[kind]++;
    episode_cycles = 0;
    lock_cycle = -1;
    framed_cycle = -1;
    corrupt_done = 1'b0;
    episode_losses = 0;
    announce_done = 1'b0;
    gap_permille = (kind == EP_GAPS) ? 40 : 3;
    slip_percent = (kind == EP_PLAIN || kind == EP_NOISE) ? 40 : 10;
    burst_percent = (kind == EP_PLAIN || kind == EP_NOISE || kind == EP_GAPS) ? 50 : 0;
    if (kind == EP_SEARCH_EDGE || kind == EP_WORD_ERRORS || kind == EP_RESUME_EDGE ||
        kind == EP_LOSS) begin
      gap_permille = 0;
      slip_percent = 0;
    end
    frame_kind.delete();
    word_pols.delete();
    damage.delete();
    slip_plans.delete();
    burst_plans.delete();
    steer_first = -1;
    resume_loss = -1;
    resume_done = 1'b0;
    hunt_seen = 1'b0;
    timeout_seen = 1'b0;
    hunt_drop_done = 1'b0;
    switch_at = -1;
    commit_line = -1;

    // New channel, pilot slot and frame phase
    line += longint'($urandom_range(FRAME_LEN - 1));
    tx_format = mrd_format_e'($urandom_range(1));
    for (int o = 0; o < 2; o++) begin
      source_pol[o] = o;
      delay[o] = 0;
      rotation[o] = int'($urandom_range(3));
    end
    sigma = 0.0;
    case (kind)
      EP_NOISE: sigma = (tx_format == FMT_QPSK) ? 55.0 + 20.0 * uniform() : 24.0 + 8.0 * uniform();
      EP_SWAP: begin
        source_pol[0] = POL_Y;
        source_pol[1] = POL_X;
      end
      EP_OFFSET: begin
        offset_kind = offset_count % 4;
        offset_count++;
        delay[offset_kind%2] = 1;
      end
      EP_SAME_POL: begin
        source_pol[1] = int'($urandom_range(1));
        source_pol[0] = source_pol[1];
        delay[1] = int'($urandom_range(1));
      end
      default:  ;
    endcase
    if (kind == EP_SEARCH_EDGE) start_edge();

    // At 128 the lost frame's pilot 15 sits in the first block of a word, so
    // the search starts with the second block
    if (kind == EP_RESUME_EDGE && PARALLEL == 128 && floor_mod(
            model.symbol - line, 2 * BLOCK_SYMBOLS
        ) < BLOCK_SYMBOLS)
      line += BLOCK_SYMBOLS;
    if (kind == EP_HUNT_TIMEOUT)
      for (longint f = line / FRAME_SYMBOLS; f < line / FRAME_SYMBOLS + 40; f++)
      frame_kind[f] = WORD_CORRUPT;
    if (kind != EP_NOISE && kind != EP_SEARCH_EDGE && kind != EP_WORD_ERRORS &&
        kind != EP_RESUME_EDGE && $urandom_range(
            2
        ) == 0)
      sigma = (tx_format == FMT_QPSK) ? 40.0 * uniform() : 20.0 * uniform();
    if (kind == EP_RESUME_EDGE) episode_budget = 4 * ACQUIRE_FRAMES * FRAME_WORDS;
    else if (kind == EP_LOSS) episode_budget = 4 * ACQUIRE_FRAMES * FRAME_WORDS;
    else if (kind == EP_WORD_ERRORS || kind == EP_SEARCH_EDGE || kind == EP_HUNT_TIMEOUT)
      episode_budget = 3 * ACQUIRE_FRAMES * FRAME_WORDS;
    else episode_budget = (ACQUIRE_FRAMES + 2 * TRACK_FRAMES + 4) * FRAME_WORDS;
  endfunction

  // Frame plans for the line frame that starts now
  function automatic void plan_frame(longint frame);
    if ($urandom_range(99) < slip_percent) begin
      slip_plan_t plan;
      plan.output_index = int'($urandom_range(1));
      plan.pilot = ($urandom_range(3) == 0) ? int'($urandom_range(WORD_LEN - 1, 1)) :
          int'($urandom_range(FRAME_BLOCKS - 1, WORD_LEN));
      plan.delta = int'($urandom_range(3, 1));

      // Every fourth slip starts its run in the last pilots of a frame, so the
      // run goes on past the next start word
      if (slips_planned % 4 == 0) begin
        plan.output_index = slips_planned / 4 % 2;
        plan.pilot = int'($urandom_range(FRAME_BLOCKS - 1, FRAME_BLOCKS - SLIP_CONFIRM + 1));
      end
      slips_planned++;
      slip_plans[frame] = plan;
    end else if ($urandom_range(99) < burst_percent) begin
      burst_plan_t burst;
      burst.output_index = int'($urandom_range(1));
      burst.first = int'($urandom_range(FRAME_BLOCKS - 2 * SLIP_CONFIRM - 2, WORD_LEN));
      burst.length[0] = int'($urandom_range(SLIP_CONFIRM + 1, 1));
      burst.length[1] = int'($urandom_range(SLIP_CONFIRM + 1));
      burst.delta[0] = int'($urandom_range(3, 1));
      burst.delta[1] = (burst.delta[0] + int'($urandom_range(2, 1))) % 4;

      // Every fourth burst stops one pilot short of a slip
      if (bursts_planned % 4 == 0) begin
        burst.output_index = bursts_planned / 4 % 2;
        burst.length[0] = int'(SLIP_CONFIRM) - 1;
      end
      burst_plans[frame] = burst;
      bursts_planned++;
    end
    // A start word seen in HUNT with one of its pilots in an invalid word
    if (episode == EP_GAPS && !hunt_drop_done && model.out[0].state == ACQ_HUNT && !damage.exists(
            frame
        )) begin
      damage_t d = '{turned: '0, dropped: '0};
      d.dropped[$urandom_range(WORD_LEN-1)] = 1'b1;
      damage[frame] = d;
      hunt_drop_done = 1'b1;
    end
    // The announce frame and the one before it carry no forced slip, so the
    // word is found
    if (lock_cycle >= 0 && episode == EP_ANNOUNCE && !announce_done &&
        now - lock_cycle > FRAME_WORDS && !slip_plans.exists(
            frame - 1
        )) begin
      slip_plans.delete(frame);
      announce_done = 1'b1;
      frame_kind[frame] = WORD_ANNOUNCE;
      word_pols[frame] = announce_count % 3 + 1;
      if (announce_count % 2 != 0) damage[frame] = make_damage(DAMAGE_ONE_TURNED);
      announce_count++;
      switch_at = (frame + longint'(ANNOUNCE_LEAD)) * FRAME_SYMBOLS;
      switch_format = (tx_format == FMT_QPSK) ? FMT_16QAM : FMT_QPSK;
      commit_line = switch_at;
      commit_format = switch_format;
      // mrd_ctl changes the bus when it launches the commit, AHEAD cycles
      // before the marker arrives, and the pilot takes it a cycle early
      commit_lead = int'($urandom_range(AHEAD, 1));
      format_switches++;
    end
    if (lock_cycle >= 0 && episode == EP_WORD_ERRORS && !corrupt_done &&
        now - lock_cycle > FRAME_WORDS) begin
      corrupt_done = 1'b1;
      damage_kind  = damage_e'(damage_count % int'(DAMAGE_COUNT));
      damage_count++;
      damage_runs[damage_kind]++;
      for (int f = 0; f < CORRUPT_FRAMES; f++) damage[frame+longint'(f)] = make_damage(damage_kind);
    end
    if (lock_cycle >= 0 && episode == EP_RESUME_EDGE && !corrupt_done &&
        now - lock_cycle > FRAME_WORDS) begin
      corrupt_done = 1'b1;
      for (int f = 0; f < CORRUPT_FRAMES; f++) frame_kind[frame+longint'(f)] = WORD_CORRUPT;
    end

    // One start word short of the limit, one good word, then past the limit,
    // on both polarizations or on one
    if (lock_cycle >= 0 && episode == EP_LOSS && !corrupt_done && now - lock_cycle > FRAME_WORDS)
    begin
      corrupt_done = 1'b1;
      for (int f = 0; f < int'(FRAME_MISS_LIMIT) + CORRUPT_FRAMES; f++) begin
        if (f == int'(FRAME_MISS_LIMIT) - 1) continue;
        frame_kind[frame+longint'(f)] = WORD_CORRUPT;
        word_pols[frame+longint'(f)]  = (loss_count % 3 == 0) ? 3 : loss_count % 3;
      end
      loss_count++;
    end
  endfunction

  function automatic damage_t make_damage(damage_e kind);
    damage_t d = '{turned: '0, dropped: '0};
    logic [3:0] first = 4'($urandom_range(WORD_LEN - 1));
    logic [3:0] second = first + 4'($urandom_range(WORD_LEN - 1, 1));
    case (kind)
      DAMAGE_ONE_TURNED: d.turned[first] = 1'b1;
      DAMAGE_TWO_TURNED: begin
        d.turned[first]  = 1'b1;
        d.turned[second] = 1'b1;
      end
      DAMAGE_TURNED_AND_DROPPED: begin
        d.turned[first]   = 1'b1;
        d.dropped[second] = 1'b1;
      end
      default: begin
        d.turned[first]   = 1'b1;
        d.turned[second]  = 1'b1;
        d.dropped[second] = 1'b1;
      end
    endcase
    return d;
  endfunction

  // A slot search steered to a chosen count at one or two slots, right
  // after a restart. Every other slot sees random data.
  function automatic void start_edge();
    edge_kind = edge_e'(edge_count % int'(EDGE_COUNT));
    edge_count++;
    edge_runs[edge_kind]++;
    edge_slot[0] = int'($urandom_range(BLOCK_LEN - 1));
    edge_slot[1] = (edge_slot[0] + int'($urandom_range(BLOCK_LEN - 1, 1))) % int'(BLOCK_LEN);
    edge_target[1] = -1;
    edge_first = '{0, 0};
    case (edge_kind)
      EDGE_BELOW: edge_target[0] = SEARCH_WIN - 1;
      EDGE_AT: edge_target[0] = SEARCH_WIN;
      EDGE_TIE: begin
        edge_target[0] = SEARCH_WIN + 1;
        edge_target[1] = SEARCH_WIN + 1;
      end
      default: begin
        edge_target[0] = SEARCH_WIN + 2;
        edge_target[1] = SEARCH_WIN + 1;
      end
    endcase
    pilot_slot = (edge_target[1] == edge_target[0] && edge_slot[1] < edge_slot[0]) ?
        edge_slot[1] : edge_slot[0];
    resume_pilot = ($urandom_range(1) == 0) ? 0 : int'($urandom_range(FRAME_BLOCKS - 1));
    steer_first = block_ceil(model.symbol);
    steer_last = steer_first + longint'(SEARCH_BLOCKS) * BLOCK_SYMBOLS - 1;
  endfunction

  // Steered symbol n for output o
  function automatic mrd_cr_sym_t steered(bit o, longint n);
    int position = int'(n % BLOCK_SYMBOLS);
    int block = int'((n - steer_first) / BLOCK_SYMBOLS);
    point_t p = data_point(model.format);
    mrd_cr_sym_t s;
    for (int e = 0; e < 2; e++) begin
      if (edge_target[e] < 0 || position != edge_slot[e] || n < steer_first) continue;
      if (block >= edge_first[e] && block < edge_first[e] + edge_target[e])
        return sent[o][position];
      while (quadrant_of(
          p.re, p.im
      ) == quadrant_of(
          int'(sent[o][position].re), int'(sent[o][position].im)
      ))
      p = data_point(model.format);
    end
    s.re = CR_W'(p.re);
    s.im = CR_W'(p.im);
    return s;
  endfunction

  // Steering of the searches that follow the loss of frame at pilot symbol m
  function automatic void start_resume(longint m);
    resume_kind = resume_e'(resume_count % int'(RESUME_COUNT));
    resume_count++;
    resume_loss = m;
    edge_slot[0] = int'($urandom_range(BLOCK_LEN - 1));
    edge_slot[1] = (edge_slot[0] + 1) % int'(BLOCK_LEN);
    edge_target = '{SEARCH_WIN, -1};
    edge_first = '{(resume_kind == RESUME_LATE) ? SEARCH_BLOCKS - SEARCH_WIN : SEARCH_BLOCKS, 0};
    pilot_slot = edge_slot[0];
    resume_pilot = ($urandom_range(1) == 0) ? 0 : int'($urandom_range(FRAME_BLOCKS - 1));
    steer_first = block_ceil(m + 1);
    steer_last = steer_first +
        longint'((resume_kind == RESUME_LATE) ? 1 : 2) * longint'(SEARCH_BLOCKS) * BLOCK_SYMBOLS - 1;
  endfunction

  // Pilot 15 of the sixth missed start word, when it falls in the next word
  function automatic longint loss_ahead();
    longint first;
    if (model.out[0].state != ACQ_FRAMED || model.out[0].misses != int'(FRAME_MISS_LIMIT) - 1)
      return -1;
    first = model.out[0].frame_start + longint'(WORD_LEN) * BLOCK_SYMBOLS - BLOCK_SYMBOLS;
    if (first < model.symbol)
      first += (model.symbol - first + FRAME_SYMBOLS - 1) / FRAME_SYMBOLS * FRAME_SYMBOLS;
    return (first < model.symbol + longint'(PARALLEL)) ? first : -1;
  endfunction

  function automatic bit episode_done();
    if (episode_cycles >= episode_budget) return 1'b1;
    if (commit_line >= 0) return 1'b0;
    case (episode)
      EP_WORD_ERRORS, EP_SEARCH_EDGE, EP_HUNT_TIMEOUT:
      return (episode != EP_WORD_ERRORS || corrupt_done) && lock_cycle >= 0 &&
          now - lock_cycle > 3 * FRAME_WORDS && (episode != EP_WORD_ERRORS ||
          now - lock_cycle > (CORRUPT_FRAMES + 2) * FRAME_WORDS || episode_losses > 0);
      EP_RESUME_EDGE: return resume_done && lock_cycle >= 0 && now - lock_cycle > 2 * FRAME_WORDS;
      EP_LOSS:
      return corrupt_done && episode_losses > 0 && lock_cycle >= 0 &&
          now - lock_cycle > 2 * FRAME_WORDS;
      EP_SWAP, EP_OFFSET, EP_SAME_POL:
      return framed_cycle >= 0 && now - framed_cycle > 2 * FRAME_WORDS;
      EP_ANNOUNCE: return announce_done && lock_cycle >= 0 && now - lock_cycle > 5 * FRAME_WORDS;
      EP_NOISE: return lock_cycle >= 0 && now - lock_cycle > 2 * TRACK_FRAMES * FRAME_WORDS;
      default: return lock_cycle >= 0 && now - lock_cycle > TRACK_FRAMES * FRAME_WORDS;
    endcase
  endfunction

  // Stimulus
  int episodes = 0;
  int trace = 0;

  task automatic idle_cycle(bit hold_reset, bit hold_preset);
    point_t received[2];
    rst_n = !hold_reset;
    preset_n = !hold_preset;
    restart_in = 1'($urandom_range(1));
    side_in = mrd_side_t'($urandom);
    for (int k = 0; k < int'(PARALLEL); k++) begin
      next_symbol(received);
      x_in[k] = mrd_cr_sym_t'($urandom);
      y_in[k] = mrd_cr_sym_t'($urandom);
      if (received[0].re == CR_MAX + 1) fail("stimulus: symbol out of range");
    end
    if (hold_preset) committed = FMT_QPSK;
    format_in = committed;
    marker_format = hold_preset ? FMT_QPSK : format_in;
    model.reset(committed);
    if (hold_preset) model.preset();
    reset_cycles[now] = 1'b1;
    @(negedge clk);
    if (now > 0) begin
      check_decisions();
      check_slicer();
      check_err_sq();
      check_status();
    end
    @(posedge clk);
    #1;
    now++;
  endtask

  task automatic run_cycle(bit restart_pulse, bit preset_pulse);
    mrd_cr_sym_t word_x[$];
    mrd_cr_sym_t word_y[$];
    mrd_pilot_result r;
    bit garbage;
    point_t received[2];

    rst_n = 1'b1;
    preset_n = !preset_pulse;
    restart_in = restart_pulse;
    side_in = mrd_side_t'($urandom);
    side_in.commit = 1'b0;
    side_in.commit_slot = 7'($urandom_range(PARALLEL - 1));

    // A HUNT timeout under many invalid pilots, then start words again
    if (episode == EP_HUNT_TIMEOUT && !timeout_seen) begin
      gap_permille = (model.out[0].state == ACQ_HUNT) ? 150 : 0;
      if (model.out[0].state == ACQ_HUNT) hunt_seen = 1'b1;
      if (hunt_seen && model.out[0].state == ACQ_SEARCH) begin
        timeout_seen = 1'b1;
        hunt_timeouts++;
        gap_permille = 3;
        frame_kind.delete();
      end
    end

    // Gaps
    if (gap_left == 0 && $urandom_range(999) < gap_permille) gap_left = int'($urandom_range(4, 1));
    side_in.valid = gap_left == 0;
    if (gap_left > 0) gap_left--;
    garbage = !side_in.valid && $urandom_range(1) != 0;
    if (!side_in.valid) invalid_words++;

    // Scheduled format commit, with the bus changed ahead of the marker
    if (commit_line >= 0 && commit_line < line + longint'(PARALLEL) * (longint'(commit_lead) + 1))
      committed = commit_format;
    drop_word = 1'b0;
    if (episode == EP_RESUME_EDGE && corrupt_done && resume_loss < 0 && loss_ahead() >= 0)
      start_resume(loss_ahead());
    for (int k = 0; k < int'(PARALLEL); k++) begin
      longint n = model.symbol + longint'(k);

      // The line resumes after a steered search with its pilots at the chosen slot
      if (steer_first >= 0 && n == steer_last + 1)
        line = longint'($urandom_range(
            1000, 1
        )) * FRAME_SYMBOLS + longint'(resume_pilot) * BLOCK_SYMBOLS - longint'(pilot_slot);
      next_symbol(received);
      if (steer_first >= 0 && n <= steer_last && (episode != EP_RESUME_EDGE || n >= steer_first))
      begin
        for (int o = 0; o < 2; o++) begin
          mrd_cr_sym_t value = steered(1'(o), n);
          received[o].re = int'(value.re);
          received[o].im = int'(value.im);
        end
      end
      if (line_of[0] == commit_line) begin
        side_in.commit = 1'b1;
        side_in.commit_slot = 7'(k);
        commit_line = -1;
        commits_done++;
      end
      x_in[k].re = CR_W'(received[0].re);
      x_in[k].im = CR_W'(received[0].im);
      y_in[k].re = CR_W'(received[1].re);
      y_in[k].im = CR_W'(received[1].im);
      if (garbage) begin
        x_in[k] = mrd_cr_sym_t'($urandom);
        y_in[k] = mrd_cr_sym_t'($urandom);
      end
      sent[0][6'(n%BLOCK_SYMBOLS)] = x_in[k];
      sent[1][6'(n%BLOCK_SYMBOLS)] = y_in[k];
    end
    if (drop_word) begin
      if (side_in.valid) invalid_words++;
      side_in.valid = 1'b0;
    end

    // Other commits: at once while unlocked, or of the same format
    // A commit at once waits until the bus has shown its format for a cycle
    // outside a preset, as it has when mrd_ctl launches it
    if (!side_in.commit && commit_line < 0 && commit_now_slot >= 0 && marker_format == committed)
    begin
      side_in.commit = 1'b1;
      side_in.commit_slot = 7'(commit_now_slot);
      commit_now_slot = -1;
      commits_done++;
    end else if (!side_in.commit && commit_line < 0 && $urandom_range(999) < 3) begin
      side_in.commit = 1'b1;
      commits_done++;
    end
    format_in = committed;

    for (int k = 0; k < int'(PARALLEL); k++) begin
      word_x.push_back(x_in[k]);
      word_y.push_back(y_in[k]);
    end
    if (trace != 0 && (side_in.commit || restart_pulse || preset_pulse))
      $display(
          "cycle %0d word %0d: commit %b slot %0d format %s, restart %b, preset %b",
          now,
          model.word_index(),
          side_in.commit,
          side_in.commit_slot,
          committed.name(),
          restart_pulse,
          preset_pulse
      );
    r = model.push_word(side_in, word_x, word_y, committed, restart_pulse);
    marker_format = preset_pulse ? FMT_QPSK : format_in;
    if (preset_pulse) begin
      model.preset();
      committed = FMT_QPSK;
    end
    results[now] = r;
    if (episode == EP_SEARCH_EDGE && steer_first >= 0 && model.symbol > steer_last &&
        model.symbol <= steer_last + longint'(PARALLEL)) begin
      if (model.out[0].state == ACQ_HUNT) edge_hunts++;
      else edge_misses++;
      if (trace != 0)
        $display(
            "cycle %0d: edge search %s slots %0d %0d targets %0d %0d: x %s slot %0d",
            now,
            edge_kind.name(),
            edge_slot[0],
            edge_slot[1],
            edge_target[0],
            edge_target[1],
            model.out[0].state.name(),
            model.out[0].slot
        );
    end
    if (episode == EP_RESUME_EDGE && resume_loss >= model.symbol - longint'(PARALLEL) &&
        resume_loss < model.symbol) begin
      if (!r.loss_of_frame || model.out[0].search_first != steer_first)
        fail($sformatf("stimulus: no loss of frame at the predicted pilot symbol %0d", resume_loss
             ));
      frame_kind.delete();
    end
    if (episode == EP_RESUME_EDGE && steer_first >= 0 && model.symbol > steer_last &&
        model.symbol <= steer_last + longint'(PARALLEL)) begin
      resume_done = 1'b1;
      if (model.out[0].state == ACQ_HUNT && model.out[0].slot == edge_slot[0] &&
          model.out[1].state == ACQ_HUNT && model.out[1].slot == edge_slot[0])
        resume_hunts[resume_kind]++;
      else fail($sformatf("stimulus: steered search %s did not end in HUNT", resume_kind.name()));
      if (trace != 0)
        $display(
            "cycle %0d: resumed search %s after loss at %0d, slot %0d from block %0d: x %s",
            now,
            resume_kind.name(),
            resume_loss,
            edge_slot[0],
            edge_first[0],
            model.out[0].state.name()
        );
    end
    if (results.exists(now - 16)) results.delete(now - 16);

    if (r.frame_lock && lock_cycle < 0) begin
      lock_cycle = now;
      locks_by_format[model.format]++;
    end
    if (!r.frame_lock) lock_cycle = -1;
    if (r.framed[0] && r.framed[1] && framed_cycle < 0) framed_cycle = now;
    if (r.loss_of_frame) episode_losses++;

    @(negedge clk);
    check_decisions();
    check_slicer();
    check_err_sq();
    check_status();
    @(posedge clk);
    #1;
    now++;
    episode_cycles++;
  endtask

  initial begin
    automatic int seed = 1;
    automatic string kind_arg = "";
    automatic int only_kind = -1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("EPISODES=%d", episodes)) episodes = 4 * int'(EP_COUNT);
    void'($value$plusargs("TRACE=%d", trace));

    // +KIND=<episode name> runs that episode only
    if ($value$plusargs("KIND=%s", kind_arg)) begin
      for (episode_e k = episode_e'(0); k < EP_COUNT; k = episode_e'(int'(k) + 1))
      if (k.name() == kind_arg) only_kind = int'(k);
      if (only_kind < 0) begin
        $display("TEST FAILED: unknown episode kind '%s'", kind_arg);
        $finish;
      end
    end
    void'($urandom(seed));
    $display("tb_mrd_pilot: PARALLEL=%0d SEED=%0d EPISODES=%0d", PARALLEL, seed, episodes);
    watchdog_limit = episodes * 3 * ACQUIRE_FRAMES * FRAME_WORDS + 1000;
    model = new(PARALLEL);
    model.status_delay = LAT_STATUS;
    model.verbose = trace;

    rst_n = 1'b0;
    preset_n = 1'b0;
    restart_in = 1'b0;
    side_in = '0;
    x_in = '0;
    y_in = '0;
    format_in = FMT_QPSK;
    for (int i = 0; i < 4; i++) idle_cycle(1'b1, 1'b1);

    for (int e = 0; e < episodes; e++) begin
      automatic
      episode_e
      kind = (only_kind >= 0) ? episode_e'(only_kind) :
          (e < 4 * int'(EP_COUNT)) ? episode_e'(e % int'(EP_COUNT)) : episode_e'($urandom_range(
          EP_COUNT - 1
      ));
      automatic
      episode_start_e
      how = (e == 0) ? START_RESET : episode_start_e'($urandom_range(
          START_PRESET
      ));
      if (kind == EP_SEARCH_EDGE || kind == EP_RESUME_EDGE) how = START_RESTART;
      start_episode(kind);
      if (trace != 0) $display("cycle %0d: episode %s, start %s", now, kind.name(), how.name());

      // Reset, restart or preset in mid-traffic
      case (how)
        START_RESET: begin
          automatic bit with_preset = $urandom_range(3) == 0;
          repeat ($urandom_range(4, 1)) idle_cycle(1'b1, with_preset);
          resets_done++;
          if (with_preset) presets_done++;
        end
        START_PRESET: begin
          run_cycle(1'b1, 1'b1);
          restarts_done++;
          presets_done++;
        end
        default: begin
          run_cycle(1'b1, 1'b0);
          restarts_done++;
        end
      endcase

      // Offset episodes: half of them with the undelayed output at slot 63,
      // so the slot difference wraps
      if (kind == EP_OFFSET && offset_kind >= 2)
        line += floor_mod(model.symbol - line - BLOCK_SYMBOLS + 1, BLOCK_SYMBOLS);

      // The receiver takes the transmitter's format at once
      if (kind != EP_SEARCH_EDGE && (kind == EP_NOISE || $urandom_range(3) != 0)) begin
        committed = tx_format;
        commit_now_slot = int'($urandom_range(PARALLEL - 1));
      end
      restart_at = ($urandom_range(4) == 0) ? int'($urandom_range(4 * FRAME_WORDS)) : -1;
      if (kind == EP_SEARCH_EDGE || kind == EP_WORD_ERRORS || kind == EP_HUNT_TIMEOUT ||
          kind == EP_RESUME_EDGE)
        restart_at = -1;

      while (!episode_done()) begin
        automatic bit restart_pulse = episode_cycles == restart_at;
        if (restart_pulse) restarts_done++;
        if (line % FRAME_SYMBOLS + longint'(PARALLEL) > FRAME_SYMBOLS || line % FRAME_SYMBOLS == 0)
          plan_frame(line / FRAME_SYMBOLS + ((line % FRAME_SYMBOLS == 0) ? 0 : 1));
        run_cycle(restart_pulse, 1'b0);
      end
    end

    // Drain
    for (int i = 0; i < LAT_ERR_SQ + 2; i++) run_cycle(1'b0, 1'b0);

    // Coverage
    if (only_kind == int'(EP_RESUME_EDGE) || (only_kind < 0 && episodes >= 4 * int'(EP_COUNT)))
      for (int k = 0; k < int'(RESUME_COUNT); k++)
      if (resume_hunts[k] == 0) fail($sformatf("resumed search %0d never reached HUNT", k));
    if (sofs_seen == 0 || adc_sofs_seen == 0) fail("no start of frame");
    if (only_kind < 0) begin
      if (locks_by_format[FMT_QPSK] == 0 || locks_by_format[FMT_16QAM] == 0)
        fail("frame lock not reached in both formats");
      if (slips_seen[0] == 0 || slips_seen[1] == 0) fail("slips not seen on both outputs");
      if (err_inc_seen[0] == 0 || err_inc_seen[1] == 0)
        fail("pilot errors not seen on both outputs");
      if (announces_seen == 0 || adc_announced_seen == 0)
        fail("no announce word or announced frame");
      if (losses_seen == 0) fail("no loss of frame");
      if (swaps_seen == 0 || same_pol_seen == 0 || offsets_seen == 0)
        fail("swap, same polarization or offset not seen");
      if (model.commits == 0 || format_switches == 0) fail("no format commit");
    end
    if (only_kind < 0 && episodes >= 4 * int'(EP_COUNT)) begin
      for (int d = 0; d < int'(DAMAGE_COUNT); d++)
      if (damage_runs[d] == 0) fail($sformatf("word damage pattern %0d not run", d));
      if (edge_hunts == 0 || edge_misses == 0) fail("steered searches did not give both outcomes");
      if (hunt_timeouts == 0) fail("no HUNT timeout");
      for (int o = 0; o < 2; o++) begin
        if (model.out[o].words_found_after_five == 0)
          fail($sformatf("output %0d: no start word found after five misses", o));
        if (model.out[o].words_found_one_off == 0)
          fail($sformatf("output %0d: no start word found with one mismatch", o));
        if (model.out[o].runs_short == 0)
          fail($sformatf("output %0d: no run of %0d pilots", o, SLIP_CONFIRM - 1));
      end
      if (losses_by[0] == 0 || losses_by[1] == 0)
        fail("loss of frame not seen from each output alone");
      if (PARALLEL > BLOCK_LEN && (loss_halves[0] == 0 || loss_halves[1] == 0))
        fail("loss of frame not seen at both pilots of a word");
      if (PARALLEL > BLOCK_LEN && (slip_halves[0] == 0 || slip_halves[1] == 0))
        fail("slip not seen at both pilots of a word");
      if (announces_by[0] == 0 || announces_by[1] == 0)
        fail("announce word not seen on each output alone");
      if (model.out[0].announces_one_off + model.out[1].announces_one_off == 0)
        fail("no announce word found with one mismatch");
      if (model.out[0].slips_across_word + model.out[1].slips_across_word == 0)
        fail("no slip confirmed across a start word");
      if (offset_signs[0] == 0 || offset_signs[1] == 0 || offset_wraps == 0)
        fail("slot offset not seen positive, negative and wrapped");
      if (model.out[0].words_kept_by_invalid + model.out[1].words_kept_by_invalid == 0)
        fail("no start word kept by leaving out an invalid pilot");
      if (model.out[0].run_skips + model.out[1].run_skips == 0)
        fail("no invalid reference pilot inside a run");
      if (model.out[0].words_at_hunt_entry == 0 || model.out[1].words_at_hunt_entry == 0)
        fail("no start word matched by the first 16 pilots of a HUNT");
      if (model.out[0].matches_blocked + model.out[1].matches_blocked == 0)
        fail("no start word match prevented by an invalid pilot");
      if (model.out[0].timeouts_with_invalid + model.out[1].timeouts_with_invalid == 0)
        fail("no HUNT timeout with invalid pilots");
      if (model.commits_invalid == 0) fail("no commit marker in an invalid word");
    end

    $display("tb_mrd_pilot: %0d words, %0d symbols, %0d slicer values, %0d error sums compared",
             words_compared, symbols_compared, slicer_compared, err_sums_compared);
    $display(
        "tb_mrd_pilot: %0d status words, %0d with events, %0d pilots flagged, %0d sof, %0d adc sof (%0d announced)",
        status_compared, events_seen, pilots_flagged, sofs_seen, adc_sofs_seen, adc_announced_seen);
    $display(
        "tb_mrd_pilot: slips %0d/%0d, error increments %0d/%0d, announces %0d, losses %0d, swap %0d, same %0d, offset %0d",
        slips_seen[0], slips_seen[1], err_inc_seen[0], err_inc_seen[1], announces_seen,
        losses_seen, swaps_seen, same_pol_seen, offsets_seen);
    $display(
        "tb_mrd_pilot: locks QPSK %0d 16QAM %0d, %0d invalid words, %0d commits, %0d switches, %0d restarts, %0d resets, %0d presets",
        locks_by_format[FMT_QPSK], locks_by_format[FMT_16QAM], invalid_words, model.commits,
        format_switches, restarts_done, resets_done, presets_done);
    $display(
        "tb_mrd_pilot: steered searches %0d to HUNT, %0d not; %0d HUNT timeouts; damage runs %0d %0d %0d %0d",
        edge_hunts, edge_misses, hunt_timeouts, damage_runs[0], damage_runs[1], damage_runs[2],
        damage_runs[3]);
    $display("tb_mrd_pilot: resumed searches at the threshold to HUNT: late %0d, next %0d",
             resume_hunts[RESUME_LATE], resume_hunts[RESUME_NEXT]);
    $display(
        "tb_mrd_pilot: losses by x %0d y %0d both %0d, at pilots %0d %0d; slips at pilots %0d %0d; announces by x %0d y %0d both %0d",
        losses_by[0], losses_by[1], losses_by[2], loss_halves[0], loss_halves[1], slip_halves[0],
        slip_halves[1], announces_by[0], announces_by[1], announces_by[2]);
    $display(
        "tb_mrd_pilot: offsets positive %0d negative %0d wrapped %0d; commits in invalid words %0d",
        offset_signs[0], offset_signs[1], offset_wraps, model.commits_invalid);
    for (int o = 0; o < 2; o++)
    $display(
        "tb_mrd_pilot: output %0d: matched at HUNT entry %0d, found after five misses %0d, one off %0d (announce %0d), kept by invalid %0d, runs of %0d %0d, slips across the word %0d, run skips %0d, blocked matches %0d, timeouts with invalid %0d",
        o,
        model.out[o].words_at_hunt_entry,
        model.out[o].words_found_after_five,
        model.out[o].words_found_one_off,
        model.out[o].announces_one_off,
        model.out[o].words_kept_by_invalid,
        SLIP_CONFIRM - 1,
        model.out[o].runs_short,
        model.out[o].slips_across_word,
        model.out[o].run_skips,
        model.out[o].matches_blocked,
        model.out[o].timeouts_with_invalid
    );
    if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (symbols_compared == 0 || status_compared == 0 || slicer_compared == 0)
      $display("TEST FAILED: nothing compared");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
