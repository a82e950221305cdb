Equalizer adaptation
====================

mrd_eqad holds the 44 complex taps of mrd_eq at 20 bits (1.0 = 2^18) and
adapts them with one block update at a time. An update captures one position
in four of a word together with their input windows, waits for the errors of
those positions, steps every tap once and hands the new set to mrd_eq. The
next capture is taken only after that hand-over, so every gradient is
computed with the taps that produced it. Named constants are those of
``rtl/common/mrd_pkg.sv`` and ``rtl/eq/mrd_eqad_pkg.sv``.

Tap ``k`` of filter ``f`` weighs sample ``n + 5 - k`` of its input, so an
output is

.. math::

   y_X[n] = \sum_{k=0}^{10} h_{xx}[k]\, x[n+5-k] + h_{xy}[k]\, y[n+5-k]

and likewise for ``y_Y`` with ``h_yx`` and ``h_yy``. mrd_eq uses the taps
rounded to 12 bits (1.0 = 1,024), and they change only when mrd_eqad hands a
whole set over in one cycle, so every word is filtered with one set.

Update schedule
---------------

An update runs through these steps, and only one is ever in flight.

1. *Capture*. On the first valid word entering mrd_eq, the 11-sample
   windows of both input polarizations are registered at ``L = PARALLEL /
   4`` capture slots ``s_p = 5 + floor((PARALLEL - 11) p / (L - 1))`` for
   ``p`` = 0 to ``L - 1``. The window of a slot lies in the word, and so do
   its two neighbours on either side, which the guard reads at four of the
   positions (``g (L - 1) / 3`` for ``g`` = 0 to 3, rounded down).

   .. list-table::
      :header-rows: 1

      * - PARALLEL
        - Positions ``L``
        - Capture slots
        - Guard positions
        - Slicer delay ``D``
      * - 16
        - 4
        - 5, 6, 8, 10
        - all four
        - 44
      * - 32
        - 8
        - 5, 8, 11, 14, ..., 26
        - 0, 2, 4, 7
        - 42
      * - 64
        - 16
        - 5, 8, 12, 15, ..., 58
        - 0, 5, 10, 15
        - 41
      * - 128
        - 32
        - 5, 8, 12, 16, ..., 122
        - 0, 10, 20, 31
        - 41

2. *Outputs*. ``LAT_EQ`` cycles later the equalizer outputs of the same
   word are registered at the same slots, and Y also at the two slots either
   side of the four guard positions.
3. *Errors*. The slicer error of the word arrives ``D = LAT_NCO +
   lat_cr(PARALLEL) + 1`` cycles after its equalizer output. Every update
   waits for that cycle, whatever the mode, so the schedule is the same in
   all modes. The decision-directed error then takes 17 more cycles.
4. *Step*. The taps are walked column by column (the four filters at one
   position), four cycles per column, 50 cycles in all with the pipeline.
5. *Hand-over*. The rounded set goes to mrd_eq in one cycle, and the
   ``o_update`` pulse marks it.

An update takes about 108 cycles in the constant-modulus modes at 16
(``make test TEST=eqad_leak_p16`` counts 186 updates in 20,184 cycles). In
decision-directed mode the error rotation of step 3 adds about 16 cycles, for
about 124 in all, although no test counts these updates on their own. That
is 0.26 to 0.30 µs at 415 MHz. At 128 the slicer is three cycles closer and
``make test TEST=eqad_leak_p128`` counts 192 updates in 20,184 cycles.

Errors
------

The mode is EQ_CTRL.MODE, latched at the capture. In mode 0 no capture is
made, so the taps keep whatever the tap window loaded. The error of an output
``y`` (equalizer output units, 10 bits) is a complex value of 12 bits,
saturated.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Error
   * - 1, CMA
     - ``e = (y * sat16((|y|^2 - R) >>> 4)) >>> 12`` with ``R`` = 40,898 in
       QPSK and 54,067 in 16QAM (``E|s|^4 / E|s|^2`` of the constellation).
   * - 2, radius-directed
     - The same with ``R`` the squared radius of the nearest ring: 8,192
       below ``R2_MID_LO``, 40,960 below ``R2_MID_HI``, and 73,728 above.
       In QPSK mode 2 is CMA.
   * - 3, decision-directed
     - The slicer error of mrd_pilot turned back to the equalizer output by
       the symbol's total NCO and carrier rotation (below).

Near the ring the CMA error is about 1.25 times the radial error in QPSK and
1.65 times in 16QAM, so all three errors have a similar scale, and the step
of every mode follows from one field (see Step sizes).

