Mardin-CR microarchitecture
===========================

Mardin-CR is one fixed-latency pipeline with slow loops beside it. A word
enters from the ADC lanes, passes the front end, the equalizer, the NCO and
carrier recovery, and leaves as decisions ``L`` cycles later. Nothing in the
pipeline stalls. The loops (front-end calibration, equalizer adaptation,
timing and frequency estimation) watch the pipeline and change its
coefficients only at word boundaries.

.. code-block:: text

   ADC x4 -> mrd_fe -> mrd_eq -> mrd_nco -+-> mrd_sbps ---+-> mrd_unwrap -> mrd_pilot -> decisions
                ^         ^        ^      +-> mrd_spread -+   (delay line)      |
                |         |        |                                            |
              (cal)   mrd_eqad  mrd_fest <- equalizer output      decisions, errors
                          ^                                                     |
                          +------------------ mrd_ted <-------------------------+--> o_pi_code
   APB4 <-> mrd_ctl (registers, commit, sequencer, monitors, interrupt) <-> every unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Unit
     - Job
     - Latency (cycles)
     - Constant
   * - mrd_fe
     - DC removal per lane, IQ-skew fractional-delay FIR, Gram-Schmidt
       orthogonalization and gain balance, with decimated estimators
     - 6
     - ``LAT_FE``
   * - mrd_eq
     - 2x2 butterfly of 11 baud-spaced complex taps, saturating 10-bit out,
       one word of look-ahead
     - 8
     - ``LAT_EQ``
   * - mrd_eqad
     - tap bank at adaptation precision, APB tap window, atomic hand-over,
       adaptation
     - beside
     -
   * - mrd_fest
     - fourth-power FFT frequency estimator, interval timer, floor
     - beside
     -
   * - mrd_nco
     - phase accumulator, per-symbol phase ramp, derotation
     - 4
     - ``LAT_NCO``
   * - mrd_sbps
     - SBPS engines, seven stage slots of four cycles
     - 30
     - ``LAT_SBPS``
   * - mrd_spread
     - spread and direction per block, running sum, vote, in parallel with
       SBPS
     - 30
     - ``LAT_SBPS``
   * - mrd_unwrap
     - delay line, lead/lag quadrant unwrap, section angles, rotation
     - 6 after the estimates
     - ``LAT_UNWRAP``
   * - mrd_pilot
     - slicer, frame alignment, quadrant and slip correction, pilot removal,
       Gray demapping
     - 4
     - ``LAT_PILOT``
   * - mrd_ted
     - decision-free and Mueller-Muller timing detectors, loop filter,
       phase-interpolator code
     - beside
     -
   * - mrd_ctl
     - APB completer, registers, commit, sequencer, monitors, interrupt
     - beside
     -

The total is 58 cycles at 64 and 128. Below 64 symbols per clock a block spans
``64/PARALLEL`` words and its first word waits for the last before SBPS can
start, which adds one cycle at 32 and three at 16. Disabled features (fewer
SBPS stages, a smaller window, one section) keep their pipeline slots, so
``L`` never depends on a register.

What travels with a word
------------------------

Every word carries a small sideband (``mrd_side_t``) down the pipeline with
its data. Each unit delays it by exactly its own latency.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``valid``
     - The word came from a valid ADC word.
   * - ``first``
     - The word holds the first symbol of a processing block. Always set at
       64 and 128. It is set at the carrier-recovery input from a word count
       that starts at the release of ``i_rst_n``, so the pipeline bubbles
       after a reset fall on the same block grid. The count stays at zero
       while ``i_rst_n`` is asserted, so ``first`` is set in reset cycles.
   * - ``freq_new[b]``
     - Set by mrd_nco on the block where a new frequency starts, so
       mrd_spread clears its average there. Every accepted estimate and
       every restart with ``NCO_CTRL.MANUAL`` clear flags one. With MANUAL
       set, a write of NCO_CTRL or NCO_FREQ flags one only when it changes
       the frequency in force. That is the frequency last given to the NCO
       by a write, an estimate or a restart, even one that has not taken
       effect yet. For example, writing NCO_FREQ with its own value flags
       nothing, and neither does clearing MANUAL and setting it again with
       no estimate or restart in between.
   * - ``freq_step``, ``freq_far``
     - With ``freq_new``, the change of the NCO's rotation per block that
       the new frequency makes, and whether that change is an eighth of a
       turn or more, in which case the unwrapper starts its advance batches
       again (``carrier_recovery.rst``, Advance). At 128 they belong to
       block 1. Zero without a flag.
   * - ``commit``, ``commit_slot``
     - New committed settings begin at this slot of this word.

