Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review later worked further cases
through it. Each row gives the failing case as found, its severity, the fix
now in the design, and the tests, proofs or runs that cover it. A test named
in full is in ``dv/tests/list`` (``make test``, in CI) unless the row places
it in ``dv/tests/list_long`` (``make test-long``, outside CI). A name with
``*`` stands for every test of that prefix in either list. Proofs are jobs of
``make formal``. Where a fix has no test, or its last run was made on an
earlier build, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Signs of the SBPS angle, the spread and the direction were not fixed.
       At dfTs = +1e-3 a literal reading gave a negative spread, so the
       unwrap step sat on its threshold and about half the blocks slipped.
     - high
     - One convention: r = s e^{jφ}, estimates are of φ, the spread is
       positive when φ rises, direction is the sign of Im{m⁴ conj(h⁴)}
       (:doc:`carrier_recovery`).
     - ``cr_unwrap_*`` and ``cr_wrap_noise_free_*`` (noise-free drift at
       ±1e-3, the quadrant count stepping exactly at the true wraps),
       ``cr_spread_track_*`` (a real spread tracked with its sign at ±5e-4
       and 1e-3), and the proof ``mrd_unwrap_chain`` at 16 and, in seven
       jobs, at 128 (the count follows the unwrap rule for any angles and
       spreads, k-induction at depth 5).
   * - R2
     - Averaging \|θ\| is biased by noise (about 0.22 rad in 16QAM and 0.26
       rad in QPSK at zero residual), so the 0.1 rad deadzone never engaged.
     - high
     - Average cos 4θ and take the arccos of the mean, later replaced by the
       normalized mean of the complex products (see T2).
     - ``cr_deadzone_zero_residual_*`` (every spread below the deadzone at
       zero residual at the operating SNR, at 16 and 128 in CI and at 64 in
       ``dv/tests/list_long``).
   * - R3
     - Joint-polarization cost enabled while the X and Y phases are
       unrelated: with 0.5 rad between them about 20% of symbols are wrong
       while the pilots keep lock.
     - high
     - The sequencer measures the X to Y offset in TRACK, mrd_eqad rotates
       the Y rows by it before joint cost is enabled, with a fallback. The
       offset comes from mrd_eqad_phase as the difference of the SBPS angles
       plus the difference of the mean slicer phase errors, and is the
       ``i_rot_angle`` of mrd_eqad (:doc:`adaptation`).
     - ``eqad_phase_*`` (offsets over ±0.9 rad with per-polarization cost and
       ±0.5 rad with joint cost, both formats, bit-exact and against the true
       offset), ``eqad_rotate_p16`` (the Y rotation tap by tap in
       decision-directed mode), ``ctl_*`` (the sequencer's rotation request
       and joint gate against a cycle model), ``top_adapt_joint_qpsk`` and
       ``top_adapt_joint_16qam`` (Y launched 0.5 rad ahead, TRACK, ROTATE
       and JOINT under the sequencer, then the BER bound in JOINT), and
       ``top_seq_joint`` (the fallback to TRACK on a Y phase moved by 0.4
       rad, and JOINT again after a new rotation). At 128,
       ``top_bringup_16qam_p128``, which passes through JOINT,
       ``top_adapt_joint_qpsk_p128``, ``top_adapt_joint_16qam_p128`` and
       ``top_seq_joint_p128`` run in ``dv/tests/list_long``. They passed
       there on earlier trees (README, Results), and no run on this RTL is
       recorded.
   * - R4
     - A polarization swap or a one-symbol X to Y offset after CMA could not
       be seen, because both outputs carried the same start word.
     - high
     - A start word per polarization, swap and offset reported by mrd_pilot
       and corrected in the tap rows, orthogonal rebuild reversed about the
       X main tap.
     - ``top_pol_swap`` and ``top_xy_offset*`` (reporting), ``eqad_rows_*``
       (swap and shift of the tap rows), ``eqad_guard_*`` (orthogonal
       rebuild), ``eqad_guard_lag_*`` (Y one or two symbols behind or ahead
       of X, and the rebuild about an X main tap at 0, 5 and 10),
       ``top_seq_rows`` (the sequencer's shift request for a two-symbol
       offset, then frame lock with offset 0), ``top_adapt_swap_qpsk``,
       ``top_adapt_rows_qpsk`` and ``top_adapt_rows_16qam`` (a swap and an
       offset of 2 or -1 symbols corrected by the sequencer's requests, then
       frame lock and the BER bound). Each runs at 128 as well except
       ``top_adapt_swap_qpsk``, ``eqad_guard_16qam_p16`` and
       ``eqad_guard_slots_p16``. At 128, ``top_seq_rows_p128``,
       ``top_adapt_rows_*_p128`` and ``eqad_guard_qpsk_p128`` are in
       ``dv/tests/list_long``.
   * - R5
     - Mueller-Muller timing behind an adaptive equalizer has no restoring
       force, so phase and tap centroid drift together.
     - medium
     - The main-tap asymmetry ``A`` of mrd_eqad is connected at the top and
       added to every word error as ``(-A) >>> 7`` (:doc:`timing`). ``A`` is
       taken from the X rows only, because a Y row shift or a guard rebuild
       moves the Y main tap on purpose, and from the side taps against the
       main tap, so that it grows linearly with the lean.
     - ``ted_*`` (the testbench computes ``A`` from the taps of an equalizer
       model, a held centroid moves the lock point as the channel model
       predicts, a centroid pushed 0.6 symbol off stays there without the
       asymmetry and comes back within 0.3 with it, a 0.25 symbol step
       pulled back in), ``eqad_rows_*`` (``A`` of the set in use against a
       model), ``top_adapt_*`` (the loop running with the asymmetry
       connected during acquisition at the top, the mean sampling error
       within 0.25 symbol), ``top_adapt_rows_16qam`` (the Y rows shifted by
       one symbol while the loop runs).
   * - R6
     - The committed configuration had no reset owner, and ``i_rst_n``-domain
       registers answered during their reset.
     - high
     - Configuration belongs to ``i_preset_n``, only written registers are
       committed, and ``i_rst_n``-domain registers answer PSLVERR during it.
     - ``top_reset_rst``, ``top_reset_preset``, ``top_seq_reset_rst`` and
       ``top_seq_reset_preset`` (each reset alone in traffic with an access
       in the first cycle after it), ``ctl_*`` (every register and PSLVERR
       case through both resets against the register model), and the proofs
       ``mrd_ctl_apb`` (no transfer completes while ``i_preset_n`` is
       asserted, and an ``i_rst_n``-domain register answers PSLVERR when
       ``i_rst_n`` is asserted in any cycle of the transfer) and
       ``mrd_ctl_commit`` (only written registers are committed).
   * - R7
     - The noise-free bound π/(4·2^M) failed for 16QAM at small windows when
       a window was heavy in middle-ring points (0.70 rad off in one case).
     - medium
     - The two coarse stages cost only inner and outer ring symbols, with a
       fallback to the whole window. Windows of eight symbols from one
       middle-ring class are a stated limitation.
     - ``cr_sbps_*`` and ``cr_sbps_bound_*`` (the noise-free bound plus the
       input rounding angle on random windows, about 40,000 blocks per size
       in ``cr_sbps_bound_*``). Windows without a qualifying symbol are
       counted and left out of the bound, as the limitation says. The
       16QAM settings sweep at WINDOW = 8 checks such blocks against the
       model only.
   * - R8
     - A format change under traffic failed when the two ends switched in
       different frames.
     - medium
     - An announce word, and a commit at the announced boundary.
     - ``top_format_change`` and ``top_format_change_p128`` (a format change
       under traffic, both ends switching at the announced frame), the same
       at 32 and 64 and with the scoreboard (``top_format_change_sb*``) in
       ``dv/tests/list_long``, ``top_seq_format_spread`` (a SPREAD write
       just before the announced boundary), ``ctl_*`` (commits held for an
       announced boundary) and the proof ``mrd_ctl_commit`` (between an
       announce word and its boundary a format commit is made only at the
       boundary).
   * - R9
     - A slip inside the start word made the frame miss its start word, and
       one miss dropped lock. A restart kept stale framing.
     - medium
     - Start words matched on corrected decisions with one error allowed,
       loss of frame only after consecutive misses, and a restart clears
       every pilot state.
     - ``slip_sweep`` (every pilot position, start word included) and
       ``pilot_*``. ``mrd_pilot_dec`` in ``make formal`` (every valid word
       leaves once at ``LAT_PILOT`` with its corrected decisions, through
       restarts and commits, at 16). ``pilot_*`` starts every episode,
       swapped and same-polarization ones included, with a reset, a restart
       or a preset after the episode before it, and ``top_adapt_rows_*``
       restart carrier recovery and the pilot logic at the end of ROWS after
       a swap, then reach frame lock.
   * - R10
     - mrd_eq and mrd_sbps at 16 are far past 40,000 cells for place and
       route.
     - high
     - Such units are placed and routed as their repeated slice.
     - ``make pnr-slices`` lays out every unit at 16 whole or as the slice
       that holds its slowest paths (``PNR_SLICES_<unit>`` in the
       Makefile, Layout slices in ``doc/architecture.rst``), and
       ``make pnr-summary PNR_BUILD=build/pnr`` times each layout again at
       both corners. One equalizer output slot alone is 80,301 cells, so
       the mrd_eq slice is one complex filter of one slot. Laid out with no
       DRC violation and every net routed, and meeting setup and hold at
       both corners with each corner's own port latency: mrd_ctl and
       mrd_ted whole, and slices of mrd_fe (the DC removal and one skew
       slot), mrd_eq (one complex filter), mrd_eqad, mrd_nco, mrd_fest,
       mrd_sbps (the stage-2 rotations of 12 lanes, and the decisions and
       cost sums of one stage slot), mrd_spread, mrd_unwrap and mrd_pilot
       (the frame search and the glue slicers).
   * - R11
     - An exponential spread average needs two chained carry-propagate adds
       per cycle at 128 (about 2.6 ns).
     - high
     - A running sum over a delay line with one multi-operand add per cycle.
     - ``make synth UNIT=mrd_spread``: +866 ps worst setup slack at 128
       before placement under the present port budgets, 294,492 cells
       (README, Synthesis). Under the earlier budgets of 40% of the period
       the worst path ran from a fourth-power output into the direction
       product of the sample stage, and the normalization stage had +726 ps
       on its own. ``cr_spread_*`` checks the running sums bit-exact against
       the model at 16 and 128 in CI and at 64 in ``dv/tests/list_long``.
   * - R12
     - A flat synthesis of the 128 build does not finish in usable time.
     - medium
     - Hierarchical synthesis, each unique module once.
     - ``make synth``. Under the earlier port budgets of 40% of the period,
       two runs at a time on a shared machine with a load of 8 to 32 on its
       eight cores, mrd_unwrap took 24 minutes, mrd_ted 23,
       mrd_eqad 22, mrd_pilot 20, mrd_nco 18.5, mrd_fe 17 in its three
       runs, mrd_spread 16, mrd_fest 15, mrd_eq 6 and mrd_ctl under one.
       mrd_unwrap was stopped after 75 minutes before its rotation was split
       into one-symbol slots. mrd_fe and mrd_pilot have their slot datapaths
       and the EVM sum in per-slot modules, because the flat EVM sum alone
       held technology mapping for over 35 minutes. The timing of mrd_fe as
       a whole peaked at 6.9 GB, so it now runs as its glue plus one
       ``mrd_fe_skew`` and one ``mrd_fe_iq`` run, each counted twice, with a
       peak of 2.4 GB. mrd_sbps runs as nine pieces (its glue, one
       ``mrd_sbps_chain`` without its stage rotations, and one
       ``mrd_sbps_rotate`` per STAGE) of 1.5 to 8 minutes and at most
       0.5 GB in Yosys, and the summary counts each piece as often as the
       design instantiates it (2,436,162 cells). Paths that cross a cut are
       timed only against the IO budget. Under the present budgets every
       unit and every slice meets at 128, in runs of 1 to 25 minutes with a
       peak of 3.5 GB (OpenSTA on mrd_nco), and the smallest slack is
       +48.6 ps (mrd_unwrap). The README's Synthesis table gives every unit
       and the tree it ran on.
   * - R13
     - A mid-block gap at 16 or 32 delayed the block's estimate and broke the
       constant latency.
     - medium
     - Blocks stay aligned to cycles and a block with a missing word gives no
       estimate.
     - ``cr_sbps_*`` (mid-block gaps), ``cr_chain_random_p16`` and
       ``cr_valid_gap_p16`` (gaps at every word position at 16),
       ``cr_chain_random_p32`` and ``cr_valid_gap_p32`` (gaps at 32),
       ``nco_*`` (phase across gaps), ``top_valid_gap`` and the
       ``top_*_latency`` tests (the latency with invalid words), and the
       proofs ``mrd_nco_side`` and ``mrd_unwrap_delay:p16`` (the sideband and
       the delay line at their latency for any valid pattern).
   * - R14
     - Single-port FFT banks could not serve a butterfly per cycle, and a
       2^22-symbol run is shorter than the 100 µs estimate interval.
     - medium
     - Banked or ping-pong FFT memory, intervals below one estimate refused,
       the slip target measured at a constant residual plus a separate
       drifting-offset run.
     - ``fest_*`` (one butterfly per cycle by assertion and by the exact
       cycle count, periodic estimates at the minimum interval of each
       size), ``ctl_*`` and ``top_fest_interval`` (shorter intervals
       refused), ``top_qpsk_fest_drift``
       (drifting offset with a short interval), ``top_fest_split*`` (an
       update through the real estimator between the two blocks of a word at
       128), ``top_fest_slip_*`` in ``dv/tests/list_long`` (``make
       slip-fest``, 2^22 symbols with the estimator every 100 µs and a
       drifting offset, no slip at 16 and 128. At 128 a run is shorter than
       one interval, so only the first estimate lands), the
       proofs ``mrd_fest_cap:size0`` and ``:sizes`` (capture rows, gaps,
       restarts and buffer content at 16), and ``mrd_nco_side:p128`` (the
       new-frequency flag on the second block of its word).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The timing code was held until frame lock. With a transmitter 10 ppm
       off, the sampling point moves about 13 symbols during one 1,024-point
       estimate, past the equalizer span, and acquisition never completes.
     - high
     - The timing loop runs from the start of CMA with a decision-free
       detector, at twice the proportional and eight times the integral gain,
       and hands over to Mueller-Muller. The plant gets a clock offset.
     - ``ted_*`` (acquisition from a random phase in CMA mode with the
       decision-free detector, 10 to 20 ppm at 16 and ±50 ppm at 128
       acquired and tracked, hand-over to Mueller-Muller), ``top_adapt_*``
       (acquisition from the centre spike with the plant's transmitter clock
       10 ppm off at 16 and 128, and 50, -20 and -50 ppm at 16, and under
       the sequencer in ``top_adapt_rows_*``, ``top_adapt_seq_guard_*`` and
       ``top_adapt_joint_*``), ``top_bringup_*`` (the register defaults).
       The tests at 50, -20 and -50 ppm and the adaptation tests at 128 are
       in ``dv/tests/list_long``. 100 ppm is outside the acquisition
       range of ±50 ppm. It was not pulled in at 128 within 8,000 cycles,
       and no test of the lists runs it.
   * - S2
     - At a QPSK BER of 1e-3 two consecutive missed start words happen about
       three times a second per polarization on the line.
     - high
     - Loss of frame after six consecutive misses (:doc:`pilot`).
     - ``pilot_*`` (loss after six corrupted start words), ``top_seq_lol_frame``
       (five misses keep lock, the sixth loses it), ``top_seq_false_lock_*``
       (``make false-lock``: no false loss over 2^22 symbols at 16 and 128 in
       QPSK at 9.8 dB and 16QAM at 16.5 dB).
   * - S3
     - At 128 the announce word is decoded about 62 cycles after its frame
       enters, after the next frame has already started carrier recovery.
     - high
     - The announce word is sent three frames ahead, and the format commits
       at the start of the third frame after it.
     - ``top_format_change`` and ``top_format_change_p128`` (the commit at
       the start of the third frame after the announce word),
       ``top_seq_format_spread_p128``, and the proof ``mrd_ctl_commit``.
   * - S4
     - Two noisy pilots agreeing on one wrong quadrant were taken as a slip,
       about 0.13 false events per 2^22 symbols in QPSK.
     - high
     - Eight consecutive reference pilots must agree, and they are not
       counted as pilot errors once confirmed.
     - ``slip_sweep``, ``pilot_*`` and ``top_seq_false_lock_*`` (no false
       slip over 2^22 symbols at 16 and 128 at the BER 1e-3 point).
   * - S5
     - Committing a larger AVG_LOG2 under traffic left the running sum
       divided by the new length, a spread of about 0.36 rad at zero
       residual.
     - high
     - The sum, count and vote clear at the first block under a new
       AVG_LOG2, and the output stays zero until the window has filled.
     - ``cr_spread_*`` (AVG_LOG2 changes between blocks, bit-exact against
       the model), and ``top_qpsk_sweep`` and ``top_16qam_sweep`` (random
       SPREAD commits under traffic against the model, at 16 in CI, and at
       128 and with more steps in ``dv/tests/list_long``).
   * - S6
     - In joint mode both engines take one angle, so the X to Y difference
       of SBPS angles is always zero and the fallback never triggers.
     - medium
     - The fallback measures the offset from each polarization's mean slicer
       phase error, formed without a divide as ``-Im(e conj(l)) / |l|^2``
       with one constant per level over 4,096 symbols (mrd_eqad_phase).
     - ``eqad_phase_*`` (the measurement), ``ctl_*`` (two readings over
       2,048 return JOINT to TRACK, against a cycle model),
       ``top_seq_joint`` (a Y phase moved by 0.4 rad in JOINT returns the
       sequencer to TRACK within about 3,000 cycles).

