# Mardin-CR

Mardin-CR is the DSP back end of a dual-polarization, baud-rate coherent
receiver for datacenter links. It takes DP-QPSK or DP-16QAM from four ADC
lanes at `PARALLEL` symbols per polarization per clock (128 in the shipped
build, 415 MHz on ASAP7) and delivers hard decisions at a fixed latency. Its
carrier recovery is the serialized blind phase search with spread tracking
and lead/lag unwrapping of *Low Complexity Carrier Recovery System Design for
Baudrate Sampled Coherent Datacenter Interconnects* (De Busscher et al.).

```
 ADC x4 -> mrd_fe -> mrd_eq -> mrd_nco -+-> mrd_sbps ---+-> mrd_unwrap -> mrd_pilot -> decisions
               ^         ^        ^     +-> mrd_spread -+   (delay line)      |
             (cal)   mrd_eqad  mrd_fest                              errors   +--> mrd_ted -> o_pi_code
 APB4 <-> mrd_ctl (registers, commit, monitors, interrupt)
```

The specification is in `doc/`: `interface.rst` (ports, frame, registers,
resets, errors), `architecture.rst`, the exact arithmetic of each datapath in
`carrier_recovery.rst`, `pilot.rst`, `frequency.rst`, `adaptation.rst` and
`timing.rst`, and `design_review.rst` and `test_plan.rst`. Software sees the
block through `include/mrd_regs.h`.

## Features

- Front end with DC removal, IQ-skew fractional-delay FIR, Gram-Schmidt
  orthogonalization and gain balance.
- 2x2 butterfly equalizer of 11 baud-spaced taps with CMA, radius-directed and
  decision-directed adaptation, leakage, freeze, a polarization guard and
  tap-row swap, shift and rotation.
- Fourth-power FFT frequency estimator (256 to 1,024 points, interpolated
  peak, floor, programmable interval) driving the NCO.
- Serialized blind phase search (four to seven stages, window 8 to 32,
  per-polarization or joint cost), spread and direction estimation with an
  normalized complex average, lead/lag unwrapping and sectioned
  compensation.
- Pilot-aided frame alignment, quadrant and slip correction, Gray demapping,
  format change announced in-band.
- Timing loop with a decision-free detector and Mueller-Muller, driving the
  phase-interpolator code.
- APB4 registers with shadowed settings committed at frame boundaries.

## Status

The chain from ADC word to decision word runs end to end at every
`PARALLEL`, with top-level tests at 16 and 128 in CI and at 32 and 64 in
`make test-long`. The acquisition sequencer of `doc/sequencer.rst` drives the
equalizer adaptation, the timing loop, the one-shot frequency estimate, the
tap-row requests and the joint-polarization gate, and restarts every loop on
loss of lock. The bring-up sequence of the requirements (a few register
writes, `CTRL.ACQUIRE`, a poll of `STATUS.LOCK`) reaches lock from the
centre-spike taps with every plant impairment on in both formats at 16 and
at 128.

| Unit | State |
|---|---|
| mrd_fe | built; unit test bit-exact on the datapath, statistical on the estimators |
| mrd_eq | built; unit test bit-exact |
| mrd_eqad | built with the X to Y phase measurement; unit tests of convergence, tracking of a turning Jones matrix, guard (lags -2 to +2), leakage, freeze, tap rows and rotation; top-level acquisition tests at 16 and 128 |
| mrd_fest | built; unit test against a fixed-point FFT and NumPy, range edges and restart; top-level acquisition, drift, split-word update, floor, interval and latency tests at 16 and 128 |
| mrd_nco | built; unit test bit-exact |
| mrd_sbps, mrd_spread, mrd_unwrap | built; unit and chain tests bit-exact against the reference model |
| mrd_pilot | built; unit test against the pilot model at 16 and 128 with every rule stimulated on purpose, and top-level tests |
| mrd_ted | built; unit tests against a channel model to ±50 ppm; tracks the transmitter clock in the top-level acquisition tests |
| mrd_ctl | built with the sequencer; unit test against a cycle model of the sequencer; top-level sequencer and bring-up tests at 16 and 128 (bring-up at 128 in CI, restart and reset at 128 in `make test-long`) |
| mrd_top | built; top-level tests at every `PARALLEL` |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3 with NumPy and SciPy. CI runs `bash .ci/run`, which installs what it
needs, calls `make ci` and prints the CPU time of each step and of the
whole run. `make test` builds with Verilator's line, branch and cover-point
counters (all but the top level at 128), and `make ci` reads coverage from
those runs. The compiler cache is kept in `/var/cache/mrd-ccache`, outside
the clone. A clean-clone `.ci/run` with an empty HOME took 1,062 s and
8,205 CPU s on 8 cores with the cache of an earlier run (335 passed:
`make test` 207 tests, 23 proofs, 101 mutant rows, coverage 4 checks);
the top-level tests at 128 outside its set are in `dv/tests/list_long`.

