# Mardin-CR

Mardin-CR is the DSP back end of a dual-polarization, baud-rate coherent
receiver for datacenter links. It takes DP-QPSK or DP-16QAM from four ADC
lanes at `PARALLEL` symbols per polarization per clock (128 in the shipped
build, 415 MHz on ASAP7) and delivers hard decisions at a fixed latency. Its
carrier recovery is the serialized blind phase search with spread tracking
and lead/lag unwrapping of *Low Complexity Carrier Recovery System Design for
Baudrate Sampled Coherent Datacenter Interconnects*, sections II and III.

```
 ADC x4 -> mrd_fe -> mrd_eq -> mrd_nco -+-> mrd_sbps ---+-> mrd_unwrap -> mrd_pilot -> decisions
               ^         ^        ^     +-> mrd_spread -+   (delay line)      |
             (cal)   mrd_eqad  mrd_fest                              errors   +--> mrd_ted -> o_pi_code
 APB4 <-> mrd_ctl (registers, commit, sequencer, monitors, interrupt)
```

The specification is in `doc/`: `interface.rst` (ports, frame, registers,
resets, errors), `architecture.rst` (units, latencies, synthesis and layout
flow), `sequencer.rst`, the exact arithmetic in `carrier_recovery.rst`,
`pilot.rst`, `frequency.rst`, `adaptation.rst` and `timing.rst`, and the
verification in `test_plan.rst` and `design_review.rst`. Software sees the
block through `include/mrd_regs.h`.

## Features

- Front end with DC removal, IQ-skew fractional-delay FIR, Gram-Schmidt
  orthogonalization and gain balance.
- 2x2 butterfly equalizer of 11 baud-spaced taps with CMA, radius-directed
  and decision-directed adaptation, leakage, freeze, a polarization guard
  and tap-row swap, shift and rotation.
- Fourth-power FFT frequency estimator (256 to 1,024 points, interpolated
  peak, floor, programmable interval) driving the NCO.
- Serialized blind phase search (four to seven stages, window 8 to 32,
  per-polarization or joint cost), spread and direction estimation with a
  normalized complex average and a vote of head and tail samples, lead/lag
  unwrapping against a smoothed history, predicted angles for blocks
  without an estimate, and sectioned compensation.
- Pilot-aided frame alignment, quadrant and slip correction, Gray demapping,
  format change announced in-band.
- Timing loop with a decision-free detector and Mueller-Muller, driving the
  phase-interpolator code.
- Acquisition sequencer that runs every loop in turn and restarts them on
  loss of lock.
- APB4 registers with shadowed settings committed at frame boundaries.

## Status

Every unit is built, and the chain from ADC word to decision word runs end
to end at every `PARALLEL`: top-level tests at 16 and 128 in CI, and at 32,
64 and the rest of 128 in `make test-long`. The bring-up sequence of the
requirements (a few register writes, `CTRL.ACQUIRE`, a poll of
`STATUS.LOCK`) reaches lock from the centre-spike taps with every plant
impairment on, in both formats, at 16 and at 128 (at 128 on earlier
trees, Results).
Every unit meets the port budgets in `make synth` at 128, and every layout
at 16 of the table holds this tree's logic and meets setup and hold at both
corners with no DRC violation (Results). Release 1.0 is not declared,
because runs of invalid words with laser phase noise, or right after reset
or a far new frequency, can still leave the quadrant count a quarter turn
off, and 16QAM at WINDOW 8 can take a false minimum (known issues).
`doc/test_plan.rst` says which checks run where and what is not tested.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3 with NumPy and SciPy. CI runs `bash .ci/run`, which installs what
it needs, calls `make ci` and prints the CPU time of each step, of the
installs and of the whole run. `make test` builds with Verilator's line,
branch and cover-point counters only where the coverage report reads them
(no counters in `dv/` or `rtl/gen/`, six files at the top level at 16, none
in some unit builds; `doc/test_plan.rst`, Coverage), and `make ci` reads
coverage from those runs. The compiler cache is kept in
`/var/cache/mrd-ccache`, outside the clone. Wall-clock limits are set for
8 CPUs and grow by 8/nproc on fewer, because CI runs its steps side by side.

On all 8 CPUs of a quiet machine, a clean-clone `.ci/run` of commit 1b9cb65
with an empty HOME and a partly warm compiler cache (1,864 hits, 1,158
misses) took 1,239 s wall and 8,114 CPU s: 420 passed, 0 failed (`make
test` 277 tests with 5,092 CPU s and one known failure, coverage 4 checks,
34 of 34 formal jobs with 706 CPU s, 105 mutant kills and 9 proved equal
with 1,858 CPU s, lint with 191 CPU s and elab with 259 CPU s). The commits
after it change documents only. Coverage of that run: 99% of lines (2,531
of 2,556), 98% of branches (1,161 of 1,190) and 19 of 19 cover points. Its
CPU time is within the 10,800 CPU s that two cores give in 90 minutes.

On two CPUs (`taskset -c 6,7` on the 8-core machine, while layouts ran on
the other six), a clean-clone `.ci/run` of the earlier commit 7968820 with
an empty HOME and an empty compiler cache took 4,179 s wall and 8,271 CPU s
(347 passed, 0 failed). That is within the 120-minute limit and the
10,800 CPU s that 2 cores give in 90 minutes. Commit 9458008 adds 13 test runs
that took 353 CPU s in the 8-CPU run (most of it `top_eq_rde_p128` and
`top_preset_commit_s127_p128`) and was not run on two CPUs. The same
two-CPU run before the limits grew with the CPU count failed three jobs on
time-outs alone (`top_fest_period_p128`, the elaboration of mrd_top at 128
and the proof of mutant M006). A run capped at 9 GB of memory on 6 CPUs
lost 31 checks to out-of-memory kills (the top level at 128 and its lint
and elaboration), so CI on that many CPUs needs more than 9 GB.

