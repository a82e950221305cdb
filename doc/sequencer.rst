Acquisition sequencer
=====================

The sequencer in mrd_ctl brings the receiver from a cold start to
decision-directed tracking and starts it again when lock is lost. It is a
state machine that steps through the loops in the order in which they can
converge: the front end settles, the equalizer runs CMA (and radius-directed
adaptation in 16QAM), the frequency estimator takes one estimate, the spread
average fills, the frame aligner finds the frame and the equalizer then
switches to decision-directed adaptation. From there it watches for loss of
lock and, with ``MODE.JOINT_POL`` set, moves carrier recovery to the
joint-polarization cost once the Y rows have been turned onto X.

Every phase either ends on a condition or runs for a fixed time. Times are
counted in cycles of ``i_clk``, valid or not. Where a time depends on
``PARALLEL`` it is given in frames, and one frame is ``4096 / PARALLEL``
cycles (256, 128, 64 and 32 cycles at 16, 32, 64 and 128).

States
------

``STATUS.SEQ_STATE`` reads the state code. ``STATUS.LOCK`` is set in TRACK,
ROTATE and JOINT and clear in every other state.

.. list-table::
   :header-rows: 1
   :widths: 12 6 82

   * - State
     - Code
     - Purpose
   * - IDLE
     - 0
     - ``CTRL.ACQUIRE`` is clear. The registers drive every unit as they did
       without a sequencer.
   * - RESTART
     - 1
     - One cycle. Pulses the restart to the units.
   * - SETTLE
     - 2
     - Waits for the front-end estimators after ``i_rst_n``.
   * - CMA
     - 3
     - Blind adaptation with the constant-modulus error.
   * - RDE
     - 4
     - Radius-directed adaptation, 16QAM only.
   * - FREQ
     - 5
     - One-shot frequency estimate.
   * - SPREAD
     - 6
     - Lets the spread average fill after the estimate.
   * - FRAME
     - 7
     - Waits for frame lock and requests tap-row corrections.
   * - ROWS
     - 8
     - Waits for a row swap or shift to take effect.
   * - TRACK
     - 9
     - Decision-directed tracking with per-polarization cost.
   * - ROTATE
     - 10
     - Waits for the Y-row rotation before joint cost.
   * - JOINT
     - 11
     - Decision-directed tracking with joint-polarization cost.

Codes 12 to 15 are not used.

What each state drives
----------------------

The equalizer mode goes to mrd_eqad as ``EQ_CTRL.MODE`` would (0 hold, 1 CMA,
2 radius-directed, 3 decision-directed). mrd_ted gets the same mode on
``i_mode`` and its freeze on ``i_freeze``, except in RESTART and SETTLE.
"Blind" below is 2 when the committed format is 16QAM and 1 in QPSK. The
joint gate is described under Joint polarization. Periodic estimates are those
of ``FEST.ENABLE``, which reaches mrd_fest only where the table says so.

The sequencer takes the committed format and AVG_LOG2 from the register that
holds the committed set, so it sees a commit one cycle after ``o_cr_cfg``
shows it. A format commit therefore moves the blind mode on ``o_eq_cfg`` and
``o_ted_mode`` one cycle after the launch cycle, and the SPREAD count uses the
new AVG_LOG2 from the cycle after the launch. Every output of the sequencer is
decoded from registers only, with no path from an input port of mrd_ctl.

.. list-table::
   :header-rows: 1
   :widths: 11 9 14 14 10 42

   * - State
     - mrd_eqad mode
     - mrd_ted mode, freeze
     - Periodic estimates
     - Joint gate
     - Pulses
   * - IDLE
     - 0
     - 0, clear
     - FEST.ENABLE
     - open
     - none
   * - RESTART
     - 0
     - 1, set
     - held off
     - closed
     - ``o_restart``, ``o_cr_restart``
   * - SETTLE
     - 0
     - 1, set
     - held off
     - closed
     - none
   * - CMA
     - 1
     - 1, clear
     - held off
     - closed
     - none
   * - RDE
     - 2
     - 2, clear
     - held off
     - closed
     - none
   * - FREQ
     - blind
     - blind, clear
     - held off
     - closed
     - ``o_fest_req`` in the first cycle and in the cycle after each
       discarded estimate
   * - SPREAD
     - blind
     - blind, clear
     - FEST.ENABLE
     - closed
     - none
   * - FRAME
     - blind
     - blind, clear
     - FEST.ENABLE
     - closed
     - none
   * - ROWS
     - blind
     - blind, clear
     - FEST.ENABLE
     - closed
     - ``o_swap_req`` or ``o_shift_req`` in the first cycle,
       ``o_cr_restart`` in the last
   * - TRACK
     - 3
     - 3, clear
     - FEST.ENABLE
     - closed
     - none
   * - ROTATE
     - 3
     - 3, clear
     - FEST.ENABLE
     - closed
     - ``o_rot_req`` in the first cycle
   * - JOINT
     - 3
     - 3, clear
     - FEST.ENABLE
     - open
     - none

