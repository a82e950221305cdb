Test plan
=========

Every test is self-checking, runs on a fixed seed from random initial state
with assertions on, and compares against a model written from the
specification or against the transmitted data. ``make test`` runs the list in
``dv/tests/list``. Unit testbenches sit under ``dv/<unit>/``, the reference
model under ``dv/model/`` and the top-level testbench under ``dv/top/``.

Where the checks run
--------------------

CI runs the targets marked below through ``make ci``. The others run only
when called, and their last results, with the build they were run on, are
listed in the README.

.. list-table::
   :header-rows: 1
   :widths: 24 62 14

   * - Target
     - What it runs
     - In CI
   * - ``make check-tables``, ``make format-check``
     - The generated tables of ``rtl/gen/`` against a fresh generation, and
       Verible formatting of ``rtl/`` and ``dv/``.
     - yes
   * - ``make test``
     - The 278 tests of ``dv/tests/list``: the unit tests, mostly at 16 and
       128, and the top level at 16 and its short runs at 128.
     - yes
   * - ``make coverage-report``
     - Line, branch and cover-point coverage of ``rtl/`` from the runs of
       ``make test`` (Coverage below).
     - yes
   * - ``make formal``
     - The 34 jobs of ``FORMAL_JOBS`` in the Makefile (Formal proofs
       below).
     - yes
   * - ``make lint``, ``make elab``
     - Verilator ``-Wall`` and slang on every unit top at 16 and 128 and
       on the RAM wrappers at fixed sizes, and Yosys elaboration of every
       unit at 16, of the same RAM wrappers and of ``mrd_top`` at 16 and
       128, with ``mrd_eq_mac`` as a black box at 128 (no latch, loop,
       undriven or multiply driven net).
     - yes
   * - ``make mutants``
     - The 114 rows of ``dv/tests/mutants.tsv``, each a one-line fault in a
       copy of the RTL that its named test must catch, or a proof that the
       change is equivalent.
     - yes
   * - ``make test-long``
     - The 225 entries of ``dv/tests/list_long``: the top level at 32 and
       64, the rest of the top-level tests at 128, the long runs of the
       adaptation loop at 128, the unit tests at 64,
       the long settings sweeps, adaptation at other clock offsets, the
       frequency acquisition sweep, the refill gap runs of the other sign
       at 16, and the entries of ``make slip-fest`` and
       ``make false-lock``. Seven entries are marked known.
     - no
   * - ``make ber``, ``make slip``, ``make slip-fest``, ``make false-lock``
     - The long runs of 2^20 and 2^22 symbols (Long runs below), at 16 and
       128. ``make false-lock`` runs at 16 unless ``PARALLEL`` is given.
     - no
   * - ``make synth``, ``make pnr-slices``, ``make pnr-summary``,
       ``make netlist-x``, ``make netlist-test``, ``make netlist-read``
     - Synthesis at 128, layout at 16 of each unit or its slice and its
       timing at both corners, the synthesized netlist of one unit from X
       and against its unit test, and the unit test on the RTL as slang
       reads it for synthesis.
     - no

``make test-long`` is not run as a whole on every change. Its groups are run
with ``FILTER`` or ``TEST`` when the code they exercise changes, so some
groups were last run on earlier builds.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Testbench
     - Tests
     - What it checks
   * - ``tb_mrd_fe``
     - ``fe_*``
     - Latency and slot mapping bit-exact with the estimators off, every skew
       code of the FIR bit-exact, convergence of DC, orthogonality and gain
       within printed bounds, reset and invalid words in traffic.
   * - ``tb_mrd_eq``
     - ``eq_*``
     - The butterfly convolution and saturation bit-exact, tap sets changing
       between words, latency and sideband, reset in traffic.
   * - ``tb_mrd_eqad``
     - ``eqad_p16``, ``eqad_p128``
     - Tap window reads and writes, centre-spike reset, atomic hand-over on
       load, rounding and saturation of the handed-over set.
   * - ``tb_mrd_eqad_loop``
     - ``eqad_cma_*``, ``eqad_rde_*``, ``eqad_dd_*``, ``eqad_guard*``,
       ``eqad_leak_*``, ``eqad_freeze_*``, ``eqad_rows_*``,
       ``eqad_rotate_*``, ``eqad_restart_*``, ``eqad_bringup_*``,
       ``eqad_track_*``
     - mrd_eq and mrd_eqad in a loop behind a channel model: convergence in
       every mode, the guard, leakage, freeze, row requests, rotation,
       restart and the sequencer's phases from the centre spike
       (:doc:`adaptation`).
   * - ``tb_mrd_eqad_phase``
     - ``eqad_phase_*``
     - The X to Y phase bit-exact against its fixed-point model and within
       its bound of the true offset (:doc:`adaptation`).
   * - ``tb_mrd_nco``
     - ``nco_*``
     - Phase ramp and derotation bit-exact, frequency updates at the block
       rule (between the two blocks of a word at 128), back-to-back updates,
       updates during invalid words, reset in traffic.
   * - ``tb_mrd_sbps``
     - ``cr_sbps_*``
     - Every block angle bit-exact against the model across STAGES, WINDOW,
       format and joint mode, the noise-free bound, mid-block gaps, reset.
   * - ``tb_mrd_spread``
     - ``cr_spread_*``
     - Every block spread and tracking spread bit-exact, AVG_LOG2 changes
       and their clear, RING_L, the new-frequency clear, no ring pair, blocks
       with only a head or only a tail direction sample, a slope reversed
       under a full vote, spread beyond π, restart. Exact points at zero
       residual must give a zero spread, spreads inside the sine region must
       lie within 6.6 units of the exact mean angle, and a 16QAM fill before
       any direction sample must give a zero tracking spread and a positive
       spread.
   * - ``tb_mrd_unwrap``
     - ``cr_unwrap_*``
     - Every compensated symbol and the quadrant steps of blocks with an
       estimate bit-exact, noise-free wraps at ±1e-3 also across predicted
       blocks, SECTIONS, random angles and tracking spreads (a quarter of
       the random ones zero), restart. Noise-free drift at ±1e-3 without a
       tracking spread, as while the average fills, must also count the
       true wraps.
   * - ``tb_mrd_cr``
     - ``cr_chain_*`` and the other ``cr_*`` cases
     - The carrier-recovery units connected as at the top, bit-exact, with
       the noise-free wrap, deadzone, bound and corner-case checks, a real
       spread tracked with its sign at ±5e-4 and 1e-3, and valid gaps at
       every word position (also at 128). The gap, wrap and outlier tests
       also check the turn of every block against the true phase, which
       must keep its quadrant offset once the spread average and 64
       direction samples are in. ``cr_outlier_slip_*`` turns the SBPS
       windows of single blocks by up to 0.68 rad and the middle symbols of
       130 blocks at -7.15e-4 and +6.66e-4, and allows a quadrant error only
       in the turned blocks. ``cr_spread_small_*`` runs exact points at zero
       residual, spreads inside the sine region and 16QAM fills before any
       direction sample, and requires at least 100, 50 and 10 of them.
       ``cr_fill_gap_*`` puts blocks without an estimate into the refill of
       the spread average. It runs 6,000 blocks at a residual of 5e-4 to
       1e-3 without phase noise (20 dB in QPSK, 26 dB in 16QAM), QPSK
       rising, QPSK falling, 16QAM rising and 16QAM falling in turn. Each
       of these groups has four segments, which start with a new frequency
       (AVG_LOG2 5 or 6), a change of AVG_LOG2 (4 to 7), a restart and
       another change of AVG_LOG2. Runs of one to six blocks without an
       estimate then alternate with three to six blocks with one, until four
       blocks before the average could be full. They start at once after a
       change of AVG_LOG2 or a restart and 12 blocks after a new frequency.
       At 16 a block without an estimate has all four words invalid or one
       of them, and at 128 its word and so both blocks are invalid. Beside
       the bit-exact comparison, the turn of every block of the model and
       of the RTL must stay within π/4 of the true phase in the quadrant
       offset taken after the last clear. After reset or a new frequency
       that offset is taken at the second block of the first pair of
       blocks with estimates. After a restart it is taken at the first
       block with an estimate, once a pair has set the advance. Each kind
       of clear must give a run of at least four predicted blocks with a
       zero tracking spread, and such blocks in both formats at both signs.
       On this RTL both pass. On the RTL before the batch advance, the
       11,872 block turns at 16 (3,202 predicted) and 11,880 at 128 (4,248
       predicted) stayed within 0.255 rad and 0.295 rad of the true phase in
       their offsets. ``cr_gap_long_zero_*`` runs long runs of blocks without
       an estimate at zero residual with noisy angles, and
       ``cr_gap_after_flag_*`` puts runs right after a new-frequency flag
       with a large step, before any pair. Both take the quadrant offset
       once and then require every block turn within π/4 of the true phase.
       On the RTL before the batch advance 2,268 to 3,628 of about 4,800
       blocks a run were beyond π/4, and on this RTL none (worst 0.18 to
       0.21 rad).
   * - ``tb_mrd_fest``
     - ``fest_*``
     - The fourth powers rebuilt bit for bit, every spectrum bin against the
       fixed-point FFT of :doc:`frequency` and against NumPy's FFT within
       the stated bound, the peak, floor and interpolation rules, the NCO
       word against the true offset over the whole range and all three
       sizes, noise in both formats, a gap during capture, a reset anywhere
       in an estimate and the interval timing.
   * - ``tb_mrd_pilot``
     - ``pilot_*``
     - Decision words, pilot flags, frame marker, slips, pilot errors, lock
       states and the ADC-side projection bit-exact against the pilot model
       in every cycle. A full run at 16 or 128 must also reach each limit
       from both sides. Five missed start words and a found one keep the
       frame and six lose it, caused by each output alone and by both, and
       at 128 at either pilot of a word. Runs of seven turned reference
       pilots end as pilot errors and runs of eight slip, also across a
       start word. Start and announce words are found with one mismatch,
       and announce words on each output alone. Invalid pilots must block a
       start-word match, count toward a HUNT time-out, be skipped inside a
       run and be left out of a start-word comparison, and a commit marker
       must arrive in an invalid word. Swap, same polarization and slot
       offsets that are positive, negative and wrapped past half a block
       are reported.
       ``pilot_resume_*`` steers the slot count of a resumed search exactly
       to its threshold.
   * - ``tb_mrd_ctl``
     - ``ctl_*``
     - Every register, byte strobes, every PSLVERR case, resets and the first
       access after each, W1C and counter collisions, commit rules, a commit
       launched in the first cycle of ``i_preset_n``, and commits held for an
       announced format boundary. A commit (a format change without frame
       lock, SBPS with a frame boundary in every cycle) meets a preset at
       every offset of its marker's trip, 0 to ``lat_total`` and one beyond,
       with presets of one, two and random cycles and one that outlasts the
       marker, and a SPREAD write completes in the first cycle after the
       preset or after a STATUS read that waited through it. Checked against
       Resets in :doc:`interface`: no launch before ``t + lat_total + 1``,
       the next launch in exactly the cycle the rule gives, ``o_cr_cfg`` in
       every cycle, ``STATUS.COMMIT_BUSY`` in every read, and no COMMIT_DONE
       or FORMAT_CHANGE for the marker that met the preset. A SPREAD write
       is swept over the three frames before an announced format start, with
       the announce word found when mrd_pilot finds it, and the format must
       commit at that start every time. Saturation and ``ACTION.COUNTER_CLEAR`` of SLIPS,
       PILOT_ERR and LOL_COUNT, and saturation of EVM_X (both the mean and
       the window sum) are read back against literal values. The sequencer
       cases are listed in :doc:`sequencer`. Both restart outputs are
       compared with the sequencer model in every cycle.
   * - ``tb_mrd_ted``
     - ``ted_*`` but ``ted_loop_*``
     - Acquisition and tracking of a transmitter clock offset through a
       sampled channel, the hand-over, the main-tap asymmetry, hold, freeze,
       manual code and reset with invalid words (:doc:`timing`).
   * - ``tb_mrd_ted_loop``
     - ``ted_loop_*``
     - The loop filter against its equations in every cycle
       (:doc:`timing`).