The slicer works after the NCO and carrier recovery, where a symbol is
``y e^{-jφ}``. We do not export φ from mrd_nco and mrd_unwrap. Instead
mrd_eqad takes the slicer input ``c = level + error`` of the captured symbol
and forms ``z = y conj(c)``, whose angle is exactly φ up to the rounding of
``c``. A 12-step CORDIC drives ``z`` to the positive real axis (after a half
turn when ``Re z < 0``) and applies the opposite micro rotations to the
slicer error, which turns the error by ``arg z``. The error carries three
fraction bits through the CORDIC, and the CORDIC gain is removed with a
multiply by 2,487 / 4,096. When ``y`` or ``c`` is zero the turn is
arbitrary, which only adds a little noise to one gradient term. A capture
whose slicer word is not valid gives no step in mode 3.

Step and leakage
----------------

For tap ``k`` of filter ``f`` (output ``o``, input ``i``) the gradient is
summed over the ``L`` positions with the window sample of that tap:

.. math::

   g_f[k] = \sum_{p=0}^{L-1} e_{o,p}\, \overline{s_{i,p}[10-k]}

where ``s[j]`` is sample ``s_p - 5 + j``. Products are exact, and the sum has
26 bits at 16 and 28 at 128. The walk takes a quarter of the positions in
each of its four cycles per column, so it has the same length at every
``PARALLEL``. Each working tap (real and imaginary part alike) then becomes

.. code-block:: text

   h <- sat20(h - (g >>> S) - (h >>> LEAK_SHIFT))

where the step shift ``S`` is MU_SHIFT - 2 in CMA, MU_SHIFT - 1 in
radius-directed mode and MU_SHIFT in decision-directed mode, never below 0,
and then ``B = log2(L / 4)`` more in CMA (0 at 16, 3 at 128).
The mode is the one latched at the capture. Both shifts are arithmetic, so
leakage takes one LSB more from a negative tap than from the positive tap of
the same size. FREEZE stops new steps (a capture in flight finishes without a
step), and so does a change of MODE between the capture and the step. A
register write to a tap wins over the adaptation in the same cycle. A host
should set MODE to 0 or FREEZE before loading taps, because a step in flight
overwrites the taps it walks.

Stability and PARALLEL
----------------------

In normalized units (input power 1 per sample) the update is block LMS with
a step of ``μ = 40,960 / 2^(18 + S)`` per position, 2.4e-3 at ``S`` = 6.
Because each capture uses the taps of the previous update, the loop has no
gradient delay at any ``PARALLEL``, and the waiting of step 3 only sets the
update rate. These quantities depend on ``PARALLEL``:

.. list-table::
   :header-rows: 1

   * - Quantity
     - At 16
     - At 128
     - Why
   * - Cycles per update
     - 108 to 124
     - 105 to 121
     - The wait and the walk are counted in cycles.
   * - Symbols per update
     - about 1,900
     - about 15,000
     - A word carries ``PARALLEL`` symbols.
   * - Positions per update ``L``
     - 4
     - 32
     - One position in four symbols of the captured word.
   * - Gain per update, radius-directed and decision-directed
     - ``4 μ``
     - ``32 μ``
     - The step per position is kept.
   * - Gain per update, CMA
     - ``4 μ``
     - ``4 μ``
     - The sum is scaled by ``2^-B``.

A mode of eigenvalue ``λ`` decays by ``L μ λ`` per update. With four
positions at every ``PARALLEL`` the decay per symbol would fall eightfold
from 16 to 128, and so would the rate of polarization rotation that the
taps follow. At 128 the decision-directed time constant at ``S`` = 6 would
be about 100 updates, or 1.5 million symbols, and a Jones matrix turning at
1e-7 rad per symbol would leave the taps about 0.15 rad behind, which is
crosstalk near -17 dB. ``eqad_track_16qam_p128`` below shows it. With four
positions at 128 its outputs ended radius-directed adaptation at -9.4 and
-8.2 dB and decision-directed adaptation at 0 dB on one polarization, while
``eqad_track_16qam_p16`` passes. With the rule below they end at -15.3 and
-15.2 dB and at -15.6 dB on both outputs, against a floor of -16.5 dB. At the
top level the 16QAM tests at 128 then pass with BER 2.5e-5 to 3.6e-5 against
a bound of 9.4e-5, with the Jones matrix turning at 2e-8 rad per symbol
(``top_adapt_16qam_p128``, ``top_adapt_guard_16qam_p128``,
``top_adapt_rows_16qam_p128``, ``top_adapt_seq_guard_16qam_p128`` and
``top_adapt_joint_16qam_p128`` in ``make test-long``), and
``top_bringup_16qam_p128`` (1e-7 rad per symbol, in ``make test-long``) locks with no slip
and EVM 609 and 602 against a bound of 732.