In RESTART and SETTLE the timing loop is frozen. The restart has cleared its
integrator, so the code does not move until CMA (see Restart).

Transitions
-----------

The conditions are checked every cycle and a transition takes effect in the
next cycle. Loss of lock and the ``CTRL.ACQUIRE`` and ``ACTION.RESTART``
rules below take precedence over this table.

.. list-table::
   :header-rows: 1
   :widths: 11 47 24 18

   * - State
     - Exit condition, next state
     - Time-out
     - On time-out
   * - IDLE
     - ``CTRL.ACQUIRE`` set: RESTART.
     - none
     -
   * - RESTART
     - Always: SETTLE.
     - one cycle
     -
   * - SETTLE
     - At least 4,096 cycles have passed since the release of ``i_rst_n``:
       CMA. Later in the life of a reset this is the first cycle.
     - none
     -
   * - CMA
     - 65,536 cycles in the state, or ``EQ_CTRL.FREEZE`` set: RDE when the
       committed format is 16QAM, else FREQ.
     - the exit itself
     -
   * - RDE
     - 16,384 cycles in the state, or ``EQ_CTRL.FREEZE`` set: FREQ.
     - the exit itself
     -
   * - FREQ
     - An accepted estimate (``o_valid`` of mrd_fest), or
       ``NCO_CTRL.MANUAL`` set: SPREAD.
     - 16,384 cycles from the last request, or the third discarded estimate
     - restart, counted
   * - SPREAD
     - ``max(1, 2^AVG_LOG2 * 64 / PARALLEL)`` cycles in the state (2,048,
       1,024, 512 and 256 cycles at the default AVG_LOG2 of 9), with the
       committed AVG_LOG2: FRAME. The count starts again at every accepted
       estimate while ``NCO_CTRL.MANUAL`` is clear. A commit that shortens
       the fill below the cycles already spent ends SPREAD at once.
     - the exit itself
     -
   * - FRAME
     - ``STATUS.FRAME_LOCK``: TRACK. A row request (below): ROWS.
     - 32 frames in the state (8,192, 4,096, 2,048 and 1,024 cycles)
     - restart, counted
   * - ROWS
     - 512 cycles in the state: SPREAD, with an ``o_cr_restart`` pulse in the
       last cycle that is not counted.
     - the exit itself
     -
   * - TRACK
     - ``MODE.JOINT_POL`` set and the first X to Y phase measurement that
       arrives 4,096 or more cycles after entering TRACK: ROTATE.
     - none
     -
   * - ROTATE
     - 512 cycles in the state: JOINT. ``MODE.JOINT_POL`` cleared: TRACK.
     - the exit itself
     -
   * - JOINT
     - Two consecutive counted measurements with a magnitude over 2,048:
       TRACK. ``MODE.JOINT_POL`` cleared: TRACK.
     - none
     -

``MODE.JOINT_POL`` here is the register value that software wrote (the
shadow), not the committed one.

The CMA time (65,536 cycles, 158 us) is set by the worst polarization state.
From the centre spike a Jones angle near 45 degrees starts CMA at its saddle
point. In the equalizer loop testbench (``tb_mrd_eqad_loop``, case
``bringup``, QPSK at 9.8 dB and 16QAM at 16.5 dB with ISI and IQ skew), no
stable CMA step brought a 0.785 rad angle to convergence within 32,768
cycles. With 65,536 cycles at a step of 2^-4, 16QAM converged in all seven seeds
and QPSK in two of three, the third being pulled in by decision-directed
adaptation. RDE starts from converged CMA taps, and 16,384 cycles were enough
in the same runs.

Frequency estimate
------------------