The list gives the PARALLEL of each test. Most unit tests run at 16 and 128
in ``dv/tests/list``, the chain tests also at 32 (``cr_chain_random_p32``,
``cr_valid_gap_p32``), the NCO write-back pair at 32
(``nco_rewrite_pair_p32``) and ``tb_mrd_ctl`` also at 64 (``ctl_p64_s3``). The
carrier-recovery and pilot unit tests at 64 are in ``dv/tests/list_long``.
A few unit tests run at one size only, for example ``eqad_rde_p16``,
``eqad_rotate_p16`` and ``ted_loop_p16``.

Top-level tests
---------------

The top-level testbench drives ``mrd_top`` at every PARALLEL through plant
models (framed PRBS transmitters, phase noise, frequency offset, Jones
matrix, ISI, IQ skew, AWGN, ADC) and an APB host. An FEC-side checker aligns
on the frame marker and compares every data slot with the transmitted bits,
and a scoreboard compares every decision word bit for bit with the
carrier-recovery and pilot model driven from the symbols at the
carrier-recovery input. The tests cover both formats clean and noisy, the
residual-frequency sweep with 0.5 MHz linewidth, constant latency in every
setting, forced slips at every pilot position, a format change under traffic,
polarization swap and offset reporting, each reset alone in traffic with an
access in the first cycle after it, APB errors and byte strobes, a valid
gap while locked (with the lock waits in cycles as the sequencer counts
them), invalid words at a residual offset while framed (``top_gap_offset_*``,
random, bursts of 7, one in 29 and two in 64, random samples on the invalid
words, no decision error allowed), the same gaps in the refill of the spread
average (``top_gap_fill_*``, below), and a settings sweep that commits random SBPS, SPREAD and
MODE values under traffic until every value of every field has been used.
Each step of the sweep is charged with the decisions of its own input, from
its first gapped word to its last one plus the latency and a frame, and
SLIPS, LOL_COUNT and the checker's rotations are read at every step. A
WINDOW 8 step of 16QAM and the words next to it are checked against the
model only, and their slips are counted apart.
The plant's transmitter runs on its own clock, and its ADC samples the
band-limited line at the phase that ``o_pi_code`` steers. Further groups run
acquisition from the centre-spike taps with the adaptation and the timing
loop (``top_adapt_*``), the sequencer's states, loss-of-lock causes,
interrupts and resets in mid-acquisition (``top_seq_*``), the bring-up
sequence (``top_bringup_*``), and frequency acquisition, drift, an update
between the blocks of a word, the floor and the interval rules, and the
decision latency while estimates land (``top_fest_*``).
``dv/tests/list`` runs each top-level test at 16, and at 128 a subset:
traffic in both formats, residual offsets of ±1e-3 in QPSK and 5e-4 in
16QAM, latency, forced slips, format change, swap and offset, resets, random
initial state, the estimator's interval test, the loop tests below,
``top_eq_rde_p128``, ``top_preset_commit_p128``,
``top_preset_commit_s127_p128``, ``top_format_late_p128``,
``top_seq_format_spread_p128``, ``top_tap_restart_p128``,
``top_nco_rewrite_p128``, the invalid words at -6e-4, +7e-4 and -1e-3
(``top_gap_offset_*_p128``), the refill gaps of
``top_gap_fill_mixed_p128``, and the run tests ``top_gap_long_*_p128``,
``top_gap_zero_nco_p128`` and ``top_gap_after_write_p128``.
``dv/tests/list_long`` holds the traffic tests at 32 and 64, every other
top-level test at 128 but ``top_adapt_swap_qpsk``, ``top_qpsk_fest_5e-3``,
``top_qpsk_fest_drift``, ``top_gap_avg2_16qam`` and ``top_gap_after_pair``
(the bring-ups and the estimator's word-split, drift, floor and latency
tests among them), ``top_nco_rewrite_pair`` at 32 instead of 128, and at
16 the longer sweeps, the adaptation at other clock offsets, the frequency
acquisition sweep, the refill gap runs of the other sign and the long slip
and false-lock runs.

The gap-fill tests (``tb_mrd_top_gaps.svh``) start as ``top_gap_offset``
does: the front end off, the equalizer frozen on the centre-spike taps,
``NCO_CTRL.MANUAL`` set with ``NCO_FREQ`` at zero, no noise and no phase
noise, the register defaults (AVG_LOG2 9) and the residual offset of the
list entry. Once both outputs are framed and the first 2^(AVG_LOG2+1)
blocks have been decided, a test runs eight events (twelve in
``top_gap_fill_mixed_p128``) that clear the spread sums. Each event is
followed by invalid words for 2^(AVG_LOG2+1) blocks, counted from the
commit's arrival at carrier recovery or from the start of the gaps, and
then by two frames without gaps. The four patterns of ``top_gap_offset``
take turns from one event to the next: random at 5 to 25%, bursts of 7, one
word in 29 and two in 64, with random samples on the invalid words.

From each event on, a monitor follows the quarter turn of every valid data
decision of each output against the transmitted symbol. A new turn counts
once it has held for 16 symbols. Every other decision that differs from the
turn in force counts as off the turn, a decision that is no turn of the
transmitted symbol among them. An event fails on any decision off the turn,
and on a turn while the outputs are framed. After a restart one
turn per output is allowed, the correction that the pilots set when the
frame is found again. At the end the test fails on a bit error in the
checker, on its valid, frame-mark, pilot-slot, symbol-shift and unforced-slip
counts, on SLIPS, LOL_COUNT or PILOT_ERR above zero, and on a pattern never
used. Every entry sets ``+SCOREBOARD=1``, so every decision word must also
equal that of the carrier-recovery and pilot model. The tests with a new
frequency also compare the new-frequency flag of every word at the
carrier-recovery input with the testbench's flag model, and expect exactly
one flagged block per ``NCO_FREQ`` write.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Event, and where its gaps start
   * - ``top_gap_fill_commit_*``
     - SPREAD written with AVG_LOG2 8 and 9 in turn. A change of AVG_LOG2
       keeps the advance, so the gaps start with the write, before the
       commit has reached carrier recovery. QPSK at +7e-4, 16QAM at -9e-4.
   * - ``top_gap_fill_freq_*``
     - ``NCO_FREQ`` written with twice the residual (rounded to 2^-24 turn)
       and with zero in turn, so the residual changes sign at every event.
       The gaps start 16 blocks after the flag reaches carrier recovery.
       QPSK at -6e-4, 16QAM at +8e-4.
   * - ``top_gap_fill_restart_*``
     - ``ACTION.RESTART``. With MANUAL set it gives no new frequency, so
       the advance is kept, while the counts, the history and the frame
       are cleared. The gaps and the monitor start 16 blocks after the
       pulse reaches carrier recovery. The checker stops at the write and
       starts again once the decisions from before the restart have left
       (L + 8 cycles after the pulse, or with the gaps if that is later).
       Frame lock must come back within 24 frames after the gaps. QPSK at
       +1e-3, 16QAM at -5e-4.
   * - ``top_gap_fill_mixed_p128``
     - A commit, a new frequency and a restart in turn, four of each, QPSK
       at -8e-4.

The three tests above run at 16 in ``dv/tests/list`` and at 128 with the
same offsets and seeds in ``dv/tests/list_long``.

All thirteen passed on 259da5a, the merge of the first advance in
mrd_unwrap, before the batch advance and the NCO's frequency step. On this
RTL the six at 16 and ``top_gap_fill_mixed_p128`` run in CI, and the six
other runs at 128 passed with ``make test-long``. They were run with
``make test`` at 16 and for ``top_gap_fill_mixed_p128`` (-O0 build) and
``make test-long`` for the other runs at 128 (-Os build). Every run had no
bit error, no decision off the turn, no scoreboard mismatch, SLIPS 0/0 and
LOL_COUNT 0, and the tests with a new frequency had one flagged block per
write and no flag mismatch. The table gives the cycles of each run, the
symbols that the checker compared with the transmitters, the decision words
that the scoreboard compared with the model, the invalid words, and the
events after which the outputs turned once when the frame was found again.
The checker stops across a restart, so the restart tests compare fewer
symbols. On the RTL without the advance (9459787),
``top_gap_fill_commit_qpsk`` fails at the first event with 286,405 bit
errors, SLIPS 38/38 and 8,581 scoreboard mismatches.

.. list-table::
   :header-rows: 1
   :widths: 34 11 13 11 10 21

   * - Test
     - Cycles
     - Symbols
     - Words
     - Invalid
     - Turns at a restart
   * - ``top_gap_fill_commit_qpsk``
     - 34,943
     - 898,756
     - 34,893
     - 2,030
     -
   * - ``top_gap_fill_commit_16qam``
     - 35,122
     - 903,150
     - 35,072
     - 2,142
     -
   * - ``top_gap_fill_freq_qpsk``
     - 42,270
     - 1,093,752
     - 42,220
     - 3,062
     -
   * - ``top_gap_fill_freq_16qam``
     - 42,270
     - 1,107,952
     - 42,220
     - 2,682
     -
   * - ``top_gap_fill_restart_qpsk``
     - 46,074
     - 375,462
     - 46,024
     - 2,994
     - 7 of 8
   * - ``top_gap_fill_restart_16qam``
     - 48,284
     - 301,158
     - 48,234
     - 2,899
     - 7 of 8
   * - ``top_gap_fill_mixed_p128``
     - 6,807
     - 1,176,336
     - 6,760
     - 352
     - 2 of 4
   * - ``top_gap_fill_commit_qpsk_p128``
     - 4,714
     - 947,520
     - 4,667
     - 255
     -
   * - ``top_gap_fill_commit_16qam_p128``
     - 4,704
     - 959,868
     - 4,657
     - 206
     -
   * - ``top_gap_fill_freq_qpsk_p128``
     - 5,784
     - 1,177,848
     - 5,737
     - 431
     -
   * - ``top_gap_fill_freq_16qam_p128``
     - 5,784
     - 1,188,180
     - 5,737
     - 367
     -
   * - ``top_gap_fill_restart_qpsk_p128``
     - 5,982
     - 591,948
     - 5,935
     - 446
     - 5 of 8
   * - ``top_gap_fill_restart_16qam_p128``
     - 5,744
     - 658,980
     - 5,697
     - 360
     - 0 of 8

A run took 12 to 17 CPU s at 16, 10 to 15 CPU s at 128 at -Os and 103 CPU s
for ``top_gap_fill_mixed_p128`` at -O0.

The ``top_gap_refill_*`` tests put 5% to 10% invalid words inside repeated
refills of the spread average (``AVG_LOG2`` 9 to 8 and back, 40 refills in
``dv/tests/list``, 80 or 120 in ``dv/tests/list_long``) with noise at the SNR
of BER 1e-3 and 0.5 MHz linewidth at dfTs = ±1e-3. They fail on a turn of an
output against the line, on SLIPS, and on a BER of valid words above the
floating-point model's at 0.2 dB less SNR (``MODEL_BER``, command in the
list). With ``+SCOREBOARD=1`` every decision word must equal the model's.
On this RTL the four runs at 16 pass (BER 1.90e-3 and 1.98e-3 in QPSK
against 2.58e-3, 8.03e-3 and 8.13e-3 in 16QAM against 9.88e-3, 25 to
111 CPU s). On the RTL before the batch advance they turned an output
inside the refills (:doc:`design_review`, X10). The two runs at 128 of
``dv/tests/list_long`` pass on this RTL (BER 1.58e-3 in QPSK against
2.45e-3 and 5.45e-3 in 16QAM against 8.70e-3, 30 and 38 CPU s at -Os).

