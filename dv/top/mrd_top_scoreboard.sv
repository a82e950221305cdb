// Decision scoreboard of mrd_top, from the carrier-recovery input to o_dec_*
//
// Compile after mrd_pkg, mrd_cr_model_pkg and mrd_pilot_model_pkg, then call
// sample() once per cycle at the falling edge of the clock:
//
//   mrd_top_scoreboard #(.PARALLEL(PARALLEL)) scoreboard = new();
//   always @(negedge clk)
//     scoreboard.sample(rst_n, preset_n, dut.cr_in_side, dut.cr_in_x, dut.cr_in_y,
//                       dut.cr_blk_cfg, dut.cr_cfg, dut.cr_restart, o_dec_valid,
//                       o_dec_data, o_dec_pilot, o_dec_sof, o_dec_sof_slot);
//
// At the end, scoreboard.report() prints the counts and returns the number of
// mismatches. A run that compared nothing (symbols == 0) must fail.
class mrd_top_scoreboard #(
    int unsigned PARALLEL = 128
);
  localparam int unsigned BPW = mrd_pkg::blocks_per_word(PARALLEL);
  localparam int unsigned SEL_W = $clog2(PARALLEL);
  localparam int LAT_CR = int'(mrd_pkg::lat_cr(PARALLEL));
  localparam int LAT_DEC = int'(mrd_pkg::LAT_PILOT);
  localparam int MAX_REPORTS = 10;

  mrd_cr_model_pkg::mrd_cr_model cr_model;
  mrd_pilot_model_pkg::mrd_pilot_model pilot_model;

  // Compensated words by the cycle they reach the pilot input, and
  // expected decisions by the cycle they leave
  mrd_cr_model_pkg::mrd_cr_word_result pilot_words[int];
  mrd_pilot_model_pkg::mrd_pilot_result expected[int];
  bit filler[int];

  int now;
  int errors;
  int words;
  int symbols;
  int pilots;
  int sofs;
  int quiet_cycles;
  bit in_reset;

  function new();
    cr_model = new(PARALLEL);
    pilot_model = new(PARALLEL);
    now = 0;
    errors = 0;
    words = 0;
    symbols = 0;
    pilots = 0;
    sofs = 0;
    quiet_cycles = 0;
    in_reset = 1'b1;
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR mrd_top_scoreboard cycle %0d: %s", now, message);
  endfunction

  function void compare(logic dec_valid, logic [8*PARALLEL-1:0] dec_data,
                        logic [PARALLEL-1:0] dec_pilot, logic dec_sof,
                        logic [SEL_W-1:0] dec_sof_slot);
    mrd_pilot_model_pkg::mrd_pilot_result r;
    if (!expected.exists(now)) begin
      if (dec_valid !== 1'b0) fail("o_dec_valid set with no word due");
      quiet_cycles++;
      return;
    end
    r = expected[now];
    expected.delete(now);
    if (filler.exists(now)) begin
      filler.delete(now);
      if (dec_valid !== 1'b0) fail("o_dec_valid set for a word cleared by reset");
      quiet_cycles++;
      return;
    end
    words++;
    if (dec_valid !== r.valid)
      fail($sformatf("word %0d: o_dec_valid %b, expected %b", r.word, dec_valid, r.valid));
    for (int k = 0; k < int'(PARALLEL); k++) begin
      if (dec_data[8*k+:8] !== r.data[8*k+:8] || dec_pilot[k] !== r.pilot[k]) begin
        fail($sformatf(
             "word %0d slot %0d: o_dec_data %h pilot %b, expected %h %b",
             r.word,
             k,
             dec_data[8*k+:8],
             dec_pilot[k],
             r.data[8*k+:8],
             r.pilot[k]
             ));
        break;
      end
      symbols++;
    end
    pilots += $countones(r.pilot[PARALLEL-1:0]);
    if (dec_sof !== r.sof) begin
      fail($sformatf("word %0d: o_dec_sof %b, expected %b", r.word, dec_sof, r.sof));
    end else if (r.sof) begin
      sofs++;
      if (dec_sof_slot !== SEL_W'(r.sof_slot))
        fail($sformatf(
             "word %0d: o_dec_sof_slot %0d, expected %0d", r.word, dec_sof_slot, r.sof_slot));
    end
  endfunction

  function void sample (
      logic rst_n, logic preset_n, mrd_pkg::mrd_side_t cr_side,
      mrd_pkg::mrd_sym_t [PARALLEL-1:0] cr_x, mrd_pkg::mrd_sym_t [PARALLEL-1:0] cr_y,
      mrd_pkg::mrd_cr_cfg_t [BPW-1:0] blk_cfg, mrd_pkg::mrd_cr_cfg_t cfg, logic restart,
      logic dec_valid, logic [8*PARALLEL-1:0] dec_data, logic [PARALLEL-1:0] dec_pilot,
      logic dec_sof, logic [SEL_W-1:0] dec_sof_slot);
    mrd_pkg::mrd_sym_t x[$];
    mrd_pkg::mrd_sym_t y[$];
    mrd_pkg::mrd_cr_cfg_t block_cfg[$];
    mrd_cr_model_pkg::mrd_cr_block_result blocks[$];
    mrd_cr_model_pkg::mrd_cr_word_result done[$];
    mrd_pkg::mrd_cr_sym_t pilot_x[$];
    mrd_pkg::mrd_cr_sym_t pilot_y[$];
    mrd_pkg::mrd_side_t pilot_side;
    mrd_pilot_model_pkg::mrd_pilot_result r;

    // Outputs of this cycle come from words that entered before it
    compare(dec_valid, dec_data, dec_pilot, dec_sof, dec_sof_slot);

    // A reset clears every word in flight and restarts the symbol count
    if (rst_n !== 1'b1) begin
      if (!in_reset) begin
        pilot_words.delete();
        foreach (expected[due]) if (due > now) filler[due] = 1'b1;
      end
      in_reset = 1'b1;
      cr_model.reset();
      pilot_model.reset(cfg.format);
      if (preset_n !== 1'b1) pilot_model.preset();
      now++;
      return;
    end
    in_reset = 1'b0;

    // Carrier recovery; a restart acts on blocks whose last word is this one
    if (restart === 1'b1) begin
      cr_model.restart_spread();
      cr_model.restart_unwrap();
    end
    for (int k = 0; k < int'(PARALLEL); k++) begin
      x.push_back(cr_x[k]);
      y.push_back(cr_y[k]);
    end
    for (int b = 0; b < int'(BPW); b++) block_cfg.push_back(blk_cfg[b]);
    cr_model.push_word(x, y, cr_side, block_cfg, blocks, done);
    foreach (done[i]) pilot_words[now-(cr_model.word_count-1-done[i].word)+LAT_CR] = done[i];

    // Pilot input of this cycle: a compensated word, or a word cleared by reset
    if (pilot_words.exists(now)) begin
      pilot_side = pilot_words[now].side;
      pilot_x = pilot_words[now].x;
      pilot_y = pilot_words[now].y;
      pilot_words.delete(now);
    end else begin
      pilot_side = '0;
      for (int k = 0; k < int'(PARALLEL); k++) begin
        pilot_x.push_back('0);
        pilot_y.push_back('0);
      end
      filler[now+LAT_DEC] = 1'b1;
    end
    r = pilot_model.push_word(pilot_side, pilot_x, pilot_y, cfg.format, restart === 1'b1);
    if (preset_n !== 1'b1) pilot_model.preset();
    expected[now+LAT_DEC] = r;
    now++;
  endfunction

  function int report();
    $display("mrd_top_scoreboard: %0d words, %0d symbols, %0d pilots, %0d sof compared, %0d errors",
             words, symbols, pilots, sofs, errors);
    return errors;
  endfunction
endclass