FREQ pulses ``o_fest_req`` in its first cycle. A discarded estimate
(``FEST_FLOOR``) pulses it again in the next cycle, and the third discarded
estimate in one visit of FREQ is an estimator failure. The first accepted
estimate ends the state, even one that was already running when FREQ was
entered. With ``NCO_CTRL.MANUAL`` set the NCO ignores the estimator, so FREQ
makes no request and ends after its first cycle.

Periodic estimates are held off from RESTART to FREQ so that the one-shot
estimate is the first one taken on the adapted equalizer output. An estimate
that was running at the restart is abandoned by mrd_fest.

Tap-row requests
----------------

In FRAME, when both outputs are framed (``STATUS.FRAMED_X`` and
``STATUS.FRAMED_Y``) and frame lock is absent, the sequencer corrects the tap
rows of mrd_eqad. At most one request is made per visit of FRAME, and the
sequencer leaves for ROWS when it makes one.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Pilot report
     - Action
   * - ``STATUS.SWAP``
     - ``o_swap_req``, then ROWS.
   * - ``STATUS.SAME_POL``
     - None. The polarization guard of mrd_eqad or the FRAME time-out
       resolves it.
   * - ``STATUS.XY_OFFSET`` = ``d`` with 1 <= ``|d|`` <= 5
     - ``o_shift_req`` with ``o_xy_offset`` = ``d``, then ROWS.
   * - ``|d|`` > 5
     - Restart, counted.
   * - Otherwise (for example different frame phases)
     - None, FRAME waits.

The request is made in the first cycle of ROWS, with the offset sampled
from ``STATUS.XY_OFFSET`` in the cycle before. Swap takes precedence over a
shift. mrd_eqad serves the request between two
updates, which takes at most about 130 cycles, and the new taps reach carrier
recovery a few cycles later, so 512 cycles in ROWS are enough at every
``PARALLEL``. The restart pulse at the end of ROWS clears the pilot state,
which still records the old polarization of each output, and the carrier
state, which followed the old signal. The sequencer then lets the spread
average fill again. At most three row requests are made between two RESTART
states, and a fourth one needed is a restart, counted.

Joint polarization
------------------

Carrier recovery uses the joint cost only when both ``MODE.JOINT_POL`` is set
and the sequencer's joint gate is open. The gate is open in IDLE and JOINT
and closed everywhere else, so with ``CTRL.ACQUIRE`` clear the committed
JOINT_POL is exactly what software wrote.

The gate reaches carrier recovery through the committed settings. The
committed JOINT_POL is ``MODE.JOINT_POL AND gate``, and a change of this value
launches a commit exactly like a write of MODE: at the next frame boundary
with frame lock, at slot 0 of the next word without it, after any commit in
flight, and held for an announced format boundary like any other commit. The
change therefore travels with its commit marker, the per-word configuration
tag stays exact and the reference model follows it as an ordinary commit.
Such a commit sets ``STATUS.COMMIT_BUSY`` and raises COMMIT_DONE like any
other. ``MODE`` reads back what software wrote.

The X to Y phase comes from mrd_eqad_phase on ``i_xy_phase`` with the strobe
``i_xy_phase_valid``. It is the phase by which Y leads X, signed 16 bits in
angle units of 2*pi/2^16, and meaningful modulo a quarter turn. mrd_eqad_phase
adds the mean difference of the two SBPS angles to the difference of the two
mean slicer phase errors (:doc:`adaptation`), so the reading shows the whole
offset in both cost modes. With per-polarization cost the offset is in the
SBPS angles, and it is the amount by which the Y rows must be turned. With
joint cost both polarizations take one SBPS angle, and the offset is left in
the slicer phase errors after compensation.

The joint sequence runs as follows.

1. In TRACK the gate is closed. The first measurement that arrives 4,096 or
   more cycles after entering TRACK is taken, and the sequencer pulses
   ``o_rot_req`` in the first cycle of ROTATE with ``o_rot_angle =
   i_xy_phase``. mrd_eqad multiplies the Y rows by ``e^{-j o_rot_angle}``
   (:doc:`adaptation`), so the rotation turns Y onto X.
2. ROTATE waits 512 cycles for the rotation to be handed over, then opens the
   gate and enters JOINT. The commit follows as above.
3. In JOINT, measurements in the first 4,096 cycles are ignored, which covers
   the wait for the frame boundary, the commit marker and the measurement
   window. Every later measurement is counted. A magnitude over 2,048 (1/32
   turn, 0.196 rad) twice in a row closes the gate and returns to TRACK, where
   the offset is measured again and the Y rows are turned again.