Found by the proofs
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A commit that lowers SPREAD.AVG_LOG2 while the sequencer counts in
       SPREAD, after the count has passed the new length, left the
       sequencer in SPREAD until an estimate or a restart, because the exit
       compared the count for equality and the timer saturates.
     - high
     - SPREAD is left once the count has reached or passed the length.
     - ``mrd_ctl_seq:spread_commit`` in ``make formal``, the assertion
       ``a_spread_left`` of mrd_ctl_seq, and ``ctl_*`` (AVG_LOG2 cut from 9
       to 4 in mid-SPREAD).

Found by the top-level tests
----------------------------

These were found when the first end-to-end runs at 16 symbols per clock were
compared with the transmitted data.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The direction vote held only seven samples. In QPSK at 9.8 dB with
       dfTs = 1e-3 a single head-to-middle sample has the wrong sign in about
       27% of blocks, so the vote was wrong in about 9% of blocks and each
       wrong sign made the unwrapper step. The run showed 29 slips in 2^16
       symbols.
     - high
     - A vote of 127 samples. Its error rate was worked out at
       dfTs = 1e-3 only, and inside the range it wandered through zero
       (row X1), so the vote now holds 1023 head and tail samples.
     - ``top_qpsk_dfts_1e-3``, ``top_qpsk_dfts_m1e-3`` and the other
       ``top_*_dfts_*`` tests (no slip at the residual offsets), and the
       rows of X1.
   * - T2
     - The mean of cos 4θ shrinks with the angle noise of the symbols as
       well as with the phase change, so its arccos is biased upward at any
       SNR with decision errors. At zero residual in 16QAM at 16.5 dB the
       spread reads about 0.27 rad, far above the deadzone, and the BER is
       about 2.6 times the AWGN figure. The first review's fix (averaging
       the cosine instead of the angle) removes only part of the bias.
     - high
     - Both parts of h⁴·conj(t⁴) are summed, and the mean vector is
       normalized to unit length (leading-one shift, reciprocal square root
       table, one multiply) before the arccos table. Noise that is symmetric
       about the true angle no longer biases the magnitude.
     - ``cr_deadzone_zero_residual_*`` (every spread zero at zero residual at
       the operating SNR), ``cr_spread_track_*`` (a real spread still
       tracked with its sign), ``make ber`` (a gap of 0.00 dB to the
       floating-point model at BER 1e-3 in both formats at 16 and 128).
   * - T3
     - The top-level scoreboard sampled the resets of the previous clock edge,
       so after ``i_rst_n`` it dropped the first word and its block grid ran
       one word behind the design's. At 16 and 32, where a block spans
       several words, SBPS and spread estimated different symbols and
       isolated decisions differed.
     - medium (testbench)
     - The scoreboard samples the resets of the edge that takes the word.
       The text now says exactly which word is symbol 0 after reset.
     - ``top_bitexact_qpsk`` and ``top_bitexact_16qam`` (every decision word
       against the model from reset on) at 16 in CI, and at 32, 64 and 128
       in ``dv/tests/list_long``.