Radius-directed and decision-directed adaptation therefore keep ``μ`` per
position and sum one position in four symbols, so their gain per symbol,
and with it the time constant in symbols (about 200,000 at ``S`` = 6 in
decision-directed mode), is the same at every ``PARALLEL``. The excess MSE
of block LMS is about ``μ tr(R) / 2`` whatever ``L`` is, because a longer sum
raises the gain and averages the gradient noise by the same factor, so the
noise of the taps does not grow either. It is 0.12 dB at ``S`` = 6 with
``tr(R)`` = 22 inputs of power 1. The update is stable in the mean square for
about ``μ g (L λmax + tr(R)) < 2``, where ``g`` is the gain of the error
(1 in decision-directed mode and up to 2.25 on the outer 16QAM ring).
With ``λmax`` below 2 for the channels of the tests, that is 0.21 at ``S`` =
6 and ``L`` = 32 in decision-directed mode, 0.84 at ``S`` = 4, the largest
decision-directed step that a test uses, and 0.95 in radius-directed mode at
the reset value (``S`` = 5).

CMA keeps the gain per update instead. It starts from the centre spike and
needs the largest stable step, which the table below found with four
positions. At ``S`` = 4 and ``L`` = 32 the product above would be 1.9, at the
limit. The sequencer's CMA time is counted in cycles, so it holds the same
number of updates at every ``PARALLEL``, and the scaled sum keeps both the
table and that time valid. The longer sum only lowers the gradient noise. The CMA time
constant at nominal power is about ``2^(18 + S) / 163,840`` updates, 26
updates (2,800 cycles) at ``S`` = 4.

The timing loop of :doc:`timing` runs once per word with eight detector
pairs and the same gains at every ``PARALLEL``. Its proportional gain of about
0.009 per word gives it a time constant near 110 words, while the slowest
decision-directed mode of the taps at ``S`` = 6 takes about 1,600 cycles at 128
and 12,000 at 16. The taps therefore always move more than ten times slower
than the sampling phase, and the main-tap asymmetry, which changes only at a
hand-over, reaches the loop as a slowly varying offset. A clock offset moves
the phase eight times more per word at 128 (0.33 codes per word at 10 ppm),
and the loop's integrator holds that rate without help from the taps.

Step sizes
----------

Firmware that only runs the bring-up sequence never writes MU_SHIFT, so the
reset value must acquire within the sequencer's times (65,536 cycles of CMA
and 16,384 of radius-directed adaptation, about 600 and 150 updates) and then
track. No single step does both. CMA from the centre spike needs the largest
stable step to leave the saddle that a Jones angle near 45 degrees puts it
on, while decision-directed tracking at that step loses 0.5 to 1 dB of MSE
in 16QAM. We therefore let the blind modes run two and one shifts ahead
of MU_SHIFT, and the reset value of 6 gives ``S`` = 4 in CMA, 5 in
radius-directed mode and 6 in decision-directed mode. Software that writes
MU_SHIFT moves all three together.

The ``bringup`` test below, run with other steps and CMA times through its
plusargs, gives these figures at PARALLEL = 16. Each is the MSE of the worse
output after 32,768 cycles of CMA, over seeds 1 to 8 at 2^-4 and over one to
five seeds elsewhere, with ISI side taps within ±0.1, an IQ skew of 0.05
symbol and 9.8 dB for QPSK or 16.5 dB for 16QAM (floors of -9.8 and -16.5
dB).

.. list-table::
   :header-rows: 1

   * - Format, Jones angle
     - CMA step 2^-3
     - 2^-4
     - 2^-5
     - 2^-6
   * - QPSK, 0.3 rad
     - -7.8 dB
     - -8.2 to -9.0 dB
     - -9.1 to -9.3 dB
     - -8.9 dB
   * - QPSK, 0.785 rad
     - -4.8 dB
     - -1.2 to -8.1 dB
     - +1.5 to -1.4 dB
     - +1.0 dB
   * - 16QAM, 0.3 rad
     - -6.8 dB
     - -10.7 to -12.1 dB
     - -13.1 to -13.7 dB
     - -13.4 dB
   * - 16QAM, 0.785 rad
     - +7.7 dB (diverges)
     - -1.3 dB
     - +0.3 dB
     - +0.1 dB

