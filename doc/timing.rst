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

The loop must follow a transmitter clock that is off by 10 ppm or more. At 10
ppm the sampling point moves by about 13 symbols during one 1,024-point
frequency estimate, so the loop cannot wait for frame lock. In steady state the
integrator holds the clock offset and the code turns at that rate, wrapping
modulo 256.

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
magnitude, so the word error fits in 22 bits. The detector takes six cycles
from ``i_eq_valid`` to its word error.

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

and the detector takes five cycles from ``i_slc_valid``. Both detectors are
positive when the sampling is early, that is when a larger code is needed.

Hand-over and asymmetry
-----------------------

``i_mode`` carries EQ_CTRL.MODE, and later the mode set by the sequencer.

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

``i_asym`` (16 bits, signed) is added to the word error of every word, with
saturation to 22 bits. It is in word-error units and is positive when the
equalizer's energy sits on the taps that see later samples than the main tap,
which asks for a later sampling phase. In the reference channel with QPSK the
Mueller-Muller word error changes by about 39 per code near lock, so an
asymmetry of 800 moves the lock point by about 0.08 symbol (the testbench
derives the exact value from the channel). Until mrd_eqad provides it the port
is tied to zero at the top.

Loop filter
-----------

The loop runs once per valid word error. The phase register ``phase`` has 8
code bits over 22 fraction bits (30 bits, unsigned, wrapping), and the
integrator ``integ`` is signed with 26 fraction bits and a range of plus or
minus 16 codes per word. With ``e`` the word error:

.. code-block:: text

   integ <= sat(integ + e * 2^(16 - KI_SHIFT))
   phase <= phase + (integ >>> 4) + sat(e * 2^(16 - KP_SHIFT))
   o_pi_code = phase[29:22]

In codes per word, the proportional step is ``e / 2^(KP_SHIFT+6)`` and the
integrator grows by ``e / 2^(KI_SHIFT+10)``. The extra four bits of the
integrator keep the default gains (KP_SHIFT 6, KI_SHIFT 12) well damped with a
loop delay of about 70 words from code to slicer. With the reference channel
the proportional gain is about 0.009 per word and the damping factor about 1.5.

The code wraps modulo 256. A wrap is a full symbol of phase and is seamless for
the interpolator, so the code keeps turning at the clock offset's rate (256 *
PARALLEL * offset codes per word, for example 0.65 codes per word at 20 ppm
and PARALLEL = 128).

The filter takes two cycles to scale and clamp the error and updates ``phase``
and ``integ`` in the third. ``o_pi_code`` is registered.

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

Hold is what the loop does while no sequencer drives the mode, so a top-level
test with EQ_CTRL.MODE = 0 keeps a fixed sampling phase. Freeze stops the
detectors but keeps the code turning at the learned clock offset, which is
meant for short gaps in the signal. In manual mode ``o_pi_code`` is
TED_CTRL.PI_CODE from the next cycle, and since the phase is loaded with it the
loop starts from that code when MANUAL is cleared.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_eq_valid``, ``i_eq_x``, ``i_eq_y``
     - 1, 20 x PARALLEL each
     - Equalizer output words
   * - ``i_slc_valid``, ``i_slc_level_x/y``, ``i_slc_err_x/y``
     - 1, 22 x PARALLEL each
     - Slicer levels and errors from mrd_pilot
   * - ``i_mode``
     - 2
     - EQ_CTRL.MODE or the sequencer's mode
   * - ``i_freeze``
     - 1
     - Stop the detectors, keep the code turning
   * - ``i_asym``
     - 16
     - Main-tap asymmetry from mrd_eqad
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
code/256`` transmitter symbols, with the code unwrapped, so a transmitter
clock offset moves the sampling point unless the loop follows it. Gaussian
noise of 3 LSB is added and one word in 16 is invalid. The equalizer words
reach the detector 14 cycles after sampling and the slicer words
``lat_total(PARALLEL)`` cycles after, with a model slicer.

The lock points are computed from the channel: the Mueller-Muller zero of
``p(t+T) - p(t-T)``, the decision-free zero of the cumulant sum above, and the
shifted zero with a constant asymmetry. The run acquires from a random phase
in CMA mode, hands over, takes a 0.25 symbol step, applies and removes an
asymmetry, freezes, holds and uses a manual code a quarter turn away. Over the
last third of each phase the mean sampling error must be within 0.025 symbol
and the peak within 0.1 symbol of the expected lock point. In tracking and in
freeze the least-squares rate of the code must match the clock offset within
10 %, and in hold and manual mode the code must not move.

At PARALLEL = 128 a 50 ppm offset is 1.6 codes per word, more than the
proportional path corrects at the default gains, and the loop locks only after
the integrator has been pulled in by cycle slips. This takes longer than the
8,000-word acquisition phase of the testbench, and ``ted_16qam_50ppm_p128`` is
listed as known.
