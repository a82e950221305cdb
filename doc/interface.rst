Mardin-CR interface
===================

Mardin-CR takes four ADC lanes of a dual-polarization coherent receiver and
delivers hard decisions to an external FEC decoder. It runs on one clock,
``i_clk``, with two synchronous active-low resets. Words move through a fixed
pipeline, and a word accepted in cycle ``t`` leaves in cycle ``t + L``.
Nothing stalls, and no port applies backpressure except the APB completer.

The build parameter ``PARALLEL`` is the number of symbols per polarization per
clock (16, 32, 64 or 128). The shipped build is 128.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - Clock, 415.04 MHz in the shipped build (53.125 GBaud over 128).
   * - ``i_rst_n``
     - 1
     - Synchronous active-low reset of the datapath, loops, sequencer,
       monitors and taps.
   * - ``i_preset_n``
     - 1
     - Synchronous active-low reset of the APB completer and the
       configuration.
   * - ``i_adc_valid``
     - 1
     - The four lanes hold a word this cycle.
   * - ``i_adc_xi``, ``i_adc_xq``, ``i_adc_yi``, ``i_adc_yq``
     - 8 x PARALLEL each
     - Two's complement samples. Sample ``k`` is in bits ``[8k+7:8k]`` and
       sample 0 is the earliest.
   * - ``o_dec_valid``
     - 1
     - ``i_adc_valid`` delayed by ``L``.
   * - ``o_dec_data``
     - 8 x PARALLEL
     - Decisions. Slot ``k`` is in bits ``[8k+7:8k]``, with the X
       polarization in the low nibble and Y in the high nibble.
   * - ``o_dec_pilot``
     - PARALLEL
     - Bit ``k`` is set when slot ``k`` held a pilot. Its nibbles are zero.
       Set only with frame lock and only on valid words.
   * - ``o_dec_sof``
     - 1
     - The word holds the first symbol of a frame. Set only with frame lock
       and only on valid words, so a frame start inside a gap is not marked.
   * - ``o_dec_sof_slot``
     - log2(PARALLEL)
     - The slot of that first symbol, valid with ``o_dec_sof``.
   * - ``o_pi_code``
     - 8
     - Phase-interpolator code to the ADC clock synthesizer. One turn of 256
       codes is one symbol period.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1 each
     - APB4 requester controls.
   * - ``i_paddr``
     - 12
     - Byte address. Bits ``[1:0]`` are ignored.
   * - ``i_pwdata``
     - 32
     - Write data.
   * - ``i_pstrb``
     - 4
     - Write byte strobes. A byte whose strobe is clear keeps its value.
   * - ``i_pprot``
     - 3
     - Accepted and ignored. Every protection type has the same access.
   * - ``o_prdata``
     - 32
     - Read data, zero on an error or a write.
   * - ``o_pready``
     - 1
     - Transfer completes.
   * - ``o_pslverr``
     - 1
     - Transfer failed and had no effect.
   * - ``o_irq``
     - 1
     - Interrupt, active high, a level.

Slot ``k`` of a decision word is symbol ``k`` of the ADC word that entered
``L`` cycles earlier. Decisions are never moved between slots, so no symbol
can be lost or duplicated and every symbol sees the same latency.

The front end and the equalizer work on 10-bit samples. With the front end
off, an 8-bit code ``c`` enters the equalizer as ``4c``, so the QPSK level
143 is code 35.75 and ``S`` = 64 is code 16. The front end and the decisions
are specified for codes within ±90 on every lane, DC offsets included, and
beyond that the behaviour is free. A complex sample at that level is at most
127.3 codes from zero (509 at the equalizer input), so with the front end off
and the centre-spike taps it reaches carrier recovery unclipped, because the
front end, the equalizer and the NCO derotation clamp each axis only outside
-512 to 511.

The front end passes zero samples for an invalid word, so the equalizer's
look-ahead and look-back across a gap see zeros. The one exception is a skew
code other than zero, where the Q lanes of the invalid word carry the skew
filter's tails of the neighbouring words in up to three samples at each end.