At 0.3 rad both formats acquire at 2^-4 and 2^-5, and after radius-directed
adaptation at 2^-5 and decision-directed tracking at 2^-6 the 16QAM outputs
end within 1.1 dB of the floor (-15.4 to -16.2 dB in seeds 6, 7, 8 and 27).
At 0.785 rad nothing acquires within 32,768 cycles of CMA. With the
sequencer's 65,536 cycles at 2^-4, 16QAM reaches -9.8 dB or better in seven
seeds of seven and ends decision-directed within 1.1 dB of the floor, and
QPSK converges in two seeds of three (the third is at -5.3 dB and is pulled
in by decision-directed adaptation). At 2^-5 and 2^-6 16QAM still fails in
both seeds tried (28 and 36), so the CMA lead of two shifts stays.

The requirements set no rate of polarization rotation that the adaptation
must follow. The top-level ``adapt`` test (decision-directed at ``S`` = 6 and
then 7, a rotating Jones matrix, 13 dB QPSK and 20 dB 16QAM) tracks up to
1.5e-7 rad per symbol at PARALLEL = 16 in both formats, which is 8 krad/s at
53.125 GBd. At 2e-7 rad per symbol 16QAM misses its BER bound. Because
decision-directed adaptation has the same gain per symbol at every
``PARALLEL``, the same rate should hold at 128. There the bring-up at 1e-7
rad per symbol passes (``top_bringup_16qam_p128``), and higher rates have not
been run.

Polarization guard
------------------

The guard sums, over 64 captures of its four positions (256 positions), the
powers ``Px``, ``Py`` of the two outputs and the correlations

.. math::

   C_l = \sum y_X[n]\, \overline{y_Y[n + l]}, \qquad l = -2 \dots 2

one product set per cycle. Each sum is then shifted down by 13 bits and
saturated to 16 bits, and a lag hits when both powers are non-zero and
``2 |C_l|^2 >= Px Py``, a normalized correlation of at least 0.707. Two
outputs on separate polarizations give about ``1/sqrt(256)`` = 0.06, so a
false hit needs a deviation of more than 10 standard deviations. The other
lags are needed because an equalizer can also put both outputs on one
polarization with one output a symbol or two behind the other. When Y is X
one symbol late, ``y_Y[n] = y_X[n - 1]``, so ``C_1`` equals ``Px`` and lag 1
hits while lag 0 sees only the correlation of neighbouring symbols.

On a hit, at the end of the current update, the main tap ``m`` of X is found
as the column with the largest ``|h_xx[k]|^2 + |h_xy[k]|^2`` of the set in
use (the first of equal ones), and the Y rows are rebuilt as the orthogonal
of the X rows reversed about ``m``:

.. math::

   h_{yx}[k] = -\overline{h_{xy}[2m-k]}, \qquad h_{yy}[k] = \overline{h_{xx}[2m-k]}

with zero where ``2m - k`` is outside 0 to 10. Reversing about ``m`` rather
than the array centre keeps the Y output at the delay of X. The new set is
handed over, POL_GUARD is pulsed on ``o_pol_guard`` and the guard sums start
again. The guard runs whenever adaptation runs (MODE not 0, FREEZE clear).

Row requests
------------

Requests are served between updates, in this order, each ending in a
hand-over.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Effect on the working taps
   * - ``i_swap_req``
     - The X and Y rows trade places (``h_xx`` with ``h_yx``, ``h_xy``
       with ``h_yy``), so each output takes the other's polarization.
   * - ``i_shift_req``
     - The Y rows advance by ``d = i_xy_offset`` symbols: ``h[k] <- h[k +
       d]``, zero outside the span. With ``d`` the pilot slot of Y minus
       that of X (STATUS.XY_OFFSET), this aligns Y with X.
   * - ``i_rot_req``
     - The Y rows are multiplied by ``e^{-jθ}``, θ = ``i_rot_angle`` in
       fractions of a turn rounded to 1/1,024 turn, with the NCO's sine
       table, rounding and clamping. One column per cycle.

The offset and angle are sampled with the request. At the top they come
from the sequencer, and the angle is the X to Y phase below.

Restart
-------