```
make lint       # Verilator -Wall and slang at PARALLEL 16 and 128
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make test       # every self-checking test in dv/tests/list
make test TEST=slip_sweep DFTS=1e-3 LW=0.5e6 SEED=3
make formal     # SymbiYosys jobs of formal/
make mutants    # the deliberate one-line faults of dv/tests/mutants.tsv
make coverage   # make test, then line, branch and cover-point coverage of rtl/
make ci         # everything CI runs
make test-long  # dv/tests/list_long: the top level at 32, 64 and 128, long sweeps
make ber        # SNR gap to the floating-point model at BER 1e-3
make slip       # cycle slips over 2^22 symbols at 18 offsets in (0, 1e-3], both signs
make slip-fest  # slips over 2^22 symbols with the estimator every 100 us
make false-lock # false losses of lock and false slips over 2^22 symbols at BER 1e-3
make synth      # hierarchical synthesis and slow-corner timing at 128, large units as slices
make pnr-slices PNR_UNITS=mrd_ctl  # OpenROAD flow at 16 of a unit or its layout slice, flat
make pnr-summary PNR_BUILD=build/pnr  # layout table at both corners
make netlist-x UNIT=mrd_ctl         # netlist at 16 leaves reset from X (Icarus)
make netlist-test UNIT=mrd_ctl      # netlist at 16 against its unit test (NET_MODE=compare: beside the RTL)
make netlist-read UNIT=mrd_ctl      # the unit test on the RTL as slang reads it for synthesis
```

