Frequency estimator arithmetic
==============================

mrd_fest measures the absolute carrier frequency offset at the equalizer
output and hands it to the NCO. The fourth power of a QPSK or 16QAM symbol
removes most of the data phase, so a received stream
:math:`r_m = s_m e^{j 2\pi f m}` turns into a tone at :math:`4f` turns per
symbol. We capture ``N`` symbols per polarization, take their fourth powers,
run one radix-2 FFT per polarization, add the two power spectra, and refine
the peak bin by interpolation. This page gives the arithmetic exactly, so that
a checker can rebuild every intermediate value from the captured symbols.
Named constants are those of ``rtl/fest/mrd_fest_pkg.sv``, and ``rnd(v, f)``
is the round-half-up shift of :doc:`carrier_recovery`.

Operation
---------

An estimate runs through five phases, one after the other:

1. Capture. ``N = 256 << FEST.SIZE`` symbols of each polarization are
   written to the capture buffer, one equalizer word per cycle.
2. Load. Two symbols per polarization per cycle are read back, raised to the
   fourth power and written into the FFT memory in bit-reversed order.
3. FFT. ``n = log2(N)`` radix-2 stages of ``N/2`` butterflies, one
   butterfly per cycle per polarization.
4. Peak. The last stage adds the two power spectra as it writes them and
   tracks the peak and the total power.
5. Interpolation. The peak and its two neighbours are read back, their
   complex values pick the side of the peak, two square roots and one
   division (all sequential, one bit per cycle) refine the peak, and the
   result is either handed to the NCO or discarded under the floor.

Both polarizations run in lockstep through the same address sequence, so the
two FFTs share one controller and one twiddle table.

Capture
-------

A capture starts in the cycle after an estimate is started (see Scheduling
below). From then on every valid word at the equalizer output is stored and
counted, and the capture ends with the ``N/PARALLEL``-th stored word. An
invalid word empties the capture, so the next valid word is stored as the
first one again.

The captured sequence is therefore always ``N/PARALLEL`` consecutive valid
words. Symbol ``m`` of it is slot ``m mod PARALLEL`` of stored word
``m / PARALLEL``, and ``x_m`` and ``y_m`` are its two polarizations. The
buffer is ``PARALLEL/2`` single-port RAMs, one per pair of slots, each
``1024/PARALLEL`` words deep and 80 bits wide (two symbols of both
polarizations), so the load can read one slot pair per cycle.

The RAMs write the input word in every capture cycle, valid or not, at the
row of the next stored word. An invalid word is written and left behind,
because the row count returns to 0 and the valid run that completes the
capture writes every row from 0 up. We write this way so that the write
enable depends on the capture state alone and never waits for ``i_valid``,
which comes late from the equalizer. The enable, the row and the load's
read select reach the RAMs from registered copies, one set per group of
four RAMs (``CAP_GROUP_PAIRS``), to keep every control net short at
``PARALLEL`` = 128. The controller sets the copies from its next state, so
they add no cycle to the schedule.

The buffer stays behind ``mrd_ram_1p``. At 32 symbols per clock and above
each RAM is 2,560 bits or less and the wrapper builds it from flops (64
arrays of 640 bits, 40,960 bits in all, at 128). At 16 it tiles each RAM
from macros. A macro buffer does not suit 128: a capture cycle writes 5,120 bits,
no ASAP7 macro of the set is wider than 256 bits, and 20 of the smallest
256-bit macro (64 by 256) would hold 327,680 bits for the 40,960 needed.

Fourth power
------------

For a symbol ``z = a + jb`` (10-bit signed components) the square is rounded
to 12 bits (``Z2_W``) and squared again exactly::

  c = rnd(a*a - b*b, Z2_SHIFT)        Z2_SHIFT = 9
  d = rnd(2*a*b,     Z2_SHIFT)
  u = c*c - d*d
  w = 2*c*d

and ``u + jw`` is the FFT input. The shift is fixed and chosen for the worst
input, a symbol at the corner of the 10-bit range, for which ``|c + jd|`` is at
most 1024.7 and ``|u + jw|`` at most ``1.0014 * 2^20``. That is about half
the largest value of the 22-bit FFT words (``FFT_W``), whatever the format. A
noise-free QPSK point (±143, ±143) gives ``c = 0``, ``d = ±80`` and
``u = -6400``, and a 16QAM outer point (±192, ±192) gives ``u = -20736``.

