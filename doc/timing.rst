Timing recovery
===============

mrd_ted steers the sampling phase of the ADC through ``o_pi_code``, an 8-bit
phase-interpolator code where one turn of 256 codes is one symbol period. It
runs from the start of CMA. While the equalizer has no valid decisions, a
decision-free detector on the equalizer output drives the loop, and once the
equalizer is decision-directed the Mueller-Muller detector on the slicer output
takes over. Both feed the same proportional-integral filter, and the main-tap
asymmetry from mrd_eqad is added to every word error so that the phase and the
tap centroid cannot drift together toward the end of the equalizer span.

The loop must acquire and follow a transmitter clock that is off by up to
±50 ppm, at every ``PARALLEL``. At 10 ppm and 128 symbols per clock the
sampling point already moves by about 7 symbols during one 1,024-point
frequency estimate, so the loop cannot wait for frame lock. In steady state
the integrator holds the clock offset and the code turns at that rate,
wrapping modulo 256.

Detector positions
------------------

Each detector looks at four pairs of neighbouring symbols per polarization and
word, eight pairs in all. Pair ``j`` (``j`` = 0 to 3) is made of slots
``j*PARALLEL/4`` and ``j*PARALLEL/4 + 1``, so at PARALLEL = 16 the pairs are
slots 0-1, 4-5, 8-9 and 12-13, and at 128 they are 0-1, 32-33, 64-65 and
96-97. The cost is the same at every build size. In the text below ``a`` is the
earlier symbol of a pair and ``b`` the later one.

Decision-free detector
----------------------

A timing detector for one sample per symbol normally needs decisions.
Gardner's detector needs two samples per symbol. Replacing the decisions of
the Mueller-Muller detector by the soft symbols does not work, because
``E[Re{a* b}]`` and ``E[Re{b* a}]`` are equal for any stationary signal. We use
the Mueller-Muller structure with ``y |y|^2`` in place of each decision, which
for a pair becomes

.. code-block:: text

   e = Re{a* b} * (|b|^2 - |a|^2)

The Gaussian part of this fourth-order statistic cancels, and what is left is
the fourth cumulant of the constellation (negative for QPSK and 16QAM) times
``sum_k g_k f_k (g_k^2 - f_k^2)``, where ``f_k`` and ``g_k`` are the sampled
channel responses seen by ``b`` and ``a``. Near the lock point this is
``p(t)^3 (p(t+T) - p(t-T))``, the Mueller-Muller characteristic times the main
cursor cubed, so both detectors settle on nearly the same phase and the
hand-over causes no step. In the reference channel of the testbench the two
zero crossings agree to within 1e-7 symbol. The detector uses only
``Re{a* b}`` and powers, which do not depend on the carrier phase, and a
frequency offset ``f`` scales it by ``cos(2 pi f T)`` only. It also works
before the polarizations are separated, because a mix of two independent
constellations is still sub-Gaussian.

In fixed point the equalizer output symbols (10-bit ``re`` and ``im``) are used
as they are:

.. code-block:: text

   corr  = (a.re*b.re + a.im*b.im) >>> 9
   power = ((b.re^2 + b.im^2) - (a.re^2 + a.im^2)) >>> 9
   e_df  = (sum over 8 pairs of corr * power) >>> 3

``>>>`` is an arithmetic shift (floor). Each product is at most 2^20 in
magnitude, so the word error fits in 22 bits. The word error of an equalizer
word valid on ``i_eq_valid`` in cycle ``w`` is on the filter input in cycle
``w + 7``, after six cycles in the detector and one for the asymmetry sum.

Mueller-Muller detector
-----------------------

The slicer hands over the decision ``d`` (its level) and the error ``e``, and
the soft symbol is ``d + e``. Because ``Re{d_a* d_b - d_b* d_a}`` is zero, the
Mueller-Muller error of a pair needs only the levels and the errors:

.. code-block:: text

   e = Re{d_a* e_b - d_b* e_a}