The run tests (``tb_mrd_top_runs.svh``) start as the gap-fill tests do, with
the line offset given by ``+LINE_FREQ`` and ``NCO_FREQ`` set to the same
value, and put random samples on every invalid word. ``top_gap_long_*``
runs a line at zero residual without phase noise and with AWGN at 20 dB
(QPSK) or 26 dB (16QAM). Once both outputs are framed and the spread
average is full, it makes six gaps of 40 to 160 blocks, three frames apart
(``top_gap_zero_nco_p128``: 16QAM without noise, ``AVG_LOG2`` 4, ten gaps of
20 to 80 words). ``top_gap_avg2_16qam`` makes each word invalid with
probability 23% at ``AVG_LOG2`` 2 and dfTs = -4e-4. ``top_gap_after_write``
writes ``NCO_FREQ`` so that the residual moves between 0 and ±8e-4 and
places a gap of 2 to 6 blocks right after the flagged block, checking that
the flag and the gap landed there (``top_gap_after_pair``: after one or two
valid blocks). Each run fails on a bit error of a valid word near the gaps
or away from them, a turn of an output, SLIPS, PILOT_ERR or LOL_COUNT, and
a decision word unequal to the model's. ``top_nco_rewrite_pair`` writes
``NCO_FREQ`` with 0x000100 and at once back with 0, both before the same
block start, eight pairs at each ``AVG_LOG2`` of 2, 3 and 4, and fails on
a flag the model does not give or a ``RESID_FREQ`` reading outside the range
of the residual. The flag model of ``tb_mrd_top_nco.svh`` also checks
``freq_step`` and ``freq_far`` of every word at the carrier-recovery input,
in these tests, in ``top_nco_rewrite*`` and in ``top_gap_fill_*``.

The estimator tests at the top read ``FREQ_EST`` every 16 cycles and check
each new value against the mean plant offset over the capture behind it,
within 0.05 bin for noise-free QPSK and one bin otherwise. A test that starts
outside the carrier-recovery range waits for frame lock for one estimate
plus 24 frames. The estimate has to be added because it takes the same
number of cycles at every ``PARALLEL`` while a frame gets shorter (2,690
cycles at 512 points is 84 frames at 128).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_fest_acquire_*``
     - An offset anywhere in the range, the first estimate at the cycle that
       :doc:`frequency` gives, then traffic with no slip and the BER bound.
       The ``edge`` cases of ``dv/tests/list_long`` sit 1e-4 inside ±1/8 at
       256, 512 and 1,024 points.
   * - ``top_fest_drift``
     - A drifting offset with an estimate every interval, the number of
       estimates, no slip and the BER bound.
   * - ``top_fest_split``
     - Offset steps taken by the estimator, with the residual slope of both
       blocks at every new-frequency flag against the old and the new
       frequency, and the flag on block 1 only at 128.
   * - ``top_fest_floor``
     - Noise alone sets ``FREQ_EST.FLOOR`` and ``FEST_FLOOR`` and leaves the
       NCO alone, ``o_irq`` follows the enable, and an accepted estimate
       clears the floor once the signal is back.
   * - ``top_fest_interval``
     - Every ``FEST.INTERVAL_US`` below the minimum refused at every size,
       with and without ``ENABLE``, and size changes that would leave the
       interval short.
   * - ``top_fest_latency``
     - The decision content at L across four estimates landing, and
       ``o_dec_valid`` at L with 10% invalid words while an estimate lands.
   * - ``top_fest_slip_*``
     - 2^22 symbols with an estimate every 100 µs against a drifting offset,
       with no slip (``dv/tests/list_long``).

``top_qpsk_slip_offsets`` and ``top_16qam_slip_offsets`` run the setup of
``make slip`` (Long runs below) in CI at four or five offsets of both signs
in (0, 1e-3], with 2^19 symbols per polarization at each offset in QPSK and
2^21 in 16QAM. Every offset starts from both resets with a new plant, seeded
as the list entry gives (``+OFFSETS=dfts:seed,...``, or ``SEED`` plus the
position), so an offset runs exactly as a test of that seed alone would. A
slip in SLIPS or against the transmitters, a loss of lock, or a BER below
the AWGN figure at that SNR (the noise would be missing) fails the test.
Each test's first offset is a line on which the carrier recovery with a
vote of 127 head samples and the block's own angle as the unwrap history
slipped: in QPSK −7.15e-4 with seed 101 (output X turned about 0.47 million
symbols after lock), and in 16QAM −2.5e-4 with seed 102 (output Y turned
about 1.96 million symbols after lock), as in ``make slip``. Each point
starts from reset, so it also crosses the fill of the spread average after
lock. The same entries at 128 are in ``dv/tests/list_long``.

The sequencer tests at the top start from the centre spike with the
firmware writes of the bring-up and watch the sequence through STATUS, the
counters and the events. Where a state lasts only a cycle or two, a test
waits for the state that follows it rather than trying to catch it. A
restart puts the zero frequency in force at the next block boundary, and
the NCO pipeline follows, so the tests read FREQ_EST one block and eight
words after it. A wait for a state is the sum of the state times of
:doc:`sequencer` in cycles, with only the FRAME time-out counted in frames,
because a wait counted in frames alone gets eight times shorter from 16 to 128
while SETTLE and CMA do not. The pilot-error windows run from the LOCK cycle,
which the tests take from the rising edge of ``o_irq`` with only LOCK
enabled. STATUS polling would bracket it only to a poll period, and at 128
that is longer than a window. ``top_seq_format_spread`` also runs at 128 in
``dv/tests/list``, and both bring-ups and every other ``top_seq_`` test but
the false-lock runs are at 128 in ``dv/tests/list_long``. The false-lock
runs are listed at 16 and run at 128 with ``make false-lock PARALLEL=128``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_seq_lol_frame``
     - Five missed start words keep lock and six lose it at the sixth
       decision, with one count, LOSS_OF_LOCK, the NCO frequency cleared in
       CMA and error-free data after the new lock. A quarter turn of the
       laser phase spoils pilots 3 to 9 of each start word, and the plant's
       record of the symbols its jumps landed on shows every spoiled start
       word turned on both polarizations in frames that follow each other.
   * - ``top_seq_lol_pilot``
     - Sixteen pilot errors of one output in a window keep lock and
       seventeen lose it, with the errors placed in one window timed from
       the LOCK interrupt, then a forced slip, SLIPS and the slip events,
       and ``ACTION.COUNTER_CLEAR``.
   * - ``top_seq_lol_gap``
     - One invalid ADC word while locked clears LOCK within a few cycles,
       counts once and clears the NCO frequency.
   * - ``top_seq_lol_guard``
     - Both ADC polarizations carrying X raise POL_GUARD and lose lock, and
       the receiver locks again once Y is back.
   * - ``top_seq_fest_fail``
     - A muted input fails FREQ, sets FREQ_EST.FLOOR and restarts, counted.
   * - ``top_seq_frame_fail``
     - Y eight symbols late reads XY_OFFSET 8, the pilot slot of Y minus
       that of X modulo 64, which the test works out from the plant and the
       pilot count of :doc:`pilot`. At 128 seed 67 puts the X slot at 61, so
       the Y slot wraps to 5. Every visit of FRAME ends in a counted restart
       well before the time-out of 32 frames.
   * - ``top_seq_rows``
     - Y one or two symbols late takes a row shift and locks with no
       offset.
   * - ``top_seq_joint``
     - In JOINT, a Y phase moved by 0.4 rad over 2,048 cycles returns the
       sequencer to TRACK with LOCK kept, and it reaches JOINT again after a
       new rotation, with error-free data, no slip and no count. In JOINT
       decision-directed adaptation turns the Y rows after the move as well,
       with a time constant of about 200,000 symbols, which is 1,600 cycles
       at 128 against the two readings of 1,024 cycles that the fallback
       needs. The test therefore raises MU_SHIFT by log2(PARALLEL / 16) in
       JOINT, so that the taps take as many cycles as at 16, and logs the
       turn of the main yy tap against the main xx tap.
   * - ``top_seq_acquire``
     - ``CTRL.ACQUIRE`` cleared in CMA and in TRACK (IDLE in the next cycle,
       frame lock and data kept), ``ACTION.RESTART`` in IDLE keeping the
       NCO frequency, and ``ACTION.RESTART`` in TRACK loading the centre
       spike into all 88 tap words and clearing the NCO frequency.
   * - ``top_seq_reset_rst``, ``top_seq_reset_preset``
     - ``i_rst_n`` in CMA and ``i_preset_n`` in FREQ, each with an access in
       the first cycle after it, the registers each reset clears, and the
       SETTLE time from the release.
   * - ``top_seq_irq``, ``top_seq_format_spread``
     - LOCK, COMMIT_DONE and FORMAT_CHANGE from their sources with error-free
       data across the change to 16QAM at 26 dB, and a SPREAD write just
       before an announced format boundary reaching carrier recovery together
       with the format.
   * - ``top_bringup_*``
     - The bring-up writes of the requirements with every plant impairment
       on (the Jones matrix turning by 1e-7 rad per symbol at every
       ``PARALLEL``), LOCK and JOINT, SLIPS and the data watched
       every frame from LOCK to 8,192 cycles after JOINT, then RESID_FREQ
       against the plant's residual after the estimate, EVM_X and EVM_Y
       against the level power over the plant's SNR (1.5 dB allowed above
       it), SLIPS and LOL_COUNT zero and the BER.

The adaptation tests at the top start from the centre spike with every
plant impairment of the traffic tests and a few more: ISI of 0.1, IQ skew of
0.02 symbol, a Jones rotation turning by 2e-8 rad per symbol from 0.6 rad,
the transmitter clock 10 ppm off, dfTs = 1e-4 and 0.5 MHz linewidth, at
13 dB in QPSK and 20 dB in 16QAM. The Jones rate per symbol is the same at
every ``PARALLEL``, because radius-directed and decision-directed adaptation
keep their gain per symbol (:doc:`adaptation`). The first three groups below step
EQ_CTRL through CMA (radius-directed in 16QAM) and decision-directed
adaptation from the testbench, with step shifts ``S`` of 6, 7, 6 and then 7
for tracking (MU_SHIFT 8, 8, 6 and 7). The others set ``CTRL.ACQUIRE`` after
the bring-up writes with the reset MU_SHIFT of 6 (CMA at ``S`` = 4) and
follow ``STATUS.SEQ_STATE``.
Every test ends with a tracking run of 32 frames, taken in the sequencer
tests after 60,000 cycles of decision-directed adaptation in TRACK, which
must show the following.

* The timing code moving at the plant's clock offset within 10%, and the
  plant's mean sampling error within 0.25 symbol.
* The main tap of each output within one position of the centre (of the
  centre less the corrected offset for Y).
* No o_dec_valid, frame-mark, pilot-slot, symbol-shift or slip error in the
  checker, at least half of the data symbols of the run compared, and a BER
  within 1.5 dB of the AWGN figure at the plant's SNR (none when even a
  1 dB penalty gives less than 0.01 expected errors).
