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
resets, errors), `architecture.rst`, `carrier_recovery.rst` and `pilot.rst`
(the exact arithmetic), `design_review.rst` and `test_plan.rst`. Software
sees the block through `include/mrd_regs.h`.

## Status

The chain from ADC word to decision word runs end to end at every
`PARALLEL`, with the frequency estimator, timing detector and tap adaptation
still to come. Until then the NCO runs from `NCO_FREQ`, `o_pi_code` from
`TED_CTRL.PI_CODE`, and the equalizer taps are loaded through the tap window.

| Unit | State |
|---|---|
| mrd_fe | built; unit test bit-exact on the datapath, statistical on the estimators |
| mrd_eq | built; unit test bit-exact |
| mrd_eqad | tap bank, tap window and hand-over built; adaptation not built |
| mrd_nco | built; unit test bit-exact, manual frequency only (no estimator yet) |
| mrd_sbps, mrd_spread, mrd_unwrap | built; unit and chain tests bit-exact against the reference model |
| mrd_pilot | built; unit test against the pilot model and top-level tests |
| mrd_ctl | registers, commit, counters, EVM, interrupt built; sequencer not built |
| mrd_top | built; top-level tests at `PARALLEL` = 16 |
| mrd_ted, mrd_fest | not built |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3 with NumPy and SciPy. CI runs `bash .ci/run`, which installs what it
needs and calls `make ci`.

```
make lint      # Verilator -Wall and slang at PARALLEL 16 and 128
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every self-checking test in dv/tests/list
make test TEST=slip_sweep DFTS=1e-3 LW=0.5e6 SEED=3
make mutants   # the deliberate one-line faults of dv/tests/mutants.tsv
make ci        # everything CI runs
```

`make synth UNIT=<unit> PARALLEL=16` and `make pnr` run the OpenROAD flow on
one unit from `syn/config.mk`. Neither has been run on a unit of the design
yet. The plan is to place and route the 16 build unit by unit, with mrd_eq
and mrd_sbps as their repeated slice.

## Results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency L at 16 | 61 cycles, constant in every tested setting | at most 64 | `make test TEST=top_qpsk_latency` |
| Forced slips at every pilot position, 2^16 symbols | data restored, no extra slip | within two frames | `make test TEST=slip_sweep DFTS=1e-3 LW=0.5e6 SEED=3` |
| SBPS noise-free error, about 40,000 blocks per size | within the bound plus the input rounding angle | π/(4·2^M) | `make test TEST=cr_sbps_bound_p16` |
| Quadrant steps at dfTs = ±1e-3, noise-free | only at true wraps | invariant | `make test TEST=cr_wrap_noise_free_p16` |
| Mutants | 24 killed, 2 proved equivalent, 2 waived, 2 known survivors | 30 drawn, every survivor caught or proved | `make mutants` |

The slip target (zero slips over 2^22 symbols at |dfTs| up to 1e-3 with
0.5 MHz linewidth at BER 1e-3) and the BER target (0.2 dB from the
floating-point model) have not been met or measured; see below.

## Known issues

Each line is a failing test, a missed or unmeasured target, an unbuilt
feature or a known weakness, with its reason.

- The spread is biased at zero residual frequency. The mean of cos 4θ
  shrinks with the angle noise of the symbols, so its arccos reads about
  0.27 rad in 16QAM at 16.5 dB and 0.30 rad in QPSK at 9.8 dB, far above the
  0.1 rad deadzone (design review T2). Known failing tests:
  `cr_deadzone_zero_residual_p16/p64/p128`, `top_16qam_ber`,
  `top_16qam_noisy`, `top_16qam_dfts_0`, `top_16qam_dfts_1e-3` (BER above
  the AWGN bound).
- The slip target is not met yet. With the seven-sample vote, QPSK at 9.8 dB
  and dfTs = 1e-3 showed 29 slips in 2^16 symbols. The vote now holds 127
  samples (design review T1), but the full 2^22-symbol run at the BER 1e-3
  operating point has not been repeated.
- `top_bitexact_qpsk` and `top_bitexact_16qam` fail: the top-level scoreboard
  reports isolated single-symbol differences (66 in about 283,000 symbols in
  QPSK) between the decisions and the carrier-recovery and pilot model. The
  carrier-recovery units match the model bit for bit in their own tests, so
  the cause is in the slicer and pilot path or in the scoreboard, and it has
  not been found yet.
- mrd_ctl does not yet hold other commits back once an announce word has
  fixed the boundary of a pending format change, as `doc/interface.rst`
  (Commit) now requires. A SPREAD or SBPS write shortly before an announced
  boundary can therefore still block the format change at 128, where a
  commit stays in flight for almost two frames.
- `top_valid_gap` fails: a gap in `i_adc_valid` while locked is not a loss of
  lock, because the sequencer is not built.
- Not built: mrd_ted (the timing loop, including the decision-free detector
  from the start of CMA), mrd_fest (the frequency estimator), the adaptation
  of mrd_eqad (CMA, radius-directed and decision-directed LMS, the
  polarization guard, row swap and shift), and the acquisition sequencer with
  its loss-of-lock restart and the joint-polarization fallback. Their
  registers are specified and decoded but have no hardware behind them.
  `STATUS.LOCK` follows frame lock while `CTRL.ACQUIRE` is set.
- `make coverage` and `make formal` do not exist yet.
- `make synth` and `make pnr` have not been run on any unit, so no timing
  figure exists. The unit designers checked a few paths with Yosys and
  OpenSTA at the slow corner without placement; those are estimates only.
- The NCO has 256 copies of the 1,024-entry sine and cosine table at 128.
  A quarter-wave fold would cut the area a lot.
- The front-end loops are LMS on products rather than sign-LMS, and their
  speed scales with the signal power.
- Two mutants of the pilot slot search (M025, M026) survive `pilot_p128`:
  both shorten or restart a search at 128 in a way that changes the slot
  counts by a block, and no test sets a slot count at the threshold. They are
  marked known in `dv/tests/mutants.tsv` until that directed test exists.
- Two mutants in the carrier recovery are waived as unobservable
  (a reset value overwritten by the first word, and a restart that clears
  state the reset already cleared). They are not proved equivalent.
- 16QAM SBPS windows with no inner-ring or outer-ring symbol can settle on a
  false minimum (1/256 of blocks at WINDOW = 8). This is a limitation of the
  two-angle search and is excluded from the bound test.
- The top-level tests run only at `PARALLEL` = 16, with a static channel and
  the ADC sampling phase fixed, because adaptation and timing recovery are
  not built.
