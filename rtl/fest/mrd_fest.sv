// Fourth-power FFT frequency estimator. We capture N consecutive valid
// equalizer words, load their fourth powers in bit-reversed order, and run one
// radix-2 butterfly per cycle per polarization from ping-pong parity banks.
// The last stage feeds the peak tracker, the peak's neighbours are read back
// for interpolation, and an estimate above the floor goes to the NCO.
module mrd_fest
  import mrd_pkg::*;
  import mrd_fest_pkg::*;
#(
    parameter int unsigned PARALLEL = 128
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Equalizer output
    input  logic                       i_valid,
    input  mrd_sym_t    [PARALLEL-1:0] i_x,
    input  mrd_sym_t    [PARALLEL-1:0] i_y,
    // Settings and request
    input  logic        [         1:0] i_size,
    input  logic                       i_enable,
    input  logic        [    US_W-1:0] i_interval_us,
    input  logic                       i_req,
    input  logic                       i_restart,
    // Estimate
    output logic                       o_valid,
    output logic signed [   NCO_W-1:0] o_freq,
    output logic                       o_floor,
    output logic                       o_floor_event
);

  localparam int unsigned CAP_DEPTH = FEST_N_MAX / PARALLEL;
  localparam int unsigned WADDR_W = $clog2(CAP_DEPTH);
  localparam int unsigned PAIRS = PARALLEL / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned LOAD_LAT = 6;
  localparam int unsigned BFLY_LAT = 5;
  localparam int unsigned LOAD_DRAIN = LOAD_LAT;
  localparam int unsigned FFT_DRAIN = BFLY_LAT;
  // The last stage also waits for the peak pipeline, whose bin the neighbour
  // reads need.
  localparam int unsigned PEAK_DRAIN = BFLY_LAT + 5;
  localparam int unsigned NB_LAT = 2;
  localparam int unsigned NB_READS = 2;

  // Interval timer
  logic                          start;
  logic            [PRESC_W-1:0] presc_r;
  logic            [   US_W-1:0] us_r;
  logic            [        4:0] us_mod_r;
  logic                          us_tick;
  logic                          req_pend_r;
  mrd_fest_state_e               state_r;
  mrd_fest_state_e               state_nxt;
  logic                          busy;

  // Every 25th microsecond is one cycle longer, so 25 us are exactly 10,376
  // cycles of the 415.04 MHz clock.
  assign us_tick = (us_mod_r == 5'(US_LONG_EVERY - 1)) ? (presc_r == PRESC_W'(US_CYCLES))
                                                     : (presc_r == PRESC_W'(US_CYCLES - 1));

  assign start = (state_r == FEST_IDLE) && !i_restart
      && (req_pend_r || i_req || (i_enable && (us_r >= i_interval_us)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presc_r    <= '0;
      us_r       <= '1;
      us_mod_r   <= '0;
      req_pend_r <= 1'b0;
    end else begin
      req_pend_r <= !start && !i_restart && (req_pend_r || i_req);
      if (start || i_restart) begin
        presc_r  <= PRESC_W'(1);
        us_r     <= '0;
        us_mod_r <= '0;
      end else if (us_tick) begin
        presc_r  <= '0;
        us_r     <= (us_r == '1) ? us_r : us_r + 1'b1;
        us_mod_r <= (us_mod_r == 5'(US_LONG_EVERY - 1)) ? '0 : us_mod_r + 1'b1;
      end else begin
        presc_r <= presc_r + 1'b1;
      end
    end
  end

  // Phase control
  logic [        1:0] size_r;
  logic [COUNT_W-1:0] cnt_r;
  logic [COUNT_W-1:0] cnt_nxt;
  logic [STAGE_W-1:0] stage_r;
  logic [WADDR_W-1:0] cap_addr_r;
  logic [COUNT_W-1:0] half;
  logic [STAGE_W-1:0] stages;
  logic [WADDR_W-1:0] cap_last;
  logic               issue;
  logic               last_stage;
  logic [COUNT_W-1:0] phase_end;
  logic               phase_done;
  logic               cap_we;
  logic               interp_done;

  assign half       = COUNT_W'(FEST_HALF_MAX >> 2) << size_r;
  assign stages     = STAGE_W'(FEST_LOG2_MIN) + STAGE_W'(size_r);
  assign cap_last   = WADDR_W'(((WADDR_W + 1)'(CAP_DEPTH >> 2) << size_r) - 1'b1);
  assign issue      = cnt_r < half;
  assign last_stage = stage_r == stages;
  assign cap_we     = (state_r == FEST_CAPTURE) && i_valid;

  always_comb begin
    case (state_r)
      FEST_LOAD: phase_end = half + COUNT_W'(LOAD_DRAIN - 1);
      FEST_FFT:  phase_end = half + COUNT_W'((last_stage ? PEAK_DRAIN : FFT_DRAIN) - 1);
      default:   phase_end = COUNT_W'(NB_READS - 1);
    endcase
  end

  assign phase_done = cnt_r == phase_end;
  assign cnt_nxt    = (state_nxt != state_r || (state_r == FEST_FFT && phase_done)) ? '0
                                                                                    : cnt_r + 1'b1;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      FEST_IDLE:      if (start) state_nxt = FEST_CAPTURE;
      FEST_CAPTURE:   if (cap_we && cap_addr_r == cap_last) state_nxt = FEST_LOAD;
      FEST_LOAD:      if (phase_done) state_nxt = FEST_FFT;
      FEST_FFT:       if (phase_done && last_stage) state_nxt = FEST_NEIGHBOUR;
      FEST_NEIGHBOUR: if (phase_done) state_nxt = FEST_INTERP;
      FEST_INTERP:    if (interp_done) state_nxt = FEST_IDLE;
      default:        state_nxt = FEST_IDLE;
    endcase
    if (i_restart) state_nxt = FEST_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= FEST_IDLE;
      size_r     <= '0;
      cnt_r      <= '0;
      stage_r    <= '0;
      cap_addr_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (start) size_r <= i_size;

      if (state_r == FEST_CAPTURE) begin
        cap_addr_r <= cap_we ? cap_addr_r + 1'b1 : '0;
      end else begin
        cap_addr_r <= '0;
      end

      cnt_r <= cnt_nxt;

      if (state_r == FEST_LOAD && phase_done) begin
        stage_r <= STAGE_W'(1);
      end else if (state_r == FEST_FFT && phase_done) begin
        stage_r <= stage_r + 1'b1;
      end
    end
  end

  // Nothing downstream reads busy. The reference capture below starts on its
  // rising edge, and the testbenches and the capture proof read it by name.
  assign busy = state_r != FEST_IDLE;

  // Capture buffer, driven one cycle ahead so that it can register its own
  // control copies
  logic                  capture_nxt;
  logic                  load_issue;
  logic                  load_issue_nxt;
  logic     [ADDR_W-2:0] pair_index;
  logic     [ADDR_W-2:0] pair_index_nxt;
  mrd_sym_t [       1:0] load_x;
  mrd_sym_t [       1:0] load_y;

  assign capture_nxt    = state_nxt == FEST_CAPTURE;
  assign load_issue     = (state_r == FEST_LOAD) && issue;
  assign load_issue_nxt = (state_nxt == FEST_LOAD) && (cnt_nxt < half);
  assign pair_index     = cnt_r[ADDR_W-2:0];
  assign pair_index_nxt = cnt_nxt[ADDR_W-2:0];

  mrd_fest_cap #(
      .PARALLEL(PARALLEL)
  ) u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_capture_next(capture_nxt),
      .i_valid       (i_valid),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_rd_next     (load_issue_nxt),
      .i_rd_pair_next(pair_index_nxt[PAIR_W-1:0]),
      .i_raddr_next  (WADDR_W'(pair_index_nxt >> PAIR_W)),
      .o_x           (load_x),
      .o_y           (load_y)
  );

  // Fourth powers
  mrd_fest_val_t [1:0] pow_x;
  mrd_fest_val_t [1:0] pow_y;

  for (genvar k = 0; k < 2; k++) begin : g_pow
    mrd_fest_pow4 u_pow_x (
        .i_clk(i_clk),
        .i_sym(load_x[k]),
        .o_val(pow_x[k])
    );

    mrd_fest_pow4 u_pow_y (
        .i_clk(i_clk),
        .i_sym(load_y[k]),
        .o_val(pow_y[k])
    );
  end

  logic [LOAD_LAT-1:0] load_v_r;
  logic [  ADDR_W-2:0] load_pair_r[LOAD_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_v_r <= '0;
    end else if (i_restart) begin
      load_v_r <= '0;
    end else begin
      load_v_r <= {load_v_r[LOAD_LAT-2:0], load_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    load_pair_r[0] <= pair_index;
    for (int i = 1; i < LOAD_LAT; i++) load_pair_r[i] <= load_pair_r[i-1];
  end

  // Butterfly addresses
  logic                 bfly_issue;
  logic [   ADDR_W-1:0] bfly_index;
  logic [   ADDR_W-1:0] span_mask;
  logic [   ADDR_W-1:0] addr_top;
  logic [   ADDR_W-1:0] addr_bot;
  logic [TW_ADDR_W-1:0] tw_index;

  assign bfly_issue = (state_r == FEST_FFT) && issue;
  assign bfly_index = ADDR_W'(cnt_r);
  assign span_mask  = (ADDR_W'(1) << (stage_r - 1'b1)) - 1'b1;
  assign addr_top   = ((bfly_index & ~span_mask) << 1) | (bfly_index & span_mask);
  assign addr_bot   = addr_top | (span_mask + 1'b1);
  assign tw_index   = TW_ADDR_W'((bfly_index & span_mask) << (STAGE_W'(FEST_LOG2_MAX) - stage_r));

  // Twiddle lookup
  logic [TW_ADDR_W-1:0] tw_index_r;
  logic signed [TW_W-1:0] tw_cos_r;
  logic signed [TW_W-1:0] tw_sin_r;

  always_ff @(posedge i_clk) begin
    tw_index_r <= tw_index;
    tw_cos_r   <= mrd_twiddle_pkg::TW_COS[tw_index_r];
    tw_sin_r   <= mrd_twiddle_pkg::TW_SIN[tw_index_r];
  end

  logic [BFLY_LAT-1:0] bfly_v_r;
  logic [BFLY_LAT-1:0] bfly_last_r;
  logic [BFLY_LAT-1:0] bfly_first_r;
  logic [BFLY_LAT-1:0] bfly_set_r;
  logic [ADDR_W-1:0] bfly_top_r[BFLY_LAT];
  logic [ADDR_W-1:0] bfly_bot_r[BFLY_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bfly_v_r     <= '0;
      bfly_last_r  <= '0;
      bfly_first_r <= '0;
    end else if (i_restart) begin
      bfly_v_r     <= '0;
      bfly_last_r  <= '0;
      bfly_first_r <= '0;
    end else begin
      bfly_v_r     <= {bfly_v_r[BFLY_LAT-2:0], bfly_issue};
      bfly_last_r  <= {bfly_last_r[BFLY_LAT-2:0], bfly_issue && last_stage};
      bfly_first_r <= {bfly_first_r[BFLY_LAT-2:0], bfly_issue && last_stage && cnt_r == '0};
    end
  end

  always_ff @(posedge i_clk) begin
    bfly_set_r    <= {bfly_set_r[BFLY_LAT-2:0], stage_r[0]};
    bfly_top_r[0] <= addr_top;
    bfly_bot_r[0] <= addr_bot;
    for (int i = 1; i < BFLY_LAT; i++) begin
      bfly_top_r[i] <= bfly_top_r[i-1];
      bfly_bot_r[i] <= bfly_bot_r[i-1];
    end
  end

  // Neighbour reads
  logic              nb_issue;
  logic [ADDR_W-1:0] peak_bin;
  logic [ADDR_W-1:0] nb_addr;
  logic [ADDR_W-1:0] size_mask;
  logic [NB_LAT-1:0] nb_v_r;
  logic [NB_LAT-1:0] nb_left_r;
  logic [NB_LAT-1:0] centre_v_r;
  logic              centre_issue;

  assign nb_issue = state_r == FEST_NEIGHBOUR;
  assign size_mask = (ADDR_W'(1) << stages) - 1'b1;
  assign nb_addr = (cnt_r == '0) ? (peak_bin - 1'b1) & size_mask : (peak_bin + 1'b1) & size_mask;

  // The peak bin itself is read on the second port next to the neighbour it
  // shares no bank with, k-1 for an odd k and k+1 for an even one.
  assign centre_issue = nb_issue && (peak_bin[0] == (cnt_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nb_v_r     <= '0;
      nb_left_r  <= '0;
      centre_v_r <= '0;
    end else if (i_restart) begin
      nb_v_r     <= '0;
      nb_left_r  <= '0;
      centre_v_r <= '0;
    end else begin
      nb_v_r     <= {nb_v_r[NB_LAT-2:0], nb_issue};
      nb_left_r  <= {nb_left_r[NB_LAT-2:0], nb_issue && cnt_r == '0};
      centre_v_r <= {centre_v_r[NB_LAT-2:0], centre_issue};
    end
  end

  // FFT memories
  logic                       rd_set;
  logic          [       1:0] rd_en;
  logic          [ADDR_W-1:0] rd_addr    [2];
  logic                       wr_set;
  logic          [       1:0] wr_en;
  logic          [ADDR_W-1:0] wr_addr    [2];
  mrd_fest_val_t              wr_x       [2];
  mrd_fest_val_t              wr_y       [2];
  mrd_fest_val_t              rd_x       [2];
  mrd_fest_val_t              rd_y       [2];
  mrd_fest_val_t              bfly_x_top;
  mrd_fest_val_t              bfly_x_bot;
  mrd_fest_val_t              bfly_y_top;
  mrd_fest_val_t              bfly_y_bot;
  logic          [ADDR_W-1:0] load_word;

  assign load_word = {load_pair_r[LOAD_LAT-1], 1'b0};

  always_comb begin
    rd_set     = 1'b0;
    rd_en      = '0;
    rd_addr[0] = addr_top;
    rd_addr[1] = addr_bot;
    if (bfly_issue) begin
      rd_set = !stage_r[0];
      rd_en  = 2'b11;
    end else if (nb_issue) begin
      rd_set     = size_r[0];
      rd_en      = {centre_issue, 1'b1};
      rd_addr[0] = nb_addr;
      rd_addr[1] = peak_bin;
    end
  end

  always_comb begin
    wr_set     = 1'b0;
    wr_en      = '0;
    wr_addr[0] = bit_reverse(load_word, size_r);
    wr_addr[1] = bit_reverse(load_word | ADDR_W'(1), size_r);
    wr_x[0]    = pow_x[0];
    wr_x[1]    = pow_x[1];
    wr_y[0]    = pow_y[0];
    wr_y[1]    = pow_y[1];
    if (load_v_r[LOAD_LAT-1]) begin
      wr_en = 2'b11;
    end else if (bfly_v_r[BFLY_LAT-1]) begin
      wr_set     = bfly_set_r[BFLY_LAT-1];
      wr_en      = 2'b11;
      wr_addr[0] = bfly_top_r[BFLY_LAT-1];
      wr_addr[1] = bfly_bot_r[BFLY_LAT-1];
      wr_x[0]    = bfly_x_top;
      wr_x[1]    = bfly_x_bot;
      wr_y[0]    = bfly_y_top;
      wr_y[1]    = bfly_y_bot;
    end
  end

  mrd_fest_mem u_mem_x (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_set (rd_set),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_x),
      .i_wr_set (wr_set),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_x)
  );

  mrd_fest_mem u_mem_y (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_set (rd_set),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_y),
      .i_wr_set (wr_set),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_y)
  );

  // Butterflies
  mrd_fest_bfly u_bfly_x (
      .i_clk (i_clk),
      .i_rst_n(i_rst_n),
      .i_a   (rd_x[0]),
      .i_b   (rd_x[1]),
      .i_cos (tw_cos_r),
      .i_sin (tw_sin_r),
      .i_live(bfly_v_r[BFLY_LAT-2]),
      .o_top (bfly_x_top),
      .o_bot (bfly_x_bot)
  );

  mrd_fest_bfly u_bfly_y (
      .i_clk (i_clk),
      .i_rst_n(i_rst_n),
      .i_a   (rd_y[0]),
      .i_b   (rd_y[1]),
      .i_cos (tw_cos_r),
      .i_sin (tw_sin_r),
      .i_live(bfly_v_r[BFLY_LAT-2]),
      .o_top (bfly_y_top),
      .o_bot (bfly_y_bot)
  );

  // Power and peak
  mrd_fest_val_t               nb_x_r;
  mrd_fest_val_t               nb_y_r;
  logic                        peak_single;
  mrd_fest_val_t               peak_x_top;
  mrd_fest_val_t               peak_y_top;
  logic          [  POW_W-1:0] peak_pow;
  logic          [TOTAL_W-1:0] total;
  logic                        nb_valid;
  logic          [  POW_W-1:0] nb_pow;

  mrd_fest_val_t               centre_x_r;
  mrd_fest_val_t               centre_y_r;

  always_ff @(posedge i_clk) begin
    nb_x_r     <= rd_x[0];
    nb_y_r     <= rd_y[0];
    centre_x_r <= rd_x[1];
    centre_y_r <= rd_y[1];
  end

  assign peak_single = nb_v_r[NB_LAT-1];
  assign peak_x_top  = peak_single ? nb_x_r : bfly_x_top;
  assign peak_y_top  = peak_single ? nb_y_r : bfly_y_top;

  mrd_fest_peak u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pair        (bfly_last_r[BFLY_LAT-1]),
      .i_first       (bfly_first_r[BFLY_LAT-1]),
      .i_single      (peak_single),
      .i_bin_top     (bfly_top_r[BFLY_LAT-1]),
      .i_bin_bot     (bfly_bot_r[BFLY_LAT-1]),
      .i_x_top       (peak_x_top),
      .i_x_bot       (bfly_x_bot),
      .i_y_top       (peak_y_top),
      .i_y_bot       (bfly_y_bot),
      .o_peak_pow    (peak_pow),
      .o_peak_bin    (peak_bin),
      .o_total       (total),
      .o_single_valid(nb_valid),
      .o_single_pow  (nb_pow)
  );

  // Side of the interpolation
  logic side_right;

  mrd_fest_side u_side (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_left    (nb_v_r[NB_LAT-1] && nb_left_r[NB_LAT-1]),
      .i_right   (nb_v_r[NB_LAT-1] && !nb_left_r[NB_LAT-1]),
      .i_centre  (centre_v_r[NB_LAT-1]),
      .i_nb_x    (nb_x_r),
      .i_nb_y    (nb_y_r),
      .i_centre_x(centre_x_r),
      .i_centre_y(centre_y_r),
      .o_right   (side_right)
  );

  // Interpolation and result
  logic                    interp_floor;
  logic signed [NCO_W-1:0] interp_freq;

  mrd_fest_interp u_interp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (nb_issue && cnt_r == '0),
      .i_restart (i_restart),
      .i_size    (size_r),
      .i_peak_pow(peak_pow),
      .i_peak_bin(peak_bin),
      .i_total   (total),
      .i_nb_valid(nb_valid),
      .i_nb_pow  (nb_pow),
      .i_right   (side_right),
      .o_done    (interp_done),
      .o_floor   (interp_floor),
      .o_freq    (interp_freq)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid       <= 1'b0;
      o_floor       <= 1'b0;
      o_floor_event <= 1'b0;
    end else begin
      o_valid       <= interp_done && !interp_floor && !i_restart;
      o_floor_event <= interp_done && interp_floor && !i_restart;
      if (interp_done && !i_restart) o_floor <= interp_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (interp_done) o_freq <= interp_freq;
  end

  // Assertions
  // verilog_format: off
  a_bfly_every_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bfly_issue && cnt_r < half - 1'b1 && !i_restart |=> bfly_issue);

  a_capture_word_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_we && $past(cap_we) && $past(state_r) == FEST_CAPTURE && state_r == FEST_CAPTURE
          |-> cap_addr_r == $past(cap_addr_r) + 1'b1);

  a_capture_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FEST_CAPTURE && !i_valid |=> cap_addr_r == '0);

  a_write_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(load_v_r[LOAD_LAT-1] && bfly_v_r[BFLY_LAT-1]));

  a_no_read_during_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bfly_issue && cnt_r == '0 |-> !(|bfly_v_r) && !(|load_v_r));

  // A reset cycle still computes the next values of the old state, which the
  // reset then drops, so the read-ahead is taken with i_rst_n of its cycle.
  a_load_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_issue == $past(i_rst_n && load_issue_nxt)
          && (!load_issue || pair_index == $past(pair_index_nxt)));

  a_centre_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nb_issue && cnt_r == COUNT_W'(NB_READS - 1) |-> $past(centre_issue) != centre_issue);

  a_restart_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart |=> !busy && !o_valid && !o_floor_event ##1 !o_valid && !o_floor_event);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && o_floor_event));
  // verilog_format: on

`ifndef SYNTHESIS
  // Reference capture. The first busy cycle opens it with the size of the
  // start cycle, an invalid word empties it, and the last stored word, a
  // restart or a reset closes it after its own cycle.
  logic               sva_busy_r;
  logic [        1:0] sva_size_r;
  logic               sva_run_r;
  logic [WADDR_W-1:0] sva_count_r;
  logic [  WADDR_W:0] sva_words_r;
  logic               sva_first;
  logic               sva_capture;
  logic [WADDR_W-1:0] sva_row;
  logic [  WADDR_W:0] sva_words;

  assign sva_first = busy && !sva_busy_r;
  assign sva_capture = sva_first || sva_run_r;
  assign sva_row = sva_first ? '0 : sva_count_r;
  assign sva_words   = sva_first ? (WADDR_W + 1)'((FEST_N_MAX >> 2) / PARALLEL) << sva_size_r
                                 : sva_words_r;

  always_ff @(posedge i_clk) begin
    sva_busy_r  <= busy;
    sva_size_r  <= i_size;
    sva_words_r <= sva_words;
    if (!sva_capture || !i_rst_n || i_restart) begin
      sva_run_r   <= 1'b0;
      sva_count_r <= '0;
    end else if (!i_valid) begin
      sva_run_r   <= 1'b1;
      sva_count_r <= '0;
    end else begin
      sva_run_r   <= (WADDR_W + 1)'(sva_row) + 1'b1 != sva_words;
      sva_count_r <= sva_row + 1'b1;
    end
  end

  // Buffer content as the load reads it: slot pair p of row r is slots 2p and
  // 2p+1 of stored word r of the final valid run
  mrd_sym_t [PARALLEL-1:0] sva_word_x    [CAP_DEPTH];
  mrd_sym_t [PARALLEL-1:0] sva_word_y    [CAP_DEPTH];
  logic     [  PAIR_W-1:0] sva_load_pair;
  logic     [ WADDR_W-1:0] sva_load_row;

  always_ff @(posedge i_clk) begin
    if (sva_capture && i_valid) begin
      sva_word_x[sva_row] <= i_x;
      sva_word_y[sva_row] <= i_y;
    end
  end

  assign sva_load_pair = load_pair_r[1][PAIR_W-1:0];
  assign sva_load_row  = WADDR_W'(load_pair_r[1] >> PAIR_W);

  a_capture_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_v_r[1] |-> load_x == sva_word_x[sva_load_row][2*sva_load_pair+:2]
      && load_y == sva_word_y[sva_load_row][2*sva_load_pair+:2])
  else $error("mrd_fest: load read a word that is not the captured one");

  // Every capture word goes whole to the row of the next stored word, and no
  // RAM writes outside a capture. The RAM ports are named in the assertions
  // alone, so a read that drops assertions keeps no hierarchical reference.
  for (genvar p = 0; p < PAIRS; p++) begin : g_chk_capture
    a_capture_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_capture |-> u_cap.g_pair[p].u_ram.i_en && u_cap.g_pair[p].u_ram.i_we
        && u_cap.g_pair[p].u_ram.i_addr == sva_row
        && u_cap.g_pair[p].wdata.x == i_x[2*p+:2] && u_cap.g_pair[p].wdata.y == i_y[2*p+:2])
    else $error("mrd_fest: capture word not written whole at its row");

    a_capture_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !sva_capture |-> !(u_cap.g_pair[p].u_ram.i_en && u_cap.g_pair[p].u_ram.i_we))
    else $error("mrd_fest: capture RAM written outside a capture");
  end
`endif

  // Cover points
  c_estimate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_valid);

  c_floor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_floor_event);

endmodule
