Slicer and pilot logic
======================

mrd_pilot decides every symbol after carrier recovery, finds the frame on each
equalizer output, removes the quadrant ambiguity with the pilots and writes
the decision word. Everything here works symbol by symbol in symbol order and
looks only backward, so a symbol's decision depends only on the pilots that
came before it or in its own slot. This page is exact enough for the
reference model. Named constants are those of ``rtl/common/mrd_pkg.sv``.

Symbols arrive from mrd_unwrap as 11-bit signed ``re`` and ``im``. Symbol
``n`` counts at the pilot input, one word per cycle, valid or not, from symbol
0 of the word taken at the first rising edge of ``i_clk`` at which ``i_rst_n``
is high. Symbols of invalid words are decided
but change no pilot state. Pilots are counted by position, so a pilot in an
invalid word still takes its place in the HUNT and CONFIRM windows (where it
prevents a match), counts toward the HUNT limit and the CONFIRM distance, and
advances the frame's pilot index. It is not tracked (no run change and no
pilot error) and it is left out of the start-word comparison, where it can
never be a mismatch. A commit marker in an invalid word still switches the
format at its slot.

Each pilot is processed with the state in force before it, and its own
decision, pilot flag and sof mark use that state. When both outputs have a
pilot at the same symbol, both are processed before a loss of frame caused by
either one takes effect.

Slicer
------

Per axis value ``v``:

* QPSK: the level is +143 when ``v >= 0`` and -143 otherwise. The bit is the
  sign.
* 16QAM: the level is +192 for ``v >= 128``, +64 for ``0 <= v < 128``, -64 for
  ``-128 <= v < 0`` and -192 for ``v < -128``. The bits are the sign and
  whether the level is an inner one (±64), as in :doc:`interface`.

The error ``v - level`` of both axes goes with the decision to the equalizer
adaptation, the timing detector and the EVM monitor. The quadrant of a
decision is 0 for (+,+), 1 for (-,+), 2 for (-,-) and 3 for (+,-), taking
zero as positive.

The format of a symbol is the committed format in force at that symbol. A
commit marker in a word switches the format at its marked slot.

Correction and demapping
------------------------

Each output keeps a quadrant correction ``c`` (0 to 3). A decision in quadrant
``q`` is relabelled by multiplying it by :math:`e^{-jc\pi/2}`, so its
corrected quadrant is ``(q - c) mod 4`` and the point itself moves with it
(``c = 1`` maps (a, b) to (b, -a)). The corrected decision is then Gray-coded.
With frame lock every pilot slot has both nibbles zero and its bit set in
``o_dec_pilot``, and the word that holds symbol 0 of line block 0 raises
``o_dec_sof`` with that slot in ``o_dec_sof_slot``.

Acquisition
-----------

Each output goes through four states: SEARCH, HUNT, CONFIRM and FRAMED. After
reset or a restart both outputs are in SEARCH with ``c = 0``.

SEARCH finds the pilot slot ``p``, the position ``n mod 64`` that carries the
pilots. A search covers the 256 blocks of 64 symbols that start at or after
the symbol where SEARCH was entered (after reset, symbols 0 to 16383). For
every valid symbol ``n`` of the search whose symbol ``n - 64`` was valid, the
counter of slot ``n mod 64`` goes up by one when the two decisions are equal
(both axes' levels, in the format of each symbol). At the end of the search
the slot with the highest count wins, the lowest slot on a tie. When the
winning count is at least 128, the output moves to HUNT with that slot.
Otherwise the counters clear and a new search starts at the next block.

In HUNT the decisions at slot ``p`` are the pilots, one every 64 symbols,
starting with the first pilot after HUNT was entered. With ``q_j`` the raw
quadrant of pilot ``j``, the differences are ``d_j = (q_j - q_(j-1)) mod 4``.
When the last 16 pilots were all valid and their 15 differences equal those of
``START_WORD_X`` or ``START_WORD_Y``, the pilot just received is pilot 15 of a
frame. The output
records which polarization it carries and sets ``c = (q_j - w_15) mod 4``,
where ``w_15`` is the last quadrant of that word, and moves to CONFIRM. When
no start word is found within 256 pilots the output returns to SEARCH.

CONFIRM expects the same start word exactly 64 pilots later, matched
differentially in the same way. A match moves the output to FRAMED. A miss
sends it back to HUNT with the slot kept. The correction ``c`` is kept on a
HUNT time-out and on a CONFIRM miss. A search entered after pilot symbol
``n`` (a time-out or a loss of frame) covers the blocks that start after
``n``. A restart clears every pilot state but keeps the decisions of the last
64 symbols for the comparison of the first block of the new search. A
restart pulse in cycle ``t`` acts on the word at the pilot input in cycle
``t``. That word is already processed from the cleared state, so its
decisions take ``c = 0`` and no pilot marks, and the new search covers the
blocks that start at or after its first symbol.

*Frame lock* holds while both outputs are FRAMED, output X carries the X
start word and output Y the Y start word, both at the same slot and with the
same frame phase. STATUS reports a swap (each output carries the other's
word), the same polarization on both outputs, and the slot difference of Y
against X whenever both are FRAMED.

Tracking
--------

Once an output is FRAMED, its pilots are numbered ``j`` = 0 to 63 within the
frame. Pilots 16 to 63 are reference pilots and should sit in quadrant 0
after correction. For each valid reference pilot with raw quadrant ``q``:

1. When ``(q - c) mod 4 = 0`` the pilot agrees. Any open run ends, and the
   pilots held in it are added to the pilot-error count.
2. Otherwise the pilot proposes ``c' = q``. When a run is open with the same
   ``c'`` it grows by one, else the open run ends (its pilots are added to the
   pilot-error count) and a new run of one starts.