``i_restart`` is the sequencer's acquisition restart, one cycle long. When
the mode on ``i_cfg`` is 0 in that cycle, both the working taps and the taps
in use go back to the centre spike of ``i_rst_n`` (xx and yy at tap 5 equal
to 1.0, everything else zero), so the tap window reads the spike from the
next cycle and mrd_eq filters with it. The sequencer drives mode 0 in its
RESTART state unless EQ_CTRL.MODE overrides it, so a host that sets MODE 1
to 3 keeps its taps across restarts, and then the pulse changes nothing.

With the spike, the rest of the adaptation state goes as well. A capture in
flight ends without a step, a column walk in flight (step or rotation) writes
nothing more and gives no ``o_update``, and row, rotation and guard requests
not yet served are dropped. A request in the restart cycle itself is kept,
and so is a register write to the tap window in that cycle. The guard sums
are already clear, because the guard stops whenever the mode is 0, and
``o_asym`` follows the spike three cycles later like any new set.

X to Y phase
------------

With per-polarization cost each SBPS engine follows its own polarization, so
an X to Y phase offset shows as a difference of the two SBPS angles and the
slicer errors are near zero. In joint-polarization mode both engines take one
angle, and each output is left with part of the offset as a mean slicer
phase error instead. mrd_eqad_phase measures both parts and adds them, so
that its reading is the whole offset in either mode. The sequencer measures
in TRACK, with per-polarization cost, and turns the Y rows by the reading
before it opens the joint gate.

The slicer part is the mean carrier phase error of each output.

For every valid slicer word it takes four slots of each polarization,
``(2p + 1) PARALLEL / 8`` for ``p`` = 0 to 3 (2, 6, 10 and 14 at 16, and 16,
48, 80 and 112 at 128). A symbol with level ``l`` and error ``e`` (the soft
symbol is ``c = l + e``) gives the carrier phase error

.. math::

   u = -\frac{\mathrm{Im}(e\, \overline{l})}{|l|^2}
     = \frac{e_{re}\, l_{im} - e_{im}\, l_{re}}{|l|^2}

which is ``-sin(arg c - arg l)`` for a symbol decided correctly. Additive
noise drops out of the mean, because ``Im(w conj(l))`` has zero mean. There is
no divide, because ``|l|^2`` takes only four values. Each symbol is formed as
``e_re A - e_im B`` with ``A = sgn(l_im) K(|l_im|, |l_re|)`` and ``B =
sgn(l_re) K(|l_re|, |l_im|)``, where ``K(a, b) = round(a 2^22 / (2π (a^2 +
b^2)))``. That gives ``u`` in units of ``2π / 2^16`` with six fraction bits.

.. list-table::
   :header-rows: 1

   * - Level part
     - Partner
     - K
   * - 143
     - 143
     - 2,334
   * - 64
     - 64
     - 5,215
   * - 64
     - 192
     - 1,043
   * - 192
     - 64
     - 3,129
   * - 192
     - 192
     - 1,738

Any other level gives 0. The format is read from the levels themselves, so a
window that spans a format change is still measured correctly.

The exact sums ``S_x`` and ``S_y`` are taken over 1,024 valid words, which is
4,096 symbols per polarization. Only their difference leaves the unit.

The angle part comes from the SBPS outputs (``i_blk``, ``i_est_valid``,
``i_phi_x``, ``i_phi_y``, the estimates that mrd_unwrap applies). The
quadrant count and the section offsets of mrd_unwrap are left out, because
the count is a multiple of a quarter turn and the section offsets average to
zero over a block. From the start of a window, the first 128 cycles in which
every block present has an estimate are taken (128 blocks at 16, 32 and 64,
and 256 at 128). The difference ``d = phi_y - phi_x`` of the first block is
the reference ``r``, and every difference enters the sum ``D`` as its offset
from ``r`` wrapped to a quarter turn (the low 14 bits, signed), so a
difference near ±8,192 does not average out. With ``B`` blocks per cycle,

.. code-block:: text

   xy_phase = wrap14((S_x - S_y + r 2^18 + D 2^(11 - log2 B) + 2^17) >>> 18)

where ``wrap14`` keeps the low 14 bits as a signed number, so the result
lies in [-8,192, 8,192), a quarter turn. The constellation is the same after
a quarter turn, so nothing is lost.

The result is registered with a one-cycle ``o_valid``, nine cycles
after the last word of the window, and held until the next result. Windows
follow each other without a gap, so at full rate a result comes every 1,024
cycles (2.5 µs). The angle part of the next window starts five cycles after
the last word. A window whose angle part has fewer than 128 cycles of
estimates gives no result, which cannot happen while the words are valid,
because a window spans at least 256 blocks. ``i_clear`` drops the sums and
the words in flight, and the next window starts at the next valid word and
the next estimate. At the top it is the carrier-recovery restart.