`make netlist-x` and `make netlist-test` need `make synth UNIT=<unit> PARALLEL=16`
first, and `make netlist-read` needs no synthesis.

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency L at 16, 32, 64, 128 | 61, 59, 58, 58 cycles, constant in every tested setting and sweep step | at most 64 | `make test TEST=top_qpsk_latency_p128`, `make test-long` |
| BER gap to the floating-point model at BER 1e-3, 2^20 symbols a point | QPSK 0.00 dB, 16QAM 0.00 dB at 16 and 128 (RTL at BER 1e-3: QPSK 9.95 dB, 16QAM 16.88 dB at 16 and 16.89 dB at 128) | 0.2 dB | `make ber` |
| Cycle slips over 2^22 symbols per polarization at \|dfTs\| up to 1e-3, 0.5 MHz, SNR of BER 1e-3 (QPSK 9.95 dB, 16QAM 16.88 dB) | none at 16 and at 128 at any of 18 offsets (±5e-5, ±1e-4, ±2.5e-4, ±5e-4, ±6.5e-4, ±8e-4, ±1e-3, +6.66e-4, −6.68e-4, −7.15e-4, −8.45e-4) in either format (SLIPS 0/0 and no rotation in the checker, 4.13 million symbols per run counted after lock; BER at 16 1.012e-3 to 1.070e-3 in QPSK and 1.005e-3 to 1.299e-3 in 16QAM, at 128 1.007e-3 to 1.071e-3 and 1.005e-3 to 1.309e-3). Run on commit 3b1fa9d, whose RTL is this tree's (774 s at 16 and 713 s at 128, three runs at a time) | none | `make slip LONG_PARALLEL=16`, `make slip LONG_PARALLEL=128` |
| Spread at zero residual, AVG_LOG2 = 9, QPSK 9.8 dB and 16QAM 16.5 dB | every spread below the 0.1 rad deadzone at 16, 64 and 128 | deadzone engages | `make test TEST=cr_deadzone_zero_residual_p128` |
| Forced slips at every pilot position | data restored, no extra slip, at 16 and 128 | within two frames | `make test TEST=slip_sweep_p128` |
| SBPS noise-free error, about 40,000 blocks per size | within the bound plus the input rounding angle | π/(4·2^M) | `make test TEST=cr_sbps_bound_p16` |
| Quadrant steps at dfTs = ±1e-3, noise-free | only at true wraps | invariant | `make test TEST=cr_wrap_noise_free_p16` |
| Frequency estimate, 40 offsets per case at 16 | worst 0.0008 bin (clean QPSK), 0.13 (QPSK 10 dB), 0.12 (clean 16QAM), 0.26 (16QAM 17 dB) | same peak as NumPy | `make test TEST=fest_sweep_qpsk_p16 PLUSARGS="+COUNT=40"` and the other `fest_sweep_*` |
| Estimate within half a bin of ±1/8 turn per symbol, 256, 512 and 1,024 points | worst 0.0020 bin at 16, 0.0013 at 128 | within range | `make test TEST=fest_edge_p16`, `fest_edge_p128` |
| Timing loop after lock, 10 to 50 ppm, at 16 and 128 | mean error at most 0.015 symbol, peak 0.076; ±50 ppm acquired within 3,736 cycles at 128 | 0.025 mean, 0.1 peak | `make test FILTER=ted_` |
| Acquisition from the centre spike, 10 ppm transmitter clock, ISI 0.1, Jones matrix turning 2e-8 rad/symbol | code rate within 1.1% of the clock offset; at 16 BER 1.2e-5 to 5.1e-5 (QPSK 13 dB) and 3.3e-5 to 4.7e-5 (16QAM 20 dB), sampling error at most 0.09 and 0.14 symbol; at 128 BER 1.9e-6 to 2.7e-5 (QPSK) and 2.5e-5 to 3.6e-5 (16QAM), mean sampling error within 0.008 symbol | BER within 1.5 dB of AWGN | `make test FILTER=top_adapt`, `make test-long FILTER=top_adapt` |
| Y rows turned before joint cost against the outputs' phase in TRACK | QPSK 0.536 rad apart, rows turned −0.549, −0.009 rad apart in JOINT; 16QAM 0.570, −0.573, 0.002 | within 0.1 rad | `make test TEST=top_adapt_joint_qpsk`, `top_adapt_joint_16qam`, at 128 `make test-long FILTER=top_adapt_joint` |
| Bring-up sequence of the requirements, every impairment on | QPSK at 16: EVM 2,635 and 2,687 (bound 3,649), BER 8.6e-5 (bound 4.8e-4); 16QAM at 16: EVM 621 and 614 (bound 732), BER 1.6e-4 (bound 3.5e-4); QPSK at 128: EVM 2,628 and 2,645, BER 8.6e-5; 16QAM at 128: EVM 609 and 602, BER 1.1e-4; SLIPS and LOL_COUNT 0 | lock, monitors as the plant | `make test TEST=top_bringup_qpsk`, `top_bringup_16qam`, `make test-long TEST=top_bringup_16qam_p128`, `top_bringup_qpsk_p128` |
| Frequency acquisition over ±0.124 turn per symbol, 1,024 points, at 16 | worst 0.003 bin (QPSK) and 0.135 bin (16QAM) noise-free, 0.015 (QPSK 10 dB), 0.024 (16QAM 19 dB) | 0.05 bin QPSK, 1 bin otherwise | `make test-long FILTER=top_fest_acquire` |
| Slips with the estimator at INTERVAL_US = 100, 2^22 symbols per polarization, dfTs ±1e-3 drifting toward zero, 0.5 MHz, SNR of BER 1e-3 (QPSK 9.95 dB, 16QAM 16.88 dB) | none in either format at 16 and at 128 on the carrier recovery before the vote of head and tail samples and the unwrap history (not run on this RTL; SLIPS 0/0 and no rotation in the checker over about 8.25 million compared symbols a run; BER 1.00e-3 to 1.05e-3 at 16 and 1.05e-3 to 1.15e-3 at 128; seven estimates a run at 16, one at 128) | none | `make slip-fest` |
| False losses of lock and slips, 2^22 symbols, dfTs = 1e-3 | none at 16 and 128 (QPSK 9.8 dB, BER 1.5e-3; 16QAM 16.5 dB, BER 2.5e-3 at 16 and 2.3e-3 at 128) | none | `make false-lock`, `make false-lock PARALLEL=128` |
| Sequencer tests at 128 (`dv/tests/list_long`) | every `top_seq_*_p128` and `top_valid_gap_p128` passed on the tree before the announce hold of mrd_ctl, which acts only after an announce word (13 runs); the joint-polarization fallback (taps slowed in JOINT to their speed in cycles at 16) returns to TRACK 3,504 cycles after the Y phase starts to move, and the loss on the pilot-error rate comes at the 17th error | pass | `make test-long FILTER=top_seq`, `TEST=top_valid_gap_p128` |
| Front-end loops, tap leakage and freeze, each timing detector alone, estimate interval, commit cycle, at the top level at 16 and 128 | pass: DC within 0.18 LSB of the lane mean, ORTHO and GAIN within 0.035 and 4.3% of the plant, skew BER 4.5e-4 corrected against 3.2e-3 uncorrected; 37 and 38 leak steps in 4,004 cycles; code rate within 0.3% of 10 ppm with either detector; estimates 10,376 cycles apart at 25 µs; commits in the boundary cycle | as the plant and the spec | `make test FILTER=top_fe_`, `TEST=top_eq_leak`, `FILTER=top_ted_`, `FILTER=top_fest_period`, `FILTER=top_commit_boundary` |
| Formal (APB completer, interrupt status, commit and its deferral, sequencer progress and failure count, pilot decision word, estimator capture, quadrant chain, unwrap delay line, NCO sideband, SBPS block tracking, tap-step walk, RAM wrappers) | 34 of 34 jobs of CI pass (run of 1b9cb65): 27 unbounded proofs (14 PDR, 13 k-induction, seven of them the quadrant chain at 128 in check groups that hold only together), 3 bounded over one whole tap-step walk (55 cycles at 8, 16 and 32 positions), 2 bounded at 12 cycles (RAM macro branch), 2 cover runs; sizes and depths in `doc/test_plan.rst` | all | `make formal` |
| Line and branch coverage of `rtl/` over the tests of `make test`, and the cover points of `doc/test_plan.rst` | 99% of lines (2,531 of 2,556), 98% of branches (1,161 of 1,190), 19 of 19 cover points (run of 1b9cb65) | 90%, 90%, all | `make coverage` (in `make ci`) |
| Mutants | 114 rows: 105 killed, 9 proved equal to the original (run of 1b9cb65), none waived (M142 by the tap-step walk job at 32 positions and M014 by the SBPS block-tracking job, both on the mutated copy, the others by Yosys at PARALLEL 16 or their only size); the fault of M029, dropped with its line, is back as M173 | survivors get a test or a proof, at most two waived | `make mutants` |
| Synthesized netlists at 16 from X, Icarus | every control output known after reset in all eleven units, mrd_ctl, mrd_eqad, mrd_unwrap, mrd_nco, mrd_pilot, mrd_spread and mrd_ted on this RTL, mrd_fest on an earlier tree whose logic is the same, and mrd_fe, mrd_eq and mrd_sbps on earlier trees that differ in the width of the sideband type `mrd_side_t` only (mrd_eq with its mac slots, mrd_sbps with its rotations and cost slots driven X, because Icarus cannot hold them) | all known | `make netlist-x UNIT=<unit>` |
| Synthesized netlist at 16 against its unit test (Verilator, 3,600 s time-out) | every unit run passes with 0 errors. On this RTL: mrd_ctl `ctl_p16` (1,048,799 cycles), mrd_eqad `eqad_p16` (4,652), mrd_unwrap `cr_unwrap_p16` (9,643), mrd_nco `nco_p16` (152,973), mrd_pilot `pilot_p16` (193,847), mrd_spread `cr_spread_p16` (20,034), mrd_ted `ted_qpsk_p16` (68,575 cycles). On an earlier tree whose logic is the same, mrd_fest, and on earlier trees that differ in the width of `mrd_side_t` only, the others: mrd_sbps `cr_sbps_p16` in two parts after the cost fix (every cell but the rotations, 9,634 cycles and 3,340 angles, then the 14 rotations alone), mrd_fest `fest_floor_p16` (29,519), mrd_fe `fe_p16` (123,638, hierarchical netlist), mrd_eq `eq_p16` (2,000, glue and 32 one-slot `mrd_eq_mac` netlists) | passes | `make netlist-test UNIT=<unit>` (`TEST=fest_floor_p16` for mrd_fest, `NET_RTL=` and `NET_ONLY=mrd_sbps_rotate` for mrd_sbps) |
| Unit test on the RTL as slang reads it for synthesis, at 16 | all eleven units pass with 0 errors (the same tests and cycles as the netlist runs), on the trees of the netlist runs | passes | `make netlist-read UNIT=<unit>` |
| A preset at every offset of a commit marker's trip, then a commit at the next boundary | every decision equal to the model, the second commit launched in the cycle the spec gives, with the marker at symbols 24, 0 and 63 of a block at 16 and at slots 56 and 127 at 128 (offsets 0 to 30 at 128 can meet the boundary inside the trip) | as the spec | `make test TEST=top_preset_commit`, `top_preset_commit_first`, `top_preset_commit_last`, `top_preset_commit_p128`, `top_preset_commit_s127_p128` |
| A format written after its announce word, with another shadow write just before the start of frame F + 2 | both commit in one launch at the announced start of F + 3, every decision equal to the model, at 16 and 128 (at 128 the RTL before the fix launched the other write at F + 2 and left the format pending) | as the spec | `make test TEST=top_format_late`, `top_format_late_p128`, `ctl_format_late_p128`, `ctl_announce_hold_p128` |
| Gaps of invalid words with a residual offset, no noise (random 5 to 25%, bursts of 7, one word in 29, two in 64, random samples on invalid words) | no wrong decision of a valid word, decisions equal to the bit-exact model, at 16 (QPSK +5e-4, 16QAM −6e-4) and 128 (QPSK −6e-4 and −1e-3, 16QAM +7e-4) | none | `make test TEST=top_gap_offset_qpsk`, `top_gap_offset_16qam`, `top_gap_offset_qpsk_p128`, `top_gap_offset_16qam_p128`, `top_gap_offset_1e3_p128` |
| Gaps inside the refill of the spread average after a restart, an `AVG_LOG2` commit or a new frequency, residual offset, no noise | no wrong decision of a valid word, decisions equal to the bit-exact model: QPSK and 16QAM at 16 after each of the three clears (dfTs 7e-4, −9e-4, −6e-4, 8e-4, 1e-3, −5e-4), the three clears in turn at 128 (QPSK −8e-4), and the unit runs at 16 and 128 | none | `make test TEST=top_gap_fill_commit_qpsk` and the other `top_gap_fill_*`, `cr_fill_gap_p16`, `cr_fill_gap_p128` |
| Gaps inside refills of the spread average with noise (40 `AVG_LOG2` refills, 5 to 10% invalid words, SNR of BER 1e-3, 0.5 MHz, dfTs ±1e-3) | no turn of an output, SLIPS 0, every decision word equal to the bit-exact model, BER 1.90e-3 in QPSK (bound 2.58e-3) and 8.03e-3 in 16QAM (bound 9.88e-3) at 16, and with 80 refills at 128 1.58e-3 (bound 2.45e-3) and 5.45e-3 (bound 8.70e-3) | model BER at 0.2 dB less SNR | `make test TEST=top_gap_refill_qpsk`, `top_gap_refill_16qam`, `make test-long TEST=top_gap_refill_qpsk_p128`, `top_gap_refill_16qam_p128` |
| Long gaps at zero residual: six of 40 to 160 blocks after the average is full, AWGN 20 dB (QPSK) or 26 dB (16QAM), no phase noise | no slip, no wrong decision of a valid word, decisions equal to the bit-exact model, at 16 | none | `make test TEST=top_gap_long_qpsk`, `top_gap_long_16qam` |
| Random invalid words with a short average: 16QAM, `AVG_LOG2` 2, 23% invalid words, dfTs = −4e-4, no noise | no wrong decision of a valid word, decisions equal to the bit-exact model, at 16 | none | `make test TEST=top_gap_avg2_16qam` |
| Gaps of 2 to 6 blocks right after a manual NCO write that moves the residual between 0 and ±8e-4, or after the first one or two valid blocks, no noise | no slip, no wrong decision of a valid word, `freq_step` and `freq_far` as the flag model, at 16 | none | `make test TEST=top_gap_after_write`, `top_gap_after_pair` |
| Slips at the offsets where the earlier carrier recovery slipped, each point from reset | none: QPSK 2^19 symbols at −7.15e-4, 2.5e-4, −5e-4, 8e-4, −1e-3; 16QAM 2^21 at −2.5e-4, 6.5e-4, −8e-4, 1e-3 | none | `make test TEST=top_qpsk_slip_offsets`, `top_16qam_slip_offsets` |
| Tap-window accesses around an acquisition restart | every write completing in or after the restart cycle lands, a read returns the tap of the cycle before its completion, at 16 and 128 | as the spec | `make test TEST=ctl_tap_order_p16`, `ctl_tap_order_p128`, `top_tap_restart`, `top_tap_restart_p128` |
| Manual NCO writes that leave the frequency unchanged, AVG_LOG2 2 to 4, residual 6e-4, and pairs of writes to 0x000100 and back to 0 before one block start | no flag, RESID_FREQ within the range of the residual in every read, at 16 and 128 (pairs at 16) | as the spec | `make test TEST=top_nco_rewrite`, `top_nco_rewrite_p128`, `top_nco_rewrite_pair`, `nco_rewrite_pair_p16`, `nco_rewrite_pair_p32` |
| Radius-directed steps and the Mueller-Muller detector at the top level | main taps started at 1.078 in MODE 2 follow the mean path of the RDE rule at 1.110 of its pace (1.067 at 128) and end within 0.004 of its fixed point, EVM falls from 338 to 80 (predicted drop 264); with the xy row giving an asymmetry of ∓400 in mode 3 the loop locks at −0.195 and +0.197 symbol against the Mueller-Muller prediction of ∓0.192, where the decision-free detector (peak 59) cannot balance it | as the model | `make test TEST=top_eq_rde`, `top_eq_rde_p128`, `top_ted_mm_asym`, `make test-long TEST=top_ted_mm_asym_p128` |

