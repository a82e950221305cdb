// Invalid words at a residual offset while framed, included in tb_mrd_top

// Patterns of i_adc_valid, each held for one phase of the test
typedef enum int {
  GAPS_OFF,
  GAPS_RANDOM,
  GAPS_BURST,
  GAPS_ONE_IN_29,
  GAPS_TWO_IN_64
} gaps_pattern_e;

localparam int unsigned GAPS_BURST_LEN = 7;

gaps_pattern_e gaps_pattern = GAPS_OFF;
real gaps_probability;
int unsigned gaps_burst_left = 0;
int unsigned gaps_offsets[2];
longint gaps_phase_start;
longint gaps_invalid_words = 0;
longint gaps_phase_words[5] = '{default: 0};

function automatic bit gaps_test(string name);
  return name == "gap_offset";
endfunction

function automatic void setup_gaps_test(string name);
  if (!gaps_test(name)) return;
  snr_db = plusarg_real("SNR", 200.0);
  plant.snr_db = snr_db;
endfunction

function automatic longint gaps_phase_cycles();
  return plusarg_int("PHASE_CYCLES", (PARALLEL >= 128) ? 1250 : 7500);
endfunction

function automatic longint gaps_test_cycles(string name);
  if (!gaps_test(name)) return 0;
  return 4 * gaps_phase_cycles() + (longint'(4) << spread_setting[3:0]) * BLOCK_LEN / PARALLEL;
endfunction

// Whether a traffic word goes out valid under the pattern of this phase
function automatic bit gaps_word_valid();
  longint word = cycle - gaps_phase_start;
  bit valid = 1'b1;
  case (gaps_pattern)
    GAPS_RANDOM: valid = pattern_rng.uniform() >= gaps_probability;
    GAPS_BURST: begin
      if (gaps_burst_left == 0 && pattern_rng.uniform() < 0.02) gaps_burst_left = GAPS_BURST_LEN;
      valid = gaps_burst_left == 0;
      if (gaps_burst_left > 0) gaps_burst_left--;
    end
    GAPS_ONE_IN_29: valid = word % 29 != longint'(gaps_offsets[0]);
    GAPS_TWO_IN_64:
    valid = word % 64 != longint'(gaps_offsets[0]) && word % 64 != longint'(gaps_offsets[1]);
    default: ;
  endcase
  if (!valid) begin
    gaps_invalid_words++;
    gaps_phase_words[gaps_pattern]++;
  end
  return valid;
endfunction

// Every valid decision against the transmitters, and with +SCOREBOARD=1
// against the model as well
task automatic test_gap_offset();
  bit ok;
  longint spread_full;
  string names[5];

  names = '{"none", "random", "bursts of 7", "one in 29", "two in 64"};
  acquire = 1'b0;
  configure(format);
  traffic = 1'b1;
  spread_full = cycle * PARALLEL + (longint'(2) << spread_setting[3:0]) * BLOCK_LEN;
  wait_status(32'h3 << STATUS_FRAMED_X, 32'h3 << STATUS_FRAMED_X,
              longint'(ACQUIRE_FRAMES) * FRAME_WORDS, "both outputs framed", ok);
  if (!ok) return;
  run_past(spread_full, 1'b1);
  fec.arm(1'b1, 1'b0);

  for (int phase = GAPS_RANDOM; phase <= GAPS_TWO_IN_64; phase++) begin
    gaps_probability = 0.05 + 0.2 * pattern_rng.uniform();
    gaps_offsets[0] = int'(pattern_rng.next() % 29);
    gaps_offsets[1] = (gaps_offsets[0] + 1 + int'(pattern_rng.next() % 63)) % 64;
    gaps_phase_start = cycle;
    gaps_pattern = gaps_pattern_e'(phase);
    $display("cycle %0d: invalid words %s%s", cycle, names[phase],
             (phase == GAPS_RANDOM) ? $sformatf(", %.1f%%", 100.0 * gaps_probability) : "");
    run_symbols(gaps_phase_cycles() * PARALLEL, 1'b1);
  end
  gaps_pattern = GAPS_OFF;
  run_symbols(longint'(LATENCY + 8) * PARALLEL, 1'b1);
  fec.disarm();

  $display("%0d invalid words: %0d random, %0d in bursts, %0d one in 29, %0d two in 64",
           gaps_invalid_words, gaps_phase_words[GAPS_RANDOM], gaps_phase_words[GAPS_BURST],
           gaps_phase_words[GAPS_ONE_IN_29], gaps_phase_words[GAPS_TWO_IN_64]);
  for (int phase = GAPS_RANDOM; phase <= GAPS_TWO_IN_64; phase++)
  if (gaps_phase_words[phase] == 0) fail($sformatf("no invalid word with pattern %s", names[phase]));
  check_checker(1'b1);
  if (fec.bit_errors != 0)
    fail($sformatf("%0d bit errors in valid words around gaps", fec.bit_errors));
  expect_quiet_counters(1'b0);
endtask

task automatic run_gaps_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "gap_offset": test_gap_offset();
    default: handled = 1'b0;
  endcase
endtask

// Driver hooks: the pattern of this phase, and random samples on its invalid words
function automatic bit gaps_valid(bit valid);
  if (!valid || gaps_pattern == GAPS_OFF) return valid;
  return gaps_word_valid();
endfunction

function automatic void gaps_scramble(bit valid);
  if (valid || gaps_pattern == GAPS_OFF) return;
  for (int k = 0; k < PARALLEL; k++) begin
    adc_xi[8*k+:8] = 8'(pattern_rng.next());
    adc_xq[8*k+:8] = 8'(pattern_rng.next());
    adc_yi[8*k+:8] = 8'(pattern_rng.next());
    adc_yq[8*k+:8] = 8'(pattern_rng.next());
  end
endfunction