* SLIPS, PILOT_ERR and LOL_COUNT at zero, no POL_GUARD or LOSS_OF_LOCK
  event, and STATUS with no swap, no shared polarization and offset 0.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``top_adapt_qpsk``, ``top_adapt_16qam``
     - ``o_pi_code`` held in MODE 0, both outputs framed on different
       polarizations with no offset after the adaptation phases, frame lock,
       then the tracking run.
   * - ``top_adapt_guard_*``
     - The Y launch dark for the first 30,000 cycles of CMA, so both outputs
       converge on X. POL_GUARD must be raised before the Y launch is lit,
       and the run then acquires as above.
   * - ``top_adapt_swap_qpsk``
     - A Jones angle of 1.2 rad, which leaves the outputs swapped after CMA.
       Without the sequencer the swap stays, so the data are compared
       swapped and no frame lock is expected.
   * - ``top_adapt_rows_*``
     - A Jones angle of 1.2 or 1.3 rad and Y launched 2 symbols late or
       1 early. Exactly one swap request is seen (for an angle between π/4
       and 3π/4 modulo π), exactly one shift request with the plant's
       offset, then TRACK and the tracking run.
   * - ``top_adapt_seq_guard_*``
     - The Y launch dark (16QAM) or a copy of X one symbol late (QPSK) in
       CMA. POL_GUARD must come within 32,768 cycles of CMA, after which
       the plant is restored and the sequencer reaches TRACK.
   * - ``top_adapt_joint_*``
     - The Y launch 0.5 rad ahead of X with ``MODE.JOINT_POL`` set. The
       testbench finds the phase between the outputs from the taps and the
       plant's channel in TRACK. Once the sequencer has passed ROTATE and
       entered JOINT, the Y rows must have turned by minus that phase and
       the outputs must agree, each within 0.1 rad modulo a quarter turn.
       The tracking run is made in JOINT.

``dv/tests/list`` runs these at 16. ``dv/tests/list_long`` runs all but
``top_adapt_swap_qpsk`` at 128, and the acquisition at 50, -20 and -50 ppm
at 16. At 128 the joint adaptation runs only there, in
``top_bringup_16qam_p128`` (which passes through JOINT) and the
``adapt_joint`` tests.

A further group checks the loops that the traffic tests leave at their reset
values or frozen (``tb_mrd_top_loops.svh``). The plant gains three receiver
impairments for it: a DC offset per ADC lane, a Q lane of gain ``a`` taken
as ``a (Q cos θ + I sin θ)``, and a Q lane sampled later than I on the
band-limited line.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_fe_impair``
     - DC of 9, -6, -5 and 11 ADC LSBs, Q gains of 0.85 and 1.12 and phases
       of 8° and -6°. After the estimators have run with fast and then
       slow steps, the BER must be within 1 dB of AWGN. With
       ``FE_CTRL.FREEZE`` set the estimates must hold for 2,048 cycles. The
       testbench sums the ADC lanes over the last 4,096 cycles, and each DC
       estimate must be within half an ADC LSB of its lane mean (32 counts
       of ``FE_DC``), which must lie within two LSBs of the plant's DC.
       ``ORTHO`` must be within 0.05 of ``a sin θ`` and ``GAIN`` within 6%
       of ``1 / (a cos θ)``. The pilots make the signal slightly improper,
       which moves the loops' fixed point with the carrier phase by up to
       0.04 and 4.3% in the seeds tried, and the IQ loops update on eight
       positions of a word, which meet the pilots at another rate than the
       whole lanes, so a fixed point computed from the lanes did not match
       either. Uncorrected, the values would be 0 and 11% to 16% away.
   * - ``top_fe_skew``
     - Q sampled 0.1875 symbol late on both polarizations and ``FE_SKEW``
       at -12/64. The BER must be within 1 dB of AWGN, and with the code
       then set to zero the same traffic must give at least twice the BER,
       so that the FIR is seen to do the work.
   * - ``top_eq_leak``
     - Random taps, zero ADC lanes and CMA with LEAK_SHIFT 4, so that every
       gradient is zero. After FREEZE every tap word must equal
       ``h - (h >>> 4)`` applied the same number of times to its start
       value, with that number within 20% of one update per 108 cycles
       (105 at 128). The taps must then hold for 4,096 cycles with FREEZE
       set, and leak on by the same rule once it is cleared. The centre
       spike is then loaded and the traffic must be error-free.
   * - ``top_ted_df``, ``top_ted_mm``
     - ``o_pi_code`` follows a manual PI_CODE in the next cycle. Then, with
       the taps frozen at the centre spike and ``EQ_CTRL.MODE`` 1 (the
       decision-free detector) or 3 (Mueller-Muller), the loop must pull in
       a 10 ppm clock from a sampling phase of 0.25 symbol: the code rate
       within 10% of the plant's, the mean sampling error within 0.05 and
       its peak within 0.2 symbol, and the BER within 1 dB of AWGN.
   * - ``top_fest_period``
     - Estimates every 25 µs against a drifting offset. FREQ_EST is read
       back to back, and each new value must land 10,376 cycles after the
       one before, and four intervals must take 41,504 cycles, each within
       three cycles. The first estimate starts before the traffic, which
       stretches its capture, so the spacing is taken from the estimates
       that follow. Every estimate is checked against the plant.
   * - ``top_commit_boundary``
     - SBPS written under frame lock at random points of a frame and just
       after a boundary. The new setting must appear whole on the committed
       settings in exactly the cycle in which the word holding the next
       frame boundary enters the ADC lanes, as the plant places it.

``dv/tests/list`` runs each test of this group at 16 and at 128.

``top_preset_commit`` (``tb_mrd_top_preset.svh``) asserts ``i_preset_n``
while a commit marker is in flight, at every offset from the launch cycle to
one cycle after the marker has left (0 to ``L + 1``), each offset one step of
one run, with presets of one to three cycles. The commit in flight changes
SBPS and SPREAD, and at odd offsets also the format from 16QAM to QPSK. After
the preset the test sets ``CTRL.FORCE_FORMAT`` and writes 16QAM with new SBPS
and SPREAD values at once. The testbench keeps its own commit timeline from
Resets in :doc:`interface`: the launch cycles, the marker at the
carrier-recovery input, ``o_cr_cfg``, the settings each block takes there and
the slicer format of each symbol. The design's marker, committed settings and
block settings must match that timeline in every cycle, and the scoreboard
decides every word from the timeline instead of from the design's settings.
A symbol decided under the new format ahead of its boundary or a block run
with the wrong SBPS or SPREAD therefore fails, and so does a second launch in
any cycle but the first frame boundary after the old marker has left and the
writes have completed. ``STATUS.COMMIT_BUSY`` is read in the cycle after the
preset, COMMIT_DONE and FORMAT_CHANGE must stay clear for a marker that met
the preset and be raised by the next commit, and the checker compares the
data with the transmitters, which switch format where the slicer does. The
plant has no phase noise in this test (24 dB, ``LW`` 0). Around a preset
carrier recovery can run a few blocks in the other format, and with 0.5 MHz
linewidth that cost quadrant slips, which the model reproduced.

At 16 a frame lasts 256 cycles, longer than the marker's trip, so the next
boundary always comes after the old marker has left, and a count lost at the
preset shows only in ``STATUS.COMMIT_BUSY``. At 128 the boundary 32 cycles
after the launch lies inside the trip. The test starts the next commit's
SBPS write in the first preset cycle, so that it completes in ``q + 1``, and
reads ``STATUS.COMMIT_BUSY`` two cycles after the preset. Presets at offsets
0 to 30 can then meet that boundary with the old marker in flight (a launch
needs a cycle after the write, and the boundary is 32 cycles after the old
launch). Before ``mrd_ctl`` kept its count across a preset, those offsets
launched the next commit there, and the old marker brought 16QAM to the
slicer a frame early. From offset 31 on a lost count would show only in
``STATUS.COMMIT_BUSY``. Every offset runs in ``dv/tests/list`` with the
marker at symbols 24, 0 and 63 of a block at 16 (``top_preset_commit``,
``_first``, ``_last``) and at slots 56 and 127 at 128
(``top_preset_commit_p128``, ``_s127_p128``), and at slots 63, 64 and 0 in
``dv/tests/list_long``. A run at 16 takes about 8 CPU s and one at 128
about 150 CPU s. With the marker on the first symbol of a block carrier
recovery can slip a quadrant around the preset, and the model slips with it
(``top_preset_commit_slip`` and ``top_preset_commit_s0_p128``, known).

Features at the top level
-------------------------

The table gives, for each feature in the README's list, the top-level tests
that exercise it at 16 and at 128. A name without a size runs at 16, and
``_p128`` marks the run at 128. Every test is in ``dv/tests/list`` (CI)
unless it is marked (long), which places it in ``dv/tests/list_long``. None
of them is marked known. Where a test cannot fail on a part of a feature,
the row says which unit test checks that part.