Only one commit is in flight at a time, so the committed settings themselves
do not travel with every word. mrd_ctl holds the committed set stable on one
bus while its marker is in the pipeline, unless a preset returns it to the
defaults (``interface.rst``, Resets). ``mrd_cr_cfg`` turns the marker into
per-block settings at the carrier-recovery input, and those settings travel
with each block through SBPS, spread and unwrap. mrd_pilot switches its
format at the marked slot.

Processing blocks are aligned to cycles. Symbol 0 of a unit is the first
symbol of the word that reaches it at the first rising edge of ``i_clk`` at
which ``i_rst_n`` is high. Symbols are counted from there one word per cycle,
valid or not, so block ``n >> 6`` never moves. A gap in the input therefore
only clears ``valid`` on the affected words, and a block with a missing word
gives no estimate.

Carrier recovery
----------------

There are ``2 * max(1, PARALLEL/64)`` SBPS engines, one per polarization and
block position. Each takes a block per cycle when fully loaded. Below 64 an
engine gathers its window over several words and then runs the same pipeline.
mrd_spread computes the fourth powers of the edge and middle candidates in
parallel with SBPS, and presents its spread in the same cycle as the SBPS
angle. The two running sums (the cosine and sine parts of the fourth-power
product) share a delay line of samples and take one multi-operand add each
per cycle, so two blocks per cycle close timing at 128 (an exponential
average would need two chained carry-propagate adds).

mrd_unwrap holds every symbol of both polarizations until its block's
estimates arrive, 30 cycles after the block's last word. At 128 that is a
delay line of 128 x 2 x 20 bits per word, behind the RAM wrapper. The
history of the quadrant chain carries from block to block, so at 128 the
two blocks of one polarization in a word are chained within one cycle. Each
block adds its precomputed terms to the history, compares the top bits with
the step threshold and selects the new history, one adder deep per block,
and the count is a two-bit add in a later stage.

The exact arithmetic is in :doc:`carrier_recovery`.

Loops
-----