Note that in JOINT the decision-directed taps also turn each output toward
the common angle, because mrd_eqad turns its error back by the carrier angle.
A slow drift of the X to Y phase is therefore taken up by the taps, with the
time constant of decision-directed adaptation at the reset MU_SHIFT (about
12,000 cycles at 16 and 1,600 cycles at 128), and the fallback follows only
an offset that stays over 2,048 for two readings in a row. In a top-level
``seq_joint`` run at 128 with the reset MU_SHIFT, a 0.4 rad move of the Y
phase over 2,048 cycles gave the readings 1,375, 2,188, 1,345 and 722, so
the sequencer stayed in JOINT with error-free data, while at 16 the same move
brings the fallback. ``top_seq_joint`` therefore raises MU_SHIFT by
log2(PARALLEL / 16) once JOINT is reached, so that the taps take as many
cycles as at 16, and ``top_seq_joint_p128`` then falls back.

With ``MODE.JOINT_POL`` clear the sequencer stays in TRACK and makes no
rotation request. Clearing it in ROTATE or JOINT returns to TRACK.

Loss of lock
------------

In TRACK, ROTATE and JOINT each of the following is a loss of lock. Before
TRACK only the failures in the second table restart the sequence.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Threshold
   * - Loss of frame
     - ``STATUS.FRAME_LOCK`` is clear, or mrd_pilot reports a loss of frame,
       in any cycle. mrd_pilot loses the frame after six consecutive missed
       start words on either output.
   * - Gap
     - ``i_adc_valid`` is low in any cycle.
   * - Pilot errors
     - More than 16 pilot errors on one output within one window. Windows
       are one frame long (4,096 / ``PARALLEL`` cycles), follow each other
       from the cycle in which LOCK was set and keep running through ROTATE
       and JOINT. Errors counted in ``PILOT_ERR`` are the ones counted here.
   * - Polarization guard
     - Any POL_GUARD event, because a rebuild of the Y rows loses the Y
       carrier phase and framing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Failure
     - Threshold
   * - Estimator
     - In FREQ, no accepted estimate within 16,384 cycles of the last request,
       or a third discarded estimate.
   * - Frame
     - In FRAME, no frame lock within 32 frames, a pilot offset
       ``|XY_OFFSET|`` over 5, or a fourth row request.

Every such restart goes to RESTART in the next cycle. It adds one to
``LOL_COUNT`` and raises LOSS_OF_LOCK in the RESTART cycle, once even when
several causes meet, and also when an ``ACTION.RESTART`` write comes in the
same cycle. A loss of frame with ``CTRL.ACQUIRE`` clear is not counted,
because there is no lock to lose.

Restart
-------

mrd_ctl has two restart outputs. ``o_restart`` is the restart of acquisition.
It is high for exactly the one cycle of the RESTART state, so it follows a
loss of lock, an acquisition failure, ``ACTION.RESTART`` with
``CTRL.ACQUIRE`` set and ``CTRL.ACQUIRE`` being set again, and it clears
every loop. ``o_cr_restart`` clears only carrier recovery and the pilot
logic. It is high with ``o_restart``, in the last cycle of ROWS, and in the
cycle after an ``ACTION.RESTART`` write whatever the state. With
``CTRL.ACQUIRE`` clear an ``ACTION.RESTART`` write therefore clears carrier
recovery and the pilot logic only, and the loops stay under the registers.