The fourth powers of symbol ``m`` land at FFT address ``bitrev_n(m)``, the
``n``-bit reversal of ``m``.

FFT
---

The FFT is decimation in time over addresses ``0`` to ``N-1``. Stage ``s``
(1 to ``n``) has span ``h = 2^(s-1)``. Butterfly ``j`` (0 to ``N/2-1``) of the
stage pairs the addresses::

  i0 = ((j >> (s-1)) << s) + (j mod h)
  i1 = i0 + h

and uses twiddle index ``e = (j mod h) << (10 - s)``, the exponent of
:math:`W = e^{-j 2\pi e/1024}`. The twiddle table holds
``TW_COS[e] = round(65536 cos(2 pi e/1024))`` and
``TW_SIN[e] = round(65536 sin(2 pi e/1024))`` for ``e`` = 0 to 511 (18-bit
signed, generated into ``rtl/gen/mrd_twiddle_pkg.sv``), so ``e`` does not
depend on ``N``. With ``C = TW_COS[e]`` and ``S = TW_SIN[e]`` the butterfly
on ``A = X[i0]`` and ``B = X[i1]`` is exact up to one rounding per output::

  t.re = B.re*C + B.im*S
  t.im = B.im*C - B.re*S
  X'[i0] = rnd(A*65536 + t, 17)      per component
  X'[i1] = rnd(A*65536 - t, 17)

The shift of 17 is 16 for the twiddle scale and 1 for the fixed stage scale of
one half. After ``n`` stages address ``k`` holds bin ``k`` of
:math:`X[k] = \frac{1}{N}\sum_m (u_m + j w_m) e^{-j 2\pi m k/N}`, which is
NumPy's ``fft`` divided by ``N``, up to rounding.

A butterfly output is at most half the sum of its input magnitudes plus one
LSB, so no value ever passes ``1.002 * 2^20``, about half the largest value
of the 22-bit words, and nothing saturates. Each stage
adds at most 0.71 LSB of rounding and ``5.4e-6 * M`` of twiddle error to a
value, where ``M`` is the largest input magnitude ``|u + jw|`` of the capture.
An error made at stage ``s`` reaches an output through ``n - s`` halvings
along ``2^(n-s)`` paths, so the gain is one and the stage errors simply add.
Every output bin of both polarizations therefore lies within::

  E = n * (0.71 + 5.4e-6 * (M + n))    LSB, as a complex magnitude

of NumPy's FFT of the same ``u + jw`` divided by ``N``. For noise-free QPSK at
``N`` = 1024 that is 7.5 LSB, against a tone of 6400.

Memory
------

Every butterfly reads two words and writes two words per polarization in the
same cycle. The memory of each polarization is a ping-pong pair of sets, and
each set is two single-port banks of 512 words of 44 bits. Address ``i`` is in
bank ``parity(i)`` (the XOR of its bits) at row ``i >> 1``. Addresses ``i0``
and ``i1`` differ in one bit, so they always sit in different banks, and the
two reads and the two writes of a butterfly never meet on one bank. The load
writes set 0, stage ``s`` reads set ``(s-1) mod 2`` and writes the other set,
so a stage never reads and writes the same set. Between stages the
butterfly pipeline drains before the next stage reads.

Peak
----

While the last stage writes its outputs, the power of bin ``k`` is::

  P[k] = Xx.re^2 + Xx.im^2 + Xy.re^2 + Xy.im^2

(45 bits unsigned, ``POW_W``) from the rounded outputs of both polarizations.
Butterfly ``j`` of the last stage produces bins ``j`` and ``j + N/2``. The peak ``k`` is
the bin of the largest ``P``, and of equal powers the one that comes first in
the order 0, ``N/2``, 1, ``N/2+1``, 2, and so on. The sum ``T`` of all ``N``
powers (56 bits) is formed at the same time.

Floor
-----

The estimate is discarded when the peak does not stand out of the spectrum::

  P[k] * N <= 2^FLOOR_LOG2 * T          FLOOR_LOG2 = 4

