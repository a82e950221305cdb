// Frame alignment of both equalizer outputs. Each output has its own
// tracker, and the first loss of frame in a word, on either output, resets
// both after its slot. Frame lock, the pilot marks and the start of frame are
// taken from the state in force before each pilot, because a pilot's own
// changes apply from the symbol after it.
module mrd_pilot_align
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL),
    localparam int unsigned WC_W     = SUPER_W - $clog2(PARALLEL)
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_restart,
    // Word count of the pilots
    input  logic        [   WC_W-1:0]                            i_word_count,
    // Per output, X first
    input  logic        [        1:0]                            i_hunt,
    input  logic        [        1:0][  PHASE_W-1:0]             i_hunt_slot,
    input  mrd_window_t [        1:0]                            i_hunt_window,
    input  logic        [        1:0][   HUNT_W-1:0]             i_hunt_count,
    input  logic        [        1:0][      BPW-1:0]             i_present,
    input  logic        [        1:0][      BPW-1:0][SLOT_W-1:0] i_slot,
    input  mrd_pilot_t  [        1:0][      BPW-1:0]             i_pilot,
    // To the searches, same cycle
    output logic        [        1:0]                            o_enter,
    output logic        [        1:0][   SLOT_W-1:0]             o_enter_slot,
    output logic        [        1:0]                            o_stop,
    // Word plan for the decisions, one cycle after the word
    output logic        [        1:0][          1:0]             o_corr_start,
    output mrd_seg_t    [        1:0][      BPW-1:0]             o_seg,
    output logic                                                 o_loss,
    output logic        [ SLOT_W-1:0]                            o_loss_slot,
    output logic        [    BPW-1:0]                            o_mark,
    output logic        [    BPW-1:0]                            o_sof,
    // Frame origin of X, set when X finds its start word, and announce
    // schedule, same cycle
    output logic                                                 o_origin_set,
    output logic        [FRAME_W-1:0]                            o_origin_symbol,
    output logic        [        1:0]                            o_sched,
    output logic        [        1:0][  SUPER_W-1:0]             o_sched_symbol,
    // Status from the state registers
    output logic        [        1:0]                            o_framed,
    output logic                                                 o_frame_lock,
    output logic                                                 o_swap,
    output logic                                                 o_same_pol,
    output logic signed [        7:0]                            o_xy_offset,
    // Events, one cycle after the word
    output logic        [        1:0]                            o_slip,
    output logic        [        1:0][ERR_INC_W-1:0]             o_err_inc,
    output logic                                                 o_loss_of_frame,
    output logic                                                 o_announce
);

  localparam int unsigned SEL_W = $clog2(PARALLEL);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic locked(mrd_track_t x, mrd_track_t y);
    return x.state == ACQ_FRAMED && y.state == ACQ_FRAMED && !x.pol && y.pol &&
        x.slot == y.slot && x.index == y.index;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SUPER_W-1:0] symbol(logic [WC_W-1:0] word, logic [SEL_W-1:0] slot);
    return {word, slot};
  endfunction

  // Trackers
  mrd_track_t    [       1:0]          state;
  mrd_track_t    [       1:0]          start;
  mrd_track_t    [       1:0][BPW-1:0] after;
  mrd_track_ev_t [       1:0][BPW-1:0] pilot_event;
  logic          [       1:0][BPW-1:0] own_loss;
  logic          [       1:0][BPW-1:0] drop;
  logic                                loss;
  logic          [SLOT_W-1:0]          loss_slot;

  for (genvar o = 0; o < 2; o++) begin : g_track
    mrd_pilot_track #(
        .PARALLEL(PARALLEL)
    ) u_track (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_restart    (i_restart),
        .i_hunt       (i_hunt[o]),
        .i_hunt_slot  (i_hunt_slot[o]),
        .i_hunt_window(i_hunt_window[o]),
        .i_hunt_count (i_hunt_count[o]),
        .i_present    (i_present[o]),
        .i_drop       (drop[o]),
        .i_pilot      (i_pilot[o]),
        .i_loss       (loss),
        .o_state      (state[o]),
        .o_start      (start[o]),
        .o_after      (after[o]),
        .o_loss       (own_loss[o]),
        .o_event      (pilot_event[o]),
        .o_stop       (o_stop[o])
    );
  end

  // First loss of frame in the word. The slot comparisons only need the
  // pilot slots, so they are made before the losses are known and the losses
  // only select.
  logic [    1:0][BPW-1:0]               first;
  logic [BPW-1:0][BPW-1:0]               x_first;
  logic [    1:0][BPW-1:0][1:0][BPW-1:0] after_slot;
  logic [    1:0][BPW-1:0]               chosen;
  logic                                  x_wins;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int b = 0; b < BPW; b++) begin
        first[o][b] = own_loss[o][b];
        for (int e = 0; e < b; e++) first[o][b] &= !own_loss[o][e];
        for (int o2 = 0; o2 < 2; o2++) begin
          for (int b2 = 0; b2 < BPW; b2++) begin
            after_slot[o][b][o2][b2] = i_slot[o][b] > i_slot[o2][b2];
          end
        end
      end
    end
    for (int bx = 0; bx < BPW; bx++) begin
      for (int by = 0; by < BPW; by++) x_first[bx][by] = i_slot[0][bx] <= i_slot[1][by];
    end
    x_wins = |own_loss[0] && !(|own_loss[1]);
    for (int bx = 0; bx < BPW; bx++) begin
      for (int by = 0; by < BPW; by++) x_wins |= first[0][bx] && first[1][by] && x_first[bx][by];
    end
    for (int b = 0; b < BPW; b++) begin
      chosen[0][b] = first[0][b] && x_wins;
      chosen[1][b] = first[1][b] && !x_wins;
    end
    loss = |own_loss;
    loss_slot = '0;
    for (int o = 0; o < 2; o++) begin
      for (int b = 0; b < BPW; b++) begin
        if (chosen[o][b]) loss_slot |= i_slot[o][b];
      end
    end
    for (int o = 0; o < 2; o++) begin
      for (int b = 0; b < BPW; b++) begin
        drop[o][b] = 1'b0;
        for (int o2 = 0; o2 < 2; o2++) begin
          for (int b2 = 0; b2 < BPW; b2++) drop[o][b] |= chosen[o2][b2] && after_slot[o][b][o2][b2];
        end
      end
    end
  end

  // SEARCH entries for the slot searches
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      o_enter[o] = loss;
      o_enter_slot[o] = loss_slot;
      for (int b = 0; b < BPW; b++) begin
        if (pilot_event[o][b].timeout && !loss) begin
          o_enter[o] = 1'b1;
          o_enter_slot[o] = i_slot[o][b];
        end
      end
    end
  end

  // Lock before each pilot of X
  logic [BPW-1:0] lock_before;
  logic [BPW-1:0] mark;
  logic [BPW-1:0] sof;

  always_comb begin
    for (int b = 0; b < BPW; b++) begin
      logic [INDEX_W-1:0] index;
      if (b == 0) begin
        lock_before[b] = locked(state[0], state[1]) && !i_restart;
        index = start[0].index;
      end else begin
        lock_before[b] = locked(after[0][b-1], after[1][b-1]);
        index = after[0][b-1].index;
      end
      mark[b] = lock_before[b] && i_present[0][b];
      sof[b]  = mark[b] && index == '0;
    end
  end

  // Word plan
  logic     [1:0][    1:0] corr_start_r;
  mrd_seg_t [1:0][BPW-1:0] seg_r;

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < 2; o++) begin
      corr_start_r[o] <= start[o].corr;
      for (int b = 0; b < BPW; b++) begin
        seg_r[o][b].present <= i_present[o][b];
        seg_r[o][b].slot <= i_slot[o][b];
        seg_r[o][b].corr <= after[o][b].corr;
      end
    end
    o_loss_slot <= loss_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_loss <= 1'b0;
      o_mark <= '0;
      o_sof  <= '0;
    end else begin
      o_loss <= loss;
      o_mark <= mark;
      o_sof  <= sof;
    end
  end

  assign o_corr_start = corr_start_r;
  assign o_seg = seg_r;

  // Frame origin and announce schedule
  always_comb begin
    o_origin_set = 1'b0;
    o_origin_symbol = '0;
    o_sched = '0;
    o_sched_symbol = '0;
    for (int b = 0; b < BPW; b++) begin
      if (pilot_event[0][b].acquire) begin
        o_origin_set = 1'b1;
        o_origin_symbol = FRAME_W'(symbol(i_word_count, i_slot[0][b][SEL_W-1:0]));
      end
      for (int o = 0; o < 2; o++) begin
        if (pilot_event[o][b].announce) begin
          o_sched[o] = 1'b1;
          o_sched_symbol[o] = symbol(i_word_count, i_slot[o][b][SEL_W-1:0]);
        end
      end
    end
  end

  // Status
  logic both_framed;

  assign o_framed[0] = state[0].state == ACQ_FRAMED;
  assign o_framed[1] = state[1].state == ACQ_FRAMED;
  assign both_framed = &o_framed;
  assign o_frame_lock = locked(state[0], state[1]);
  assign o_swap = both_framed && state[0].pol && !state[1].pol;
  assign o_same_pol = both_framed && (state[0].pol == state[1].pol);
  assign o_xy_offset = both_framed ? $signed(
      {2'b00, state[1].slot}
  ) - $signed(
      {2'b00, state[0].slot}
  ) : '0;

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slip <= '0;
      o_err_inc <= '0;
      o_loss_of_frame <= 1'b0;
      o_announce <= 1'b0;
    end else begin
      o_loss_of_frame <= loss;
      o_announce <= 1'b0;
      for (int o = 0; o < 2; o++) begin
        logic [ERR_INC_W-1:0] errors;
        errors = '0;
        o_slip[o] <= 1'b0;
        for (int b = 0; b < BPW; b++) begin
          errors += ERR_INC_W'(pilot_event[o][b].errors);
          if (pilot_event[o][b].slip) o_slip[o] <= 1'b1;
          if (pilot_event[o][b].announce) o_announce <= 1'b1;
        end
        o_err_inc[o] <= errors;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_mark_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark[0] |-> locked(state[0], state[1]))
  else $error("mrd_pilot_align: pilot marked without frame lock");

  a_errors_framed_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_inc[0] != '0 |-> $past(
      o_framed[0]
  ))
  else $error("mrd_pilot_align: pilot errors on X while not framed");

  a_errors_framed_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_inc[1] != '0 |-> $past(
      o_framed[1]
  ))
  else $error("mrd_pilot_align: pilot errors on Y while not framed");

  a_loss_resets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loss_of_frame |-> !o_framed[0] && !o_framed[1] && !o_frame_lock &&
      state[0].corr == '0 && state[1].corr == '0)
  else $error("mrd_pilot_align: loss of frame left an output framed");

  a_offset_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !both_framed |-> o_xy_offset == '0 && !o_swap && !o_same_pol)
  else $error("mrd_pilot_align: pair status while not both framed");

  a_lock_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_lock |-> both_framed && !o_swap && !o_same_pol && o_xy_offset == '0)
  else $error("mrd_pilot_align: frame lock without a matching pair");
`endif

endmodule