Both are one-cycle synchronous pulses. A unit acts on the pulse in the cycle
in which it is high, and its state reads cleared from the next cycle on. The
table lists what each unit clears. Anything not listed is kept.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Unit
     - Input from
     - Cleared
   * - mrd_pilot
     - ``o_cr_restart``
     - Every pilot state: both outputs to SEARCH with no correction, slot
       counts, frame lock, pilot runs and start-word history.
   * - mrd_spread
     - ``o_cr_restart``
     - The running sum, the sample window and the direction vote.
   * - mrd_unwrap
     - ``o_cr_restart``
     - The quadrant count, the history angle and the previous spread.
   * - mrd_eqad_phase
     - ``o_cr_restart``
     - The X to Y phase window.
   * - mrd_eqad
     - ``o_restart``
     - With ``EQ_CTRL.MODE`` = 0 the working taps and the taps in use go
       back to the centre spike that ``i_rst_n`` sets (xx and yy at position
       5 equal 1.0, all others zero). The tap window reads the spike from the
       next cycle and mrd_eq uses it from the next update of its taps. A step
       in progress writes nothing, and any row or rotation request not yet
       served is dropped. A tap-window write in the restart cycle still
       lands.
       With ``EQ_CTRL.MODE`` 1 to 3 software owns the equalizer, and the taps
       and the adaptation state are kept.
   * - mrd_ted
     - ``o_restart``
     - The integrator goes to zero, unless ``TED_CTRL.MANUAL`` is set, in
       which case it is kept with the rest of the loop. The phase-interpolator
       code keeps its value, because a step in the sampling phase would
       disturb the ADC words that are already on their way.
   * - mrd_nco
     - ``o_restart``
     - With ``NCO_CTRL.MANUAL`` clear the frequency goes to zero. The change
       takes effect like any new frequency, at the next block boundary of the
       look-ahead word, and its block is flagged. An estimate accepted in the
       restart cycle is dropped. With ``NCO_CTRL.MANUAL`` set the NCO keeps
       NCO_FREQ. The phase accumulator is not cleared, because carrier
       recovery absorbs a constant phase.
   * - mrd_fest
     - ``o_restart``
     - An estimate in progress is abandoned and gives neither ``o_valid``
       nor a floor event. A pending request is dropped and the interval
       timer starts again from zero.
   * - mrd_ctl monitors
     - ``o_restart``
     - The EVM windows of both outputs start again from an empty sum. EVM_X
       and EVM_Y keep their last reading until the first window after the
       restart closes.
   * - mrd_fe
     - none
     - Nothing. The DC, skew and gain estimates describe the ADC and its
       lanes, which a restart does not change.

The counters SLIPS, PILOT_ERR and LOL_COUNT are not cleared by a restart.
They are cleared by ``ACTION.COUNTER_CLEAR`` and ``i_rst_n`` only.

SLIPS and PILOT_ERR count only in IDLE, TRACK, ROTATE and JOINT. While the
sequencer acquires, the equalizer and the NCO are still moving and the pilot
logic corrects the quadrant of a carrier that has not settled, so those
corrections say nothing about the link. Software that polls STATUS.LOCK and
then reads SLIPS (the bring-up sequence) therefore sees only slips made in
lock. The pilot-error windows of the loss-of-lock check see every error.

We clear the loops rather than keep what they learned, because a loss of
lock is just as likely to come from a loop that has run away (taps on a
false solution, an integrator at the rail, a wrong estimate in the NCO) as
from the channel. Starting from the state of ``i_rst_n`` makes every
acquisition the same as the first one, so its time and result do not depend
on history. Software that loads its own taps and wants them kept across
restarts sets ``EQ_CTRL.MODE``. Note that the restart at the end of ROWS
must not clear the taps, because it follows the row swap or shift that the
sequencer has just asked for.

The timing loop is frozen in RESTART and SETTLE (mode 1 with the freeze set,
because mrd_ted holds in mode 0 whatever its freeze). With the integrator
cleared the code stands still in these states and starts to move in CMA.

CTRL.ACQUIRE and ACTION.RESTART
-------------------------------

Clearing ``CTRL.ACQUIRE`` moves the sequencer to IDLE from any state, in the
cycle after the one in which CTRL first reads the new value. Every register
write acts on the sequencer in this way, one cycle after the register
changes. This makes no restart pulse and counts nothing. The equalizer and
the timing loop go back to ``EQ_CTRL.MODE`` (hold at 0) with their taps and
code as they are, the gate opens and periodic estimates follow
``FEST.ENABLE``. Carrier recovery and the frame aligner go on undisturbed, so
frame lock is kept. A request already made (an estimate, a row swap or shift,
a rotation) is still served by its unit. Setting ``CTRL.ACQUIRE`` again
starts from RESTART.

``ACTION.RESTART`` pulses ``o_cr_restart`` in the cycle after the write. With
``CTRL.ACQUIRE`` set the sequencer is in RESTART in that same cycle, so the
write also makes the ``o_restart`` pulse, and the sequence starts from the
beginning with every loop cleared. This restart is not counted.