The levels enter as the index ``l = sign(level) * (|level| >> 6)``, which is 2
for the QPSK level 143 and 1 or 3 for the 16QAM levels 64 and 192. The
products are a 3-bit index times an 11-bit error. The word error is

.. code-block:: text

   e_mm = sum over 8 pairs of
          l_a.re*e_b.re + l_a.im*e_b.im - l_b.re*e_a.re - l_b.im*e_a.im

and the word error of a slicer word valid on ``i_slc_valid`` in cycle ``w`` is
on the filter input in cycle ``w + 6``. Both detectors are positive when the
sampling is early, that is when a larger code is needed.

Hand-over
---------

``i_mode`` is EQ_CTRL.MODE when that is not 0, and the sequencer's mode
otherwise.

.. list-table::
   :header-rows: 1

   * - ``i_mode``
     - Equalizer
     - Word error
   * - 0
     - sequencer decides
     - none, the loop holds
   * - 1, 2
     - CMA, radius-directed
     - decision-free, on every valid equalizer word
   * - 3
     - decision-directed
     - Mueller-Muller, on every valid slicer word

The mode is sampled at the detector outputs, so the first word of the new
detector follows the mode change by the detector latency and no word is
counted twice. The integrator is kept across the hand-over.

Main-tap asymmetry
------------------

``i_asym`` is ``o_asym`` of mrd_eqad as it stands, the 24-bit value ``A`` of
:doc:`adaptation` (a product of two taps of 1.0 counts 2^16, positive when
the taps lean toward earlier samples). mrd_ted registers

.. code-block:: text

   e_asym = (-A) >>> 7

and adds it to the word error of every word, with saturation to 22 bits. The
conversion lives in mrd_ted, so the output of mrd_eqad keeps its definition.

The sign follows from what the equalizer does with a sampling error. If the
ADC samples late by ``c`` symbols, an adaptive equalizer can restore the
output by interpolating toward the earlier sample, which gives tap 6 (sample
``n - 1``) the sign of the main tap and tap 4 the opposite sign, and makes
``A`` positive. A late sampling point needs a
smaller code, and both detectors are positive when a larger code is needed,
so the asymmetry enters with a minus sign.

For the scale we take the equalizer as a pure fractional delay ``c`` with
unit co-polar taps, so ``h[k] = sinc(k - 5 - c)`` on xx and yy and nothing on
xy and yx. Then ``A = 2^17 sinc(c) (sinc(1 - c) - sinc(1 + c))``, about
``2^18 c`` for a small lean. It peaks near half a symbol and falls to zero
at a whole tap, where the main tap itself is zero, so a lean of more than
about 0.9 symbol is not pulled back. In the reference channel of the
testbench the Mueller-Muller word error of 16QAM peaks at about 950 on the
late side and 1,300 on the early side, about 0.1 symbol off its zero, and
QPSK peaks at about 2,500. Scaling by 2^-7 keeps ``e_asym`` below about 560,
inside the 16QAM peak, so the detector can always balance the asymmetry and
the loop is not pushed into slipping.

.. list-table::
   :header-rows: 1

   * - Centroid ``c`` (symbol)
     - ``A``
     - ``e_asym``
   * - 0.1
     - 25,678
     - -201
   * - 0.25
     - 56,587
     - -443
   * - 0.5
     - 70,823
     - -554
   * - 0.75
     - 40,447
     - -316
   * - 1
     - 0
     - 0

A lean of 0.1 symbol already moves the lock point by about 0.02 symbol, so
the loop steps away from the side the taps lean to, and the equalizer then
re-centres at the rate its own adaptation allows. Tap noise therefore cannot
walk the centroid and the sampling point away together. When the equalizer
is held off-centre, the lock point is where the detector's word error
cancels ``e_asym``. For example, with the centroid held at 0.75 symbol the
Mueller-Muller word error must be +316, and in the reference channel the
lock point moves from 0.081 to 0.048 symbol in QPSK and to 0.052 in 16QAM.
An equalizer that follows the sampling point and is pushed 0.6 symbol off
comes back to within 0.06 symbol of the centre in 10,000 cycles (results
under Verification).

