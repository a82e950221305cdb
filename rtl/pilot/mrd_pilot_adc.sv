// Frame starts of output X projected to the ADC input. The frame is fixed in
// the symbol count once X has found its start word, so the word D cycles ahead
// is checked against its origin. An announce keeps the first symbol of the
// third frame after its own as a target until the projection passes it, so a
// target set before frame lock still marks its frame once lock is there. The
// origin and the new targets are registered on the way in, which is safe
// because X needs a frame to go from its first start word to FRAMED and a
// target lies more than two frames ahead.
module mrd_pilot_adc
  import mrd_pkg::*;
  import mrd_pilot_pkg::*;
#(
    parameter  int unsigned PARALLEL = 128,
    localparam int unsigned WC_W     = SUPER_W - $clog2(PARALLEL),
    localparam int unsigned SEL_W    = $clog2(PARALLEL)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Word count at the pilot input
    input  logic [   WC_W-1:0]              i_word_count,
    // Frame lock from the state registers
    input  logic                            i_lock,
    // Start word of X found, with the pilot's symbol, one cycle after the pilot input
    input  logic                            i_origin_set,
    input  logic [FRAME_W-1:0]              i_origin_symbol,
    input  logic                            i_restart,
    // Announce found at a pilot of each output, with the pilot's symbol, one
    // cycle after the pilot input
    input  logic [        1:0]              i_sched,
    input  logic [        1:0][SUPER_W-1:0] i_sched_symbol,
    output logic                            o_adc_sof,
    output logic [  SEL_W-1:0]              o_adc_sof_slot,
    output logic                            o_adc_sof_announced
);

  localparam int unsigned AHEAD = lat_to_pilot(PARALLEL) + 1;
  localparam int unsigned FRAME_WORDS_W = FRAME_W - SEL_W;

  // Inputs from the trackers. A restart drops the targets of the words before it.
  logic                            origin_set_r;
  logic [FRAME_W-1:0]              origin_symbol_r;
  logic [        1:0]              sched_r;
  logic [        1:0][SUPER_W-1:0] sched_symbol_r;

  always_ff @(posedge i_clk) begin
    origin_symbol_r <= i_origin_symbol;
    sched_symbol_r  <= i_sched_symbol;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_set_r <= 1'b0;
      sched_r      <= '0;
    end else begin
      origin_set_r <= i_origin_set;
      sched_r      <= i_restart ? '0 : i_sched;
    end
  end

  // Origin, the first symbol of a frame of X
  logic [FRAME_W-1:0] origin_r;
  logic [FRAME_W-1:0] origin_nxt;

  assign origin_nxt = origin_set_r ? origin_symbol_r - FRAME_W'(WORD_SPAN) : origin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_r <= '0;
    end else begin
      origin_r <= origin_nxt;
    end
  end

  // Word entering the ADC lanes in the next cycle, as a word count at the
  // pilot input
  logic [WC_W-1:0] ahead;
  logic            start_nxt;

  assign ahead = i_word_count + WC_W'(AHEAD);
  assign start_nxt = ahead[FRAME_WORDS_W-1:0] == origin_nxt[FRAME_W-1:SEL_W];

  // Announce targets
  localparam int unsigned TARGETS = 4;
  localparam logic [SUPER_W-1:0] TARGET_AHEAD = SUPER_W'(ANNOUNCE_LEAD * FRAME_LEN - WORD_SPAN);

  logic [TARGETS-1:0]              target_valid_r;
  logic [TARGETS-1:0][SUPER_W-1:0] target_r;
  logic [TARGETS-1:0]              target_valid_nxt;
  logic [TARGETS-1:0][SUPER_W-1:0] target_nxt;
  logic [TARGETS-1:0]              hit;
  logic                            hit_start;
  logic [        1:0][SUPER_W-1:0] sched_target;
  logic [        1:0]              sched_new;

  always_comb begin
    hit_start = 1'b0;
    for (int e = 0; e < TARGETS; e++) begin
      hit[e] = target_valid_r[e] && (target_r[e][SUPER_W-1:SEL_W] == ahead);
      hit_start |= hit[e] && start_nxt && (target_r[e][SEL_W-1:0] == origin_nxt[SEL_W-1:0]);
    end
    for (int o = 0; o < 2; o++) begin
      sched_target[o] = sched_symbol_r[o] + TARGET_AHEAD;
      sched_new[o] = sched_r[o];
      for (int e = 0; e < TARGETS; e++) begin
        if (target_valid_r[e] && target_r[e] == sched_target[o]) sched_new[o] = 1'b0;
      end
    end
    if (sched_new[0] && sched_target[1] == sched_target[0]) sched_new[1] = 1'b0;
  end

  // Free entries take the new targets in order
  always_comb begin
    logic [1:0] pending;
    target_valid_nxt = target_valid_r & ~hit;
    target_nxt = target_r;
    pending = sched_new;
    for (int e = 0; e < TARGETS; e++) begin
      if (!target_valid_nxt[e] && pending != '0) begin
        target_valid_nxt[e] = 1'b1;
        target_nxt[e] = pending[0] ? sched_target[0] : sched_target[1];
        if (pending[0]) pending[0] = 1'b0;
        else pending[1] = 1'b0;
      end
    end
    if (i_restart) target_valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    target_r <= target_nxt;
  end

  logic start_r;
  logic start_announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_valid_r <= '0;
      start_r <= 1'b0;
      start_announced_r <= 1'b0;
      o_adc_sof_slot <= '0;
    end else begin
      target_valid_r <= target_valid_nxt;
      start_r <= start_nxt;
      start_announced_r <= hit_start;
      o_adc_sof_slot <= origin_nxt[SEL_W-1:0];
    end
  end

  assign o_adc_sof = start_r && i_lock;
  assign o_adc_sof_announced = start_announced_r && i_lock;

  // Assertions
`ifndef SYNTHESIS
  a_target_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched_new != '0 |-> $countones(
      target_valid_r & ~hit
  ) + $countones(
      sched_new
  ) <= TARGETS)
  else $error("mrd_pilot_adc: no room for an announce target");

  a_announced_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adc_sof_announced |-> o_adc_sof)
  else $error("mrd_pilot_adc: announced flag without a frame start");
`endif

endmodule