Overrides
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Effect on what the sequencer drives
   * - ``EQ_CTRL.MODE`` 1 to 3
     - Replaces the sequencer's mode on both mrd_eqad and mrd_ted in every
       state. The states and their times do not change.
   * - ``EQ_CTRL.FREEZE``
     - mrd_eqad takes no step in any state. CMA and RDE end after their first
       cycle, because frozen taps have nothing to converge.
   * - ``TED_CTRL.MANUAL``
     - mrd_ted drives ``o_pi_code`` from PI_CODE whatever mode and freeze the
       sequencer drives. The sequencer does not see it.
   * - ``NCO_CTRL.MANUAL``
     - The NCO keeps NCO_FREQ. FREQ makes no request and ends after its
       first cycle, and accepted estimates do not restart the SPREAD count.
       A write of NCO_CTRL or NCO_FREQ flags a block, and so clears the
       spread average, only when it changes the frequency in force. A write
       back to the frequency of the block before withdraws a change of
       writes that has not reached its block. With MANUAL clear every
       accepted estimate and every restart flags one.

Resets
------

``i_rst_n`` puts the sequencer in IDLE with every count cleared, and clears
``LOL_COUNT``. ``CTRL.ACQUIRE`` belongs to the configuration and survives it,
so when it is set the sequencer leaves IDLE at the release (the first rising
edge of ``i_clk`` at which ``i_rst_n`` is high) and SEQ_STATE reads RESTART in
the first cycle after it. SETTLE then waits out the 4,096 cycles from the
release, so CMA starts 4,096 cycles after that first cycle.

``i_preset_n`` clears ``CTRL.ACQUIRE`` from its first cycle, so the sequencer
is in IDLE from the next cycle on, as when ACQUIRE is cleared by a write. The
committed JOINT_POL returns to its default with the rest of the configuration.

Ports
-----

These are the ports of mrd_ctl that serve the sequencer.
``o_eq_cfg`` carries the resolved equalizer mode, and ``o_fest_cfg`` carries
FEST.ENABLE gated as above.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Width
     - Meaning
   * - ``i_adc_valid``
     - 1
     - The ADC valid, for the gap cause.
   * - ``i_fest_valid``
     - 1
     - Accepted estimate strobe of mrd_fest.
   * - ``i_xy_phase``, ``i_xy_phase_valid``
     - 16, 1
     - X to Y phase from mrd_eqad_phase, angle units of 2*pi/2^16, signed.
   * - ``o_ted_mode``, ``o_ted_freeze``
     - 2, 1
     - Mode and freeze of mrd_ted.
   * - ``o_fest_req``
     - 1
     - One-shot request of mrd_fest.
   * - ``o_swap_req``, ``o_shift_req``, ``o_xy_offset``
     - 1, 1, 8
     - Row requests of mrd_eqad, the offset held from the shift request on.
   * - ``o_rot_req``, ``o_rot_angle``
     - 1, 16
     - Y-row rotation request of mrd_eqad, the angle held from the request
       on.
   * - ``o_restart``
     - 1
     - Restart of acquisition, to mrd_eqad, mrd_ted, mrd_nco and mrd_fest
       (see Restart).
   * - ``o_cr_restart``
     - 1
     - Restart of mrd_spread, mrd_unwrap, mrd_pilot and the X to Y phase
       window.

``o_xy_offset`` and ``o_rot_angle`` take a new value only together with their
request and hold it until the next request, through both resets. Their
registers have no reset, so before the first request their value is not
defined.

Verification
------------

``dv/ctl/tb_mrd_ctl.sv`` runs mrd_ctl against a cycle model of the register
file and of the sequencer, written from the tables above, and compares every
sequencer output and register read in every cycle. Directed cases measure
each state time and time-out in cycles, raise each loss-of-lock cause and each
acquisition failure, clear and set ``CTRL.ACQUIRE`` in mid-sequence, assert
each reset in mid-sequence, walk the joint sequence with its fallback and
saturate ``LOL_COUNT``. Two cases give raw slot differences across the block
end (-56 must read 8 and restart, -62 must shift by 2), and one cuts AVG_LOG2
from 9 to 4 in mid-SPREAD, which must end SPREAD. The offset and angle are
compared in every cycle from their first request on, and one case lets
``i_preset_n`` clear ACQUIRE in the cycle of a due shift, which must leave the
offset of the last request. A random phase then drives every input. The model
gives ``o_restart`` and ``o_cr_restart`` separately and empties its EVM window
at each restart. The NCO testbench compares the frequency after a restart
with its own model, and the restart of mrd_eqad and mrd_ted is tested in their
own testbenches.