The carrier phase error of an output is the carrier estimate minus that
output's own carrier phase, so the phase of output ``p`` is ``phi_p -
u_p``. If the Y symbols sit θ ahead of the X symbols, θ is therefore
``(phi_y - phi_x) + (u_x - u_y)``, the phase by which Y leads X. With one
angle for both the first term is zero, and with per-polarization cost the
second is nearly zero. mrd_eqad turns the Y rows by ``e^{-jθ}``, so a rotation
request with ``i_rot_angle = xy_phase`` moves Y back onto X. For example,
with Y 0.3 rad ahead, ``xy_phase`` reads about 3,129 and the Y rows are
turned by -0.3 rad, rounded to 1/1,024 turn.

The angle part is accurate to the SBPS resolution, averaged over 128 blocks
or more. The slicer part has these errors, which matter with joint cost.

* The sine. ``u`` is short by about ``x^3 / 6`` at angle ``x``, which is
  0.0026 rad on each output at 0.25 rad and 0.005 rad on a 0.5 rad offset
  split evenly between them.
* The constants are within 0.023% of their exact values, and the final
  rounding adds half an LSB (0.05 mrad).
* Noise. At 20 dB in QPSK one reading has a standard deviation of about
  0.0015 rad.
* Wrong decisions pull the reading toward zero. In 16QAM the corners leave
  their decision regions once an output is about 0.25 rad from the common
  angle.

``dv/eq/tb_mrd_eqad_phase_model.py`` computes the mean reading with NumPy.
For a 0.5 rad offset split evenly between the outputs under one angle, the
slicer part reads 0.495 rad in QPSK at 20 dB, 0.468 rad in 16QAM at 26 dB,
0.464 rad in QPSK at 9.8 dB and 0.278 rad in 16QAM at 16.5 dB. In the mean it
keeps its sign and does not exceed the offset. Measured in TRACK the same
offset sits in the angle part instead, and the testbench reads 0.5 rad in
16QAM at 16.5 dB within 0.004 rad. After the rotation only the residue is
left for the slicer part to see in JOINT.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Width
     - Meaning
   * - ``i_clear``
     - 1
     - Drop the sums and the words in flight.
   * - ``i_slc_valid``, ``i_slc_level_*``, ``i_slc_err_*``
     -
     - Slicer outputs of mrd_pilot.
   * - ``i_blk``, ``i_est_valid``
     - B each
     - Blocks ending in the cycle and those with an SBPS estimate.
   * - ``i_phi_x``, ``i_phi_y``
     - 16 x B each
     - SBPS block angles, ``2π / 2^16`` units.
   * - ``o_valid``
     - 1
     - One-cycle pulse with a new result.
   * - ``o_xy_phase``
     - 16
     - Phase by which Y leads X, in [-8,192, 8,192), for ``i_rot_angle``.

Main-tap asymmetry
------------------

``o_asym`` is

.. math::

   A = \Big(2 \sum_{f \in \{xx, xy\}}
       \mathrm{Re}\big(\overline{h_f[5]}\,(h_f[6] - h_f[4])\big)\Big) \gg 4

over the X rows of the 12-bit set in use, saturated to 24 bits, so a tap of
1.0 times a tap of 1.0 counts 2^16. It follows the set three cycles after
each hand-over. A positive value means the taps lean toward earlier samples.
mrd_ted adds it to its detector output so that the sampling point and the
tap centroid cannot drift together.

We take the side taps against the main tap, not their energies. For a lean
of ``c`` symbols the side taps are about ``±c`` times the main tap, so ``A``
grows linearly with ``c``, where an energy difference would grow with its
cube and leave a lean of 0.1 to 0.4 symbol almost without a restoring force.
Such leans do build up in 16QAM, whose CMA error is large even at the
optimum, so the tap noise of CMA at ``S`` = 4 moves the centroid and the
timing loop follows it. A channel whose sampled response is not symmetric
also gives unequal side taps, and then the loop settles where the sampled
response is symmetric.