The APB completer answers in the access cycle, and it decodes ``o_pready``,
``o_pslverr`` and ``o_prdata`` combinationally from ``i_psel``,
``i_penable`` and ``i_paddr``. The SoC must therefore drive ``i_psel``,
``i_penable``, ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb``
straight from registers on ``i_clk``, and capture ``o_pready``,
``o_pslverr`` and ``o_prdata`` straight into registers on ``i_clk``. An
input must be settled at the port 482 ps after the clock edge, and an output
is settled at the port 482 ps before the next edge, which is 20% of the
2,409 ps period of the shipped build on each side. The SoC's clock-to-output
delay, wiring and setup time must fit in those 482 ps, and the block uses the
other 80% of the period.

Latency
-------

``L`` is one constant for a build, whatever the register settings. It is the
sum of the unit budgets in ``rtl/common/mrd_pkg.sv``
(``lat_total(PARALLEL)``). Below 64 symbols per clock a 64-symbol block spans
several words, and the first word of a block waits for the last, which adds
``64/PARALLEL - 1`` cycles.

.. list-table::
   :header-rows: 1

   * - PARALLEL
     - 16
     - 32
     - 64
     - 128
   * - L (cycles)
     - 61
     - 59
     - 58
     - 58

Decision word
-------------

The slicer decides every symbol after carrier recovery and pilot correction.
Each axis is Gray-coded with the sign bit first. A set sign bit means a
negative level.

.. list-table::
   :header-rows: 1

   * - 16QAM level
     - +3S
     - +S
     - -S
     - -3S
   * - Bits (sign, inner)
     - 00
     - 01
     - 11
     - 10

A 16QAM nibble is ``{I sign, I inner, Q sign, Q inner}`` from bit 3 down to
bit 0. A QPSK nibble is ``{0, 0, I sign, Q sign}``. For example the 16QAM
point (-S, +3S) in X gives the low nibble ``1100``.

Line frame
----------

The line carries frames of 64 line blocks of 64 symbols per polarization (4096
symbols). Symbol 0 of every line block is a pilot. The pilots of line blocks 0
to 15 spell a 16-symbol word, and the other 48 pilots are the reference point
in quadrant 0. Both polarizations share the frame timing. Each polarization
has its own start word and its own announce word, which replaces the start
word in a frame that announces a format change.

Pilots are QPSK points at the corner of the current constellation. Quadrant
``q`` is the point at angle :math:`\pi/4 + q\pi/2` with both coordinates of
magnitude ``3S`` (192) in 16QAM or the QPSK level (143) in QPSK. The
constellation scale is ``S`` = 64 at the equalizer output. 16QAM levels are
±S and ±3S, QPSK levels are ±143 (:math:`\sqrt5 S`), so both formats have the
same average power.

The words, as quadrants of pilot 0 to pilot 15:

.. list-table::
   :header-rows: 1

   * - Word
     - Quadrants
     - Package constant
   * - Start, X
     - 3 1 2 2 0 2 0 0 0 1 3 1 3 0 3 3
     - ``START_WORD_X``
   * - Start, Y
     - 3 2 1 1 2 1 1 3 2 0 1 0 0 2 3 1
     - ``START_WORD_Y``
   * - Announce, X
     - 0 0 3 2 1 2 0 3 1 1 2 3 0 2 2 2
     - ``ANNOUNCE_WORD_X``
   * - Announce, Y
     - 2 1 0 2 1 2 1 0 2 3 0 3 2 1 1 0
     - ``ANNOUNCE_WORD_Y``

The receiver matches words differentially, so the four words were chosen so
that their 15 quadrant differences disagree in at least 8 places with every
other 15-difference window of any framed pilot stream, including partial
overlaps with the reference pilots and the other words. Any two words differ
in at least 12 of their 16 quadrants.

A format change is announced three frames ahead. The transmitter sends its
announce words in frame ``F`` and switches format at the first symbol of frame
``F + 3``. At 128 symbols per clock a frame lasts 32 cycles and the announce
word is decoded about 62 cycles after frame ``F`` enters, so the third frame
boundary is the first one that still lies ahead at the ADC input with margin.

Resets
------

Both resets are synchronous to ``i_clk`` and can be asserted alone. At
power-up both are asserted before the first APB access and the first word.

``i_preset_n`` returns the whole configuration to its defaults at once: every
configuration register, every shadow register, the committed settings and the
pending flags. Traffic continues under the default settings. With
``CTRL.ACQUIRE`` clear the sequencer stops. While ``i_preset_n`` is asserted
the APB completer accepts no transfer: ``o_pready`` is low, so a register
transfer started then completes in the first cycle after the reset ends
(``q + 1`` below). A tap-window transfer completes in ``q + 3``, or in
``q + 4`` for a write with a strobe of bytes 0 to 2 clear, because its wait
states start in ``q + 1``.