```
make lint       # Verilator -Wall and slang at PARALLEL 16 and 128
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make test       # every self-checking test in dv/tests/list
make test TEST=slip_sweep DFTS=1e-3 LW=0.5e6 SEED=3
make mutants    # the deliberate one-line faults of dv/tests/mutants.tsv
make ci         # everything CI runs
make test-long  # dv/tests/list_long: the top level at 32, 64 and 128, long sweeps
make ber        # SNR gap to the floating-point model at BER 1e-3
make slip       # cycle slips over 2^22 symbols at dfTs = +-1e-3
make synth      # hierarchical synthesis and slow-corner timing at 128
make formal     # SymbiYosys proofs of formal/ (also in CI)
make coverage  # make test, then line, branch and cover-point coverage of rtl/ from its runs
make slip-fest  # slips over 2^22 symbols with the estimator every 100 us
make false-lock # false losses of lock and false slips over 2^22 symbols at BER 1e-3
make pnr UNIT=mrd_ctl PARALLEL=16   # OpenROAD flow of one unit
make pnr-summary                    # layout table: cells, area, setup and hold at both corners, DRC
make netlist-x UNIT=mrd_ctl         # synthesized netlist at 16 leaves reset from X (Icarus)
make netlist-test UNIT=mrd_ctl      # synthesized netlist at 16 against its unit test
```