Synthesis at 128 before placement, slow corner, 2.409 ns
(`make synth UNIT=<unit>`, then `make synth-summary`, which fails on a
negative slack). mrd_fe, mrd_eq and mrd_sbps are synthesized as glue plus
repeated slices (`SYN_SLICES_<unit>` in the Makefile), and the summary
counts each slice as often as the design instantiates it. The port budgets
of `syn/constraint.sdc` changed from 40% of the period on every port to
halves that add up to the period, with registered boundaries where one side
is a register (`doc/architecture.rst`, Synthesis and layout). Every unit
and slice below was timed under the present constraints and meets.
mrd_unwrap and mrd_ted ran on this RTL, and mrd_nco on it but for an
elaboration check added since, which adds no logic. The other rows ran on
earlier trees whose files of those units are this tree's, but for the
sideband type `mrd_side_t`, which has since gained the 15 bits of the NCO's
frequency step that those units pass through their sideband registers.
mrd_fest, mrd_cr_cfg, mrd_pilot, mrd_eqad_phase and the sbps glue, chain and
stage-1 rotation ran on a tree that differed in carrier-recovery files they
do not contain, and mrd_eqad on the tree before its tap write took
`i_preset_n` (with it, 994,611 cells and +330 ps, area not recorded). Reset paths into registers are untimed at 128,
and a reset that reaches an output port is timed. Runs took 1 to 25 minutes on a shared
machine, with a peak of 3.5 GB (OpenSTA on mrd_nco).