A commit marker in flight belongs to the datapath, and a preset leaves it
and its count alone. Let the preset last from cycle ``p`` (its first cycle)
to cycle ``q``, and let ``L`` be ``lat_total`` (Latency). A commit launched
in cycle ``t`` has its marker on the word at the ADC input in cycle ``t``,
at the carrier-recovery input in cycle ``t + 18`` (``LAT_FE + LAT_EQ +
LAT_NCO``) and at the pilot input (the slicer and demapper) in cycle
``t + L - 4``, and it is in flight from cycle ``t`` to cycle ``t + L``
inclusive. The preset acts as follows.

* ``o_commit`` and ``o_cr_cfg``. In cycle ``p`` the register file decides
  from its registers as they were before the reset. A commit that falls due
  then (it can only fall due with no marker in flight, so ``p > t + L`` for
  the commit before it unless ``i_rst_n`` has removed that marker) is
  launched: ``o_commit`` is set and ``o_cr_cfg``
  shows its new settings in cycle ``p``. Without a launch ``o_cr_cfg`` shows
  the committed settings from before the reset in cycle ``p``. From cycle
  ``p + 1`` to ``q`` ``o_commit`` is low and ``o_cr_cfg`` shows the
  defaults, and after the preset ``o_cr_cfg`` keeps the defaults until the
  next launch.