`make synth` synthesizes each unit at `PARALLEL` = 128 with each unique
module once (`syn/dedup.py` merges identical copies), and times it with
OpenSTA at the slow corner before placement. mrd_eq is synthesized as its
glue plus one output slot (`mrd_eq_mac` at `PARALLEL` = 1), counted 256
times. `make pnr UNIT=<unit> PARALLEL=16` runs the OpenROAD flow on one unit
from `syn/config.mk` and `syn/constraint.sdc`, and `make pnr-summary` reads
its reports into the layout table below, timing the routed design with its
parasitics at the slow (WC) and fast (BC) corners. It fails when a report,
a section or a figure is missing. The netlist targets need
`make synth UNIT=<unit> PARALLEL=16` first.

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency L at 16, 32, 64, 128 | 61, 59, 58, 58 cycles, constant in every tested setting and sweep step | at most 64 | `make test TEST=top_qpsk_latency_p128`, `make test-long` |
| BER gap to the floating-point model at BER 1e-3, 2^20 symbols a point | QPSK 0.00 dB, 16QAM 0.00 dB, at 16 and at 128 (RTL at BER 1e-3: QPSK 9.95 dB, 16QAM 16.88 dB at 16 and 16.89 dB at 128) | 0.2 dB | `make ber` |
| Cycle slips over 2^22 symbols per polarization, dfTs = ±1e-3, 0.5 MHz, SNR of BER 1e-3 | none in either format, at 16 and at 128 (about 4.13 million symbols per run counted after lock) | none | `make slip` |
| Spread at zero residual, AVG_LOG2 = 9, QPSK 9.8 dB and 16QAM 16.5 dB | every spread below the 0.1 rad deadzone at 16, 64 and 128 | deadzone engages | `make test TEST=cr_deadzone_zero_residual_p128` |
| Forced slips at every pilot position | data restored, no extra slip, at 16 and 128 | within two frames | `make test TEST=slip_sweep_p128` |
| SBPS noise-free error, about 40,000 blocks per size | within the bound plus the input rounding angle | π/(4·2^M) | `make test TEST=cr_sbps_bound_p16` |
| Quadrant steps at dfTs = ±1e-3, noise-free | only at true wraps | invariant | `make test TEST=cr_wrap_noise_free_p16` |
| Frequency estimate, 40 offsets per case at 16 | worst 0.0008 bin (clean QPSK), 0.13 (QPSK 10 dB), 0.12 (clean 16QAM), 0.26 (16QAM 17 dB) | same peak as NumPy | `make test TEST=fest_sweep_qpsk_p16 PLUSARGS="+COUNT=40"` and the other `fest_sweep_*` |
| Estimate within half a bin of ±1/8 turn per symbol, 256, 512 and 1,024 points | worst 0.0020 bin at 16, 0.0013 at 128 | within range | `make test TEST=fest_edge_p16`, `fest_edge_p128` |
| Timing loop after lock, 10 to 50 ppm, at 16 and 128 | mean error at most 0.015 symbol, peak 0.076; ±50 ppm acquired within 3,736 cycles at 128 | 0.025 mean, 0.1 peak | `make test FILTER=ted_` |
| Acquisition from the centre spike, 10 ppm transmitter clock, ISI 0.1, Jones matrix turning 2e-8 rad/symbol | code rate within 1.1% of the clock offset; at 16 BER 1.2e-5 to 5.1e-5 (QPSK 13 dB) and 3.3e-5 to 4.7e-5 (16QAM 20 dB), sampling error at most 0.09 and 0.14 symbol; at 128 BER 1.9e-6 to 2.7e-5 (QPSK) and 2.5e-5 to 3.6e-5 (16QAM), sampling error mean within 0.008 symbol | BER within 1.5 dB of AWGN | `make test FILTER=top_adapt`, `make test-long FILTER=top_adapt` |
| Y rows turned before joint cost against the outputs' phase in TRACK | QPSK 0.536 rad apart, rows turned −0.549, −0.009 rad apart in JOINT; 16QAM 0.570, −0.573, 0.002 | within 0.1 rad | `make test TEST=top_adapt_joint_qpsk`, `top_adapt_joint_16qam` |
| Bring-up sequence of the requirements, every impairment on | QPSK at 16: EVM 2,635 and 2,687 (bound 3,649), BER 8.6e-5 (bound 4.8e-4); 16QAM at 16: EVM 621 and 614 (bound 732), BER 1.6e-4 (bound 3.5e-4); QPSK at 128: EVM 2,628 and 2,645, BER 8.6e-5; 16QAM at 128: EVM 609 and 602, BER 1.1e-4; SLIPS and LOL_COUNT 0 | lock, monitors as the plant | `make test TEST=top_bringup_qpsk`, `top_bringup_16qam`, `top_bringup_qpsk_p128`, `top_bringup_16qam_p128` |
| Frequency acquisition over ±0.124 turn per symbol, 1,024 points, at 16 | worst 0.003 bin (QPSK) and 0.135 bin (16QAM) noise-free, 0.015 (QPSK 10 dB), 0.024 (16QAM 19 dB) | 0.05 bin QPSK, 1 bin otherwise | `make test-long FILTER=top_fest_acquire` |
| Slips with the estimator at INTERVAL_US = 100, 2^22 symbols per polarization, dfTs ±1e-3 drifting toward zero, 0.5 MHz, model SNR of BER 1e-3 (QPSK 9.95 dB, 16QAM 16.88 dB) | none in either format at 16 and at 128 | none | `make slip-fest` |
| False losses of lock and slips, 2^22 symbols, dfTs = 1e-3 | none at 16 and at 128 (QPSK 9.8 dB, BER 1.5e-3; 16QAM 16.5 dB, BER 2.5e-3 at 16 and 2.3e-3 at 128) | none | `make false-lock`, `make false-lock PARALLEL=128` |
| Sequencer tests at 128 (`dv/tests/list_long`) | every `top_seq_*_p128` and `top_valid_gap_p128` passes: the frame-failure offset and the valid gap on this build, the joint-polarization fallback (taps slowed in JOINT to their speed in cycles at 16) and the loss on the pilot-error rate (errors placed from the LOCK interrupt) on the build before the XY_OFFSET wrap, the others on earlier builds | pass | `make test-long FILTER=top_seq`, `TEST=top_valid_gap_p128` |
| Formal proofs (APB completer, interrupt status, commit and its deferral, sequencer progress and failure count, pilot decision word, estimator capture, quadrant chain, unwrap delay line, NCO sideband, RAM wrappers; depths and sizes in `doc/test_plan.rst`) | 23 of 23 proved | all | `make formal` |
| Line and branch coverage of `rtl/` over the tests of `make test`, and the cover points of `doc/test_plan.rst` | 99% of lines (2,377 of 2,396), 97% of branches (1,014 of 1,048), 12 of 12 cover points | 90%, 90%, all | `make coverage` (in `make ci`) |
| Mutants | 110 rows: 101 killed, 7 proved equal to the original (M142 at 16 only, argued at 128), two waived | survivors get a test or a proof | `make mutants` |
| Synthesized netlists at 16 from X, Icarus | every control output known after reset in mrd_ctl, mrd_ted, mrd_pilot and mrd_nco; the other units not run | all known | `make netlist-x UNIT=<unit>` |
| Synthesized netlist at 16 against its unit test | mrd_ctl passes `ctl_p16` (1,019,997 cycles, 0 errors); mrd_ted fails (see known issues); the other units not run | passes | `make netlist-test UNIT=<unit>` |