| Unit | Cells | Area (µm²) | Worst setup slack (ps) |
|---|---:|---:|---:|
| mrd_fe (glue, 2 skew and 2 IQ slices) | 2,522,937 | 316,403 | +311 |
| mrd_eq (glue and 256 `mrd_eq_mac` slices) | 20,576,000 | 2,564,471 | +584 |
| mrd_eqad | 993,742 | 119,134 | +331 |
| mrd_eqad_phase | 22,434 | 2,980 | +497 |
| mrd_nco | 1,253,932 | 151,024 | +334 |
| mrd_fest (RAM macros not counted) | 315,696 | 56,018 | +307 |
| mrd_cr_cfg | 493 | 61 | +358 |
| mrd_sbps (glue, 2 chains, 14 rotations) | 2,436,162 | 327,881 | +496 |
| mrd_spread | 294,492 | 38,281 | +866 |
| mrd_unwrap | 1,243,268 | 163,621 | +30.0 |
| mrd_pilot | 596,368 | 72,118 | +111 |
| mrd_ted | 51,215 | 6,543 | +539 |
| mrd_ctl | 7,472 | 946 | +325 |

Place and route at 16, 415 MHz, ASAP7, one unit or slice at a time,
flat (`make pnr-slices PNR_UNITS=<unit>`, then
`make pnr-summary PNR_BUILD=build/pnr`). A unit of up to about 40,000 cells
goes whole, a larger one as the slices that hold its slowest paths
(`PNR_SLICES_<unit>` in the Makefile, reasons in `doc/architecture.rst`,
Layout slices). The port delays refer to a virtual clock whose latency is
the range of clock arrival at the unit's own registers, because the
neighbouring units' registers hang on the same tree (`syn/constraint.sdc`).
The flow repairs against one latency that spans both corners
(`syn/cts_io_latency.tcl`), and `make pnr-summary` first reproduces the
flow's final report with it, then signs off each corner with the latency of
its own routed tree (`syn/pnr_sta.tcl`). Slack in ps, with the number of
violating endpoints in parentheses. Every layout below has no router DRC
violation and every net routed. Every row was laid out under the present `syn/constraint.sdc`
and flow settings: mrd_ctl, `mrd_fest_slice` and `mrd_spread_slice` on
commit 6e33c9b, `mrd_pilot_slice` on 027ced4, mrd_ted on d60daaf,
`mrd_unwrap_slice` on 3b1fa9d, and the other rows on earlier commits. In
each case the files of the modules in the layout are this tree's, and the
package differs only in constants and sideband fields that those modules
do not use, so every layout holds this tree's logic. The flow settings are
this tree's. The reports of `mrd_eqad_step` were not kept, so its area is
not recorded.

