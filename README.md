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
tap-row requests and the joint-polarization gate, and restarts on loss of
lock. Top-level tests acquire from the centre-spike taps with a transmitter
clock offset, ISI, IQ skew, a rotating Jones matrix, frequency offset and
phase noise at 16 and 128 with the modes set over APB, and exercise the
sequencer's states and loss-of-lock causes at 16. The full bring-up sequence
of the requirements does not reach lock yet (see Known issues).

| Unit | State |
|---|---|
| mrd_fe | built; unit test bit-exact on the datapath, statistical on the estimators |
| mrd_eq | built; unit test bit-exact |
| mrd_eqad | built with the X to Y phase measurement; unit tests of convergence, guard (lags -2 to +2), leakage, freeze, tap rows and rotation; top-level acquisition tests |
| mrd_fest | built; unit test against a fixed-point FFT and NumPy; top-level acquisition, drift, split-word update, floor and interval tests |
| mrd_nco | built; unit test bit-exact |
| mrd_sbps, mrd_spread, mrd_unwrap | built; unit and chain tests bit-exact against the reference model |
| mrd_pilot | built; unit test against the pilot model and top-level tests |
| mrd_ted | built; unit tests against a channel model to ±50 ppm; tracks the transmitter clock in the top-level acquisition tests |
| mrd_ctl | built with the sequencer; unit test against a cycle model of the sequencer; top-level sequencer tests at 16 |
| mrd_top | built; top-level tests at every `PARALLEL` |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3 with NumPy and SciPy. CI runs `bash .ci/run`, which installs what it
needs and calls `make ci`.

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
make coverage   # line, branch and cover-point coverage of rtl/ over the tests at 16 and 32
make slip-fest  # slips over 2^22 symbols with the estimator every 100 us
make false-lock # false losses of lock and false slips over 2^22 symbols at BER 1e-3
```

`make synth` synthesizes each unit at `PARALLEL` = 128 with each unique
module once (`syn/dedup.py` merges identical copies), and times it with
OpenSTA at the slow corner before placement. mrd_eq is synthesized as its
glue plus one output slot (`mrd_eq_mac` at `PARALLEL` = 1), counted 256
times. `make pnr UNIT=<unit> PARALLEL=16` runs the OpenROAD flow on one unit
from `syn/config.mk`; it has not been run to completion on any unit.

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency L at 16, 32, 64, 128 | 61, 59, 58, 58 cycles, constant in every tested setting and sweep step | at most 64 | `make test TEST=top_qpsk_latency_p128`, `make test-long` |
| BER gap to the floating-point model at BER 1e-3, 2^20 symbols a point | QPSK 0.00 dB, 16QAM 0.00 dB, at 16 and at 128 | 0.2 dB | `make ber` |
| Cycle slips over 2^22 symbols per polarization, dfTs = ±1e-3, 0.5 MHz, SNR of BER 1e-3 | none in either format, at 16 and at 128 | none | `make slip` |
| Spread at zero residual, AVG_LOG2 = 9, QPSK 9.8 dB and 16QAM 16.5 dB | every spread below the 0.1 rad deadzone at 16, 64 and 128 | deadzone engages | `make test TEST=cr_deadzone_zero_residual_p128` |
| Forced slips at every pilot position | data restored, no extra slip, at 16 and 128 | within two frames | `make test TEST=slip_sweep_p128` |
| SBPS noise-free error, about 40,000 blocks per size | within the bound plus the input rounding angle | π/(4·2^M) | `make test TEST=cr_sbps_bound_p16` |
| Quadrant steps at dfTs = ±1e-3, noise-free | only at true wraps | invariant | `make test TEST=cr_wrap_noise_free_p16` |
| Frequency estimate, 40 offsets per case at 16 | worst 0.0066 bin (clean QPSK), 0.34 (QPSK 10 dB), 0.58 (clean 16QAM), 0.47 (16QAM 17 dB) | same peak as NumPy | `make test TEST=fest_sweep_qpsk_p16 PLUSARGS="+COUNT=40"` |
| Timing loop after lock, 10 to 50 ppm, at 16 and 128 | mean error at most 0.006 symbol, peak 0.075; ±50 ppm acquired within 1,694 cycles at 128 | 0.025 mean, 0.1 peak | `make test FILTER=ted_` |
| Acquisition from the centre spike, 10 ppm transmitter clock, ISI 0.1, Jones matrix turning 2e-8 rad/symbol | code rate within 1% of the clock offset, sampling error at most 0.06 symbol, BER 1.6e-5 (QPSK 13 dB) and 4.3e-5 (16QAM 20 dB) at 16, 2.9e-5 at 128 | BER within 1.5 dB of AWGN | `make test FILTER=top_adapt` |
| Frequency acquisition over ±0.124 turn per symbol, 1,024 points, at 16 | worst 0.003 bin (QPSK) and 0.135 bin (16QAM) noise-free, 0.015 (QPSK 10 dB), 0.024 (16QAM 19 dB) | 0.05 bin QPSK, 1 bin otherwise | `make test-long FILTER=top_fest_acquire` |
| Slips with the estimator at INTERVAL_US = 100, 2^22 symbols, dfTs ±1e-3 drifting to ±1.42e-3, at 16 | none in either format (QPSK 9.8 dB, 16QAM 16.54 dB) | none | `make test-long FILTER=top_fest_slip` |
| False losses of lock and slips, 2^22 symbols at 16, dfTs = 1e-3 | none (QPSK 9.8 dB, 16QAM 16.5 dB) | none | `make false-lock` |
| Formal proofs (APB completer, interrupt status, commit, RAM wrappers) | 9 of 9 proved | all | `make formal` |

Synthesis at 128 before placement, slow corner, 2.409 ns (`make synth
UNIT=<unit>`):

| Unit | Cells | Area (µm²) | Worst setup slack (ps) |
|---|---:|---:|---:|
| mrd_eq (glue and 256 slices, before the datapath reset was dropped) | 21,616,457 | 2,654,320 | +176 |
| mrd_eq_mac slice (the same) | 84,284 | 10,333 | +176 |
| mrd_eqad | 230,633 | 27,649 | +594 |
| mrd_nco | 1,238,817 | 147,279 | +230 |
| mrd_sbps | 2,410,324 | 325,101 | +205 |
| mrd_spread (before the normalized average) | 295,056 | 37,468 | +982 |
| mrd_fest (RAM macros not counted) | 297,405 | 53,687 | +553 |
| mrd_ted | 51,152 | 6,526 | +511 |
| mrd_ctl (before the sequencer) | 5,922 | 786 | +77 |

mrd_sbps took 1 h 45 min to synthesize. mrd_fe, mrd_unwrap and mrd_pilot have
no figure yet (mrd_unwrap was stopped after 75 minutes in technology mapping,
mrd_pilot ran out of memory on a loaded machine), and the spread and ctl
figures are of their earlier versions.

## Known issues

Each line is a failing test, a missed or unmeasured target, an unbuilt
feature or a known weakness, with its reason.

- The bring-up sequence of the requirements does not pass at the top, and
  both tests are marked known. `top_bringup_16qam` never finds the frame with
  the default MU_SHIFT of 10 and a 0.3 rad Jones angle (it locks with the
  angle at 0). `top_bringup_qpsk` reaches LOCK and JOINT and reads FREQ_EST
  within 2.2e-5 of the offset, but in JOINT its BER is 6.5e-3 against a bound
  of 4.8e-4 at 12 dB and EVM reads 6,950 against an expected 2,589, which
  fits the uncorrected X to Y offset below. The bring-up runs at 128 are in
  `dv/tests/list_long` and have not been run.
- At 128, `top_fest_drift_p128`, `top_fest_floor_p128`,
  `top_fest_interval_p128` and `top_fest_split_p128` stop with "frame lock
  not reached" after 768 cycles, a wait that the tests derive from the frame
  length, and `top_seq_format_spread_p128` sees the SPREAD write reach
  carrier recovery one frame (64 cycles) after the announced format
  boundary, where doc/interface.rst asks for both at the boundary. They ran
  for the first time at the end of this work and are marked known; the
  cause of each is not yet found.
- With the register defaults (MU_SHIFT = 10) the adaptation time constant is
  about 0.43 ms, and the sequencer's CMA and RDE times (32,768 and 16,384
  cycles) are not tuned on the plant; the top-level acquisition tests set
  MU_SHIFT 6 and 7 over APB.
- The X to Y phase measurement reads the slicer phase errors, which are near
  zero with per-polarization cost, so the rotation before joint cost turns
  the Y rows by about nothing. An offset then shows only in JOINT, where the
  fallback returns to TRACK above 0.196 rad. The per-polarization carrier
  angles should be added to the measurement. In 16QAM at the operating SNR
  the reading also falls short of large offsets (0.28 rad for 0.5 rad at
  16.5 dB). Rows R3 and S6 are tested in the ctl unit testbench only, and
  `top_seq_joint` is marked known.
- A restart clears carrier recovery and the pilot logic but not the
  equalizer taps, the timing-loop integrator or the NCO frequency, which
  have no restart input (doc/sequencer.rst).
- `top_seq_frame_fail` fails: the test polls STATUS too slowly to see a FRAME
  visit of one cycle; it should wait for the return to CMA. The
  polarization-guard cause of a loss of lock cannot be isolated at the top,
  because a loss of frame comes first.
- Not reached in test time: saturation of SLIPS, PILOT_ERR, LOL_COUNT and
  EVM at the top level. The units of EVM_X and EVM_Y are not stated in
  doc/interface.rst.
- The false-lock and estimator slip figures in the results were taken with
  a build from before the last testbench and sequencer changes, by running
  the list entries' simulations directly; the estimator slip runs used the
  AWGN SNR of BER 1e-3 rather than the model's. `make slip-fest` has not run,
  and none of these runs was made at 128.
- The frequency estimator aliases an offset within half a bin of 1/8 turn
  per symbol by a quarter turn, so the usable range is ±(1/8 − 1/(8N)), not
  the ±1/8 of doc/frequency.rst (`top_fest_acquire_qpsk_edge_0p1249`, known).
  When the first estimate lands just after frame lock during acquisition,
  one slip per polarization is counted (`top_fest_acquire_qpsk_0p045`, seed
  78, SLIPS 1/1 with error-free data).
- mrd_fest at N = 256 discards about a quarter of 16QAM estimates at 17 dB
  under the floor; SIZE 1 or 2 is meant for 16QAM. Its interpolation can take
  the wrong neighbour near a bin centre (worst 0.47 bin measured). Its
  capture buffer at 128 is 40,960 bits of flops in 64 small arrays, because
  a macro buffer would need 20 macros of 256 bits to take a word per cycle
  (doc/frequency.rst).
- Timed alone with the unit IO budget, mrd_fest_bfly and mrd_fest_peak miss
  by 93 and 157 ps from their inputs. Inside mrd_fest these inputs come from
  registers and short selects, and the unit has +553 ps.
- The timing loop does not pull in 100 ppm at 128 within 8,000 cycles; its
  acquisition range is ±50 ppm. Mutant M057 (the reset value of a
  Mueller-Muller valid) survives `ted_qpsk_p16`, because the invalid-word
  check after reset runs in CMA mode only; it is marked known.
- The Jones matrix at the top turns at 2e-8 rad per symbol, because the
  specification gives no tracking rate. At 2e-7 rad per symbol a 16QAM
  acquisition did not frame both outputs.
- 16QAM at dfTs = 1e-3 and 0.5 MHz costs 0.86 dB in steady state with four
  sections (floating-point model 1.15e-4 at 19 dB against 2.5e-5 for AWGN);
  sixteen sections bring it to 7.3e-5. The noisy 16QAM test takes its bound
  from the floating-point model (doc/carrier_recovery.rst).
- `top_qpsk_sweep_gaps` and `top_16qam_sweep_gaps` (dv/tests/list_long) fail
  at 16: with 10% invalid words about a third of blocks are invalid and are
  compensated with a held angle, so the sweep's AWGN allowance does not hold;
  the decisions match the model exactly. In `dv/tests/list_long` the 16QAM
  BER tests and `top_bitexact_*` at 32 have not been rerun and stay known.
- `make ci` took 42 minutes on 8 cores in a clean clone (formal 57 s, lint
  80 s, tests 1,517 s with the elaboration beside them, mutants 837 s), over
  the 30-minute aim. The top-level testbench takes about 19 minutes to
  compile at 16 and 23 at 128, because Verilator inlines every test task
  into the process that calls it; each test group already runs in a process
  of its own.
- `make coverage` has not been run, so line and branch coverage are not
  measured. `make pnr` has not been run on a unit; one equalizer output slot
  is 84,284 cells, so a layout slice must be smaller than one slot.
- The direction vote is wrong in about 1% of blocks at dfTs = 5e-4 in QPSK at
  9.8 dB, in runs of tens of blocks; its length was chosen for 1e-3.
- 16QAM with WINDOW = 8 can settle on a false SBPS minimum and slip (1/256 of
  blocks have no inner or outer ring symbol); the sweep checks those steps
  against the model only.
- The front-end loops are LMS on products rather than sign-LMS, and their
  speed scales with the signal power.
- Mutant M006 (a saturation compare in the tap bank) is equal to
  the original by reading, but its Yosys proof no longer finished in 10
  minutes once the tap bank took the adaptation paths, so it is marked known
  rather than proved.
- Two mutants in the carrier recovery are waived as unobservable (a reset
  value overwritten by the first word, and a restart that clears state the
  reset already cleared). They are not proved equivalent.