.. list-table::
   :header-rows: 1
   :widths: 16 27 30 27

   * - Feature
     - At 16
     - At 128
     - What fails the test
   * - Front end: DC removal, IQ-skew FIR, Gram-Schmidt orthogonalization,
       gain balance
     - ``top_fe_impair`` (DC, orthogonalization, gain) and ``top_fe_skew``
       (skew FIR).
     - ``top_fe_impair_p128`` and ``top_fe_skew_p128``.
     - DC off the lane mean, ORTHO and GAIN off the plant, estimates that
       move under FREEZE, the BER, and a skew FIR that gains nothing over
       the uncorrected skew.
   * - Equalizer: 11-tap 2x2 butterfly, CMA, radius-directed and
       decision-directed adaptation, leakage, freeze, polarization guard,
       tap-row swap, shift and rotation
     - Butterfly with loaded taps: ``top_jones``. Adaptation modes:
       ``top_adapt_qpsk``, ``top_adapt_16qam``. Leakage and freeze:
       ``top_eq_leak``. Guard: ``top_adapt_guard_qpsk``,
       ``top_adapt_guard_16qam``, ``top_adapt_seq_guard_qpsk``,
       ``top_adapt_seq_guard_16qam``, ``top_seq_lol_guard``. Swap and
       shift: ``top_adapt_rows_qpsk``, ``top_adapt_rows_16qam``,
       ``top_seq_rows``. Rotation: ``top_adapt_joint_qpsk``,
       ``top_adapt_joint_16qam``, ``top_seq_joint``.
     - Leakage and freeze: ``top_eq_leak_p128``. Everything else only in
       the long list: ``top_jones_p128``, ``top_adapt_qpsk_p128``,
       ``top_adapt_16qam_p128``, ``top_bringup_16qam_p128``,
       ``top_adapt_guard_qpsk_p128``, ``top_adapt_guard_16qam_p128``,
       ``top_adapt_seq_guard_qpsk_p128``,
       ``top_adapt_seq_guard_16qam_p128``, ``top_seq_lol_guard_p128``,
       ``top_adapt_rows_qpsk_p128``, ``top_adapt_rows_16qam_p128``,
       ``top_seq_rows_p128``, ``top_adapt_joint_qpsk_p128``,
       ``top_adapt_joint_16qam_p128``, ``top_seq_joint_p128`` (all long).
     - The BER through inverse taps written over APB. The main tap
       position, framing on two polarizations, the BER and the code rate
       after the modes in turn. Taps against the leak rule and taps that
       move under FREEZE. The POL_GUARD event. The number of swap and shift
       requests and offset 0 after them. Y rows turned by the measured X to
       Y phase within 0.1 rad. A radius-directed mode that took no step
       would pass, because decision-directed adaptation follows it
       (``eqad_rde_p16`` checks the mode).
   * - Frequency estimator: 256 to 1,024 points, interpolated peak, floor,
       interval, NCO update
     - 256 points: ``top_fest_floor``, ``top_fest_interval``,
       ``top_fest_period``, ``top_qpsk_fest_5e-3``,
       ``top_qpsk_fest_drift``. 512: ``top_fest_split``,
       ``top_fest_drift``, ``top_fest_latency``. 1,024:
       ``top_fest_acquire_qpsk_edge``, ``top_fest_acquire_16qam_edge``,
       ``top_fest_acquire_qpsk_snr10``, ``top_fest_acquire_qpsk_0``.
       Interpolation: ``top_fest_acquire_qpsk_edge``,
       ``top_fest_interval``.
     - 256 points: ``top_fest_interval_p128``, ``top_fest_period_p128``,
       ``top_fest_floor_p128`` (long). 512: ``top_fest_split_p128``,
       ``top_fest_drift_p128``, ``top_fest_latency_p128`` (all long).
       1,024: ``top_fest_acquire_qpsk_0p124_s61_p128``,
       ``top_fest_acquire_16qam_m0p09_s62_p128`` and the other 26
       ``top_fest_acquire_*_p128`` (all long). Interpolation:
       ``top_fest_interval_p128``.
     - An estimate more than one bin from the plant, or more than 0.05 bin
       for noise-free QPSK, which the peak bin alone misses away from a bin
       centre. FLOOR, FEST_FLOOR and ``o_irq`` on noise with the NCO left
       alone. Short intervals not refused at each size, and estimates not
       10,376 cycles apart at 25 µs. Lost frame lock or bit errors once the
       NCO takes the estimate.
   * - Carrier recovery: SBPS of 4 to 7 stages, window 8 to 32,
       per-polarization or joint cost, spread and direction, lead/lag
       unwrapping, sections
     - ``top_qpsk_sweep`` and ``top_16qam_sweep`` (every value of STAGES,
       WINDOW, JOINT_POL, AVG_LOG2, RING_L and SECTIONS),
       ``top_bitexact_qpsk``, ``top_bitexact_16qam``,
       ``top_qpsk_dfts_1e-3``, ``top_qpsk_dfts_m1e-3``,
       ``top_16qam_dfts_1e-3``, ``top_qpsk_latency``,
       ``top_16qam_latency``, ``top_qpsk_slip_offsets``,
       ``top_16qam_slip_offsets``.
     - ``top_qpsk_latency_p128`` and ``top_16qam_latency_p128`` (four to
       seven stages, all three windows, joint cost and four section
       settings, noise-free), ``top_qpsk_dfts_1e-3_p128``,
       ``top_qpsk_dfts_m1e-3_p128``, ``top_16qam_dfts_5e-4_p128``,
       ``top_preset_commit_p128``. The settings sweep and the bit-exact runs
       only in the long list: ``top_qpsk_sweep_p128``,
       ``top_16qam_sweep_p128``, ``top_bitexact_qpsk_p128``,
       ``top_bitexact_16qam_p128``, ``top_qpsk_slip_offsets_p128``,
       ``top_16qam_slip_offsets_p128`` (all long).
     - Decisions against the model bit for bit (sweeps, bit-exact runs,
       ``top_preset_commit_p128``). Content at L and bit errors under each
       latency setting. The BER and an unforced slip at dfTs = ±1e-3 and
       5e-4. A slip in SLIPS or against the transmitters, or a loss of
       lock, at any offset of ``top_*_slip_offsets`` at the SNR of the slip
       target.
   * - Pilots: frame alignment, quadrant and slip correction, Gray
       demapping, in-band format change
     - Alignment: ``top_qpsk_clean``, ``top_16qam_clean`` and every
       other framed test, ``top_pol_swap``, ``top_xy_offset``,
       ``top_xy_offset_m2``. Slips: ``slip_sweep``,
       ``top_16qam_slip_sweep``. Demapping: ``top_qpsk_ber``,
       ``top_16qam_ber`` and every test with a BER check. Format change:
       ``top_format_change``, ``top_seq_format_spread``.
     - ``top_qpsk_clean_p128``, ``top_16qam_clean_p128``,
       ``top_qpsk_noisy_p128``, ``top_16qam_noisy_p128``,
       ``top_pol_swap_p128``, ``top_xy_offset_p128``,
       ``top_xy_offset_m2_p128``, ``slip_sweep_p128``,
       ``top_16qam_slip_sweep_p128``, ``top_format_change_p128``,
       ``top_seq_format_spread_p128``.
     - Frame marks, pilot slots and valid words in the checker, swap and
       offset in STATUS, a forced slip not restored within two frames, the
       SLIPS count, the bits of each symbol against the transmitter, and a
       format switch away from the announced boundary or without
       FORMAT_CHANGE.
   * - Timing loop: decision-free and Mueller-Muller detectors,
       ``o_pi_code``
     - ``top_ted_df``, ``top_ted_mm``, and the loop in every
       ``top_adapt_`` test.
     - ``top_ted_df_p128``, ``top_ted_mm_p128``, and the loop in
       ``top_adapt_qpsk_p128`` and the other ``top_adapt_*_p128`` (long).
     - ``o_pi_code`` not following a manual PI_CODE in the next cycle, the
       code rate more than 10% off the plant's clock, the mean and peak
       sampling error, the BER. ``top_ted_mm`` would also pass if mode 3
       selected the decision-free detector (``tb_mrd_ted`` checks the
       selection).
   * - Acquisition sequencer and restart on loss of lock
     - ``top_bringup_qpsk``, ``top_bringup_16qam``, ``top_seq_acquire``.
       Restarts: ``top_seq_lol_frame``, ``top_seq_lol_pilot``,
       ``top_seq_lol_gap``, ``top_seq_lol_guard``, ``top_seq_fest_fail``,
       ``top_seq_frame_fail``, ``top_valid_gap``.
     - None in ``dv/tests/list``. In the long list:
       ``top_bringup_qpsk_p128``, ``top_bringup_16qam_p128``,
       ``top_seq_acquire_p128``, ``top_seq_lol_frame_p128``,
       ``top_seq_lol_pilot_p128``, ``top_seq_lol_gap_p128``,
       ``top_seq_lol_guard_p128``, ``top_seq_fest_fail_p128``,
       ``top_seq_frame_fail_p128``, ``top_valid_gap_p128`` (all long).
     - LOCK and JOINT not reached from the bring-up writes, EVM, SLIPS,
       LOL_COUNT and the BER, the states after ``CTRL.ACQUIRE`` and
       ``ACTION.RESTART``, and for each cause of loss LOCK, LOL_COUNT,
       LOSS_OF_LOCK and lock again.
   * - APB4 registers, shadowed settings committed at frame boundaries
     - ``top_apb``, ``top_reset_rst``, ``top_reset_preset``,
       ``top_commit_boundary``, ``top_preset_commit``, ``top_qpsk_sweep``,
       ``top_16qam_sweep``.
     - ``top_reset_rst_p128``, ``top_reset_preset_p128``,
       ``top_commit_boundary_p128``, ``top_preset_commit_p128``,
       ``top_seq_format_spread_p128``, ``top_apb_p128`` (long).
     - Defaults, PSLVERR cases, byte strobes, write-one-to-clear and the
       reset domains. A commit outside the cycle of the plant's frame
       boundary or only part of one. Marker, committed and block settings
       off the timeline of Resets in :doc:`interface` across a preset.

Every test of ``dv/tests/list`` in the table passed in the CI run of commit
1b9cb65, whose RTL is this tree's (README, Build and test). The long list is run by groups (Where the checks run). The
README gives results at 128 for the adaptation runs, both bring-ups, the
sequencer and valid-gap runs and the slip runs with the estimator, all
from earlier trees. It gives none for ``top_fest_floor_p128``,
``top_fest_split_p128``, ``top_fest_drift_p128``, ``top_fest_latency_p128``, the
``top_fest_acquire_*_p128`` runs, ``top_jones_p128``, ``top_apb_p128`` or
the bit-exact runs at 128. The sweeps at 16 and 128 ran on this RTL, and
``top_16qam_sweep_gaps`` and ``top_16qam_sweep_long_p128`` are known (README).

Long runs
---------

``make ber`` measures, for each format, the SNR at BER 1e-3 of the RTL and
of a floating-point model of carrier recovery and the pilot logic
(``dv/model/mrd_float_model.py``) fed the same symbols, over 2^20 symbols
per point, and prints the gap. The model's pilot logic follows
:doc:`pilot`, including SEARCH and the return of both outputs to SEARCH on a
loss of frame, and ``python3 dv/model/mrd_float_model.py --check`` checks it
on a synthetic line.

The slip target is no cycle slip over 2^22 symbols per polarization at any
residual offset up to \|dfTs\| = 1e-3 with 0.5 MHz total linewidth. It holds
at the SNR of BER 1e-3, which ``make ber`` puts at 9.95 dB for QPSK and
16.88 dB for 16QAM, and every slip run uses these two figures.
``make slip`` sweeps the offset over the whole range at both signs. It
runs each format at dfTs = ±5e-5, ±1e-4, ±2.5e-4, ±5e-4, ±6.5e-4, ±8e-4 and ±1e-3, and
at +6.66e-4, −6.68e-4, −7.15e-4 and −8.45e-4, where shorter runs have
slipped, with 2^22 symbols per polarization at each offset, at 16 and 128.
Each run starts from reset with the register defaults, the front end off,
the equalizer frozen on the centre-spike taps, ``NCO_CTRL.MANUAL`` set with
``NCO_FREQ`` at zero and ``CTRL.ACQUIRE`` clear, so the whole offset is
left to carrier recovery. Counting starts at frame lock, with the counters
cleared. A run passes with SLIPS 0/0, no rotation of the data against the
transmitters and LOL_COUNT 0, and a run that does not complete fails. The
table lists for each run the offset, format, ``PARALLEL``, the symbols
counted, SLIPS X/Y, the rotations seen by the checker, the BER and the
seconds taken, followed by the slips per 2^22 symbols at each offset.
``SLIP_DFTS``, ``SLIP_FORMATS`` and ``LONG_PARALLEL`` select part of the
sweep, for example ``make slip LONG_PARALLEL=16 SLIP_FORMATS=1
SLIP_DFTS="-6.68e-4 8e-4"``.

``make slip-fest`` runs the ``top_fest_slip_*`` entries of
``dv/tests/list_long``, 2^22 symbols with the estimator every 100 µs
(``FEST`` = 0x0064_0012) against an offset that starts at ±1e-3 and drifts
toward zero by 1e-10 per symbol, so the offset stays inside the range of the
slip target, at the same SNR as ``make slip``. ``make false-lock`` counts
false losses of lock and false slips over 2^22 symbols at the AWGN
SNR of BER 1e-3 (9.8 dB QPSK, 16.5 dB 16QAM), which is a little below the
SNR of the slip target. All run outside CI.

Coverage
--------

The builds of ``make test`` carry Verilator's line, branch and user (cover
property) counters where the report reads them (below), and each run writes
its counts to ``build/tests/coverage/<test>.dat``. ``make ci`` merges them with
``verilator_coverage`` right after the tests and reads the result with
``scripts/coverage.py`` (``make coverage-report``), so the coverage comes
from the same runs that pass or fail. ``make coverage`` runs the tests and
the report on their own. A line counts when a block holding it ran, a branch
arm when it was taken, and a point of a module counts once when any instance
hit it. The generated constant tables under ``rtl/gen/`` are left out. The
step passes when line and branch coverage of ``rtl/`` both reach 90% and
every cover point below was hit. Waivers go in
``dv/tests/coverage_waivers.txt``, each with its reason.
``make test COVERAGE=0`` builds without the counters.