| Unit | Laid out | Cells | Area (µm²) | Utilization | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---:|---:|---:|---:|---:|---:|---:|
| mrd_ctl | whole, `PARALLEL` 16 | 10,624 | 1,195 | 53% | +53.7 (0) | +257.7 (0) | +87.7 (0) | +12.6 (0) |
| mrd_fe | `mrd_fe_dc`, `PARALLEL` 16, the DC removal with the unit's slowest path | 4,689 | 538 | 55% | +214.9 (0) | +730.3 (0) | +90.0 (0) | +15.8 (0) |
| mrd_fe | `mrd_fe_skew_slot`, one of the 32 skew filter slots | 7,116 | 877 | 44% | +55.6 (0) | +646.1 (0) | +85.3 (0) | +12.3 (0) |
| mrd_nco | `mrd_nco_rot`, one rotation slot of 16 | 9,537 | 1,130 | 42% | +119.8 (0) | +681.2 (0) | +91.8 (0) | +12.7 (0) |
| mrd_eqad | `mrd_eqad_step`, `POSITIONS` 4, the tap step at the four positions of 16 (area not recorded) | 37,692 | | | +371.8 (0) | +747.9 (0) | +72.9 (0) | +7.9 (0) |
| mrd_fest | `mrd_fest_slice`, the power and peak stage and the X butterfly | 44,894 | 5,476 | 45% | +151.1 (0) | +750.8 (0) | +91.7 (0) | +8.8 (0) |
| mrd_sbps | `mrd_sbps_rotate_slice`, `STAGE` 2, `LANES` 12, the stage-2 test rotations of 12 lanes with their cost sums and the stage compare | 36,682 | 4,580 | 43% | +556.1 (0) | +917.5 (0) | +87.7 (0) | +15.4 (0) |
| mrd_sbps | `mrd_sbps_slice`, the decisions and cost sums of one stage slot of one engine | 42,476 | 5,386 | 51% | +543.4 (0) | +867.1 (0) | +79.2 (0) | +0.3 (0) |
| mrd_eq | `mrd_eq_slice`, one complex filter of one output slot | 44,289 | 5,588 | 43% | +587.0 (0) | +891.9 (0) | +89.3 (0) | +15.7 (0) |
| mrd_spread | `mrd_spread_slice`, one fourth-power pipeline of the sample stage (`mrd_spread_pow4` with its inputs registered) | 10,009 | 1,208 | 42% | +767.9 (0) | +974.1 (0) | +75.8 (0) | +15.7 (0) |
| mrd_pilot | `mrd_pilot_search`, `PARALLEL` 16, the frame search of one polarization | 9,404 | 1,226 | 46% | +328.1 (0) | +775.7 (0) | +89.0 (0) | +10.6 (0) |
| mrd_pilot | `mrd_pilot_slice`, `PARALLEL` 16, the format select and slicers of the glue with their inputs registered, core at 30% | 18,479 | 2,094 | 48% | +500.8 (0) | +849.4 (0) | +81.4 (0) | +15.3 (0) |
| mrd_unwrap | `mrd_unwrap_slice`, `PARALLEL` 16, quadrant chain and section angles of one polarization | 11,418 | 1,333 | 43% | +42.5 (0) | +635.9 (0) | +88.5 (0) | +11.8 (0) |
| mrd_ted | whole, `PARALLEL` 16 | 55,716 | 7,006 | 44% | +246.5 (0) | +727.7 (0) | +92.4 (0) | +7.5 (0) |

The flow's own final report, which takes one port latency spanning both
corners, is more pessimistic than the sign-off above. It shows hold misses
at the fast corner for mrd_ctl (−1.2 ps), `mrd_fest_slice` (−2.3 ps),
`mrd_unwrap_slice` (−0.7 ps), `mrd_pilot_slice` (−3.7 ps),
`mrd_spread_slice` (−1.6 ps), `mrd_eq_slice` (−18.1 ps), `mrd_sbps_slice`
(−8.9 ps) and `mrd_sbps_rotate_slice` (−5.7 ps), and it was not kept for
the rows without an area. The hold repair after CTS may use buffers up to
30% of the instances (70% for `mrd_pilot_slice`, which is mostly registered
inputs, each padded for hold). mrd_ctl routed in 31 minutes,
`mrd_fest_slice` in 65 minutes with a peak of 11 GB and `mrd_spread_slice`
in 29 minutes, `mrd_unwrap_slice` in 22 minutes with a peak of 5.6 GB,
`mrd_pilot_slice` in 34 minutes and mrd_ted in 59 minutes with a peak of
16.4 GB, beside other runs. `mrd_pilot_slice` left global routing congested at 40% and at 30%
while its word registers had a port per bit, because each port path is
padded for hold across the spread of the clock tree. Its wrapper now loads
them as two chains from one symbol port per polarization
(`syn/slices/mrd_pilot_slice.sv`). Two earlier layouts of mrd_ted missed: setup
at the slow corner by 12.4 ps from `i_mode` through the adder of the timing
error, and then by 39.4 ps from `i_mode` through the phase adder of the loop
filter, with hold at the fast corner by 5.6 ps on 39 input ports. Both
error sums and both phase sums are now formed before the mode picks one,
so that `i_mode` drives only the last multiplexers, and the hold repair of
mrd_ted takes a margin of 40 ps (`syn/config.mk`). Its flow report shows
+154.7 ps setup and +12.9 ps hold.

## Known issues

Each line is a failing test, a missed or unmeasured target, an unbuilt
feature or a known weakness, with its reason.