DC removal subtracts a slowly updated mean per lane, taken from the sum of
every valid word. The skew FIR delays the Q lane of each polarization by a
programmed fraction of a symbol. Gram-Schmidt orthogonalization and gain
balance form Q' = g(Q - rho I) and drive E[IQ'] to zero and E[I^2] to
E[Q'^2] with LMS updates on eight positions of every valid word and
power-of-two steps, so no divider is needed. Sign-error updates were tried
first and stall on noise-free 16QAM, so the loops use the products.

mrd_eqad holds the 44 complex taps at 20-bit precision and hands mrd_eq a
rounded copy that changes only at a word boundary. It runs CMA, then
radius-directed adaptation (16QAM only), then decision-directed LMS with
block-decimated delayed gradients, power-of-two steps and leakage. The
polarization guard rebuilds the Y taps as the orthogonal of the X taps,
reversed about the X main tap, when both outputs converge on one polarization.
Tap rows are swapped, shifted or rotated on request from the sequencer,
which takes the swap and the offset from the frame aligner.

The timing loop runs from the start of CMA. Until decisions are valid it uses
a baud-rate detector that needs no decisions, and it hands over to
Mueller-Muller once the equalizer is decision-directed. A transmitter clock
10 ppm away moves the sampling point by about 7 symbols during the 5,771 cycles
of one 1,024-point frequency estimate at 128, far past the five taps either
side of the main tap, so holding the code until frame lock would lose the
signal. The main-tap asymmetry from mrd_eqad is added to the detector output
so that the taps cannot drift toward the end of the span.

While the sequencer runs, joint-polarization cost is enabled only in
decision-directed tracking, after mrd_eqad has rotated the Y rows by the
measured X to Y phase offset. In joint mode both engines take the same angle,
so the difference of the SBPS angles is always zero and cannot show a new
offset. mrd_eqad_phase, beside mrd_eqad, therefore adds the difference of each
polarization's mean slicer phase error after compensation to the difference
of the SBPS angles, and the sequencer falls back to per-polarization cost when
that sum grows past a threshold.

The acquisition sequencer that runs these loops is described in :doc:`sequencer`.

mrd_fest captures N consecutive equalizer outputs per polarization, raises
them to the fourth power, runs one radix-2 butterfly per cycle per
polarization from banked single-port RAMs, sums the two power spectra and
tracks the peak while the last stage streams out. Three-point interpolation
with a small sequential divider refines the peak. The exact arithmetic is in
:doc:`frequency`. The NCO applies a new
frequency at the first block that starts after the word on its input four
cycles later, which at 128 is always the second block of that word.

RAMs
----

Every RAM is instantiated through ``mrd_ram_1p`` or ``mrd_ram_1r1w``. In
simulation both are behavioural arrays with a one-cycle read. For synthesis an
array over 4,096 bits is tiled with ASAP7 fakeram (one port) or fakeregfile
(one read, one write) macros. The RAMs are the carrier-recovery delay line,
the spread sample delay line and the FFT working memory and capture buffer.

Timing
------

The clock period is 2.409 ns. At the ASAP7 slow corner a 32-bit add takes
about 1.1 ns and a 16x16 multiply about 1.5 ns, so a stage holds one narrow
multiply or two short adds. Multiplies by constants (the SBPS test rotations,
the spread ring constants) are shift-and-add.

Synthesis and layout
--------------------

Each unit is constrained on its own (``syn/constraint.sdc``). Every input
and output takes half of the period as its maximum delay, so the two halves
of a path that leaves one unit and enters the next add up to the period, and
a path from an input port straight to an output port of a unit gets no time
at all. For hold, an output must not change before the clock edge and an
input is taken to change from the edge on, so both minimum delays are zero.

Some boundaries carry a path that does not fit in half of the period on
each side. The launch decode of mrd_ctl is combinational from its frame
inputs to ``o_commit``, ``o_commit_slot`` and ``o_cr_cfg`` (see Commit in
:doc:`interface`), mrd_cr_cfg at the top level selects the settings of each
block by the marker that mrd_nco delivers, the frequency setting of
mrd_nco feeds its ramp product, the derotated symbols of mrd_nco feed the
gather stage of mrd_sbps, and a partial write to the tap window merges
the tap read data of mrd_eqad into ``o_tap_wdata`` of mrd_ctl in the cycle
in which the data arrives. The other end of each such boundary is held
to a register instead. A port listed as registered in
``syn/constraint.sdc`` must reach, or come from, a register within 20% of
the period, and its partner on the other side gets the other 80%. For
example, ``o_adc_sof`` of mrd_pilot must leave its register within 482 ps,
so ``i_adc_sof`` of mrd_ctl arrives at 482 ps, and ``o_commit`` must be in
place 482 ps before the edge, because mrd_fe takes it straight into its
first sideband register. In the same way ``o_nco_cfg`` comes from a
configuration register of mrd_ctl, ``o_x`` and ``o_y`` of mrd_nco from
its clamp registers, and ``o_tap_rdata`` of mrd_eqad from the read register
of the tap window. Each pair still adds up to the period
and each end is checked in the timing of its own unit, so a path that
crosses two units meets the clock when both units meet their constraints.

The APB port of mrd_ctl is a port of the top level. The completer answers
in the access cycle, combinationally from the bus, so the SoC has to drive
the bus from registers and capture ``PREADY``, ``PRDATA`` and ``PSLVERR`` in
registers (Ports in :doc:`interface`). The SDC treats the SoC's registers as
the other end of a registered boundary: every APB input arrives at 20% of
the period, and every APB output must be in place 20% of the period before
the edge. The rest of the tap window between mrd_ctl and mrd_eqad keeps
the half-period budgets, because mrd_eqad needs more than 20% of the period
to decode a write from ``i_tap_req`` into its tap registers.

mrd_pilot takes the format of a marker from a register of ``i_format``
loaded in the cycle before, and mrd_cr_cfg takes the settings of a marker
from a register of ``i_cfg`` in the same way. No commit is launched while a
marker is in flight, so these registers hold the marker's settings, and the
launch decode of mrd_ctl ends in registers of mrd_pilot and mrd_cr_cfg
instead of running into the slicers and the carrier-recovery units. At the
top level the marker reaches both units many cycles after its launch (see
Resets in :doc:`interface`), so the registers change nothing at the ports
of mrd_top. A testbench of either unit must change ``i_format`` or
``i_cfg`` at least one cycle before the marker, as mrd_ctl does, and an
assertion of mrd_cr_cfg checks that ``i_cfg`` in the marker cycle equals
its register.

mrd_eqad_phase and mrd_cr_cfg sit between units at the top level and are
synthesized and timed as units of their own. The block grid flag of the top
level (a two-bit register and its compare) is timed by no run.

The port delays refer to a virtual clock (``io_clock``). In a layout,
``syn/cts_io_latency.tcl`` runs right after clock tree synthesis and gives
that clock a latency range taken from the unit's own tree, because the
neighbouring units' registers hang on the same tree. Against the ideal edge
every input register of mrd_ted missed hold by the insertion delay. The
flow's timing repair after CTS then runs in that step, and it may add buffers
up to 30% of the instances instead of the flow's 20%, because a slice with
registered inputs pads every input register for hold. mrd_pilot_slice is
mostly registers at its ports, and its limit is 70%. Its wrapper loads the
word registers as two chains from one symbol port per polarization, because
a port per register bit took six hold buffers a bit and congested global
routing at 30% and 40% core utilization.

The tree is much faster at the fast corner, and faster again once it is
routed. In mrd_fest_slice the clock reaches the register clock pins at
these times:

.. list-table::
   :header-rows: 1

   * - Corner
     - After CTS, estimated parasitics (ps)
     - Routed, extracted parasitics (ps)
   * - WC
     - 232.6 to 305.8
     - 167.6 to 210.8
   * - BC
     - 155.1 to 218.0
     - 98.7 to 131.0

An SDC gives a clock one latency for every corner, and the flow repairs
setup and hold at both corners against it. The script therefore sets the
range from the earliest arrival of either corner to the latest (155.1 to
305.8 ps), and the flow keeps it to its final report. Against the routed
tree that range is far too late at the fast corner, so the flow's report
shows a hold miss of 16.3 ps on output ports at BC that the real tree does
not have. Its earliest edge is late as well, which makes the input hold
check at BC optimistic by 56 ps. The sign-off therefore times each corner
with the range of its own routed tree (see below).

``make synth`` runs Yosys on each unit at ``PARALLEL`` = 128 with the
hierarchy kept and each unique module mapped once (``syn/dedup.py`` merges
identical copies), then times the netlist with OpenSTA at the slow corner
before placement. mrd_fe, mrd_eq and mrd_sbps are synthesized as their
glue with the repeated modules left out, plus one run of each left-out module
(``SYN_SLICES_<unit>`` in the Makefile). mrd_fe leaves out its skew and IQ
corrections (``mrd_fe_skew`` and ``mrd_fe_iq`` at the unit's ``PARALLEL``,
each instantiated once per polarization), because the timing of the whole
unit at 128 needed 6.9 GB. mrd_eq leaves out its output slots
(``mrd_eq_mac`` at ``PARALLEL`` = 1), and mrd_sbps its two chains
(``mrd_sbps_chain``, the X and Y engines of one block position), whose run in
turn leaves out the stage rotations, run once per STAGE. ``syn/dedup.py``
lists each left-out instance with its parameters, and the summary counts each
slice as often as the design instantiates it. A path that crosses a cut is
timed only against the port budgets on each side. A slice input that the
unit drives straight from a register of its own is no unit boundary, so
``syn/constraint.sdc`` lists it as coming from a register, and the slice
gets the 80% of the period that it has in the unit. These are the sample
windows and taps of ``mrd_eq_mac``, the samples of ``mrd_fe_skew`` and
``mrd_fe_iq`` and the valid flag of the latter, the block flags, settings
and gathered windows of ``mrd_sbps_chain``, and the window of each stage
rotation, which comes from a register of the chain. The glue run leaves its
nets at a left-out slice untimed, so the wiring from such a register to the
slice, and its buffering, is checked by no run before placement. The tap
registers of mrd_eq, for example, fan out to every slot of the word, which
a one-slot run does not show. The worst path of a unit is
taken over both path groups, because a path from an input port to an output
port is timed on ``io_clock`` and can be worse than every path of
``core_clock`` (the worst path of mrd_ctl runs from ``i_announce`` to
``o_cr_cfg``).
``syn/sta.tcl`` sorts its paths by slack for the same reason. A module that
``syn/sta.tcl`` times alone, without a clock, gets half of the period on
each input and output.

The synchronous resets ``i_rst_n`` and ``i_preset_n`` fan out to every
control and configuration register and are not buffered before placement,
so ``syn/sta.tcl`` sets a false path from them to the register inputs. A
reset that reaches an output port is timed in ``make synth``, and in
mrd_ctl only ``o_pready``, ``o_pslverr`` and ``o_prdata`` have such a path,
to the SoC's registers. Only the layouts at ``PARALLEL`` = 16 time the reset
paths into registers, with the buffer tree that placement builds. At 128
those paths are untimed.

``make synth-summary`` fails on negative setup slack of any run, which
includes the ports of a slice. Hold is not checked before placement.

``make pnr UNIT=<unit> PARALLEL=16`` runs the whole OpenROAD flow on one unit
from ``syn/config.mk``. The flow repairs hold at both corners with a margin
of 20 ps, because it works on estimated parasitics and routing moves the
slack by a few ps (mrd_ctl missed by 0.25 ps at the fast corner without the
margin). mrd_fest_slice takes 40 ps, because it missed by 2.5 ps with 20. ``make pnr-summary`` times each routed design again with its
extracted parasitics (``syn/pnr_sta.tcl``). It first times both corners with
the latency of the flow's SDC, which must give the worst setup and hold of
the flow's final report within 0.5 ps. That report (``6_finish.rpt``) lists
the worst path of each path group over both corners, and the summary takes
the worst of them. Then each corner is timed on its own. The script measures
the clock arrival range at the register clock pins at that corner, sets it
as the latency of ``io_clock`` and reports setup and hold at that corner.
These are the figures of the table. The summary fails when a report, a
section or a figure is missing, when the flow's figures are not
reproduced, and on negative setup or hold slack at either corner, a DRC
count of the router above zero or an unrouted net. A unit of up to about 40,000 cells is laid out whole, and a
larger one as a slice (see Layout slices).

``make netlist-x UNIT=<unit>`` and ``make netlist-test UNIT=<unit>`` take the
netlist of ``make synth UNIT=<unit> PARALLEL=16``. The first runs it in
Icarus from X through reset with idle inputs, and every control output listed
in ``dv/netlist/control_outputs.txt`` must be known in the last reset cycle
and for 100 cycles after it. The second runs the unit's own testbench in
Verilator with the netlist and the ASAP7 cell models in place of the RTL.
Its copy of the cell models replaces the flop primitive with a flop written
with a non-blocking assignment, because Verilator runs the primitive as
blocking code and flops that feed each other then race. ``NET_MODE=compare``
runs the netlist beside the RTL, with the RTL driving the testbench, and fails
on the first control output that differs. An output listed in
``dv/netlist/held_outputs.txt`` has no reset and is compared from the first
cycle of its strobe in the RTL on. ``make netlist-read UNIT=<unit>`` needs no
synthesis. It runs the unit's testbench on the RTL as slang reads it for
synthesis (after Yosys ``proc``, flattened and not mapped), so a construct
that slang reads differently from Verilator fails there too.

Units synthesized as slices are put together from their slice netlists:
mrd_eq from its glue and one mrd_eq_mac netlist per slot, mrd_sbps from its
glue, its chain and one rotation per STAGE. The netlists of mrd_fe, mrd_eq
and mrd_sbps are built as Verilator hierarchical blocks, one per module, and
for mrd_eq and mrd_sbps every cell is written as the function of its ASAP7
model, because their cell instances do not fit in 4 GB. Even so, the
netlist of mrd_sbps does not fit one Verilator build, so its test runs in two
parts. The first takes every cell but the rotations
(``NET_RTL=mrd_sbps_rotate``), and the second only the rotations
(``NET_ONLY=mrd_sbps_rotate``). In ``make netlist-x`` the mrd_eq_mac slots
and the SBPS rotations and cost slots are replaced by outputs driven X,
because Icarus cannot hold them. They carry only data, so an X there can make
the check fail but never pass wrongly.

Layout slices
-------------

Every unit is laid out at ``PARALLEL`` = 16 on its own and flat, with the
constraints of ``syn/constraint.sdc``. mrd_ctl and mrd_ted go whole. The
other units are far past the 40,000 cells that the flow handles in the
memory we have (detailed routing of mrd_ted, 52,033 cells after placement,
peaked at 16.2 GB), so each is laid out as a slice of up to about 40,000
cells that
keeps the unit's slowest paths. We chose each slice by the module that holds
the worst endpoints when the synthesized unit at 16 is timed before
placement at the slow corner with its unit constraints (the slack figures
below). mrd_eq and mrd_sbps were not synthesized whole at 16, and their
slices follow the sliced synthesis at 128 and the timing of the slice
itself. The cells and slack figures below are those of the synthesis
that chose each slice, on the RTL of that time. The README gives the cells
and slack of each layout.

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 10 44

   * - Unit
     - Slice
     - Parameters
     - Cells after synthesis
     - Why
   * - mrd_ctl
     - whole
     - ``PARALLEL`` 16
     - 6,949
     - Small enough.
   * - mrd_ted
     - whole
     - ``PARALLEL`` 16
     - 49,462
     - Whole. It is the largest layout we run.
   * - mrd_fe
     - ``mrd_fe_dc``, ``mrd_fe_skew_slot``
     - ``PARALLEL`` 16, none
     - 3,035, 6,451
     - The unit's worst path (+643.7 ps) runs from the settings port into
       the DC removal output register. The skew filter slot is repeated 32
       times and makes up most of the unit's 346,175 cells.
   * - mrd_eq
     - ``mrd_eq_slice``
     - none
     - 40,588
     - One complex filter of one output slot. A whole slot is 80,301 cells.
   * - mrd_eqad
     - ``mrd_eqad_step``
     - ``POSITIONS`` 4
     - 30,602
     - The tap step, with the four capture positions that the unit has at
       16.
   * - mrd_nco
     - ``mrd_nco_rot``
     - none
     - 9,259
     - One slot of the rotation.
   * - mrd_fest
     - ``mrd_fest_slice``
     - none
     - 38,464
     - The power and peak stage holds the worst path between registers
       (+495.0 ps), behind the X butterfly (+516.5 ps). With both
       butterflies the slice is 49,009 cells.
   * - mrd_sbps
     - ``mrd_sbps_rotate_slice``, ``mrd_sbps_slice``
     - ``STAGE`` 2, ``LANES`` 12, none
     - 34,434, 27,778
     - The stage-2 test rotations hold the slowest paths of the chain, but
       a whole stage of them is 66,623 cells, so the first slice takes 12
       of the 32 lanes of one engine with their cost sums and the stage
       compare. Its worst path (+746.3 ps) runs from the window register
       through the rotation, and the cost sums (+783.2 ps) and the compare
       (+768.4 ps) follow close behind. The second slice holds the
       decisions and cost sums of one whole stage slot (+853.7 ps).
   * - mrd_spread
     - ``mrd_spread_slice``
     - none
     - 9,590
     - One fourth-power pipeline (``mrd_spread_pow4``). Its ring-constant
       product (+774.2 ps) and the direction product that its output feeds
       (+774.0 ps) are the unit's worst paths. The sample stage that holds
       three of them and the products is 53,312 cells. Synthesized alone,
       the same product maps shorter and has +1,134 ps.
   * - mrd_unwrap
     - ``mrd_unwrap_slice``
     - ``PARALLEL`` 16
     - 8,889
     - The worst path (+185.0 ps) runs from the estimate ports through the
       block select of the quadrant chain into the tilt product of the
       section angle.
   * - mrd_pilot
     - ``mrd_pilot_search``, ``mrd_pilot_slice``
     - ``PARALLEL`` 16, ``PARALLEL`` 16
     - 7,922, 7,886
     - The frame search holds the worst path between registers (+989.5 ps).
       The unit's worst path (+798.8 ps) runs from the sideband port
       ``i_side`` through the format select and the slicer in the glue,
       which the second slice holds with its inputs registered (+1,724.2
       ps between registers).

A layout slice takes the constraints of a unit, and ``syn/constraint.sdc``
lists none of its ports as registered. A module timed that way can miss
where the unit has slack (``mrd_fest_peak`` alone misses by 629 ps at 128),
so the slices that are not modules of the design (``syn/slices``) register
the inputs that the unit drives from registers, and the paths start from
flops as they do in the unit. They are read for layout
only and are not in ``rtl/mrd.f``. ``mrd_fe_skew_slot`` is laid out as it
is, so its sample ports take half of the period although the unit drives
them from registers (+413 ps before placement). In ``mrd_eq_slice`` the second filter of
the slot gets zero taps and samples, and ``mrd_fest_slice`` leaves out the Y
butterfly and takes its outputs from input registers. ``mrd_sbps_rotate_slice``
gives the lanes it leaves out a zero window and an empty cost set, which
synthesis removes. The group sums of those lanes and of the other engine come
from input registers, and the picks end in registers as they do at the angle
update. The tap registers of mrd_eq fan out to every slot of the word, which
a one-slot slice does not show. ``mrd_pilot_slice`` instantiates the whole
mrd_pilot and uses only its slicer outputs, so synthesis keeps the glue up to
the stage-one registers and removes the rest of the unit.

No slice holds the input paths in the glue of mrd_fest (+383.2 ps from the
``i_interval_us`` setting through the interval compare into the stage
counter). The interval timer, the state machine and the phase counters are
logic of mrd_fest itself, so a wrapper has to instantiate the whole unit. Every
output of the unit comes through the interpolation, which is fed from the
FFT banks, and these are RAM macros that synthesis cannot see through. An
output left open or an input tied to zero cannot remove the datapath, and the
unit with its inputs registered would be about the 97,009 cells (and 40
macros) that mrd_fest has at 16 after synthesis. In the design the setting
comes from a register of mrd_ctl, so the path gets back the half of the period
that the port takes, and no layout at 16 covers it.

``make pnr-slices`` runs the flow on each slice in turn, each in
``build/pnr/<module>``, and ``make pnr-summary PNR_BUILD=build/pnr`` gives
their table. ``PNR_UNITS`` picks units (``make pnr-slices PNR_UNITS=mrd_fe``),
and ``PNR_TARGET=synth`` stops after synthesis.