Synthesis at 128 before placement, slow corner, 2.409 ns (`make synth
UNIT=<unit>`):

| Unit | Cells | Area (µm²) | Worst setup slack (ps) |
|---|---:|---:|---:|
| mrd_fe | 2,475,849 | 311,028 | +186 |
| mrd_eq (glue and 256 slices) | 20,576,000 | 2,564,471 | +103 |
| mrd_eq_mac slice | 80,301 | 9,991 | +103 |
| mrd_eqad | 993,742 | 119,134 | +653 |
| mrd_nco | 1,228,873 | 146,949 | +226 |
| mrd_fest (RAM macros not counted) | 315,654 | 56,014 | +307 |
| mrd_sbps | 2,410,324 | 325,101 | +205 |
| mrd_spread | 256,066 | 33,471 | +854 |
| mrd_unwrap | 1,217,950 | 160,676 | +101 |
| mrd_pilot | 595,997 | 72,123 | +484 |
| mrd_ted | 51,239 | 6,544 | +561 |
| mrd_ctl | 7,588 | 958 | +126 |

Every unit meets timing. The figures of mrd_fe, mrd_eq, mrd_fest and
mrd_spread were taken again on the current RTL, apart from end-of-module
assertions added since, and did not change. The figure of mrd_ctl is of the
RTL before XY_OFFSET was wrapped to -32..31, and that of mrd_sbps of an
earlier run (a fresh run was stopped when the machine ran out of memory).
mrd_eqad grew from 223,681 cells to 993,742 when
an update at 128 came to take 32 positions of the word (64 error units and a
32-position step), which keeps its tracking per symbol equal to that at 16.
mrd_sbps took 1 h 45 min to synthesize, and the other units 1 to 32 minutes
each on a shared machine.

Place and route at 16, 415 MHz, ASAP7, one unit at a time
(`make pnr UNIT=<unit> PARALLEL=16`, then `make pnr-summary`). Slack in ps,
with the number of violating endpoints in parentheses:

| Unit | Laid out | Cells | Area (µm²) | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Unrouted |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| mrd_ctl | whole, `PARALLEL` 16, flat | 8,186 | 1,007 | 46% | +13.6 (0) | +228.3 (0) | +35.8 (0) | +17.9 (0) | 0 | 0 |

The mrd_ctl layout is of its RTL before XY_OFFSET was wrapped to -32..31
and SPREAD was made to end on a shortened fill, with the 20 ps hold margin
of `syn/config.mk`. The other units have no layout yet. mrd_ted (49,462 cells at 16, the loop
does not shrink with `PARALLEL`) is past the 40,000 cells that go whole;
mrd_eq, mrd_eqad, mrd_fe, mrd_nco, mrd_pilot (93,029 cells at 16),
mrd_sbps and mrd_unwrap are to be laid out as a slice (one equalizer
filter, one SBPS engine) or at their smallest parameters; mrd_spread and
mrd_fest were not reached.

## Known issues

Each line is a failing test, a missed or unmeasured target, an unbuilt
feature or a known weakness, with its reason.

- While the sequencer acquires, SLIPS and PILOT_ERR count only in TRACK,
  ROTATE and JOINT (doc/interface.rst). Slips corrected before LOCK, which
  the 16QAM bring-up at 16 and the QPSK bring-up at 128 see with the Jones
  matrix turning, are therefore not counted. Neither run shows a slip in
  tracking.
- Only mrd_ctl has been laid out at 16 (layout table). Its first attempt
  routed with no DRC violation but missed hold at the fast corner by
  0.25 ps on one endpoint, because the flow repairs hold at the slow corner
  only; the second, with a 20 ps hold margin, meets every figure. mrd_ctl
  still has input-to-output paths through the commit marker and settings,
  the APB completer and the tap window (doc/interface.rst, Commit); the
  worst is the setup path from `i_preset_n` to `o_prdata`, +13.6 ps after
  routing. A full `make synth` takes hours because of mrd_sbps.