Found by reading
----------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A preset cleared mrd_ctl's count of the commit marker in flight, so a
       commit launched soon after the preset shared the pipeline with the
       older marker. That marker brought the new settings to the units early,
       and symbols ahead of the new frame boundary were decided with the
       wrong format or SBPS and SPREAD settings (data corruption).
     - high
     - The count of the marker in flight belongs to the datapath and is no
       longer cleared by ``i_preset_n``, so no commit is launched while a
       marker is in flight across a preset.
     - ``ctl_p16``, ``ctl_p128`` and ``ctl_p64_s3`` (a commit meets a
       preset at every offset of the marker's trip, with the launch cycles,
       ``o_cr_cfg``, ``STATUS.COMMIT_BUSY`` and the events checked), the
       proof ``mrd_ctl_commit`` (``f_no_two_markers``, with both resets
       free), and ``top_preset_commit`` and ``top_preset_commit_p128``
       (every offset, every decision against the model). On the old RTL the
       test at 128 decided the first symbols after the boundary in the new
       format one frame early, and at 16, where a frame outlasts the
       marker, it failed only on ``STATUS.COMMIT_BUSY``.

Review of the commit across resets
----------------------------------

The fix of C1 was reviewed again against the requirements and the Commit and
Resets text, with cases worked cycle by cycle and the directed ones run in
``tb_mrd_ctl``. The gap row was found while tracing the known error rates
of the gap runs in the floating-point model.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At 128 a frame lasts 32 cycles and a commit is in flight for 58. A
       shadow write that completed just before the start of frame
       ``F + 2``, with no format pending at the announce, launched there and
       was still in flight at ``F + 3``, so a format written after the
       announce stayed pending while the line had switched. A preset in the
       announce cycle also dropped the announced boundary. The new format's
       symbols were decided in the old one (data corruption, 128 only).
     - medium
     - From an announce word with frame lock to its boundary no commit is
       launched except at that boundary, whether or not a format is
       pending, and the announced boundary is kept through ``i_preset_n``.
     - ``ctl_format_late_p16`` and ``_p128``, ``ctl_announce_hold_p16``
       and ``_p128``, the property ``f_held_to_announced`` of the proof
       ``mrd_ctl_commit`` (fails on the old RTL at step 4), and
       ``top_format_late`` and ``top_format_late_p128`` (every decision
       against the model).
   * - D2
     - With both resets in one cycle the Resets text said both that a
       commit launched then is in place at the end of the cycle and that
       the units take the defaults.
     - medium (text)
     - The preset wins, as the RTL does. The text says so.
     - ``ctl_*`` (``t_commit_resets``) on the register side. No top-level
       test asserts both resets in one cycle.
   * - D3
     - The text said a transfer started during a preset completes in the
       first cycle after it, which the tap window with its wait states does
       not.
     - low (text)
     - A tap transfer completes in ``q + 3``, or ``q + 4`` for a write with
       a byte strobe clear.
     - ``ctl_*`` (``t_preset``, ``PREADY`` checked in every cycle).
   * - D4
     - The value read back after a preset of one cycle was not stated.
     - low (text)
     - Configuration and shadow registers, ``STATUS.FORMAT`` and
       ``FORMAT_PENDING`` read their defaults.
     - ``ctl_*`` (``t_preset``, ``t_commit_resets``).
   * - D5
     - The text said a commit launched in the first preset cycle can only
       follow a marker that has left, which ``i_rst_n`` removing that
       marker contradicts.
     - low (text)
     - The exception is named.
     - ``ctl_*`` (``t_commit_resets``, a launch in the first preset cycle
       right after ``i_rst_n``).
   * - D6
     - A block without an estimate is compensated with the angle held from
       the last block with one. With invalid words and a residual frequency
       offset the held angle falls behind (0.08 rad per block at
       dfTs = 2e-4), so the valid words of such blocks at 16 and 32 are
       decided wrongly without a flag, and a run of such blocks can end a
       quarter turn off at every ``PARALLEL`` (data corruption with
       ``CTRL.ACQUIRE`` clear).
     - high
     - A block without an estimate is predicted (row X3), now with the
       advance of row N1, which a new frequency carries by the NCO's step
       (N4). A first carry by a separate mean step per block slipped in
       ``top_fest_latency`` when a new estimate stepped the residual, and
       the prediction from the tracking spread that followed it failed in
       the cases of N1 and N2.
     - ``top_qpsk_sweep_gaps`` and ``top_qpsk_latency_dfts`` in
       ``dv/tests/list_long`` (passed on a tree before the advance, no run
       since is recorded), ``top_16qam_sweep_gaps`` there (known for errors
       at the steps with ``AVG_LOG2`` 3 and 5 whose cause has not been
       traced), ``top_16qam_latency_fest`` and ``top_16qam_latency_dfts``
       there (known for the WINDOW 8 minimum), all three with decisions
       equal to the model, ``top_fest_latency``, and the floating-point
       study of ``dv/model/mrd_gap_errors.py`` (:doc:`carrier_recovery`,
       Blocks without an estimate).

