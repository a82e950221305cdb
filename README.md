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
`make test-long`. The frequency estimator drives the NCO at the top level. The
tap adaptation and the timing loop are built and tested as units and wired in,
but they run only when `EQ_CTRL.MODE` selects a mode, because the acquisition
sequencer is not built. The top-level tests therefore load the taps over APB
and hold the sampling phase.

| Unit | State |
|---|---|
| mrd_fe | built; unit test bit-exact on the datapath, statistical on the estimators |
| mrd_eq | built; unit test bit-exact |
| mrd_eqad | built; unit tests of convergence, guard, leakage, freeze and tap rows; no top-level test with adaptation yet |
| mrd_fest | built; unit test against a fixed-point FFT and NumPy; top-level acquisition and drift tests at 16 |
| mrd_nco | built; unit test bit-exact |
| mrd_sbps, mrd_spread, mrd_unwrap | built; unit and chain tests bit-exact against the reference model |
| mrd_pilot | built; unit test against the pilot model and top-level tests |
| mrd_ted | built; unit tests against a channel model; no top-level test with the loop running yet |
| mrd_ctl | registers, commit, counters, EVM, interrupt built; sequencer not built |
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
| Timing loop after lock, 10 to 20 ppm, at 16 and 128 | mean error at most 0.0054 symbol, peak 0.042 | 0.025 mean, 0.1 peak | `make test FILTER=ted_` |

Synthesis at 128 before placement, slow corner, 2.409 ns (`make synth
UNIT=<unit>`):

| Unit | Cells | Area (µm²) | Worst setup slack (ps) |
|---|---:|---:|---:|
| mrd_eq (glue and 256 slices) | 21,616,457 | 2,654,320 | +176 |
| mrd_eq_mac slice | 84,284 | 10,333 | +176 |
| mrd_eqad (tap bank only, before the adaptation) | 16,700 | 2,331 | +961 |
| mrd_nco | 1,238,817 | 147,279 | +230 |
| mrd_sbps | 2,410,324 | 325,101 | +205 |
| mrd_spread (before the normalized average) | 295,056 | 37,468 | +982 |
| mrd_ctl | 5,922 | 786 | +77 |

mrd_sbps took 1 h 45 min to synthesize. mrd_fe, mrd_unwrap, mrd_pilot,
mrd_fest and mrd_ted have no figure yet, and the eqad and spread figures are
of their earlier versions.

## Known issues

Each line is a failing test, a missed or unmeasured target, an unbuilt
feature or a known weakness, with its reason.

- Not built: the acquisition sequencer with its loss-of-lock restart, the
  joint-polarization fallback and the Y-row rotation request, and the
  monitors that depend on it. `STATUS.LOCK` follows frame lock while
  `CTRL.ACQUIRE` is set, the one-shot estimate request and the row swap,
  shift and rotate requests of mrd_eqad are tied low, and the timing loop's
  freeze is tied low.
- `top_valid_gap` fails at every size: a gap in `i_adc_valid` while locked is
  not a loss of lock, because the sequencer is not built.
- No top-level test runs the tap adaptation or the timing loop. A trial run
  at 16 (CMA then decision-directed, Jones matrix and ISI, no taps loaded)
  reached frame lock with no bit errors after lock, but counted 28 slips
  before lock. The plant has no transmitter clock offset yet.
- The main-tap asymmetry of mrd_eqad is not connected to mrd_ted, because
  the two units state it in different units; the input of mrd_ted is tied to
  zero.
- `ted_16qam_50ppm_p128` fails: at 128 with the default gains a 50 ppm clock
  offset pulls in only after cycle slips, later than the test allows.
- With the register defaults (MU_SHIFT = 10) the adaptation time constant is
  about 0.43 ms; acquisition needs MU_SHIFT = 6.
- The decision-directed unit tests do not check the error rotation sharply
  (without it `eqad_dd_qpsk_p16` fails by only 0.4 dB) and use an ideal
  carrier path.
- mrd_fest at N = 256 discards about a quarter of 16QAM estimates at 17 dB
  under the floor; SIZE 1 or 2 is meant for 16QAM. Its interpolation can take
  the wrong neighbour near a bin centre (worst 0.47 bin measured). Its
  capture buffer at 128 is 40,960 bits of flops in 64 small arrays.
  FREQ_EST.FLOOR and FEST_FLOOR have no register-level test.
- The slip run with the frequency estimator running against a drifting
  offset (INTERVAL_US = 100) is not made yet.
- `top_16qam_noisy` (18 dB, dfTs = 1e-4) and `top_16qam_dfts_1e-3` (19 dB)
  fail their BER bounds at 16: 1.4e-3 against 1.4e-4 for AWGN, and 3.3e-4
  against 2.5e-5. The decisions are bit-exact with the model, and the BER
  target at 1e-3 is met, so this is an error floor of the algorithm above the
  operating point that is not explained yet.
- In `dv/tests/list_long` the 16QAM BER tests and `top_bitexact_*` at 32, 64
  and 128 are still marked known from before the spread and scoreboard
  fixes; they have not been rerun since.
- The direction vote is wrong in about 1% of blocks at dfTs = 5e-4 in QPSK at
  9.8 dB, in runs of tens of blocks; its length was chosen for 1e-3.
- 16QAM with WINDOW = 8 can settle on a false SBPS minimum and slip (1/256 of
  blocks have no inner or outer ring symbol); the sweep checks those steps
  against the model only.
- Top-level scoreboard cases not yet explained: `top_16qam_sweep_gaps_p128`
  (66 words before frame lock differ), and `top_format_change_sb` at 16 and
  32 around the switch back to QPSK. They were found before the scoreboard's
  reset sampling was corrected and are listed known until rerun. The same
  holds for the startup differences seen at 16 in 16QAM with the scoreboard
  on (`TEST=clean +FORMAT=1 +SCOREBOARD=1`, seeds 2, 4, 5, 6).
- `make ci` has grown to 34 test configurations and has not been timed on an
  idle machine since; it is expected to exceed the 30-minute aim on 8 cores.
- `make coverage` and `make formal` do not exist yet. `make pnr` has not been
  run on a unit; one equalizer output slot is 84,284 cells, so a layout slice
  must be smaller than one slot.
- The front-end loops are LMS on products rather than sign-LMS, and their
  speed scales with the signal power.
- Mutant M006 (a saturation compare in the tap bank) is equal to
  the original by reading, but its Yosys proof no longer finished in 10
  minutes once the tap bank took the adaptation paths, so it is marked known
  rather than proved.
- Two mutants in the carrier recovery are waived as unobservable (a reset
  value overwritten by the first word, and a restart that clears state the
  reset already cleared). They are not proved equivalent.