- The synthesized mrd_ted at 16 fails `ted_qpsk_p16`
  (`make netlist-test UNIT=mrd_ted`). Compared block by block in one run,
  the netlists of the glue, the Mueller-Muller detector and the loop match
  the RTL, while the mrd_ted_df netlist gives a different error on about 1 in
  10^4 valid words, by up to 12; with the whole unit as a netlist the code
  already differs before that. Whether slang reads an expression of the RTL
  differently from Verilator or the synthesis is at fault is not found. The
  mrd_pilot netlist test did not finish within 3,600 s on a loaded machine,
  and mrd_nco and the other units have not been run on their netlists.
- The estimator slip runs of `make slip-fest` were last run on the build
  before the pilot retiming and the adaptation change.
- In 16QAM with 10% to 15% invalid words, a residual frequency offset gives
  bit errors at constant latency (`top_16qam_latency` with the estimator on,
  `+FEST=00080010`, 137 errors), because blocks without valid symbols are
  compensated with a held angle. No test in the lists runs this setting.
  `top_qpsk_sweep_gaps` and `top_16qam_sweep_gaps` (`dv/tests/list_long`)
  fail at 16 for the same reason, with decisions that match the model
  exactly.
- The estimator's interpolation side can be wrong within a few hundredths
  of a bin of a bin centre, where the error stays small (worst 0.26 bin at
  16QAM 17 dB over 120 estimates at 16). At N = 256 it discards about a
  quarter of 16QAM estimates at 17 dB under the floor; SIZE 1 or 2 is meant
  for 16QAM. Its capture buffer at 128 is 40,960 bits of flops in 64 small
  arrays, because a macro buffer would need 20 macros of 256 bits to take a
  word per cycle (doc/frequency.rst). Timed alone with the unit IO budget,
  mrd_fest_peak and mrd_fest_bfly miss by 388 and 93 ps from their inputs;
  inside mrd_fest these inputs come from registers and the unit has
  +307 ps.
- The timing loop does not pull in 100 ppm at 128 within 8,000 cycles; its
  acquisition range is ±50 ppm.
- The Jones matrix at the top turns at 2e-8 rad per symbol in the
  adaptation tests and 1e-7 in the bring-up tests at every `PARALLEL`.
  Radius-directed and decision-directed adaptation keep their gain per
  symbol at every `PARALLEL` (doc/adaptation.rst), but rates above 1e-7 rad
  per symbol have not been run at 128. At 16, 2e-7 rad per symbol makes 16QAM
  miss its BER bound. Fast polarization tracking is later work in the
  requirements.
- 16QAM at dfTs = 1e-3 and 0.5 MHz costs 0.86 dB in steady state with four
  sections (floating-point model 1.15e-4 at 19 dB against 2.5e-5 for AWGN);
  sixteen sections bring it to 7.3e-5. The noisy 16QAM test takes its bound
  from the floating-point model (doc/carrier_recovery.rst).
- Not reached in test time: saturation of SLIPS, PILOT_ERR, LOL_COUNT and
  EVM at the top level. `tb_mrd_ctl` checks it at the unit level, with the
  maxima taken from its register table.
- The CPU time of CI is shown within what 2 cores do in 90 minutes
  (10,800 CPU s) only with a warm compiler cache (8,205 CPU s). The first
  clean-clone run of the same tree with an empty cache took 12,615 CPU s,
  on a machine shared with a layout and other builds whose memory pressure
  inflated the system time (4,600 of 14,700 CPU s in a partial run). A run
  with a cold cache on an idle machine has not been measured, and CI has
  not been run on 2 cores.
- `mrd_fest`'s `o_busy` and the unwrapper's quadrant and step outputs end
  unused at the top, behind lint waivers. They are read only by the unit
  tests and the capture proof.
- The direction vote is wrong in about 1% of blocks at dfTs = 5e-4 in QPSK
  at 9.8 dB, in runs of tens of blocks; its length was chosen for 1e-3.
- 16QAM with WINDOW = 8 can settle on a false SBPS minimum and slip (1/256
  of blocks have no inner or outer ring symbol); the sweep checks those
  steps against the model only.
- The front-end loops are LMS on products rather than sign-LMS, and their
  speed scales with the signal power.
- Mutant M142 (the order of the step walk) survives `eqad_cma_qpsk_p128`.
  It only reorders the sum of a column while the capture is held, so it is
  equivalent there by argument; the proof covers four positions an update
  (PARALLEL 16) only, and proofs at eight positions did not finish.
- When a testbench build times out, `scripts/run_tests.py` records it with
  0 CPU s in its timing table.
- Two mutants in the carrier recovery are waived as unobservable (a reset
  value overwritten by the first word, and a restart that clears state the
  reset already cleared). They are not proved equivalent.