that is, when the peak is at most 16 times the mean bin power. A pure tone
gives a ratio of up to ``N``, while Gaussian noise alone gave peaks of 3 to 6
times the mean at every size in the floor test. An all-zero capture is
discarded. A
discarded estimate sets ``FREQ_EST.FLOOR``, raises the ``FEST_FLOOR`` event and
leaves the NCO alone. An accepted estimate clears ``FREQ_EST.FLOOR``.

Interpolation
-------------

The neighbours ``L = P[(k-1) mod N]`` and ``R = P[(k+1) mod N]`` are read back
from the last set, together with the complex bins ``A = X[k-1]``,
``B = X[k]`` and ``C = X[k+1]`` of both polarizations. The side comes from
the sign of::

  S = sum over x and y of  Re[(A - C) * conj(2B - A - C)]

``R`` is used when ``S >= 0``, with ``σ = +1``, and ``L`` otherwise, with
``σ = -1``. Call the chosen power ``Q``. ``S`` is the numerator of
Jacobsen's three-bin estimator summed over the polarizations. We use only
its sign, so the rule needs no division. It is computed exactly from the
22-bit bins (48-bit products), and it is settled long before the square root
of the peak ends.
For a tone between two bins of a rectangular window the magnitudes of the peak
and of the neighbour on the side of the tone are in the ratio
:math:`(1-\delta) : \delta`, so::

  mk = isqrt(P[k])          floor of the square root
  mn = isqrt(Q)
  q  = floor(mn * 2^14 / (mk + mn))     0 when mk + mn = 0

gives the fraction ``δ = σ q / 2^14`` of a bin (``q`` is at most 8192). The
square roots (23 bits) and the quotient (14 bits) are computed bit by bit,
one bit per cycle.

The two neighbours are read on the first port of the FFT memory in two
cycles, ``k-1`` then ``k+1``. Bin ``k`` is read on the second port in the
cycle of the neighbour that lies in the other bank, ``k-1`` when ``k`` is odd
and ``k+1`` when it is even, so the reads still take two cycles.

Frequency word
--------------

The signed bin is ``ks = k`` for ``k < N/2`` and ``ks = k - N`` for
``k > N/2``. Bin ``N/2`` takes its sign from the side: ``ks = +N/2`` with
``σ = -1`` and ``ks = -N/2`` with ``σ = +1``. The fourth power puts the tone
at four times the offset, so the offset is :math:`f = (k_s + \delta)/(4N)`
turns per symbol, and the NCO word (turns per symbol times 2^24, as
``NCO_FREQ``) is::

  v = ks * 2^14 + σ*q
  F = rnd(v, n - 8)                     F = v when n = 8

Because ``q`` is at most 8192, ``|v|`` is at most ``N/2 * 2^14`` and ``F``
lies within ``±2^21``, so the range of the estimator is ±1/8 turn per symbol
at every size. An offset outside it aliases by a quarter turn per symbol,
which the fourth power cannot tell apart. A tone within half a bin of the edge
peaks at bin ``N/2`` from either side, and the side rule puts it on the
right edge. Note that +1/8 and -1/8 are the same fourth-power tone, so an
offset within the error of the estimate of an edge can come out at the other
edge. As an example, at
``N`` = 1024 an offset of 1e-3 turns per symbol puts the tone at bin 4.096,
so ``k`` = 4, ``R`` is chosen, ``q`` is close to 1573 and ``F`` is close to
16777.

For a noise-free tone the interpolation is exact up to the rounding of the
fourth powers, the FFT and the square roots. The side is the weak point.
Taking the larger neighbour power instead of the sign of ``S`` fails
whenever noise lifts the far neighbour over the near one, which happens well
away from the bin centre with 16QAM. ``S`` still has the wrong sign when it
is within the noise of zero, that is, when the tone sits within a few
hundredths of a bin of the peak. The estimate is then off by twice the true
fraction, which is small there.

The estimate must be within 0.05 bin of the true offset for noise-free QPSK,
and within one bin for 16QAM and for QPSK at 10 dB SNR. One bin is
``1/(4N)`` turns per symbol, at most 9.8e-4 (at ``N`` = 256), which is still
inside the ±1e-3 residual that carrier recovery tracks. The fourth power of
16QAM carries only about 15% of its power in the tone, so at ``N`` = 256 the
peak of a 16QAM capture can fall under the floor, most readily near a
half-bin offset and with noise, and the estimate is then discarded.
``FEST.SIZE`` 1 or 2 is meant for 16QAM.