Review of carrier recovery across the offset range
--------------------------------------------------

Slip runs at residual offsets between the ends of the target range, and gap
runs with a residual offset, found the first three rows. The change that
fixed them was then reviewed by a reviewer who had not worked on it, with
only the specification, and gave rows X4 to X8.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - QPSK at 9.95 dB, dfTs = -7.15e-4, at 16 and 128. One head-to-middle
       direction sample is right in about 65% of blocks, so the vote of 127
       wandered through zero, the spread took the wrong sign and the count
       stepped on noise (a slip, 444 to 861 symbols wrong until the pilots
       corrected it).
     - high
     - Each block gives a head and a tail direction sample, and the vote
       holds the last 1023 of them.
     - ``top_qpsk_slip_offsets`` (-7.15e-4, 2.5e-4, -5e-4, 8e-4, -1e-3) and
       ``make slip`` (2^22 symbols per polarization at 18 offsets of both
       signs, both formats).
   * - X2
     - 16QAM at 16.88 dB, dfTs = +6.66e-4 and -6.68e-4. One SBPS estimate
       0.6 to 0.7 rad off its neighbours was the history of the next block's
       lead/lag comparison, which then crossed the threshold a second time,
       so the count stayed a quarter turn off until eight pilots corrected it.
     - high
     - The unwrap history is halfway between the block's angle and the angle
       predicted for it, so an outlier moves the next comparison by half its
       error.
     - ``cr_outlier_slip_*``, ``top_16qam_slip_offsets``, ``make slip``, and
       the proof ``mrd_unwrap_chain`` of the new rule.
   * - X3
     - Invalid words with a residual offset. A block without an estimate
       was turned by the angle held from the last block with one, which fell
       behind the offset, so valid words at 16 and 32 were decided wrongly
       (1,025 wrong decisions in 30,000 cycles at 5e-4) and runs of such
       blocks left the count a quarter turn off at every ``PARALLEL``
       (71,302 wrong decisions in 5,000 cycles at 128). Row D6.
     - high
     - A block without an estimate is turned by the history moved on by a
       predicted advance per block, with the count stepping on its wraps.
       The advance first came from a tracking spread without the deadzone,
       scaled from the head-to-tail distance to a whole block, and now
       comes from the mean step of the SBPS angle (X6, N1).
     - ``cr_valid_gap_*``, ``top_gap_offset_qpsk``, ``top_gap_offset_16qam``
       and the long gap runs (``top_*_sweep_gaps``, ``top_*_latency_dfts``).
   * - X4
     - The arccos table is coarse near zero (its last entry is 0.011 rad),
       so at zero residual the tracking spread read 0.011 rad and a gap of
       about 70 blocks left the count a quarter turn off.
     - high
     - Below 0.18 rad of fourth-power angle the magnitude comes from the
       normalized sine, which is exact to a few angle units. An empty vote
       gives no tracking spread.
     - ``cr_spread_small_p16``, ``cr_spread_small_p128`` (exact points at
       zero residual, spreads in the sine region, 16QAM fills with an empty
       vote), ``cr_spread_*``.
   * - X5
     - While the average fills the tracking spread is zero, and the halfway
       history lags the whole residual, so ``D2`` settled at four times the
       advance per block and slipped above 9.77e-4 of either sign after every
       clear.
     - high
     - While the tracking spread is zero the history is the block's own
       angle.
     - ``cr_unwrap_*`` (noise-free drift at ±1e-3 with a zero tracking
       spread), ``top_qpsk_slip_offsets`` and ``top_16qam_slip_offsets``
       (each offset from reset, so every point crosses a fill after lock),
       and the proof ``mrd_unwrap_chain``.
   * - X6
     - A gap while the average fills is predicted without drift, so at
       5e-4 a run of two blocks without an estimate after a restart left the
       count a quarter turn off.
     - high
     - A block without an estimate is predicted with the advance, the mean
       block-to-block step of the SBPS angle over the last batch, which a
       restart and a change of ``AVG_LOG2`` keep and a new frequency carries
       by the NCO's step (N1, N4).
     - ``cr_fill_gap_*``, ``top_gap_fill_*`` (restart, ``AVG_LOG2`` commit
       and new frequency with gaps inside the refill, at 16 and 128) and
       the proof ``mrd_unwrap_chain:p16``.
   * - X7
     - The text gave a wrong direction sign as costing twice the spread,
       while with the halfway history it costs four times.
     - medium (text)
     - Corrected (:doc:`carrier_recovery`, Spread).
     - None needed.
   * - X8
     - ``COAST_GAIN`` assumes random data at the block edges, but the pilot
       always qualifies. With the pilot at block symbol 0 in 16QAM the mean
       head-to-tail distance is 62.43, not 61.86, and the prediction gains
       about 0.004 rad per block at 1e-3 (wrong decisions after a run of
       about 60 blocks).
     - low
     - The prediction no longer uses the tracking spread or ``COAST_GAIN``
       (N1).
     - None needed.
   * - X9
     - The text still said that unwrap holds its angle in a gap and that a
       restart clears the previous lead angle, and that the quadrant chain is
       a select and a two-bit add.
     - low (text)
     - Corrected in :doc:`interface`, :doc:`sequencer` and
       :doc:`architecture`.
     - None needed.