The counters cost little in the build. Verilator does not unroll a loop that
holds one, so with Verilator's default unrolling a build with counters took
0.5 to 1.4 times the CPU time of one without (tb_mrd_sbps at 16 82 against
156 s, tb_mrd_fest at 16 54 against 38 s, the top level at 16 689 against
620 s). The runs took 0.9 to 2.0 times as long (2.0 for tb_mrd_cr at 16,
1.6 for the top level at 16), so a run with counters gets twice its
time-out.

Not every build needs its counters, so we leave them out wherever the report
stays the same without them. We checked the whole set at once by reading the
counts of a CI run again with the left-out builds and files removed, and the
report came out identical:

- No build counts ``dv/`` or ``rtl/gen/``, which the report does not read.
  The testbench code took 15% to 88% of the counter increments of a run.
- The top level at 16 counts only ``mrd_pkg``, ``mrd_cr_cfg``,
  ``mrd_ctl_seq``, ``mrd_eqad_taps``, ``mrd_fest_interp`` and ``mrd_top``,
  the files with points that no other counted run reached. The rest of the
  RTL took 98% of the increments of its runs, and without them the 70 runs
  of the top level at 16 that the list held then took 851 instead of
  1,307 CPU s.
- The top level at 128, the mrd_eqad loop at 128, tb_mrd_cr at 16, 32 and
  128, tb_mrd_ctl at 16 and 64, and tb_mrd_ted at 16 are built without
  counters. The unit testbenches at 128 reach the code that exists only at
  128 (``c_two_steps`` is hit in ``cr_unwrap_p128``).
- mrd_sbps_rotate and mrd_sbps_cost carry counters only in tb_mrd_sbps,
  which covers them in full. A counter in their digit loops kept the runs of
  the top level at 16 at 2,077 instead of 1,351 CPU s.

Dropping the builds one at a time is not enough, because two builds can
each cover what the other leaves. A line reached only from the top level in
some other file would show as missed. The sets are in
``scripts/run_tests.py`` (``COUNTED_ONLY``, ``NO_COVERAGE``), and a drop in
the report after an RTL change may mean that a file has to be added.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Case
   * - ``mrd_spread_theta.c_deadzone``
     - A nonzero spread below DEADZONE gives a zero angle.
   * - ``mrd_spread_theta.c_sine_magnitude``
     - A nonzero magnitude is taken from the normalized sine.
   * - ``mrd_spread_theta.c_spread_positive``, ``c_spread_negative``
     - Spread tracked in both directions.
   * - ``mrd_unwrap_chain.c_step_up``, ``c_step_down``
     - The quadrant count steps by +1 and by -1.
   * - ``mrd_unwrap_chain.c_own_angle``
     - A block with an estimate and a zero tracking spread, whose history is
       its own angle, steps the count.
   * - ``mrd_unwrap_chain.c_advance_d2``
     - Such a block takes a nonzero advance into ``D2`` once two batches
       are complete.
   * - ``mrd_unwrap_chain.c_batch_full``
     - A batch of the full size (``ADV_LOG2_MAX``) closes.
   * - ``mrd_unwrap_chain.c_flag_far``
     - A far new-frequency flag arrives while the advance state is nonzero.
   * - ``mrd_unwrap_chain.c_predict_step``
     - A block without an estimate, predicted with a nonzero advance,
       steps the count.
   * - ``mrd_unwrap_chain.c_restart_keeps_advance``
     - A restart arrives while the advance state is nonzero.
   * - ``mrd_unwrap_chain.c_two_steps``
     - At 128, both blocks of one word step the count.
   * - ``mrd_nco.c_new_frequency``
     - A new frequency reaches a valid block (at 128, always the second
       block of its word).
   * - ``mrd_fest.c_estimate``, ``c_floor``
     - An estimate is delivered, and one is discarded under the floor.
   * - ``mrd_pilot.c_slip``, ``c_loss_of_frame``, ``c_swap``
     - A confirmed slip, a loss of frame, and both outputs framed on each
       other's start word (frame lock excludes a swap).

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``formal/``, one job at a
time, in CI. A job is a ``.sby`` file and one of its tasks, and the 34 jobs
are those of ``FORMAL_JOBS`` in the Makefile. Each harness instantiates one
module, constrains its inputs to what its neighbours can send, and checks it
against a small reference written from :doc:`interface`.

Twenty-seven jobs are unbounded proofs, so a pass holds in every reachable
state. Fourteen use PDR, and thirteen use k-induction: the pilot decision word
at depth 8, the quadrant chain at depth 5 (one job at 16 and seven at 128), the unwrap delay line at depth 1
and the SBPS block tracking at depth 32. The pilot induction closes within
eight cycles because each check compares a word with the one that entered a
fixed number of cycles earlier, and the SBPS one needs the 30 cycles that a
block flag takes through the unit. The two
macro jobs are bounded model checks of 12 cycles from an arbitrary state of
the wrapper, so they hold only for 12 cycles. The three tap-step jobs are bounded too:
each checks one whole walk of the step, 55 cycles from reset, at 8, 16 and
32 positions (PARALLEL 32, 64 and 128). The two cover jobs prove
nothing. They show that the harnesses can reach the cases that their proofs
are about (a turned 16QAM word, a pilot and a frame start within 12 cycles
with the alignment cut, and a full capture and a gap within 40 cycles). A
counterexample, an undecided result, an unreached cover or a time-out of
3,600 s (``FORMAL_TIMEOUT``, longer on fewer than 8 CPUs) fails the job.
Yosys takes only
single-expression properties, so the harness reads the module with its own
assertions ignored, and the same rules are also written as concurrent
assertions at the end of each module, where Verilator checks them in every
test.

.. list-table::
   :header-rows: 1
   :widths: 16 18 14 52

   * - Module
     - Jobs
     - Size
     - Proved
   * - ``mrd_ctl_apb``
     - ``mrd_ctl_apb``
     - as built
     - No transfer completes or writes a register while ``i_preset_n`` is
       asserted, and no tap is requested after its first cycle. A tap
       transfer completes in exactly the cycle the spec gives, and a
       successful tap write lands in the tap window model, which drops
       writes under either reset. ``PSLVERR`` is given exactly for an
       unmapped address, a write to a read-only register, an illegal write,
       and an ``i_rst_n``-domain register with ``i_rst_n`` asserted in any
       cycle from the setup phase to completion, and comes with read data
       zero. A register answers in its first access cycle after
       ``i_preset_n``, the tap window after at most three wait states. A
       successful register write gives one write strobe, at completion. A
       tap transfer makes at most one tap read and one tap write, and a
       write with some strobes clear merges the word it read.
   * - ``mrd_ctl_irq``
     - ``mrd_ctl_irq``
     - as built
     - The status matches a bit-level model: an event sets its bit, a
       written one clears it, and an event with a clear in the same cycle
       leaves it set. ``o_irq`` is the OR of the enabled bits.
   * - ``mrd_ctl_commit``
     - ``mrd_ctl_commit``
     - PARALLEL 16, joint gate open, ``i_preset_n`` and ``i_rst_n`` free
       after the first cycle
     - Unbounded, PDR (closes at frame 60). No two markers are in flight,
       across presets too: a launch is never followed by another for
       ``lat_total`` cycles, whatever ``i_preset_n`` does, and only
       ``i_rst_n`` ends the flight (``f_no_two_markers``, which fails on
       the design before the fix). ``STATUS.COMMIT_BUSY`` follows the
       marker in the preset cycles too, and COMMIT_DONE and FORMAT_CHANGE
       come only for a marker that met no preset. A commit stays in flight
       for exactly ``lat_total`` cycles. The committed settings
       change only with a commit marker, and every marker carries a change.
       Every register written since the last commit goes out with its
       shadow value and the others keep theirs, and the format changes only
       without frame lock, when forced or at an announced boundary. A
       waiting commit is made at its first opportunity: at once without
       frame lock, at the next frame boundary with it, later only when held
       for an announced format boundary. Reads return the shadows. Between
       an announce word and its boundary, a commit with a format change
       pending is made only at the announced boundary, and it carries the
       format. The marker rules also hold in the first cycle of
       ``i_preset_n``, where a waiting commit is still made.
   * - ``mrd_ctl_seq`` with ``mrd_ctl_mon``
     - ``mrd_ctl_seq:progress``, ``:count``, ``:spread_commit``
     - PARALLEL 128, state times of 3 to 7 cycles, AVG_LOG2 up to 7 (every
       value for the count)
     - Every state is left within its time: RESTART after one cycle, SETTLE
       4,096 cycles after the release of ``i_rst_n``, CMA, RDE, FRAME, ROWS
       and ROTATE after their times, FREQ within its time-out of the last
       request and before a third discarded estimate, SPREAD once its count
       has reached the length (also after a commit has shortened it), and
       CMA, RDE and FREQ after one cycle when frozen or manual. LOCK is set
       exactly in TRACK, ROTATE and JOINT and is entered only from FRAME
       with frame lock. Every failure goes to RESTART in the next cycle and
       is counted once, so LOL_COUNT equals a count of the failures.
   * - ``mrd_pilot``
     - ``mrd_pilot_dec:full``, ``:cut``, ``:cover``
     - PARALLEL 16, whole, and with both searches, both picks, the
       alignment, the EVM sums and the ADC-side frame starts cut
     - Every valid word leaves on ``o_dec_valid`` exactly ``LAT_PILOT``
       cycles after it enters, and no other word does, for any pattern of
       valid words, restarts, commit markers and resets. Its decision word
       matches a reference slicer in the format of each slot, turned by the
       correction that the word plan gives the slot and Gray-coded, and a
       marked pilot slot is zero with its ``o_dec_pilot`` bit set. The start
       of frame and its slot follow the plan. With the alignment cut, the
       plan can be anything.
   * - ``mrd_fest``
     - ``mrd_fest_cap:size0``, ``:sizes``, ``:cover``
     - PARALLEL 16, FEST.SIZE 0 and 0 to 2, capture RAMs and the FFT back
       end cut
     - In every capture cycle each capture RAM writes its slot pair of the
       input word at the row of the next stored word. The capture opens in
       the first busy cycle, an invalid word sends the row back to 0, and the
       capture closes after its ``N/PARALLEL``-th consecutive valid word, a
       restart or a reset. No RAM writes outside a capture, and a closed
       capture leaves the final valid run in the buffer, word ``r`` in row
       ``r``.
   * - ``mrd_sbps``, block tracking
     - ``mrd_sbps_grid:p16``, ``:p32``
     - PARALLEL 16 and 32, engines' data path cut
     - With ``first`` on the block grid and any valid pattern, settings and
       resets, the word number, the block and estimate flags and the block
       settings that the unit hands to its gather and chain engines match a
       reference of the grid in every cycle after the first reset, and so do
       ``o_blk`` and ``o_est_valid``, ``LAT_SBPS`` cycles after the block's
       last word. A block takes the settings of its first word and is valid
       when all its words are. k-induction at depth 32.
   * - ``mrd_unwrap_chain``
     - ``mrd_unwrap_chain:p16``, ``:p128_g1`` to ``:p128_g7``
     - PARALLEL 16 and 128
     - The count of every block follows the unwrap rule for any SBPS
       angles, spreads, valid pattern and restart. The step is the lead/lag
       difference rounded to a quarter turn and limited to ±1, with no step
       on a tie. An invalid block keeps the count, and a restart clears the
       history of the blocks in its cycle. Along the chain, including the two
       blocks of one word at 128, the count moves at most one step per
       block. The advance, its batch sum, count and size, the last angle and
       the pair flag follow the advance rule, with the new-frequency step and
       far bit, and a restart keeps them. Blocks without an estimate follow
       the prediction with the advance. k-induction at depth 5. Each block
       of the reference starts from the state the chain hands it, and every
       handed value is checked against the reference. At 128 the checks fall
       into seven groups, one job each, and each job assumes the other
       groups two cycles back, so the proof holds only when all seven pass
       (about 270 s wall and 500 CPU s together). ``:p128``, every group in
       one job, is left out of ``FORMAL_JOBS`` because it is far slower.
   * - ``mrd_unwrap``, delay line
     - ``mrd_unwrap_delay:p16``
     - PARALLEL 16, symbol 0 of X and symbol 15 of Y watched
     - Any word leaves ``o_side`` 39 cycles after it entered, its watched
       symbols leave the delay line after 36 cycles, and its block's section
       setting reaches the angle stage after 33. No valid word leaves in the
       first 39 cycles after reset. k-induction at depth 1 over the tagged
       word, its RAM row and the pointers. The data RAM is the macro branch
       on the fakeregfile model.
   * - ``mrd_nco``, sideband
     - ``mrd_nco_side:p16``, ``:p128``
     - PARALLEL 16 and 128, datapath cut
     - ``valid``, ``first``, ``commit`` and ``commit_slot`` leave
       ``LAT_NCO`` cycles after they entered, for any valid pattern, restart
       and commit. Every new frequency flags exactly one block: at 128 the
       second block of the word 8 cycles later, below 128 the first
       block-grid word 9 to 8 + 64/PARALLEL cycles later, and events in that
       window share the flag. A waiting change made by writes alone that a
       write brings back to the frequency of the block before flags nothing.
       ``freq_step`` and ``freq_far`` of every flag follow the rounded change
       of frequency against the harness's own model, and are zero without a
       flag. PDR.
   * - ``mrd_ram_1p``
     - ``mrd_ram_1p:w4_d5``, ``:w4_d8``
     - WIDTH 4, DEPTH 5 and 8
     - A read returns the last write to its address in the next cycle and
       holds until the next read.
   * - ``mrd_ram_1r1w``
     - ``mrd_ram_1r1w:w4_d6``, ``:w4_d8``
     - WIDTH 4, DEPTH 6 and 8
     - The same, given that no address is read and written in one cycle.
   * - both, macro branch
     - ``mrd_ram_macro:ram_1p_w20_d512``, ``:ram_1r1w_w80_d64``
     - ``mrd_ram_1p`` WIDTH 20, DEPTH 512 (two fakeram7_256x32 in depth),
       ``mrd_ram_1r1w`` WIDTH 80, DEPTH 64 (two fakeregfile_64x64 in width)
     - The same rules with ``SYNTHESIS`` defined, on macro models whose read
       word is valid only in the cycle after a read. Bounded at 12 cycles
       from an arbitrary state of the wrapper.
   * - ``mrd_eqad_step``
     - ``mrd_eqad_step:p128``, ``:p64``, ``:p32``
     - PARALLEL 128, 64 and 32 (32, 16 and 8 positions), data path narrowed
       to one marked position
     - In one walk the columns are written in order, the first 10 cycles
       after the start and then one every four cycles, and done comes with
       the last write, 50 cycles after the start. Two cycles before its write
       each column sum counts every capture position exactly once, with window
       sample ``10 - k`` for tap ``k`` and the error of the filter's output.
       Bounded at 55 cycles from reset, which holds the whole walk.