Loop filter
-----------

The loop runs once per valid word error. The phase register ``phase`` has 8
code bits over 22 fraction bits (30 bits, unsigned, wrapping), and the
integrator ``integ`` is signed with 26 fraction bits and a range of plus or
minus 16 codes per word. With ``e`` the word error:

.. code-block:: text

   integ <= sat31(integ + e * 2^(16 + BI - KI_SHIFT))
   phase <= phase + (integ >>> 4) + sat30(e * 2^(16 + BP - KP_SHIFT))
   o_pi_code = phase[29:22]

``sat31`` saturates to the 31-bit signed range of ``integ`` and ``sat30`` to
plus or minus half a turn. ``BP`` and ``BI`` are 0 for a Mueller-Muller word.
For a decision-free word ``BP`` is 1 and ``BI`` is 3 (see below). In codes per
word, the proportional step of a Mueller-Muller word is ``e / 2^(KP_SHIFT+6)``
and the integrator grows by ``e / 2^(KI_SHIFT+10)``. The extra four bits of
the integrator keep the default gains (KP_SHIFT 6, KI_SHIFT 12) well damped
with a loop delay of about 70 words from code to slicer. With the reference
channel the proportional gain is about 0.009 per word and the damping factor
about 1.5.

The decision-free detector sees the equalizer output about 25 words after the
code, against about 70 for the slicer, so it can take twice the proportional
gain and eight times the integral gain. The product of proportional gain and
delay then stays near that of the Mueller-Muller loop (0.8 against 0.7 rad
for QPSK), and the damping factor is about 1.5 for QPSK and 1.2 for 16QAM.
This matters for acquisition. At PARALLEL = 128 a 50 ppm
offset moves the sampling point by 1.64 codes per word, while a proportional
step at the default gains is at most 0.5 to 0.7 codes per word (the
detector's peak over 2^12). The phase therefore slips until the integrator has learned
the offset, and this pull-in time grows as the square of the offset and falls
with the product of the two gains. With the register gains alone, 16QAM at
50 ppm was not locked after 8,000 words. With the acquisition gains the
three ±50 ppm runs at 128 settle within 3,736 cycles (results under
Verification). At PARALLEL = 16 the same offset is 0.2 codes per word, but
the unit tests at 16 run only at 10 and ±20 ppm.

Pull-in is slower for one sign of the offset. The decision-free detector's
mean over a full turn of phase is not zero when the pulse is asymmetric, and
in the reference channel it is positive, so a negative offset takes longer
to pull in than a positive one (3,736 against 653 cycles for 16QAM at
±50 ppm and 128).

The code wraps modulo 256. A wrap is a full symbol of phase and is seamless for
the interpolator, so the code keeps turning at the clock offset's rate (256 *
PARALLEL * offset codes per word, for example 0.65 codes per word at 20 ppm
and PARALLEL = 128).

A word error on the filter input in cycle ``e`` is scaled in cycle ``e``,
clamped in ``e + 1``, and changes ``phase``, ``integ`` and ``o_pi_code`` at
the edge that ends cycle ``e + 2``, so the new code is out from cycle
``e + 3``. The error carries ``e_asym`` from ``i_asym`` of cycle ``e - 2``.
The gains and the detector are those of cycle ``e``, and hold, freeze, manual
mode and the restart those of cycle ``e + 2``. The increment is clamped at
twice the range of ``integ`` before the add, which gives the same sum as the
unclamped one.