* Units that hold settings return to the defaults at the edge that ends
  cycle ``p``, whether or not a marker is in flight. The carrier-recovery
  input gives a block the settings it holds when the block's first word is
  there (those of the marker, from the marked slot on, when the marker is
  on that word), and the block keeps them to the pilot input. So a block
  whose first word reaches the carrier-recovery input in cycle ``p + 1`` or
  later runs with the default SBPS, SPREAD and JOINT_POL settings, and a
  block that started earlier keeps what it took. The slicer and demapper
  take the format per symbol at the pilot input: the symbols there in cycle
  ``p + 1`` or later are decided in the default format (QPSK), and those
  there in cycle ``p`` with the format held before the reset (or the
  marker's, from the marked slot on, when the marker is on that word).
* A marker in flight brings each unit the settings on ``o_cr_cfg`` in the
  cycle in which it reaches that unit. No commit can be launched until the
  marker has left, so a marker that reaches a unit in cycle ``p + 1`` or
  later brings the defaults, which that unit already holds, and changes
  nothing. A marker that reaches a unit in cycle ``p`` brings its own
  commit's settings (``o_cr_cfg`` still shows them): at the
  carrier-recovery input they go to the blocks that start in the marked
  word from the marked slot on, at the slicer to the symbols of the marked
  word from the marked slot on, and to nothing later. For a commit launched
  in cycle ``t = p - d`` this gives, by the offset ``d`` of the preset in
  the marker's trip:

  - ``0 <= d <= 17`` (``d = 0`` is a launch in cycle ``p``): the marked
    word reaches both units after cycle ``p``, so the commit takes effect at
    no unit. Blocks that start from the marked symbol on run with the
    defaults, and symbols from the marked one on are decided in QPSK.
  - ``d = 18``: the blocks of the marked word that start from the marked
    slot on take the commit's settings at the carrier-recovery input, and
    the later blocks the defaults. The marked word reaches the slicer after
    cycle ``p``, so symbols from the marked one on are decided in QPSK.
  - ``19 <= d <= L - 5``: the commit's carrier-recovery settings apply from
    the marked block to the last block that started by cycle ``p``. The
    marked word reaches the slicer after cycle ``p``, so symbols from the
    marked one on are decided in QPSK.
  - ``d = L - 4``: the commit's carrier-recovery settings apply as for
    ``d = 18`` to ``L - 5``, and the slicer decides the marked word from
    the marked slot on in the commit's format.
  - ``L - 3 <= d <= L``: the marker has passed both units, so the commit
    applies to every block and symbol from the marked one to the last that
    reached the unit by cycle ``p``. Only its events are left (below).
  - ``d >= L + 1``: the marker left before the reset and raised its events
    in cycle ``t + L``.

* The next commit. While a marker is in flight no commit is launched,
  preset or not. A write made after the preset completes in cycle ``q + 1``
  at the earliest, and the commit that carries it is launched in the first
  cycle ``c`` that is after the cycle in which the write completes, is at
  least ``t + L + 1`` for the commit ``t`` in flight (launched before or in
  cycle ``p``), and is an opportunity under the rules of Commit below (a
  frame boundary with frame lock, any cycle without it, and an announced
  boundary for a format change with frame lock and without
  ``CTRL.FORCE_FORMAT``). An announce word received before or during the
  preset still holds every commit to the boundary it announces.
* ``STATUS.COMMIT_BUSY`` is set in every cycle from ``t`` to ``t + L``,
  in the preset cycles too, so it shows the marker in flight after the
  preset until it has left. A read returns the value of the cycle before
  its completion, so a read that waits through the preset returns the value
  of cycle ``q``. For the configuration and shadow registers and for
  ``STATUS.FORMAT`` and ``FORMAT_PENDING`` that is the default, even for a
  preset of one cycle.
* Events. A commit raises COMMIT_DONE (and FORMAT_CHANGE, if it changed the
  format) in cycle ``t + L``. A preset in any cycle from ``t`` to ``t + L``
  cancels both, including for a commit launched in cycle ``p`` itself. A
  marker in flight at a preset raises no event, and the events of the next
  commit are raised as usual.

The reset is kept out of the launch so that its buffer tree has no path to
``o_commit`` and ``o_cr_cfg``. Neither reset reaches the tap requests
``o_tap_req`` and ``o_tap_we`` of mrd_ctl either, so a tap write can be
requested in a cycle of ``i_rst_n`` or in the first cycle of a preset, and
mrd_eqad drops it. The transfer then ends with ``PSLVERR`` or starts over.

``i_rst_n`` clears the datapath valid pipeline, every loop, the sequencer,
the monitors, the counters, ``IRQ_STATUS`` and the equalizer taps (back to
the centre spike), and keeps the configuration. Words on the ADC lanes are
ignored while it is asserted, and the word in the first cycle after it is
accepted. It also removes every commit marker in flight, because every
sideband register of the datapath is cleared and the unwrap delay line, whose
RAM is not reset, passes no sideband until it has been written through again.
In every cycle of ``i_rst_n`` the carrier-recovery input and the slicer
format take the settings on ``o_cr_cfg`` directly, so a commit that was in
flight is completed everywhere, and a commit launched while ``i_rst_n`` is
asserted is in place at the edge that ends its launch cycle. The preset wins
in a cycle in which both resets are asserted. The units then take the
defaults, so a commit launched in the first cycle of a preset that meets
``i_rst_n`` takes effect nowhere, and ``o_cr_cfg`` shows the defaults from
the next cycle on. ``i_rst_n``
clears the commit count at the edge that ends each of its cycles:
``STATUS.COMMIT_BUSY`` falls, no COMMIT_DONE or FORMAT_CHANGE is raised for
a commit in flight at the reset or launched during it, and the next commit
can be launched in the next cycle. While ``i_rst_n`` is
asserted an APB access to a status, monitor, interrupt-status, action or tap
register gets ``PSLVERR`` with no effect, and configuration registers work
normally. An access counts as made during the reset when ``i_rst_n`` is
asserted in any cycle from its setup phase to its completion.

Registers
---------

Every register is 32 bits at a word address. Unlisted bits read zero and
ignore writes. An access to an unmapped address, a write to a read-only
register, or a write whose merged value (after byte strobes) holds an illegal
field value gets ``PSLVERR``, changes nothing and reads zero. Registers answer
with no wait state, and the tap window with one (two for a write with a
strobe of bytes 0 to 2 clear, which reads the tap in the cycle before its
completion and writes the merged word).

The *class* column says how a write takes effect:

* *shadow*: the write lands in a shadow register and is committed to the
  datapath at a frame boundary (see Commit below). Reads return the shadow.
* *direct*: the write takes effect in the next cycle.
* *status*: read only, in the ``i_rst_n`` domain.
* *action*: write only, reads zero, in the ``i_rst_n`` domain.
* *W1C*: a written one clears the bit, in the ``i_rst_n`` domain.
* *tap*: the equalizer tap window, in the ``i_rst_n`` domain (below). A
  write lands at the edge that ends its completion cycle, and a read returns
  the tap as it is in the cycle before its completion, like every other
  register.

.. list-table::
   :header-rows: 1
   :widths: 8 14 16 8 8 10 36

   * - Address
     - Register
     - Field [bits]
     - Class
     - Reset
     - Legal
     - Meaning
   * - 0x000
     - ID
     - [31:0]
     - status
     - 0x4D524443
     -
     - Block identifier.
   * - 0x004
     - BUILD
     - PARALLEL [7:0], LATENCY [15:8]
     - status
     - build
     -
     - Symbols per clock and ``L``.
   * - 0x010
     - CTRL
     - ACQUIRE [0]
     - direct
     - 0
     -
     - Run the acquisition sequencer (:doc:`sequencer`). Clearing it stops
       the sequencer in the next cycle, and setting it starts from the
       beginning.
   * -
     -
     - FORCE_FORMAT [1]
     - direct
     - 0
     -
     - A pending format change commits at the next frame boundary without
       waiting for the announce word.
   * - 0x014
     - STATUS
     - LOCK [0]
     - status
     - 0
     -
     - The sequencer is in TRACK, ROTATE or JOINT, that is in
       decision-directed tracking.
   * -
     -
     - FRAME_LOCK [1]
     - status
     - 0
     -
     - Frame lock on both outputs.
   * -
     -
     - FRAMED_X [2], FRAMED_Y [3]
     - status
     - 0
     -
     - Each output has found and confirmed a start word.
   * -
     -
     - SWAP [4]
     - status
     - 0
     -
     - Output X carries the Y start word and output Y the X start word.
   * -
     -
     - SAME_POL [5]
     - status
     - 0
     -
     - Both outputs carry the same polarization.
   * -
     -
     - COMMIT_BUSY [6]
     - status
     - 0
     -
     - A commit is in flight.
   * -
     -
     - FORMAT_PENDING [7]
     - status
     - 0
     -
     - A written format differs from the committed one.
   * -
     -
     - FORMAT [8]
     - status
     - 0
     -
     - The committed format.
   * -
     -
     - SEQ_STATE [15:12]
     - status
     - 0
     -
     - Sequencer state, 0 to 11 as in :doc:`sequencer`.
   * -
     -
     - XY_OFFSET [23:16]
     - status
     - 0
     -
     - Pilot slot of Y minus that of X modulo 64, from -32 to 31, when
       both are framed. Y eight symbols late reads 8 wherever the X pilots
       sit in the block.
   * - 0x018
     - ACTION
     - RESTART [0]
     - action
     -
     -
     - Clear the carrier-recovery and pilot state, all but the advance of
       the unwrapper (:doc:`carrier_recovery`, Restart). With ``CTRL.ACQUIRE``
       set the sequence also starts again from RESTART with every loop
       cleared (:doc:`sequencer`). Not counted in LOL_COUNT.
   * -
     -
     - COUNTER_CLEAR [1]
     - action
     -
     -
     - Clear SLIPS, PILOT_ERR and LOL_COUNT.
   * -
     -
     - TAP_LOAD [2]
     - action
     -
     -
     - Hand the tap window's values to the equalizer as one set.
   * - 0x020
     - MODE
     - FORMAT [0]
     - shadow
     - 0
     -
     - 0 QPSK, 1 16QAM.
   * -
     -
     - JOINT_POL [4]
     - shadow
     - 0
     -
     - Joint-polarization SBPS cost.
   * - 0x024
     - SBPS
     - STAGES [2:0]
     - shadow
     - 6
     - 4 to 7
     - Enabled SBPS stages.
   * -
     -
     - WINDOW [5:4]
     - shadow
     - 2
     - 0 to 2
     - Window of 8, 16 or 32 central symbols.
   * - 0x028
     - SPREAD
     - AVG_LOG2 [3:0]
     - shadow
     - 9
     - 0 to 9
     - Spread average over 2^AVG_LOG2 samples.
   * -
     -
     - RING_L [6:4]
     - shadow
     - 3
     - 1 to 4
     - Candidate symbols at each block edge.
   * -
     -
     - SECTIONS [10:8]
     - shadow
     - 2
     - 0 to 4
     - 2^SECTIONS compensation sections per block.
   * -
     -
     - DEADZONE [28:16]
     - shadow
     - 1043
     - 0 to 8191
     - Spread deadzone in units of :math:`2\pi/2^{16}` rad (1043 is 0.1 rad).
   * - 0x030
     - FEST
     - SIZE [1:0]
     - direct
     - 2
     - 0 to 2
     - FFT of 256, 512 or 1024 points.
   * -
     -
     - ENABLE [4]
     - direct
     - 0
     -
     - Periodic frequency estimates.
   * -
     -
     - INTERVAL_US [31:16]
     - direct
     - 100
     - see text
     - Estimate interval in microseconds.
   * - 0x034
     - NCO_CTRL
     - MANUAL [0]
     - direct
     - 0
     -
     - Use NCO_FREQ instead of the frequency estimator.
   * - 0x038
     - NCO_FREQ
     - FREQ [23:0]
     - direct
     - 0
     -
     - Manual frequency, signed turns per symbol times 2^24.
   * - 0x03C
     - FREQ_EST
     - FREQ [23:0]
     - status
     - 0
     -
     - The frequency now in force in the NCO.
   * -
     -
     - FLOOR [31]
     - status
     - 0
     -
     - The last estimate was discarded under the floor.
   * - 0x040
     - FE_CTRL
     - DC_EN [0], IQ_EN [1], SKEW_EN [2]
     - direct
     - 1, 1, 1
     -
     - Front-end functions.
   * -
     -
     - FREEZE [3]
     - direct
     - 0
     -
     - Hold every front-end estimate.
   * -
     -
     - DC_SHIFT [11:8], IQ_SHIFT [15:12]
     - direct
     - 12, 12
     - 4 to 15
     - Estimator steps of 2^-SHIFT.
   * - 0x044
     - FE_SKEW
     - SKEW_X [5:0], SKEW_Y [13:8]
     - direct
     - 0, 0
     -
     - Q-lane delay against I, signed, in 1/64 symbol.
   * - 0x048
     - FE_DC_X
     - DC_I [15:0], DC_Q [31:16]
     - status
     - 0
     -
     - DC estimates in front-end output LSBs times 16. FE_DC_Y is at 0x04C.
   * - 0x050
     - FE_IQ_X
     - GAIN [15:0], ORTHO [31:16]
     - status
     - 16384, 0
     -
     - Gain (1.0 = 16384) and correlation estimate (1.0 = 32768). FE_IQ_Y is
       at 0x054.
   * - 0x060
     - EQ_CTRL
     - FREEZE [0]
     - direct
     - 0
     -
     - Stop tap adaptation.
   * -
     -
     - MODE [5:4]
     - direct
     - 0
     -
     - 0 sequencer, 1 CMA, 2 radius-directed, 3 decision-directed.
   * -
     -
     - MU_SHIFT [11:8], LEAK_SHIFT [15:12]
     - direct
     - 6, 15
     -
     - Step size and leakage as powers of two. CMA steps at MU_SHIFT - 2 and
       radius-directed adaptation at MU_SHIFT - 1.
   * - 0x070
     - TED_CTRL
     - MANUAL [0]
     - direct
     - 0
     -
     - Drive ``o_pi_code`` from PI_CODE.
   * -
     -
     - PI_CODE [15:8]
     - direct
     - 0
     -
     - Manual phase-interpolator code.
   * -
     -
     - KP_SHIFT [19:16], KI_SHIFT [23:20]
     - direct
     - 6, 12
     -
     - Loop gains as powers of two.
   * - 0x080
     - RESID_FREQ
     - X [15:0], Y [31:16]
     - status
     - 0
     -
     - Spread of the newest block, signed angle units.
   * - 0x084
     - EVM_X
     - [23:0]
     - status
     - 0
     -
     - Mean squared slicer error of X over the last window of 2^EVM_LEN
       symbols, in squared slicer LSBs (below). EVM_Y is at 0x088.
   * - 0x08C
     - EVM_LEN
     - LOG2 [4:0]
     - direct
     - 16
     - 8 to 20
     - EVM averaging length.
   * - 0x090
     - SLIPS
     - X [15:0], Y [31:16]
     - status
     - 0
     -
     - Confirmed quadrant slips, saturating. Counted in lock or with the
       sequencer in IDLE (below).
   * - 0x094
     - PILOT_ERR
     - X [15:0], Y [31:16]
     - status
     - 0
     -
     - Pilot errors, saturating. Counted like SLIPS.
   * - 0x098
     - LOL_COUNT
     - [15:0]
     - status
     - 0
     -
     - Restarts made by the sequencer on a loss of lock or an acquisition
       failure, saturating.
   * - 0x0A0
     - IRQ_STATUS
     - [7:0]
     - W1C
     - 0
     -
     - Events (below), ``i_rst_n`` domain.
   * - 0x0A4
     - IRQ_ENABLE
     - [7:0]
     - direct
     - 0
     -
     - ``o_irq`` is set while any enabled event bit is set.
   * - 0x400 to 0x55C
     - TAP
     - [31:0]
     - tap
     - spike
     -
     - Equalizer taps (below).

The minimum ``FEST.INTERVAL_US`` is 8, 16 and 32 for SIZE 0, 1 and 2, which
is longer than one estimate takes (:doc:`frequency`). A write below it gets
``PSLVERR``.

Interrupt events are LOCK [0], LOSS_OF_LOCK [1], SLIP_X [2], SLIP_Y [3],
POL_GUARD [4], FEST_FLOOR [5], COMMIT_DONE [6] and FORMAT_CHANGE [7]. An event
sets its bit in ``IRQ_STATUS``. Writing one clears a bit. When an event and a
clear of the same bit meet in one cycle the bit stays set.

The tap window holds the 44 complex equalizer taps at adaptation precision
(20-bit signed, 1.0 = 2^18), read sign-extended to 32 bits and written from
bits [19:0] (bits [31:20] of a write are ignored). Tap ``t = 11f + k`` of
filter ``f`` (0 xx, 1 xy, 2 yx, 3 yy) and position ``k`` has its real part at
``0x400 + 8t`` and its imaginary part at ``0x404 + 8t``. Writes change the
working taps, and the equalizer sees them only after ``ACTION.TAP_LOAD`` (or
after an adaptation step), so a host can load a full set and hand it over in
one cycle. After ``i_rst_n`` the taps are the centre spike (xx and yy at
position 5 equal 1.0, all others zero).

An acquisition restart with ``EQ_CTRL.MODE`` at 0 puts the centre spike into
the working taps and the taps in use at the edge that ends its cycle
(:doc:`adaptation`, Restart). A tap write that completes in the restart cycle
or later lands on the spike. For example, a tap write issued right after the
write that sets ``CTRL.ACQUIRE`` completes one cycle after the restart and is
kept. A hand-over that falls in the restart cycle (an ``ACTION.TAP_LOAD``
write completing in the cycle before) is lost, and mrd_eq uses the centre
spike.

Counters saturate at their maximum. ``ACTION.COUNTER_CLEAR`` clears them. An
event that lands in the same cycle as the clear is counted after it, so the
counter reads one. With ``CTRL.ACQUIRE`` set, SLIPS and PILOT_ERR count only
while ``STATUS.LOCK`` is set, and an event in any other state of the
sequencer is dropped (:doc:`sequencer`). In IDLE they count every event.

EVM_X and EVM_Y read the mean of ``re^2 + im^2`` of the slicer error (the
symbol minus its decided level) over one window of exactly 2^EVM_LEN
symbols, in squared LSBs of the 11-bit slicer input, where a QPSK level is
±143 LSB. Every symbol of a valid word counts, pilots included, and invalid
words are skipped. The reading is the window sum shifted down by EVM_LEN,
saturated at 2^24 - 1. It is published a few cycles after the last word of the
window and holds until the next window closes. A window starts empty after
``i_rst_n``, after each reading and at each sequencer restart, and a change
of EVM_LEN applies to the window that is open. ``ACTION.COUNTER_CLEAR`` does
not touch EVM.

With the constellation at its slicer levels and few decision errors (symbol
error rate below about 1e-3), the error is the noise at the slicer, so

.. math::

   \mathrm{EVM} \approx \frac{E_s}{10^{\mathrm{SNR}/10}}, \qquad
   E_s = 2 \cdot 143^2 = 40{,}898 \text{ (QPSK)}, \quad
   E_s = 64^2 + 192^2 = 40{,}960 \text{ (16QAM)},

where SNR in dB is the ratio of the mean symbol power to the noise power per
complex symbol at the slicer input, and ``E_s`` is the mean power of the
levels. QPSK at 12 dB reads about 2,580, an rms EVM of
``sqrt(2580 / 40898)`` = 25%. At lower SNR the reading falls below the
formula, because a wrong decision takes the nearer level. Residual phase
noise and equalizer misadjustment add to it.

Commit
------

Shadow registers (MODE, SBPS, SPREAD) are committed together. A commit
copies only the registers written since the last commit and marks the word
and slot where the new settings begin. The marker travels with the data, so
every symbol is processed from input to decision under one configuration
(a preset aside, which returns the units to the defaults at once, Resets).
Per-symbol settings (the format for the slicer, demapper and pilot logic)
switch at the marked symbol. Per-block settings switch at the first
processing block that starts at or after it.

With frame lock a commit is made at the next frame boundary at the ADC input.
Without frame lock it is made at once, at slot 0 of the next word. At most one
commit is in flight, across presets too. A commit launched in cycle ``t`` is
in flight from cycle ``t`` to cycle ``t + L`` (``L`` = ``lat_total``,
Latency), ``STATUS.COMMIT_BUSY`` is set in those cycles, COMMIT_DONE (and
FORMAT_CHANGE for a format change) is raised in cycle ``t + L``, and no
other commit is launched before cycle ``t + L + 1``, whatever ``i_preset_n``
does. Only ``i_rst_n``, which removes the marker, ends the flight early, and
a preset cancels its events (Resets). A write while a commit is in flight
updates the shadow and is committed at the first opportunity after the
marker has left the pipeline.

The commit is launched in the cycle in which the word that holds the boundary
enters the ADC lanes. A write whose APB access phase ends in an earlier cycle
joins that commit, and no further lead is needed. A write that ends in the
launch cycle itself waits for the next commit.

Because the marker rides on the word that enters in the launch cycle,
``o_commit``, ``o_commit_slot`` and ``o_cr_cfg`` are decoded in that cycle
from the frame boundary that mrd_pilot gives for the ADC input. They are the
only outputs of mrd_ctl, besides the APB completer and the tap window, with a
combinational path from an input port. These paths start at ``i_frame_lock``,
``i_adc_sof``, ``i_adc_sof_slot``, ``i_adc_sof_announced`` and ``i_announce``.
Registering them would need the boundary one cycle earlier from mrd_pilot.

A format change is the exception. A written ``MODE.FORMAT`` that differs from
the committed format is pending (``STATUS.FORMAT_PENDING``). With frame lock
it commits at the start of the third frame after the frame in which the
announce word was received. With ``CTRL.FORCE_FORMAT`` set, or without frame
lock, it commits like any other register. Other shadow registers, including
``MODE.JOINT_POL``, written while a format change is pending commit at their
own next boundary without it.

Once an announce word has been received with frame lock, no other commit is
launched before the boundary it announces, whether or not a format change is
pending. Registers written in between are committed at that boundary,
together with the format if one is pending by then, so that no commit in
flight can block it. This matters at 128, where a commit launched at the
start of frame ``F + 2`` would still be in flight at ``F + 3``. The
announced boundary is frame timing, not configuration, so it is kept through
``i_preset_n`` and dropped by ``i_rst_n`` and by the loss of frame lock.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Behaviour
   * - APB access to an unmapped address, a write to a read-only register,
       or a write of an illegal field value
     - ``PSLVERR``, no state change, read data zero.
   * - APB access to an ``i_rst_n``-domain register while ``i_rst_n`` is
       asserted
     - ``PSLVERR``, no state change.
   * - Gap in ``i_adc_valid``
     - The gap travels as invalid words at constant latency. Processing blocks
       stay aligned to cycles, a block with a missing word gives no estimate,
       and unwrap predicts its angle and count from the history
       (:doc:`carrier_recovery`, Unwrap). While locked it is a loss of lock.
   * - 16QAM block with no ring pair within RING_L
     - No spread or vote update for that block.
   * - Spread beyond :math:`\pi/4`
     - The arccos folds, so the magnitude saturates without a sign error.
   * - Both equalizer outputs on one polarization
     - The guard rebuilds the Y taps, counts the event and raises POL_GUARD.
   * - Frequency peak under the floor
     - Estimate discarded, FREQ_EST.FLOOR set, NCO unchanged, FEST_FLOOR
       raised.
   * - Quadrant slip
     - Corrected after eight agreeing reference pilots, counted, SLIP_X or
       SLIP_Y raised.
   * - Loss of frame, a gap, more than 16 pilot errors of one output within
       a frame-long window, or a polarization guard event, while locked
     - Sequencer restart, counted, LOSS_OF_LOCK raised (:doc:`sequencer`).
   * - Frequency estimate or frame not found during acquisition
     - Sequencer restart, counted, LOSS_OF_LOCK raised.

The carrier-recovery arithmetic is given in :doc:`carrier_recovery`, and the
slicer and pilot logic in :doc:`pilot`.