3. When a run reaches ``SLIP_CONFIRM`` (8) pilots, ``c`` becomes ``c'``, the
   slip counter of that output goes up by one, the SLIP event is raised and
   the run closes without adding to the pilot-error count.

The new correction applies from the symbol after the pilot that confirmed it.
A run is not broken by the start-word region, because pilots 0 to 15 are not
reference pilots.

After pilot 15 of every frame, the corrected quadrants of pilots 0 to 15 (each
corrected with the ``c`` in force at its own pilot) are compared with the
output's start word. With at most one mismatch the start word is found. Else
they are compared with the output's announce word, and with at most one
mismatch the announce word is found and raises the announce event for that
frame. Anything else is a missed start word. After ``FRAME_MISS_LIMIT`` (6)
consecutive missed start words the output has lost its frame. Both outputs
then return to SEARCH with ``c = 0`` and frame lock is lost.

Pilot errors are the reference pilots that end up counted in steps 1 and 2.
Loss of lock from pilot errors is declared by the sequencer when an output
counts more than 16 pilot errors within one window of a frame's length, with
the windows timed from the cycle in which LOCK was set (:doc:`sequencer`).

Format announcement
-------------------

An announce word found in frame ``F`` on either output schedules a pending
format change for the first symbol of frame ``F + 3`` at the ADC input.
The register file places every commit on a frame boundary at the ADC input,
so mrd_pilot projects its frame forward by the fixed latency from the ADC
input to its own input, ``D = lat_to_pilot(PARALLEL)`` cycles (57 at 16, 55 at
32, 54 at 64 and 128). The word entering the ADC lanes in a cycle holds the
symbols that reach the pilot input ``D`` cycles later, so with frame lock
mrd_pilot raises ``o_adc_sof`` and ``o_adc_sof_slot`` on the cycle whose ADC
word will hold the first symbol of a frame, using the X output's frame. The
same signal carries ``o_adc_sof_announced`` when that frame is the third one
after a frame whose announce word was found.

Output timing
-------------

Every output is fixed in time against the word at the pilot input, counted in
cycles after the cycle in which that word is on ``i_x`` and ``i_y``. The status
outputs show the state after every pilot of their word, and the events cover
the pilots of their word.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Cycles after the word
   * - ``o_slc_valid``, ``o_slc_level_x/y``, ``o_slc_err_x/y``
     - 1
   * - ``o_framed_x/y``, ``o_frame_lock``, ``o_swap``, ``o_same_pol``,
       ``o_xy_offset``
     - 2
   * - ``o_slip_x/y``, ``o_pilot_err_inc_x/y``, ``o_loss_of_frame``,
       ``o_announce``
     - 2
   * - ``o_dec_valid``, ``o_dec_data``, ``o_dec_pilot``, ``o_dec_sof``,
       ``o_dec_sof_slot``
     - ``LAT_PILOT`` (4)
   * - ``o_err_sq_valid``, ``o_err_sq_x/y``, ``o_err_count``
     - 6

``o_adc_sof``, ``o_adc_sof_slot`` and ``o_adc_sof_announced`` describe the ADC
word of their own cycle and are raised only while ``o_frame_lock`` is set in
that cycle, so they follow the frame lock of the word two cycles back.

Choice of limits
----------------

The limits above are chosen for the error rate at the operating point. QPSK at
a bit error rate of 1e-3 has a symbol error rate near 2e-3. A start word with
one error allowed is then missed with probability near 4.7e-4, and six misses
in a row occur with probability near 1e-20 per frame, which is far below one
false loss per year at 13 million frames per second. A reference pilot turns
by a given quadrant with probability near 1e-3, so eight pilots in a row
agreeing on one wrong quadrant occur with probability near 1e-24. A real slip
is still corrected after eight reference pilots (512 symbols), well within two
frames.