The harnesses assume an APB4 requester whose address, data and strobes stay
stable through a transfer, a tap window that acknowledges in the next cycle,
and only legal writes into the commit controller, because the completer
refuses the others. A transfer that waits through ``i_preset_n`` starts over,
so only the reset cycles from the last ``i_preset_n`` cycle on count for it.
The macro models are written for the proofs, because the platform's own
models are not part of the repository. We lower the sequencer times through
parameters of ``mrd_ctl_seq`` whose defaults are the package values. Over
the full AVG_LOG2 range PDR took several minutes, so the progress proof stops
at 7. The ``mrd_pilot``, ``mrd_fest`` and ``mrd_sbps`` harnesses read the
unit through a probe that brings out internal nets by hierarchical name, and
cut the blocks named in the table, whose outputs then change freely every
cycle. The SBPS harness holds the grid count at zero during a reset, as
``mrd_top`` does, so ``first`` is set in every reset cycle after the first.
It has to, because the unit's settings register also takes the words of
reset cycles, and with ``first`` free there the settings check fails on the
unchanged design. The tap step harness reads the column sums through such a
probe too. The solver
picks one capture position, whose windows carry their tap index (``j + 1``
in X, ``16 (j + 1)`` in Y) while all other windows are zero, and the errors
are 1 in X and the imaginary unit in Y, so each column sum counts the reads
of that position. The column sum is a plain sum of per-position terms that
is clamped only when the column is finished, so this also shows that the
written taps do not depend on the order in which the four rounds take the
positions. With free captures and the step formula as reference, yices did
not close the first column sum within minutes even at 8 positions, which is
why the data path is narrowed. One walk from reset covers every walk,
because the data registers start free and ``mrd_eqad`` starts the step only
when it is idle. The chain and delay-line harnesses read the module in the
same call as the harness, with the module's own assertions left out, and
reach held registers by hierarchical reference to state the invariants that
let the induction close.

Mutants
-------

``dv/tests/mutants.tsv`` lists deliberate one-line faults of the RTL, each
with the test that must catch it. ``make mutants`` applies each row to a copy
of the repository under ``build/mutants/`` and runs its test there. Only a
failing test is a kill, and a build error or a time-out is not. A row that
survives fails the run unless its note marks it equivalent or waived. An
equivalent row gives the parameters at which Yosys proves the mutated module
equal to the original (``equiv_make`` and ``equiv_induct``), or a SymbiYosys
job that passes on the mutated copy, and the proof is run again on every run.
The proof finds the row's line the same way the run does, and it fails if
the mutated module reads the same as the original. At most two rows may be
waived, each with its reason.

The rows were drawn by ``scripts/mutants.py draw`` from a seeded shuffle of
each unit's lines. When an RTL change moves or rewrites a row's line, the row
follows the line that now does the same job with the same fault. A row leaves
the table only when its logic leaves the design. A fault that does not build
is neither a kill nor a survivor, so it is replaced by a new draw.

Results
~~~~~~~

``make ci`` runs the whole table. Under ``==== make mutants`` its log gives
a line per row, then the counts and the kills, which the summary of
``make ci`` repeats for the step and adds to the total. The CI run of
1b9cb65 (README, Build and test) gave ``mutants: 114 rows, equivalent 9,
killed 105`` and ``105 passed, 0 failed``. A whole
``make mutants NPROC=2 MUTANT_WORKERS=2`` on a shared machine, run before
M014 and M020 had their proofs, gave 102 killed, 7 equivalent and 2 waived in
46 minutes, with 1,235 CPU s of builds, 1,018 of test runs and 742 of the
baseline. The rows with a note were also run on their own
(``make mutants MUTANTS_FLAGS="--id M001,M006,M045,M053,M059,M142,M162"``,
and ``--id M014`` and ``--id M020`` after their proofs were written), and
M045 once more after the fix described below:

.. list-table::
   :header-rows: 1
   :widths: 8 30 46 16

   * - Row
     - Fault
     - How it is decided
     - Time
   * - M001
     - mrd_fe_iq, ``<`` to ``<=`` on the lower clamp of the skew accumulator
     - ``equiv_induct`` at PARALLEL 16
     - 4 s
   * - M006
     - mrd_eqad_taps, ``<`` to ``<=`` on the tap saturation
     - ``equiv_induct`` at the tap bank's only size
     - 98 s
   * - M045
     - mrd_eqad_phase, ``<`` to ``<=`` on a sign test before a negation
     - ``equiv_induct`` at PARALLEL 16
     - 6 s
   * - M053
     - mrd_ted_loop, ``>`` to ``>=`` on the upper clamp of the proportional term
     - ``equiv_induct`` at the default parameters
     - 1 s
   * - M059
     - mrd_ted_df, ``>>>`` to ``>>`` where the cast drops the fill bits
     - ``equiv_induct`` at PARALLEL 16
     - 1 s
   * - M142
     - mrd_eqad_step, the order in which the rounds take the positions
     - SymbiYosys job ``mrd_eqad_step:p128`` on the mutated copy
     - 69 s
   * - M162
     - mrd_pilot, a stray restart in the first cycle after reset
     - ``equiv_induct`` through the flattened unit at PARALLEL 16, with
       the restart register unmatched
     - 61 s
   * - M014
     - mrd_sbps, reset value of the word counter
     - SymbiYosys job ``mrd_sbps_grid:p16`` on the mutated copy
     - 13 s
   * - M020
     - mrd_unwrap_chain, delayed restart set in reset
     - ``equiv_simple`` at PARALLEL 16 with ``restart_e2_r`` unmatched
     - under 1 s

To check that the proofs can fail, M001 with ``RHO_MIN + 1`` and M053 with
``STEP_MAX >>> 4`` were given to the same Yosys script, and both failed (1
and 29 unproven cells). The M142 job checks that the mutant writes the same columns in the same
cycles and that every column sum takes each capture position exactly once
with the right tap, error and window. The sums are plain modular sums, so the
order does not change the taps. The same job fails within 22 s when the line
is changed to take one position four times. At 16 the line makes no
difference (one position a round). The row was first marked equivalent at
four positions, where the mutated module is the original, so that proof
showed nothing. It is now proved at 128.

Earlier runs replaced the text on the row's recorded line number only. M045's line had moved from 55 to 51 when the phase outputs were
removed, so its proof compared two identical modules and proved nothing. The
proof now follows a moved line as the run does, and M045 is proved on its
mutated line.

M014 (the reset value of the SBPS word count) passes ``mrd_sbps_grid:p16``
on the mutated copy. The grid sets ``first`` on the first word after a
reset, so the reset value is never read, and the job shows every input of
the engines unchanged. M020 (the reset value of the delayed restart in the
quadrant chain) is proved equal to the original by Yosys at PARALLEL 16 with
that register left unmatched, because the stray restart only selects a zero
count where the reset has already cleared the history. No row is waived.

History of the table
~~~~~~~~~~~~~~~~~~~~

Row ids were given per branch and renumbered when branches were merged (the
timing-loop rows M041 to M050 became M051 to M060, so the detector shift row
M049 is M059 today). The history below is matched by file and fault text,
over every branch.

Two rows were redrawn because their faults did not build:

- M030 was first drawn on the sign extension of the tap read data in
  mrd_ctl_apb (``WORD_W - TAP_W`` to ``+``) and replaced by the row on
  ``rst_hit_r`` under the same id.
- M071 was drawn on the sequencer state encoding in mrd_ctl_pkg
  (``SEQ_FRAME = 4'd7`` to ``4'd8``) and replaced by M088 on the commit
  logic.

Applied to today's lines, both still fail to build: the first gives a
72-bit value for a 32-bit register, which Verilator ``-Wall`` stops on, and
the second overlaps ``SEQ_ROWS``.

Ten rows were moved when the RTL changed, each with the same fault on the
line that does its job now:

- M026 (the search length on an entry in the first block, 1 to 2) moved
  when the SEARCH entry became a last select in mrd_pilot_search.
- M039 (the lower integrator clamp of mrd_ted_loop) moved when the sum was
  widened by one bit. The cast went from ``INTEG_W + 1`` to ``INTEG_W - 1``
  and now goes from ``INTEG_W + 2`` to ``INTEG_W - 2``. Both narrowed casts
  turn INTEG_MIN into zero, so the clamp fires on every negative sum.