The Y rows are left out on purpose. A row shift moves the Y main tap by the
X to Y offset, and a guard rebuild reverses the Y rows about the X main tap,
so the Y rows may sit off the centre while the sampling point is right. With
Y counted, a shift by one symbol alone would give ``A`` near ±2^16, and the
timing loop would pull the sampling point until the X rows lean the other
way. Both outputs are sampled by one clock, so the X rows are enough, and
they are counted twice to keep the scale of :doc:`timing`. The sequencer asks
for a shift only when the pilots report no swap, so the X rows keep their
centre.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Width
     - Meaning
   * - ``i_preset_n``
     - 1
     - Preset of the configuration. Tap window writes are dropped while it
       is asserted.
   * - ``i_restart``
     - 1
     - Acquisition restart, the spike when the mode is 0.
   * - ``i_cfg``
     - mrd_eq_cfg_t
     - EQ_CTRL: FREEZE, MODE, MU_SHIFT, LEAK_SHIFT.
   * - ``i_format``
     - 1
     - Committed format, for the CMA radius and the rings.
   * - ``i_load``
     - 1
     - ``ACTION.TAP_LOAD``, hand the working taps to mrd_eq as one set.
   * - ``i_tap_req``, ``i_tap_we``, ``i_tap_addr``, ``i_tap_wdata``
     - 1, 1, 7, 20
     - Tap window access from mrd_ctl, one of the 88 tap words.
   * - ``o_tap_ack``, ``o_tap_rdata``
     - 1, 20
     - Acknowledge in the cycle after the request, with the word read.
   * - ``o_taps``
     - 44 x 24
     - The rounded set in use, to mrd_eq (12-bit real and imaginary parts).
   * - ``i_side``, ``i_x``, ``i_y``
     -
     - The word entering mrd_eq (only ``valid`` is read).
   * - ``i_eq_x``, ``i_eq_y``
     - 20 x PARALLEL
     - The equalizer output.
   * - ``i_slc_valid``, ``i_slc_level_*``, ``i_slc_err_*``
     -
     - Slicer outputs of mrd_pilot, ``D`` cycles after the equalizer output.
   * - ``i_swap_req``, ``i_shift_req``, ``i_xy_offset``
     - 1, 1, 8
     - Row swap and Y shift.
   * - ``i_rot_req``, ``i_rot_angle``
     - 1, 16
     - Y rotation.
   * - ``o_pol_guard``
     - 1
     - One-cycle pulse after a guard rebuild.
   * - ``o_update``
     - 1
     - One-cycle pulse in the cycle of an adaptation hand-over.
   * - ``o_asym``
     - 24
     - Main-tap asymmetry.

Verification
------------

