// Acquisition and tracking state of one equalizer output. The pilots of a
// word (two at 128) go through the same step one after the other, so a start
// word found at the first one already has the second pilot in CONFIRM. The
// pilot window runs beside the state and its word checks are made for every
// pilot before the steps, so the steps only select. A loss of frame on either
// output resets the state after the first loss slot, and events of later
// pilots in the word are dropped.
module mrd_pilot_track
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned BPW      = blocks_per_word(PARALLEL)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_restart,
    // Search result, enters HUNT before the first pilot of this word with
    // the pilots that passed since the search ended
    input  logic                        i_hunt,
    input  logic          [PHASE_W-1:0] i_hunt_slot,
    input  mrd_window_t                 i_hunt_window,
    input  logic          [ HUNT_W-1:0] i_hunt_count,
    // Pilots of this word in slot order
    input  logic          [    BPW-1:0] i_present,
    input  logic          [    BPW-1:0] i_drop,
    input  mrd_pilot_t    [    BPW-1:0] i_pilot,
    input  logic                        i_loss,
    output mrd_track_t                  o_state,
    output mrd_track_t                  o_start,
    output mrd_track_t    [    BPW-1:0] o_after,
    output logic          [    BPW-1:0] o_loss,
    output mrd_track_ev_t [    BPW-1:0] o_event,
    output logic                        o_stop
);

  localparam logic [HUNT_W-1:0] HUNT_LAST = HUNT_W'(HUNT_LIMIT - 1);
  localparam logic [HUNT_W-1:0] HUNT_FULL = HUNT_W'(WORD_LEN - 1);
  localparam logic [INDEX_W-1:0] INDEX_LAST_WORD = INDEX_W'(WORD_LEN - 1);
  localparam logic [INDEX_W-1:0] INDEX_FIRST_REF = INDEX_W'(WORD_LEN);
  localparam logic [MISS_W-1:0] MISS_LAST = MISS_W'(FRAME_MISS_LIMIT - 1);
  localparam logic [RUN_W:0] RUN_SLIP = (RUN_W + 1)'(SLIP_CONFIRM);

  function automatic mrd_track_t lost(mrd_track_t s);
    mrd_track_t n;
    n          = s;
    n.state    = ACQ_SEARCH;
    n.corr     = '0;
    n.run_len  = '0;
    n.run_corr = '0;
    n.misses   = '0;
    return n;
  endfunction

  function automatic mrd_track_t hunt_load(mrd_track_t s, logic [PHASE_W-1:0] slot,
                                           logic [HUNT_W-1:0] count);
    mrd_track_t n;
    n            = s;
    n.state      = ACQ_HUNT;
    n.slot       = slot;
    n.hunt_count = count;
    return n;
  endfunction

  typedef struct packed {
    mrd_track_t    state;
    mrd_track_ev_t ev;
  } step_t;

  // One pilot
  function automatic step_t step(mrd_track_t s, mrd_pilot_t pilot, mrd_check_t check);
    mrd_track_t n;
    mrd_track_ev_t ev;
    logic [RUN_W:0] grown;
    n  = s;
    ev = '0;
    case (s.state)
      ACQ_HUNT: begin
        n.hunt_count = s.hunt_count + 1'b1;
        // Fewer than 16 pilots in HUNT cannot match, which stands for the
        // cleared window
        if (s.hunt_count >= HUNT_FULL && check.match != '0) begin
          n.state = ACQ_CONFIRM;
          n.pol = !check.match[0];
          n.corr = check.acquire_corr[!check.match[0]];
          n.index = INDEX_FIRST_REF;
          ev.acquire = 1'b1;
        end else if (s.hunt_count == HUNT_LAST) begin
          n.state = ACQ_SEARCH;
          ev.timeout = 1'b1;
        end
      end
      ACQ_CONFIRM: begin
        n.index = s.index + 1'b1;
        if (s.index == INDEX_LAST_WORD) begin
          if (check.match[s.pol]) begin
            n.state    = ACQ_FRAMED;
            n.misses   = '0;
            n.run_len  = '0;
            n.run_corr = '0;
            ev.framed  = 1'b1;
          end else begin
            n.state      = ACQ_HUNT;
            n.hunt_count = '0;
          end
        end
      end
      ACQ_FRAMED: begin
        n.index = s.index + 1'b1;
        if (s.index == INDEX_LAST_WORD) begin
          if (check.start_close[s.pol][s.corr]) begin
            n.misses = '0;
          end else if (check.announce_close[s.pol][s.corr]) begin
            n.misses = '0;
            ev.announce = 1'b1;
          end else if (s.misses == MISS_LAST) begin
            n = lost(n);
            ev.loss = 1'b1;
          end else begin
            n.misses = s.misses + 1'b1;
          end
        end else if (s.index >= INDEX_FIRST_REF && pilot.valid) begin
          // Reference pilot
          if (pilot.quad == s.corr) begin
            ev.errors = s.run_len;
            n.run_len = '0;
          end else begin
            if (s.run_len != '0 && s.run_corr == pilot.quad) begin
              grown = s.run_len + 1'b1;
            end else begin
              ev.errors  = s.run_len;
              grown      = 1;
              n.run_corr = pilot.quad;
            end
            if (grown == RUN_SLIP) begin
              n.corr    = pilot.quad;
              n.run_len = '0;
              ev.slip   = 1'b1;
            end else begin
              n.run_len = grown[RUN_W-1:0];
            end
          end
        end
      end
      default: ;
    endcase
    return '{state: n, ev: ev};
  endfunction

  // Pilot window and its word checks, ahead of the steps
  mrd_window_t           window_r;
  mrd_window_t [  BPW:0] window;
  mrd_check_t  [BPW-1:0] check;

  assign window[0] = i_hunt ? i_hunt_window : window_r;

  for (genvar b = 0; b < BPW; b++) begin : g_window
    assign window[b+1] = i_present[b] ? shift_in(window[b], i_pilot[b]) : window[b];
    assign check[b] = window_check(window[b+1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else begin
      window_r <= window[BPW];
    end
  end

  // Pilot chain
  mrd_track_t state_r;
  mrd_track_t start;
  mrd_track_t [BPW:0] chain;
  mrd_track_ev_t [BPW-1:0] raw_event;

  always_comb begin
    if (i_restart) begin
      start = '0;
    end else if (i_hunt) begin
      start = hunt_load(state_r, i_hunt_slot, i_hunt_count);
    end else begin
      start = state_r;
    end
  end

  always_comb begin
    mrd_track_t walk;
    walk = start;
    chain[0] = start;
    for (int b = 0; b < BPW; b++) begin
      step_t result;
      result = step(walk, i_pilot[b], check[b]);
      if (i_present[b]) begin
        walk = result.state;
        raw_event[b] = result.ev;
      end else begin
        raw_event[b] = '0;
      end
      chain[b+1] = walk;
    end
  end

  for (genvar b = 0; b < BPW; b++) begin : g_event
    assign o_loss[b]  = raw_event[b].loss;
    assign o_event[b] = i_drop[b] ? '0 : raw_event[b];
  end

  assign o_start = start;
  assign o_after = chain[BPW:1];
  assign o_stop  = i_hunt && !i_restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_loss) begin
      state_r <= lost(chain[BPW]);
    end else begin
      state_r <= chain[BPW];
    end
  end

  assign o_state = state_r;

  // Assertions
`ifndef SYNTHESIS
  mrd_track_ev_t any_event;

  always_comb begin
    any_event = '0;
    for (int b = 0; b < BPW; b++) any_event |= raw_event[b];
  end

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r.state))
  else $error("mrd_pilot_track: unknown acquisition state");

  a_misses_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r.misses <= MISS_LAST)
  else $error("mrd_pilot_track: miss count out of range");

  a_corr_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (state_r.corr != $past(
      state_r.corr
  )) |-> $past(
      i_restart || i_loss || any_event.slip || any_event.acquire
  ))
  else $error("mrd_pilot_track: correction changed without a slip, restart or acquisition");

  a_errors_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (any_event.errors != '0 || any_event.slip) |-> start.state == ACQ_FRAMED)
  else $error("mrd_pilot_track: pilot errors or slip while not framed");

  a_hunt_from_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hunt && !i_restart |-> state_r.state == ACQ_SEARCH)
  else $error("mrd_pilot_track: search result while not searching");

  a_loss_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_event.loss |-> start.state == ACQ_FRAMED)
  else $error("mrd_pilot_track: loss of frame while not framed");
`endif

endmodule