- While the sequencer acquires, SLIPS and PILOT_ERR count only in TRACK,
  ROTATE and JOINT (`doc/interface.rst`). Slips corrected before LOCK, which
  the 16QAM bring-up at 16 and the QPSK bring-up at 128 see with the Jones
  matrix turning, are therefore not counted. Neither run shows a slip in
  tracking.
- No layout slice holds the glue input paths of mrd_fest (+383 ps before
  placement), because a wrapper would hold the whole unit, 97,009 cells and
  40 macros at 16 (`doc/architecture.rst`, Layout slices).
- The flow repairs hold against one port latency that spans both corners,
  because OpenSTA 3.1 takes one clock latency for every corner and its
  modes did not take a latency of their own. The repair therefore pads
  output paths at the fast corner more than the routed tree needs.
- At 16 every unit but mrd_ctl and mrd_ted is over 90,000 cells (mrd_pilot
  93,253, mrd_fest 102,878, mrd_spread 151,053, mrd_nco 160,968,
  mrd_unwrap 164,689, mrd_eqad 221,753, mrd_fe 346,175, mrd_sbps 1,206,906,
  mrd_eq 2,575,136), so none is laid out whole.
- The netlist of mrd_sbps at 16 passes `cr_sbps_p16` in two parts
  (`NET_RTL=mrd_sbps_rotate`, every cell but the rotations, and
  `NET_ONLY=mrd_sbps_rotate`, the 14 rotations), never as one build, which
  reached 6.1 GB and was stopped. The netlist tests of Verilator need flop
  models written with non-blocking assignments, because Verilator 5.052
  writes the state of the ASAP7 flop primitive with a blocking assignment.
  `syn/netlist.py` replaces the primitive in its copy of the cell models.
- Blocks without an estimate are predicted with the advance, the mean step
  of the SBPS angle over the last batch of up to 256 pairs
  (`doc/carrier_recovery.rst`, Blocks without an estimate). Three limits
  remain. With noise at the SNR of BER 1e-3, 0.5 MHz linewidth and
  |dfTs| = 1e-3, the floating-point model still slipped twice in 16 points of
  2^20 symbols with 10% invalid words inside refills of the spread average,
  and the laser phase itself walks by 0.062 rad rms per block, so a run of a
  few tens of blocks without an estimate can slip whatever the prediction.
  After a change of the residual that no new-frequency flag marks, the
  advance lags by up to 512 pairs, and a run of `g` blocks then slips once
  `g` times the change of dfTs passes 1.95e-3. Right after reset or a far
  new frequency the first batch is a single step or none, and a run of
  blocks without an estimate there can miss a wrap
  (`cr_unwrap_far_gap_p16` and `cr_unwrap_reset_gap_p32` of
  `dv/tests/list_long`, known, decisions equal to the model). The top-level
  gap tests start their gaps only after framing, when the advance has
  closed several batches. A slip leaves the count a quarter turn off, which
  is data corruption with `CTRL.ACQUIRE` clear until eight pilots correct
  it. The gap tests of the lists run without phase noise, or with it only
  inside the refills of `top_gap_refill_*` and the steps of the sweeps.
- The half step of a flagged block comes from the 14-bit `freq_step`, so
  after a far change beyond half its range it can be an eighth of a turn
  off. Only a flagged far block without an estimate is predicted with it.
- `top_16qam_sweep_gaps` of `dv/tests/list_long` (16QAM at 26 dB, 0.5 MHz,
  dfTs = -2e-4, invalid words in every step of a settings sweep) fails at
  the steps with `AVG_LOG2` 5, 3 and 9 (6, 77 and 39 bit errors, 2.4
  allowed), with every decision equal to the bit-exact model and no
  rotation. In a trace of an earlier version of the test, which counted
  fewer words a step, every error was in a block without an estimate, one to five blocks into a run of
  invalid words, where the laser phase walked 0.10 to 0.30 rad off the
  advance. The step bound is the AWGN rate at 6 dB less SNR and has no term
  for such blocks, which even an ideal prediction would miss. About half of
  the errors come from the prediction itself: it starts from the history,
  which keeps half of the walk that the prediction before it missed. In the
  floating-point model the rule gives a BER of 1.5e-4 to 2.0e-4 on such a
  line, and a prediction from the last block's own angle 8.2e-5 to 8.7e-5
  (`doc/carrier_recovery.rst`, Blocks without an estimate). That rule is
  not in the RTL, and the test stays known. `top_16qam_latency_dfts` and `top_16qam_latency_fest`
  stay known for the false SBPS minimum of 16QAM at WINDOW 8 below.
- The estimator's interpolation side can be wrong within a few hundredths
  of a bin of a bin centre, where the error stays small (worst 0.26 bin at
  16QAM 17 dB over 120 estimates at 16). At N = 256 it discards about a
  quarter of 16QAM estimates at 17 dB under the floor, so SIZE 1 or 2 is
  meant for 16QAM. Its capture buffer at 128 is 40,960 bits of flops in 64
  small arrays, not macros (`doc/frequency.rst` gives the reason). Timed
  alone with the unit IO budget, mrd_fest_peak and mrd_fest_bfly miss by 388 and 93 ps from their
  inputs. Inside mrd_fest these inputs come from registers and the unit has
  +307 ps.
- The timing loop does not pull in 100 ppm at 128 within 8,000 cycles. Its
  acquisition range is ±50 ppm.
- The Jones matrix at the top turns at 2e-8 rad per symbol in the
  adaptation tests and 1e-7 in the bring-up tests at every `PARALLEL`.
  Radius-directed and decision-directed adaptation keep their gain per
  symbol at every `PARALLEL` (`doc/adaptation.rst`), but rates above 1e-7
  have not been run at 128, and at 16, 2e-7 makes 16QAM miss its BER bound. Fast polarization tracking is
  later work in the requirements.