Scheduling
----------

An estimate starts when the estimator is idle and either the one-shot request
from the sequencer is pending, or ``FEST.ENABLE`` is set and the interval
timer has run out. A request that comes while an estimate runs is kept (one
deep) and starts the next estimate when this one ends. A request in the cycle
an estimate starts is served by that estimate.

The interval timer counts microseconds of the 415.04 MHz clock. A microsecond
is 415 cycles, and every 25th microsecond is 416 cycles, so 25 µs are exactly
10,376 cycles. The timer restarts at zero when an estimate starts or
``i_restart`` is high, and saturates at 65535. After ``i_rst_n`` it starts saturated, so setting
``FEST.ENABLE`` starts an estimate at once, and estimates then start every
``FEST.INTERVAL_US`` microseconds, as long as no gap stretches a capture.
A change of ``FEST.SIZE`` is taken at the start of the next estimate, and
clearing ``FEST.ENABLE`` lets an estimate that has started finish.

Without gaps the result strobe comes::

  N/PARALLEL + (n + 1) * N/2 + 5*n + 81

cycles after the cycle of the request. That is 1,289, 2,718 and 5,827 cycles
at ``N`` = 256, 512 and 1024 at 16 symbols per clock (3.1, 6.5 and 14.0 µs),
and fewer at larger ``PARALLEL``. The minimum ``FEST.INTERVAL_US`` of 8, 16
and 32 that the register file enforces is therefore always longer than an
estimate. The fixed part of the count is the load and each stage waiting for
the butterfly pipeline to drain before the next stage reads, the peak
pipeline, and the interpolation (two neighbour reads, 23 + 23 + 14 bit
steps).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_x``, ``i_y``
     - 1, 20 x PARALLEL each
     - Equalizer output word and its valid flag.
   * - ``i_size``, ``i_enable``, ``i_interval_us``
     - 2, 1, 16
     - ``FEST.SIZE``, ``FEST.ENABLE`` and ``FEST.INTERVAL_US``.
   * - ``i_req``
     - 1
     - One-shot request from the sequencer (a pulse).
   * - ``i_restart``
     - 1
     - Acquisition restart from the sequencer (``o_restart`` of mrd_ctl, a
       pulse).
   * - ``o_valid``
     - 1
     - One-cycle strobe of an accepted estimate, to the NCO.
   * - ``o_freq``
     - 24
     - The estimate ``F``, valid with ``o_valid``.
   * - ``o_floor``
     - 1
     - The last estimate was discarded (``FREQ_EST.FLOOR``).
   * - ``o_floor_event``
     - 1
     - One-cycle strobe of a discarded estimate (``FEST_FLOOR``).

With ``NCO_CTRL.MANUAL`` clear the NCO takes ``o_freq`` at ``o_valid`` and
applies it at the next block boundary (:doc:`architecture`). ``FREQ_EST.FREQ``
reads the frequency in force in the NCO.

Restart and reset
-----------------

The sequencer pulses ``i_restart`` for one cycle when acquisition starts over
(:doc:`sequencer`). The estimator acts on it in that cycle:

* The estimate in progress is abandoned, whatever its phase (capture, load,
  FFT or interpolation), and the estimator is idle from the next cycle.
* The abandoned estimate gives neither ``o_valid`` nor ``o_floor_event``,
  even when its result would have come in the cycle after the restart. A
  strobe in the restart cycle itself belongs to an estimate that ended before
  it. It is still given, and the NCO drops it.
* The pending request and a request in the restart cycle are dropped, and no
  estimate starts in the restart cycle.
* The interval timer starts again as at the start of an estimate, so with
  ``FEST.ENABLE`` set the next periodic estimate starts ``FEST.INTERVAL_US``
  microseconds after the restart cycle.
* ``FREQ_EST.FLOOR`` keeps the result of the last estimate that ended.

A request in the cycle after the restart starts a fresh capture, and its
estimate takes the time given under Scheduling. The FFT memory is not
cleared, because the load of the next estimate writes every address.

``i_rst_n`` returns the estimator to idle at once. An estimate in progress is
abandoned with no strobe, the pending request is dropped, the interval timer is
saturated and ``FREQ_EST.FLOOR`` is cleared.