Review of the advance
---------------------

The prediction of blocks without an estimate from the advance of the SBPS
angle was reviewed by a reviewer who had not worked on it, with the
specification and the models only. The reviewer worked the cases with an
integer unwrap written from the text, on the SBPS angles and spreads of the
floating-point model and its plant, at the SNR of BER 1e-3 with 0.5 MHz
linewidth, and gave rows X10 to X14.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X10
     - While the average refills, the history is the block's own angle, so
       the comparison of a block with an estimate carries one block of
       residual advance (0.40 rad at dfTs = 1e-3) and leaves about 0.38 rad
       for noise. QPSK at 9.95 dB, 0.5 MHz, +1e-3, 5% invalid words from
       block 16 at 16: a run of three blocks without an estimate at block
       202 left the comparison 0.81 rad off and both counts a quarter turn
       off, although the advance was settled. Over 16 seeds of 496 blocks,
       5% and 10% invalid words inside the refill gave 1 to 10 slips per
       cell at ±1e-3, in both formats and at 16 and 128, and none after the
       fill.
     - high
     - While the tracking spread is zero ``D2`` takes the advance
       (``D2 = 2(φh - φ) + 2δ`` once two batches are complete). The
       floating-point model still slips in 2 of 16 points of 2^20 symbols
       with 10% invalid words at +1e-3 (:doc:`carrier_recovery`, Blocks
       without an estimate).
     - ``top_gap_refill_*``.
   * - X11
     - An estimate ``e`` off its neighbours enters two pairs, as ``Δ + e``
       and ``Δ - e``, and once ``|Δ| + |e|`` reaches π/4 one of the two steps
       wraps by a quarter turn. At 1e-3 with ``n`` = 2 a 0.6 rad error then
       moved the advance by 0.33 rad, where the text gave at most a quarter
       of the error (0.15 rad). In 16QAM at WINDOW 16 and +1e-3, 13 of 13
       estimates more than 0.3 rad off moved it by more than a quarter.
     - medium
     - The batch sums the innovation ``φ - φl - δ`` wrapped, so only an
       error of π/4 from the expected step wraps.
     - The bit-exact model and ``cr_*`` against it. No test places an
       outlier into a batch at 1e-3.
   * - X12
     - Neither model had the advance, and the gaps of the model's error
       table started after the first fill, so no block of the table was
       predicted with it.
     - medium
     - The floating-point and bit-exact models follow the rule, and two rows
       of the table clear the spread sums every 1024 blocks from the first
       gap on (:doc:`carrier_recovery`, Blocks without an estimate).
     - ``cr_fill_gap_*``, ``top_gap_fill_*``, ``mrd_gap_errors.py
       --clear-blocks 1024``.
   * - X13
     - Right after the first pair the advance is one step at full weight.
       At zero residual, 4 blocks without an estimate then stepped the count
       wrongly in 19 of 408 runs in QPSK at 9.95 dB (3 in 16QAM at
       16.88 dB), and 8 blocks in 125 and 55 of 408, where a prediction
       without drift gave none. Twenty blocks after the flag gave 0 to 1.
     - medium
     - A new frequency no longer clears the advance. It is carried by the
       NCO's step, and the batches start again from one pair only after
       reset or a far change (N4).
     - ``top_gap_after_write``, ``top_gap_after_pair``,
       ``top_gap_after_write_p128``.
   * - X14
     - The ``ACTION.RESTART`` row said that every carrier-recovery state is
       cleared, while the advance is kept, and the Restart section did not
       say that the previous tracking spread is cleared.
     - low (text)
     - Corrected in :doc:`interface` and :doc:`carrier_recovery`.
     - None needed.