``dv/eq/tb_mrd_eqad_loop.sv`` runs mrd_eq and mrd_eqad behind a behavioural
channel: random symbols per polarization, a three-tap complex ISI filter per
polarization (side taps uniform in ±0.2), a random unitary Jones matrix, a
frequency offset of 2e-4 cycles per symbol, an IQ skew of 0.05 symbol on Q
and AWGN at 20 dB (QPSK) or 26 dB (16QAM). An ideal carrier path turns the
outputs back by the known frequency and a fourth-power phase estimate,
slices them as mrd_pilot does and presents the levels and errors ``D``
cycles later. Each output is matched to the transmitted polarization and
delay with the largest correlation, and its complex gain sets the MSE.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Test
     - Pass criteria
   * - ``cma``
     - From the centre spike, CMA at ``S`` = 6. Normalized MSE at most
       -16 dB (QPSK) or -14 dB (16QAM) on each output, the two outputs on
       different polarizations, no guard event.
   * - ``rde``
     - CMA, then radius-directed at 7 (16QAM). MSE at most -17 dB.
   * - ``dd``
     - CMA (and RDE in 16QAM), then decision-directed for 80,000 cycles
       at 6 and 20,000 at 8. MSE at
       most -17 dB (QPSK) or -21 dB (16QAM), and no slicer decision error
       against the transmitted symbols under the best quarter turn.
   * - ``guard``
     - Y rows loaded as copies of the X rows. The guard fires, and after more
       CMA the outputs meet the ``cma`` criteria with no further event.
   * - ``guard_slots``
     - Y is X negated from the slot of the last guard position on. The guard
       must not fire in 28,160 cycles, and with Y a plain copy of X it must
       fire.
   * - ``leak``
     - Zero input, random taps, LEAK_SHIFT 4. After every update the handed
       set equals the model ``h - (h >>> 4)`` exactly, and updates are at
       least LAT_EQ + D + 50 cycles apart.
   * - ``freeze``
     - FREEZE and then MODE 0 hold the taps and give no update for 5,000
       cycles, and updates resume when released.
   * - ``rows``
     - Swap and shifts by -2 and +1 match the model exactly, rotations by
       random angles are within ``(|re| + |im|) / 8,192 + 1`` of the exact
       product, and ``o_asym`` equals the model of the set in use.
   * - ``guard_lag``
     - Y rows as the X rows moved by ``d`` taps, so that Y is X delayed by
       ``d`` symbols: ``d`` = 1, 2, -1 and -2 with the X main tap at 5,
       ``d`` = 0 with it at 10, and ``d`` = 2 with it at 0. The guard fires
       within 40,000 cycles, and FREEZE is set on ``o_pol_guard``. The main
       tap that the testbench finds in the X rows read back must be the one
       loaded, and the Y rows must equal the reversed orthogonal of the X
       rows about it exactly.
   * - ``rotate``
     - CMA, then decision-directed at ``S`` = 6 and 8, then Y rotations by
       3,129, -5,215 and a random angle while decision-directed adaptation
       runs. Every working tap equals the testbench's rotation of the taps
       at the start of the rotation exactly (table entries ``round(4096
       cos)`` and ``round(4096 sin)``, rounding and clamping), the X rows are
       unchanged, and the handed set is their rounding. The gain of the Y
       output against the transmitted symbols turns by minus the rounded
       angle, and that of X stays, within 0.02 rad.
   * - ``restart``
     - CMA, then a restart under MODE 1 in the middle of a step walk, after
       which updates go on and the taps are not the spike. Then a restart
       with MODE 0 in a walk: the taps in use equal the spike in each of the
       next 2,000 cycles, no ``o_update`` comes, and every working word
       read back is the spike exactly. CMA from there meets the ``cma``
       criteria.
   * - ``bringup``
     - The register defaults through the sequencer's phases: CMA for 65,536
       cycles, radius-directed for 16,384 (16QAM), 8,192 more blind cycles
       for the estimate and framing, then decision-directed for 40,000. The
       channel has side taps within ±0.1, IQ skew 0.05 and a Jones angle of
       0.3 or 0.785 rad, at 9.8 dB (QPSK) or 16.5 dB (16QAM). The MSE of each
       output must be within 3 dB of the noise floor after CMA in QPSK (6 dB
       in 16QAM), within 4.5 dB after radius-directed adaptation and within
       1.5 dB at the end, on different polarizations. The guard may fire while
       blind but not once decision-directed.
   * - ``track``
     - The ``bringup`` test with the Jones angle turning by 1e-7 rad per
       symbol from 0.3 rad (``eqad_track_16qam_p16`` and
       ``eqad_track_16qam_p128``), with the same criteria.

The steps in this table are ``S``. ``CMA_CYCLES`` and ``MU_CMA`` set
other CMA times and steps for measurements such as the table above, and
``JONES_RATE`` turns the Jones angle by that many radians per symbol.

``dv/eq/tb_mrd_eqad.sv`` checks the tap window, LOAD and the rounding against
a model in every cycle, with random EQ_CTRL values and a restart about one
cycle in 50. A restart with MODE 0 must put the spike into the working set
and the taps in use at its edge.

``dv/eq/tb_mrd_eqad_phase.sv`` drives mrd_eqad_phase with slicer words and
SBPS block angles. The measured slots hold random symbols with AWGN at 20 dB
(QPSK) or 26 dB (16QAM) unless ``SNR`` says otherwise. The other slots hold
errors up to ±300, about one word in eight is invalid and one block estimate
in eight is missing. Block angles carry a jitter uniform in ±0.02 rad and are
wrapped to the SBPS range. Each offset θ clears the measurement with a word
in flight and then checks two windows. With joint cost the symbols are turned
by ``c ∓ θ/2`` (X and Y, ``c`` uniform in ±0.02 rad) and both block angles
are one random angle. With per-polarization cost each output keeps a residue
uniform in ±0.05 rad and the block angles differ by θ less the residues,
around a random common angle. θ steps from -0.5 to 0.5 rad by 0.1 with joint
cost and from -0.9 to 0.9 rad with per-polarization cost, so readings
beyond an eighth of a turn wrap.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Test
     - Pass criteria
   * - ``phase``
     - Every result equals the testbench's model of the fixed-point rule
       exactly, and ``xy_phase`` is within 0.012 rad of θ modulo a quarter
       turn, except that with joint cost in 16QAM at ±0.5 rad the reading
       may fall short of θ by up to 15%.
   * - ``phase_*_low``
     - Per-polarization cost only, at 16.5 dB (16QAM, PARALLEL 16) and 9.8 dB
       (QPSK, PARALLEL 128), with the same criteria and no allowance.