- 16QAM at dfTs = 1e-3 and 0.5 MHz costs 0.86 dB in steady state with four
  sections (floating-point model 1.15e-4 at 19 dB against 2.5e-5 for AWGN),
  and sixteen sections bring it to 7.3e-5. The noisy 16QAM test takes its
  bound from the floating-point model (`doc/carrier_recovery.rst`).
- Saturation of SLIPS, PILOT_ERR, LOL_COUNT and EVM is not reached at the
  top level in test time. `tb_mrd_ctl` checks it at the unit level, with
  the maxima taken from its register table.
- CI has run on two CPUs of an 8-core machine (taskset), not on a 2-core
  machine (Build and test).
- At 128 the adaptation modes, the polarization guard, the tap-row swap,
  shift and rotation, the acquisition sequencer and its restarts, and
  estimates at 512 and 1,024 points and under the floor run at the top level
  only in `dv/tests/list_long`, outside CI. Of these, `top_fest_floor_p128`,
  `top_fest_split_p128`, `top_fest_drift_p128`, `top_fest_latency_p128`,
  the `top_fest_acquire_*_p128` runs, `top_jones_p128`, `top_apb_p128` and
  the bit-exact runs at 128 have no recorded result on this RTL, and the
  other runs of this list at 128 but the gap and sweep runs have results
  from earlier trees only (`doc/test_plan.rst`, Features at the top level).
- At 128 a `make slip-fest` run of 2^22 symbols is shorter than one 100 µs
  estimate interval, so it sees a single estimate. Repeated estimates under
  drift run at 25 µs in `top_fest_period_p128` and at 16 µs in
  `top_fest_drift_p128`.
- The top level at 16 is too large to synthesize here, so the netlists run
  per unit, each against its own unit test and from X.
- `top_seq_rows_p128` does not count bit errors. It checks the valid and
  frame-start marks, STATUS and LOL_COUNT, while its checker logs 5,248 bit
  errors in 20,664 bits, which the test expects because the row shift moves
  Y against the line.
- `read_slang` drops an `always_comb` that indexes with a size cast of
  nested loop variables (such as `t[5'(r*8+j)]`) and leaves its outputs
  undriven, and it ignores `(* anyconst *)`. Both were found while writing
  a proof harness. A search of `rtl/` and `formal/` found neither pattern in
  use. It also types a bit-select of a variable of a signed typedef as
  signed, where the language and Verilator make it unsigned. That made the
  synthesized cost sums of mrd_sbps differ from the RTL, which was fixed in
  `mrd_sbps_cost`, and a search of every unit through slang's syntax tree
  found the construct nowhere else. `make netlist-read` runs each unit's
  test on the RTL as slang reads it, and all eleven pass.
- 16QAM with WINDOW = 8 can settle on a false SBPS minimum and slip (1/256
  of blocks have no inner or outer ring symbol). The sweep checks those
  steps and the errors next to them against the model only, and counts
  their slips apart. In `top_16qam_sweep_long_p128` of `dv/tests/list_long`
  (known) output X slipped a quarter turn at the change from WINDOW 8 to 16,
  and the pilots restored it only after the next step's content check had
  begun (1,023 bit errors between the steps, decisions equal to the model).
  The sweep excuses everything between a WINDOW 8 step and its neighbours,
  because the cycle of the settings change is not known to it. Its checks
  between steps and of SLIPS and LOL_COUNT have not yet been seen to fail
  on a planted fault.
- Three assertions restate the logic they check and cannot fail:
  `a_cancel_clears` of mrd_nco_sched, and `a_tag_block` and `a_step_quiet`
  of mrd_nco. The sideband they guard is checked against the flag model in
  `tb_mrd_nco` and the proof `mrd_nco_side`.
- The front-end loops are LMS on products rather than sign-LMS, and their
  speed scales with the signal power.
- The equivalence of two mutants rests partly on argument. M142's job
  proves one whole tap-step walk from its start (55 cycles, bounded), with
  every column sum taking each capture position exactly once, and that
  equal taps follow is argued (the sums are modular, and mrd_eqad holds its
  inputs during a walk). M014's job proves every input of the SBPS engines
  unchanged, and that equal inputs give equal angles rests on the engines
  being unchanged modules.
- A commit that falls due in the first cycle of `i_preset_n` is launched
  with the settings from before the preset, and the defaults take over in
  the next cycle (`doc/interface.rst`, Resets).
- `top_preset_commit` runs without phase noise. At 16 with 0.5 MHz
  linewidth the design matched the model on every symbol, but carrier
  recovery slipped a quadrant 68 times around the presets (all restored by
  the pilots), which the checker against the transmitters counts as errors.
  With the marker on the first symbol of a block it can slip around a preset
  even without phase noise, and the model slips with it
  (`top_preset_commit_slip` at 16 and `top_preset_commit_s0_p128`, known).
  At 128 the only frame boundary inside the marker's trip is 32 cycles after
  the launch, so a second commit can meet the old marker only for presets
  at offsets 0 to 30. From offset 31 on, a lost count would show only in
  `STATUS.COMMIT_BUSY`.

- The layouts at 16 are of one unit or slice each, flat, so a path across
  units is timed only against the port budgets, and reset paths into
  registers are untimed at 128. The APB port of the block relies on the
  SoC driving the bus from registers and capturing PREADY, PRDATA and
  PSLVERR in registers (`doc/interface.rst`, Ports).
- The unwrap chain proof at 128 holds only when all seven of its jobs pass,
  because each job assumes the other check groups. The same checks in one
  job (`make formal FORMAL_JOBS=mrd_unwrap_chain:p128`) did not finish
  within 33 minutes, and it is not in CI.