Review of the prediction
------------------------

The prediction from the tracking spread and the short advance failed in
new cases, and the rule that replaced it was reviewed from the text by a
reviewer who had not written it, with NumPy checks of the figures.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Gaps of 40 to 160 blocks at zero residual slipped. The tracking
       spread at zero residual is the noise floor of its average with the
       random sign of the vote (up to -92 angle units at the ends of the
       gaps), and the prediction added it every block, so over 148 blocks
       the history drifted by about 1 rad. The advance of weight 1/8
       carried the noise of the SBPS angles the same way.
     - high
     - The advance is the mean step over the last complete batch of up to
       256 pairs, and every block without an estimate is predicted with it
       (:doc:`carrier_recovery`, Advance and Prediction).
     - ``top_gap_long_*``, ``top_gap_zero_nco_p128``, ``cr_*`` against the
       bit-exact model.
   * - N2
     - With ``AVG_LOG2`` 0 to 5 the tracking spread of a 16QAM line comes
       from few samples, and the blocks it predicted were decided wrongly
       (PARALLEL 16, ``AVG_LOG2`` 2, dfTs = -4e-4, 23% invalid words).
     - high
     - The prediction does not use the tracking spread (N1).
     - ``top_gap_avg2_16qam``.
   * - N3
     - At 16 and 32 a manual write of a new frequency followed, before it
       took effect, by a write back to the old one flagged a block, which
       emptied the spread average.
     - medium
     - A write back to the frequency of the block before withdraws a
       waiting change of writes (:doc:`architecture`, What travels with a
       word).
     - ``nco_rewrite_pair_p16``, ``nco_rewrite_pair_p32``,
       ``top_nco_rewrite_pair``, ``top_nco_rewrite_pair_p32`` (list_long)
       and the proof ``mrd_nco_side``.
   * - N4
     - Right after a new frequency the advance was cleared, so a run before
       the first pair had no drift and one right after it rested on one
       step. A gap right after a manual NCO write that left a residual of
       8e-4 slipped.
     - high
     - mrd_nco sends the change of its rotation per block with the flag,
       and the advance is carried across it. Review of the new text found
       that the step into the flagged block is half at each frequency, so
       that block takes half the change.
     - ``top_gap_after_write``, ``top_gap_after_write_p128``,
       ``top_gap_after_pair``, ``nco_*`` and ``mrd_nco_side`` for the step.
   * - N5
     - Review of the new text: the far-change figure, the lag of the advance
       after an unflagged change, the floor of the tracking spread in QPSK,
       the history bound and the restart wording were wrong or missing.
     - medium (text)
     - Corrected in :doc:`carrier_recovery` and :doc:`architecture`.
     - None needed.
   * - N6
     - A review of the RTL against the text found that every new-frequency
       flag emptied the open batch of the advance. With flags less than 256
       pairs apart (an estimate every 830 blocks at 16 with
       ``FEST.INTERVAL_US`` 8 and more than about 14% invalid words) no
       batch closed, and the drift that no flag describes stayed in the
       advance. A unit run with a flag every 80 to 120 blocks, a drifting
       residual, 25% blocks without an estimate and SBPS noise slipped 2,719
       times.
     - high
     - A near flag keeps the open batch, because the advance and the
       carrier move by the same step. A far flag still empties it and
       restarts the batch size.
     - ``cr_unwrap_near_flags_p16``, ``cr_unwrap_near_flags_p128``, the
       proof ``mrd_unwrap_chain:p16`` against the new rule.
   * - N7
     - The same review: the NCO's block position counter assumes that the
       NCO latency spans whole blocks, and six assertions of the unwrap
       chain restated its logic and could not fail.
     - low
     - An elaboration check of the latency in mrd_nco_sched. The six
       assertions gave way to the bound of the history and of the estimates
       it rests on.
     - Elaboration of mrd_nco at every ``PARALLEL`` of the lint and elab
       jobs.
   * - N8
     - The same review: the half step of a far flag comes from the 14-bit
       ``freq_step``, so for a change beyond half the range it can be a
       whole eighth of a turn off. Only a flagged far block without an
       estimate is predicted with it.
     - low
     - Not fixed. Listed in the README's known issues.
     - None.
   * - N9
     - Random invalid words at 26 dB with 0.5 MHz in 16QAM: blocks without
       an estimate err about twice as often as a prediction from the last
       block's own angle with the true advance, because the history keeps
       half of the walk that the prediction before it missed
       (:doc:`carrier_recovery`, Blocks without an estimate).
     - medium
     - Not fixed. A prediction from the last block's own angle halves the
       errors in the floating-point model and is not in the RTL. Listed in
       the README's known issues.
     - ``top_16qam_sweep_gaps`` (known).