Hold, freeze and manual code
----------------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - ``phase``
     - ``integ``
   * - ``i_mode`` = 0 (hold)
     - kept
     - kept
   * - ``i_freeze``
     - advances by ``integ >>> 4`` per valid word
     - kept
   * - ``i_manual`` (TED_CTRL.MANUAL)
     - loaded with ``{i_manual_code, 22'b0}``
     - kept
   * - ``i_restart`` without ``i_manual``
     - as without the restart
     - cleared to zero

Hold is what the loop does while no sequencer drives the mode, so a top-level
test with EQ_CTRL.MODE = 0 keeps a fixed sampling phase. Freeze stops the
detectors but keeps the code turning at the learned clock offset. At the top
the sequencer sets it in RESTART and SETTLE, with mode 1, because in mode 0
the loop holds whatever the freeze (:doc:`sequencer`). In manual mode
``o_pi_code`` is TED_CTRL.PI_CODE from the next cycle, and since the phase is
loaded with it the loop starts from that code when MANUAL is cleared.

``i_rst_n`` clears ``phase``, ``integ``, ``o_pi_code`` and the words in the
filter. If it is asserted in cycles ``r`` to ``s``, ``o_pi_code`` reads 0
from cycle ``r + 1`` to cycle ``s + 1``. With TED_CTRL.MANUAL set (it is not
reset by ``i_rst_n``) it reads PI_CODE from cycle ``s + 2`` on. Otherwise it
stays at 0 until a word error that reaches the filter after the release moves
it.

The acquisition restart of the sequencer (``i_restart``, one cycle) clears the
integrator, so every acquisition learns the clock offset from zero. The phase
is left alone, because a jump of the code would disturb the ADC words already
on their way. A word in flight in the filter still moves the phase by the old
integrator in the restart cycle. With MANUAL set the restart changes nothing,
so the integrator is still there when software hands the loop back.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_restart``
     - 1
     - Acquisition restart, clears the integrator
   * - ``i_eq_valid``, ``i_eq_x``, ``i_eq_y``
     - 1, 20 x PARALLEL each
     - Equalizer output words
   * - ``i_slc_valid``, ``i_slc_level_x/y``, ``i_slc_err_x/y``
     - 1, 22 x PARALLEL each
     - Slicer levels and errors from mrd_pilot
   * - ``i_mode``
     - 2
     - 0 hold, 1 or 2 decision-free, 3 Mueller-Muller (EQ_CTRL.MODE or the
       sequencer's mode)
   * - ``i_freeze``
     - 1
     - Stop the detectors, keep the code turning
   * - ``i_asym``
     - 24
     - Main-tap asymmetry ``A`` from mrd_eqad
   * - ``i_manual``, ``i_manual_code``
     - 1, 8
     - TED_CTRL.MANUAL and PI_CODE
   * - ``i_kp_shift``, ``i_ki_shift``
     - 4 each
     - TED_CTRL.KP_SHIFT and KI_SHIFT
   * - ``o_pi_code``
     - 8
     - Phase-interpolator code

Verification
------------

The unit testbench (``dv/ted/tb_mrd_ted.sv``) samples a raised-cosine pulse
(roll-off 0.2) with a post-cursor of 0.15 at 0.6 symbol and a pre-cursor of
-0.05 at 1.4 symbol, tabulated at 256 points per symbol and linearly
interpolated. Sample ``n`` is taken at ``n (1 - offset) + phase0 +
code/256 - c`` transmitter symbols, with the code unwrapped, so a transmitter
clock offset moves the sampling point unless the loop follows it. ``c`` is the
centroid of an equalizer model that is a pure fractional delay, and the
testbench computes ``A`` from its 12-bit taps as :doc:`adaptation` defines it
and drives ``i_asym`` with it. Gaussian noise of 3 LSB is added and one word in
16 is invalid. The equalizer words reach the detector 14 cycles after sampling
and the slicer words ``lat_total(PARALLEL)`` cycles after, with a model
slicer.

The lock points are computed from the channel: the Mueller-Muller zero of
``p(t+T) - p(t-T)``, the decision-free zero of the cumulant sum above, and the
zero shifted by ``e_asym`` of a held centroid. The run goes through these
phases:

#. noise words marked invalid, in reset and after it, in CMA mode,
#. acquisition from a random phase in CMA mode,
#. hand-over to Mueller-Muller, and tracking,
#. a 0.25 symbol step,
#. the equalizer held at a centroid of 0.75 symbol (the plant moves with it,
   so the output does not step), and released,
#. an equalizer that follows the sampling point (``c`` moves by 2^-9 of the
   output's timing error per word) pushed to 0.6 symbol, first with
   ``i_asym`` at zero and then connected,
#. freeze, hold, and a manual code a quarter turn away,
#. ``i_asym`` forced to each end of its 24-bit range for 256 cycles.

Over the last third of each phase the mean sampling error must be within
0.025 symbol and the peak within 0.1 symbol of the expected lock point. In
tracking and in freeze the least-squares rate of the code must match the
clock offset within 10 %, and in hold and manual mode the code must not move.
Without the asymmetry the pushed centroid must stay within 0.1 symbol of 0.6,
which shows that nothing else pulls it back, and with the asymmetry it must
come back within 0.3 symbol of the centre in 10,000 cycles. The invalid words
must leave the code at 0. At the ends of the range the code must move within
15 % of what the loop equations give for ``e_asym`` alone (the detector,
left out of that sum, pulls back by up to about 8 %).

In ``ted_idle_p16`` and ``ted_idle_p128`` the loop is reset eight times in
each of four ways (reset and idle in mode 3, and reset in hold followed by
idle in mode 3, 1 or 2), with noise words marked invalid, and the code must
stay at 0.

The loop filter testbench (``dv/ted/tb_mrd_ted_loop.sv``) compares
``o_pi_code`` in every cycle with a model of the loop equations above. It
drives the integrator into its lower clamp with full negative errors at
KI_SHIFT 0, checks that eight frozen words then turn the code back by exactly
16 codes each, and takes it to the upper clamp with one full positive error.
A restart with the loop frozen must then stop the code, and a restart under
the manual code must keep the integrator. Sixteen resets of one to four
cycles follow, with words in flight and half of them under the manual code,
and the code must read as stated under Hold, freeze and manual code. Last
come 40,000 cycles of random errors, gains, detectors, hold, freeze, manual
codes, restarts and one-cycle resets.

.. list-table::
   :header-rows: 1

   * - Test
     - Setting
   * - ``ted_qpsk_p16``, ``ted_16qam_p16``, ``ted_qpsk_p128``, ``ted_16qam_p128``
     - 20 ppm
   * - ``ted_qpsk_10ppm_p16``, ``ted_qpsk_m20ppm_p16``
     - 10 and -20 ppm
   * - ``ted_16qam_50ppm_p128``, ``ted_16qam_m50ppm_p128``, ``ted_qpsk_m50ppm_p128``
     - ±50 ppm at 128, the hardest acquisition
   * - ``ted_loop_p16``, ``ted_loop_p16_s2``
     - loop equations, two seeds

The runs with a channel gave these figures (``make test TEST=<test>``, one
seed each as in ``dv/tests/list``). Acquisition is the number of cycles of
the acquisition phase after which the sampling error stayed within 0.1 symbol
of the lock point, and the centroid is where the pushed equalizer ended with
the asymmetry connected.

.. list-table::
   :header-rows: 1

   * - Test
     - Acquisition (cycles)
     - Centroid after 10,000 cycles (symbol)
   * - ``ted_qpsk_p16``
     - 142
     - 0.020
   * - ``ted_16qam_p16``
     - 0
     - 0.033
   * - ``ted_qpsk_10ppm_p16``
     - 213
     - 0.021
   * - ``ted_qpsk_m20ppm_p16``
     - 0
     - 0.018
   * - ``ted_qpsk_p128``
     - 177
     - 0.026
   * - ``ted_16qam_p128``
     - 166
     - 0.041
   * - ``ted_16qam_50ppm_p128``
     - 653
     - 0.057
   * - ``ted_16qam_m50ppm_p128``
     - 3,736
     - 0.014
   * - ``ted_qpsk_m50ppm_p128``
     - 1,286
     - -0.001