- M047 (the ROWS restart one cycle late, ``- 1`` to ``+ 1``) moved from the
  restart output to ``o_rows_restart`` and then to the ROWS_CYCLES
  parameter.
- M063 (the step lead added instead of subtracted) kept its line when a
  size cast was put around it.
- M072 (the sign of the first sine) moved from mrd_nco_rot to
  mrd_trig_lookup, which the NCO and the unwrapper now share.
- M022 (a rounding term of the section angle one too large) moved from the
  doubled block angle, which left mrd_unwrap_angle with the history chain,
  to the rounding of the section offset.
- M027 (the OR of ``STATUS.COMMIT_BUSY`` turned into an AND) and M120
  (the AND of COMMIT_DONE turned into an OR) moved when mrd_ctl_commit
  kept its marker count across a preset. ``i_preset_n`` left ``o_busy``,
  and COMMIT_DONE gained the flag that a preset clears for the marker in
  flight (``armed_r``).
- M070 (the tap read request tied to zero) moved when mrd_ctl_apb came to
  send a tap read in the cycle before completion.
- M073 (the pending change of mrd_nco_sched, OR to AND) moved when a write
  back to the planned frequency came to withdraw a waiting change.

Apart from these, 33 rows had their line numbers updated without a change
of text (M006, M007, M009, M010, M012, M013, M014, M015, M016, M019, M020,
M021, M028, M030, M035, M041, M043, M044, M045, M048, M049, M050, M062,
M064, M065, M066, M068, M069, M088, M160, M162, M171 and M173).

Four faults left the table because their lines were removed. Each was run
with the scripts and test list of the last commit that still had its line
(``mutants.py run`` with a one-row table in a worktree of that commit), and
each was killed there. On the commit just before each row was dropped its
line was already gone, and the run reports it as such.

.. list-table::
   :header-rows: 1
   :widths: 7 27 30 36

   * - Row
     - Fault
     - Last run with its line
     - Now
   * - M018
     - mrd_spread_theta, ``>>>`` to ``>>`` in the mean of the cosine sum
     - 16785f9, killed by ``cr_spread_p16`` (theta wrong from cycle 3,537)
     - Left with its logic. The mean vector is now normalized by its
       length in mrd_spread_norm, which works on magnitudes with the sign
       kept apart, so no line shifts a signed sum.
   * - M029
     - mrd_ctl, the unbuilt polarization-guard interrupt event tied to 1
     - 16785f9, killed by ``ctl_p16`` (IRQ_STATUS read at cycle 62)
     - Back as M173, on the line that now feeds that event from
       ``i_pol_guard``, and killed by ``ctl_p16`` at the same read.
   * - M042
     - mrd_eqad_phase, inverted lower clamp of the per-polarization mean
     - ba2e9c9, killed by ``eqad_phase_qpsk_p16`` (180 errors)
     - Left with the per-polarization phase outputs, which nothing read.
       The X to Y phase wraps and has no clamp.
   * - M046
     - mrd_eqad_phase, ``>>>`` to ``>>`` in the per-polarization mean
     - ba2e9c9, killed by ``eqad_phase_qpsk_p16`` (153 errors)
     - Left with the same outputs.

Rows that once survived and were listed as known (M025, M026, M035, M039
and M057) are killed by their directed tests now, and the earlier notes that
called a row equivalent without a proof have been replaced by proofs that
run on every ``make mutants``.

Continuous integration
----------------------

CI runs ``bash .ci/run`` in a clean clone with an empty HOME. The script
checks that the tools are on the image, installs ccache and SciPy, and calls
``make ci``, which runs check-tables, format-check, test, coverage-report,
formal, lint, elab and mutants. Every step runs even after another one
failed. The tests run in the foreground, and formal, lint, elaboration and
the mutants start beside them. Only the mutants run at a lower priority,
because formal, lint and elaboration have wall-clock limits that a starved
job could miss. The mutants are judged once the test results are written,
and the coverage is read from the counts of the same test runs. The summary gives the wall and CPU time of each step
(user and sys of its whole process tree), and ``.ci/run`` prints the CPU
time of the whole run before its last line, ``N passed, N failed``. A failed
step or a missing tool fails the run.

A run must fit in 90 minutes on a 2-core runner, which is 10,800 CPU s, and
we aim at 9,500 CPU s with a cold compiler cache to keep a margin. On 8 cores
it should take about 30 minutes. The measured runs are in the README,
among them one on two CPUs of an 8-core machine with an empty compiler
cache (8,271 CPU s, 70 minutes). Wall-clock limits are set for 8 CPUs and
grow by 8/nproc on fewer, because the steps run side by side and a starved
job would otherwise time out. The Verilator builds take most of the time,
so we keep them cheap:

- Tests that share a testbench and PARALLEL share one build, so nothing is
  built twice.
- Unit testbenches whose tests are short are built at -O0 with their loops
  kept rolled (``OPT_FAST`` and ``ROLLED`` in ``scripts/run_tests.py``).
  The top level at every PARALLEL and the unit testbenches with long runs
  (``LONG_RUNS``) are built at -Os, while the mutants of those unit
  testbenches stay at -O0, because a mutant run stops at its first failure.
  At -O0 g++ takes about an eighth of its -Os time on the top
  level's code, and the top-level runs take about seven times as long, so
  only a build with short runs pays.
- Counters go only where the report needs them (Coverage above).
- Verilator itself runs on one thread, and the C++ compile takes the jobs.
- The compiler cache is kept in ``/var/cache/mrd-ccache``, outside the
  clone, so that the next run on the same machine takes the objects of the
  last one. The first run on a machine must fit the budget without it.
- Long runs go to ``dv/tests/list_long`` (``make test-long``). A test at 128
  moves there only while the same test stays in ``dv/tests/list`` at 16.
  The top level at 128 keeps its short runs in CI. Its bring-up and the
  estimator runs of 14 to 139 CPU s went to the long list, and so did the
  CMA, decision-directed and guard runs of the mrd_eqad loop at 128, which
  took 55 to 179 CPU s. The loop's tracking run at 128 stays in CI.
  ``make test-long``, ``make slip-fest`` and ``make false-lock`` build at
  -Os whatever ``OPT_FAST`` says (``LONG_OPT_FAST`` in the Makefile),
  because their runs are long. All thirteen sequencer and valid-gap runs
  at 128 passed that way on the tree before the announce hold of mrd_ctl,
  and have no recorded run since.

What is not tested
------------------

These cases are checked by no test or run, or were last checked on an
earlier build. Each is also a line of the known issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Case
   * - monitors
     - Saturation of SLIPS, PILOT_ERR, LOL_COUNT and EVM at the top level,
       which takes far longer than a top-level run. These are covered in
       ``tb_mrd_ctl`` only, with the maxima taken from its register table.
   * - carrier recovery
     - Runs of blocks without an estimate with laser phase noise outside the
       refills, and after a change of the residual that no new-frequency
       flag marks, and runs right after reset or a far new frequency, while
       the advance rests on a single step or none (``cr_unwrap_far_gap_p16``
       and ``cr_unwrap_reset_gap_p32`` of ``dv/tests/list_long``, known).
       ``top_16qam_sweep_gaps`` of ``dv/tests/list_long`` stays known,
       because its step bound has no term for the errors of blocks
       predicted across invalid words with laser phase noise
       (:doc:`design_review`, N9). ``top_16qam_latency_dfts`` and
       ``top_16qam_latency_fest`` stay known for the false SBPS minimum of
       16QAM at WINDOW 8. All three give decisions equal to the model.
   * - adaptation
     - Polarization rotation faster than 1e-7 rad per symbol at 128. At 16,
       1.5e-7 is tracked and 2e-7 misses the 16QAM BER bound.
   * - timing loop
     - Clock offsets beyond ±50 ppm, the acquisition range. 100 ppm at 128
       was not pulled in within 8,000 cycles, and no test of the lists runs
       it.
   * - estimator
     - At 128 a ``make slip-fest`` run of 2^22 symbols (32,768 cycles) is
       shorter than one 100 µs interval (41,504 cycles), so it sees only the
       estimate started with the counted run. At 128 repeated estimates
       under drift are run at 25 µs over five estimates
       (``top_fest_period_p128``) and at 16 µs over four intervals
       (``top_fest_drift_p128`` in ``dv/tests/list_long``).
   * - mutants
     - M142 is decided at 128 by a bounded proof that every column sum
       counts each capture position once, and the step from there to equal
       taps is argued (the sum is exact and clamped only when finished).
       M014 is proved at the inputs of the SBPS engines, and that equal
       inputs give equal angles rests on the engines being unchanged.
   * - netlists
     - The top level at 16 is too large to synthesize here, so each unit's
       netlist at 16 is run against its own unit test and from X instead.
       ``make netlist-test`` and ``make netlist-x`` passed for every unit,
       for seven of them on this RTL (README, Results).
       The whole netlist of mrd_sbps does not fit one Verilator build (we
       stopped the hierarchical build at 6 GB), so we run ``cr_sbps_p16``
       on it in two parts. The first takes the stage rotations from the
       RTL and every other cell from the netlist
       (``NET_RTL=mrd_sbps_rotate``), the second takes only the rotations
       from their netlists (``NET_ONLY=mrd_sbps_rotate``). Every cell runs
       in one of the two, but the two halves of the netlist never run
       together. ``make netlist-read`` runs the unit test on the RTL as
       slang reads it for synthesis. It is how we found that slang reads a
       bit-select of a signed typedef as signed, which had put a wrong
       sign term into the SBPS cost sums of the netlist. It passed with 0
       errors for every unit, on the same trees as the netlist runs. The
       testbenches of mrd_ctl, mrd_fest and
       mrd_unwrap read nets inside the unit (``dut.busy`` of mrd_fest, for
       example). The probe files in ``dv/netlist`` give these nets by their
       names in each netlist. ``<unit>_probes.vh`` has the single bits of
       the gate netlist (``\seq_state[3]``) and ``<unit>_probes_read.vh``
       the whole words of the read (``seq_state``), and ``syn/netlist.py``
       takes the second for a netlist without ASAP7 cells. Neither netlist
       keeps a net for the busy of mrd_fest, so its probe compares the
       state register with ``FEST_IDLE`` as the RTL does. On d6af63b all
       three pass with 0 errors at 16 on both the read and the gate
       netlist. ``ctl_p16`` runs 1,039,047 cycles, ``fest_floor_p16``
       29,519 and ``cr_unwrap_p16`` 9,643. mrd_eq and mrd_sbps are
       assembled from the netlists of their synthesis slices. In
       ``make netlist-x`` the mrd_eq_mac slots, the SBPS stage rotations
       and the SBPS cost slots are replaced by outputs driven X, because
       Icarus does not fit them.
       They carry only data, so every control output is still checked. For
       mrd_eq and mrd_sbps, every cell is simulated as the function of its
       ASAP7 model, which was checked against the model on every input
       combination.
   * - layout
     - No slice holds the input paths in the glue of
       mrd_fest, and no unit but mrd_ctl and mrd_ted is laid out whole. The
       README's layout table gives the rest.
   * - CI
     - CI has run on two CPUs of an 8-core machine (``taskset``), not on a
       2-core machine.
   * - CI at 128
     - At 128, the adaptation modes, the polarization guard, the tap-row
       swap, shift and rotation, the acquisition sequencer and its restarts,
       and estimates at 512 and 1,024 points and under the floor run at the
       top level only in ``dv/tests/list_long``, outside CI. CI checks them
       at the top at 16 and in the unit tests at 128 (Features at the top
       level).