Sign-off review
---------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A tap-window access acted in the setup cycle of its transfer. A tap
       write right after a write of ``CTRL.ACQUIRE`` was overwritten by the
       restart spike it follows, writes completing in the restart cycle and
       the next were lost, and a read two cycles after a restart returned the
       old tap.
     - high
     - A tap read is sent in the cycle before completion and a write lands
       at the end of its completion cycle.
     - ``ctl_tap_order_p16``, ``ctl_tap_order_p128``, ``top_tap_restart``,
       ``top_tap_restart_p128`` and the proof ``mrd_ctl_apb``.
   * - G2
     - A manual NCO write that left the frequency unchanged flagged a block,
       which emptied the spread average (RESID_FREQ read 0 until it had
       refilled).
     - medium
     - A manual write flags a block only when it changes the frequency last
       planned.
     - ``nco_*``, ``top_nco_rewrite``, ``top_nco_rewrite_p128`` and the
       proof ``mrd_nco_side``.
   * - G3
     - ``a_load_read_ahead`` of mrd_fest fired after a one-cycle ``i_rst_n``
       in the load phase, because ``$past`` sampled the reset cycle. Every
       other property that reaches back a cycle was checked for the same
       pattern and none needed a change.
     - low
     - The property takes ``i_rst_n`` of the sampled cycle.
     - ``fest_reset_pulse_p16``, ``fest_reset_pulse_p128``.
   * - G4
     - Every port took 40% of the period, so a path with logic on both
       sides of a boundary could use 1.2 periods (the launch decode of
       mrd_ctl into the slicers of mrd_pilot), and the hold budgets let an
       output change before the edge that the neighbour assumed after it.
       ``make synth`` and ``make pnr-summary`` passed with negative slack.
     - high
     - Port budgets of half the period, registered boundaries where one
       side is a register (0.2 and 0.8), zero minimum delays on both sides,
       the marker's settings registered in mrd_pilot and mrd_cr_cfg, the APB
       port a registered boundary on the SoC side, and summaries that fail
       on any violation.
     - ``make synth`` (every unit meets at 128), ``make pnr-summary`` (every
       layout of the README's table laid out under the new constraints),
       ``pilot_*``, ``cr_*`` and the top-level commit and preset tests.
   * - G5
     - The reset ports of mrd_ctl qualified the tap requests
       combinationally, so ``i_preset_n`` and ``i_rst_n`` reached
       ``o_tap_req`` through the unit and the layout at 16 missed setup by
       252 ps at the slow corner. ``make synth`` did not see it, because the
       false path from the resets covered every endpoint.
     - high
     - The tap requests are decoded from the transfer state and the bus
       only. mrd_eqad drops a tap write in a cycle of ``i_rst_n`` or of
       ``i_preset_n`` itself. The false path from the resets ends at register
       data pins, so a reset that reaches an output port is timed.
     - ``make synth UNIT=mrd_ctl`` (fails at -227 ps on the RTL before the
       fix, meets after it), ``ctl_p16`` with resets in the completion and
       merge cycles of tap transfers, ``ctl_tap_order_*``,
       ``top_tap_restart*`` and the proof ``mrd_ctl_apb``.
   * - G6
     - The layout of mrd_ted at 16 missed setup at the slow corner, first by
       12.4 ps from ``i_mode`` through the adder of the timing error, then by
       39.4 ps from ``i_mode`` through the phase adder of the loop filter,
       and hold at the fast corner by 5.6 ps on 39 input ports.
     - high
     - Both error sums and both phase sums are formed before the mode picks
       one. The hold repair of mrd_ted takes a margin of 40 ps.
     - ``make pnr-summary`` (mrd_ted meets at both corners), ``ted_*`` and
       ``top_ted_*``.
