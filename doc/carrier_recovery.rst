Carrier recovery arithmetic
===========================

Carrier recovery follows the multi-stage serialized blind phase search of
*Low Complexity Carrier Recovery System Design for Baudrate Sampled Coherent
Datacenter Interconnects*, sections II and III. This page gives the
fixed-point arithmetic exactly, so that the reference model and the RTL agree
bit for bit at every ``PARALLEL``. Named constants are those of
``rtl/common/mrd_pkg.sv``.

Conventions
-----------

A received symbol is :math:`r = s\,e^{j\varphi}` where :math:`s` is the
transmitted point. Every estimate is of :math:`\varphi` itself and compensation
multiplies by :math:`e^{-j\hat\varphi}`. The SBPS angle :math:`\hat\varphi` is
the phase of the block at its middle (between symbols 31 and 32), and the
spread :math:`\hat\theta` is positive when the phase rises with the symbol
index. Angles are 16-bit two's complement fractions of a full turn, so
:math:`2^{16}` is :math:`2\pi`, :math:`\pi/2` is 16384 and :math:`\pi/4` is
8192.

Rounding is always round half up: ``rnd(v, f) = (v + 2^(f-1)) >>> f`` on the
exact integer ``v``. ``sat(v, n)`` clamps to the n-bit signed range and
``clamp(v, a, b)`` to ``[a, b]``. Products and sums are exact unless a width is
stated.

Carrier recovery starts at the NCO output. Symbols there are 10-bit signed
(``mrd_sym_t``) with the constellation scale ``QAM_S`` = 64: 16QAM levels are
±64 and ±192, and QPSK levels are ±143, so both formats have the same average
power (:math:`10 S^2`).

Blocks
------

A processing block is 64 consecutive symbols of one polarization. Symbol
``n`` belongs to block ``n >> 6``. Symbols are counted at the carrier-recovery
input, one word of ``PARALLEL`` symbols per cycle whether valid or not, and
symbol 0 is the first symbol of the word taken there at the first rising edge
of ``i_clk`` at which ``i_rst_n`` is high. At 128 a word holds blocks 0 and 1
(slots 0 to 63 and 64 to 127), at 64 one block, and at 32 or 16 a block spans
two or four words. Block 0 of a word is always earlier in time than block 1.
A block is *valid* when every word that holds it is valid. An invalid block
gives no SBPS estimate and no spread or vote update, but its clear flag still
acts. The NCO's new-frequency flag of a block is carried by the block's first
word. Register values outside their legal range are refused at the APB port,
so they never reach these units.

Per-block state (spread sum, vote, quadrant count) is updated block by block
in symbol order. At 128 the two blocks of one polarization in a word are
processed as if one after the other, block 0 first.

Ring classification
-------------------

For a symbol with components ``re`` and ``im`` the squared radius is
``r2 = re*re + im*im`` (20 bits unsigned). In 16QAM a symbol is *inner* when
``r2 < R2_MID_LO`` (21447), *outer* when ``r2 >= R2_MID_HI`` (56149), and
*middle* otherwise. The thresholds are the squared mid-points between the ring
radii :math:`\sqrt2 S`, :math:`\sqrt{10} S` and :math:`\sqrt{18} S`. Inner and
outer symbols are *qualifying*, since their fourth power carries no data
phase. In QPSK every symbol qualifies and ring classification is not used.

SBPS
----

There are ``2 * max(1, PARALLEL/64)`` engines, one per polarization and block
position. Each engine works on the window of the central ``W`` symbols of its
block, ``W = 8 << SBPS.WINDOW`` (8, 16 or 32), which are block symbols
``32 - W/2`` to ``32 + W/2 - 1``. The ring of every window symbol is taken once,
from its input value.

The state entering stage 1 is the window ``z_i = 4 w_i``, which carries
``SBPS_FRAC`` = 2 fraction bits in ``SBPS_W`` = 14 bits and never overflows,
and the angle ``a = 0``. The fraction bits keep the rounding of seven
successive rotations well below the resolution of the last stage. Decision
levels and costs below are in the same quarter-LSB units. Stage ``m`` (1 to 7)
with ``m <= STAGES`` does the following, and a stage beyond ``STAGES`` passes
``z`` and ``a`` unchanged, so the latency never depends on ``STAGES``.

1. Rotate the window by both test angles :math:`\pm\pi/2^{m+2}`, which is
   ``±2^(13-m)`` angle units. With ``C = SBPS_ROT_COS[m-1]`` and
   ``S = SBPS_ROT_SIN[m-1]`` (the cosine and sine times 4096, rounded) and
   ``σ`` = +1 or -1::

     u.re = rnd(z.re*C + σ*z.im*S, 12)
     u.im = rnd(z.im*C - σ*z.re*S, 12)

   This multiplies by :math:`e^{-j\sigma\pi/2^{m+2}}`.
2. Decide every rotated symbol (below) and take the cost
   ``c = |u.re - d.re| + |u.im - d.im|``.
3. Sum the costs over the cost set. In 16QAM, stages 1 and 2 use only the
   window symbols that are qualifying, and the whole window when it holds
   none. Every other stage, and QPSK, uses the whole window.
4. In joint-polarization mode (``MODE.JOINT_POL``) the X and Y engines of the
   same block position add their two sums before the compare, and both take
   the same decision.
5. The positive angle wins when its sum is less than or equal to the sum of
   the negative angle. The winner's rotated window becomes ``z`` and its angle
   is added to ``a``.

The engine output is :math:`\hat\varphi = a`, an odd multiple of
``2^(13-STAGES)`` in ``[-8192, 8192)``. The largest error for noise-free
symbols is :math:`\pi/(4 \cdot 2^{M})` with ``M = STAGES``, plus two
allowances. An ADC code ``c`` that the front end, the equalizer and the NCO
pass unchanged reaches carrier recovery as ``4c`` (:doc:`interface`), so a
noise-free point turned by the carrier phase is rounded to a multiple of four
before SBPS sees it, and its angle moves by up to :math:`4\sqrt{0.5}/r` rad
at radius ``r`` (146 angle units for QPSK, 326 for the 16QAM inner ring).
Each stage also turns by :math:`\arctan(S/C)` of its rounded constants
rather than by :math:`\pi/2^{m+2}`. That differs by up to 1.2e-4 rad per
stage and by at most 2.2 angle units over four stages and 4.4 over seven.
The bound is tested against the true phase with both allowances added, the
first for the smallest radius in the window.

Decisions inside SBPS, for a rotated symbol ``u`` whose input symbol had ring
``g``:

* QPSK: ``d.re = 572`` (4 x 143) when ``u.re >= 0``, else -572, and the same
  for ``im``.
* 16QAM, ``g`` outer: ``d.re = 768`` (4 x 192) when ``u.re >= 0``, else -768,
  and the same for ``im``.
* 16QAM, ``g`` inner or middle: per axis the level is 768 for ``v >= 512``,
  256 for ``0 <= v < 512``, -256 for ``-512 <= v < 0`` and -768 for
  ``v < -512``. When both axes land on ±768 (a corner), the axis with the
  smaller magnitude moves to ±256 with its sign kept: ``d.im`` when
  ``|u.re| >= |u.im|``, else ``d.re``.

Known limitation. A 16QAM window with no qualifying symbol falls back to the
whole window in the coarse stages, where the middle ring has a false minimum
near 36.9 degrees. A WINDOW = 8 window whose eight symbols all come from one
middle-ring class has two zero-cost angles, so no two-angle search can meet
the bound there, and a window that mixes both middle-ring classes misses it
in roughly a third of cases. Windows without a qualifying symbol occur in
1/256 of random 16QAM blocks at WINDOW = 8 and practically never at 16 or 32.
They are counted and excluded from the bound test.

Spread
------

For each block and polarization the spread unit picks a head ``h``, a tail
``t`` and a middle symbol ``mid``. With ``L = SPREAD.RING_L`` (1 to 4):

* QPSK: ``h`` is block symbol 0, ``t`` symbol 63 and ``mid`` symbol 32.
* 16QAM: ``h`` is the lowest-indexed qualifying symbol among 0 to ``L-1``,
  ``t`` the highest-indexed qualifying symbol among ``64-L`` to 63, and
  ``mid`` the lowest-indexed qualifying symbol among 32 to ``32+L-1``.

A valid block has a *spread sample* when it has both ``h`` and ``t``, a
*head direction sample* when it has both ``h`` and ``mid``, and a *tail
direction sample* when it has both ``mid`` and ``t``.

Each chosen symbol is raised to the normalized fourth power::

  z2.re = re*re - im*im
  z2.im = 2*re*im
  u     = clamp(rnd(z2 * K, 16), -16384, 16383)     (each part, 15 bits)
  v.re  = clamp(rnd(u.re*u.re - u.im*u.im, 12), -32768, 32767)
  v.im  = clamp(rnd(2*u.re*u.im, 12), -32768, 32767)

where ``K`` is ``SPREAD_K_QPSK`` (6554) in QPSK, and in 16QAM
``SPREAD_K_INNER`` (32768) or ``SPREAD_K_OUTER`` (3641) by the symbol's ring.
A noise-free symbol gives ``|v| = 4096``. The spread sample is the cosine of
four times the phase change from head to tail::

  c = clamp(rnd(vh.re*vt.re + vh.im*vt.im, 12), -4096, 4096)

together with the sine term of the same product::

  s = clamp(rnd(vh.im*vt.re - vh.re*vt.im, 12), -4096, 4096)

so that ``(c, s)`` is :math:`h^4 \overline{t^4}` scaled to 4096, whose angle
is minus four times the spread. The head direction sample is positive when
``vmid.im*vh.re - vmid.re*vh.im >= 0`` and negative otherwise, which is the
sign of :math:`\mathrm{Im}\{m^4 \overline{h^4}\}`. The tail direction sample
is positive when ``vt.im*vmid.re - vt.re*vmid.im >= 0``, the sign of
:math:`\mathrm{Im}\{t^4 \overline{m^4}\}`.

The vote is long because a single direction sample is unreliable at the
operating point. In QPSK at 9.95 dB with dfTs = -7.15e-4 the head-to-middle
fourth-power angle is about 0.58 rad against a noise of about 1.3 rad, so one
sample has the right sign in only about 65% of blocks. A vote of 127 such
samples has a mean of about 37 and a standard deviation of about 11, and
over 2^22 symbols it wanders through zero. A wrong sign moves the lead/lag
difference by twice the spread, which leaves about 0.2 rad of the
unwrapper's margin at that offset, and the unwrap history (below) doubles that
cost again to four times the spread. The vote therefore holds both halves of
the last 511 blocks or so, 1023 samples, which puts its mean about 10
standard deviations from zero there and about 3 at 2.5e-4, where a wrong
sign costs 0.4 rad.

We average the complex product rather than the cosine alone. Noise on the
symbols shrinks the mean of ``c`` as well as turning it, so the arccos of a
mean cosine reads well above zero at zero residual (about 0.27 rad in 16QAM
at 16.5 dB). The angle of the mean of ``(c, s)`` is not biased by noise that
is symmetric about the true angle, so we normalize the mean vector to unit
length before the arccos table.

Each polarization keeps two running sums ``SC`` and ``SS`` of the last
``2^A`` spread samples (``A = SPREAD.AVG_LOG2``, 0 to 9), a count of samples
held (0 to ``2^A``), a delay line of past ``(c, s)`` pairs and a vote over the
last ``VOTE_LEN`` (1023) direction samples. A block is processed in this
order:

1. Clear. When the block carries the NCO's new-frequency flag, or its
   ``AVG_LOG2`` differs from that of the block before it, the sums, the count
   and the vote are emptied. The first block after reset has nothing to
   compare with and starts from the empty state anyway.
2. Sum. With a spread sample, ``SC`` adds ``c`` and ``SS`` adds ``s``. When
   the count is already ``2^A`` the sums also subtract the pair taken ``2^A``
   samples earlier, otherwise the count goes up by one. Both sums fit in 23
   bits signed.
3. Vote. The head direction sample and then the tail direction sample, each
   where the block has it, enter the vote, which drops its oldest entry when
   it holds ``VOTE_LEN``.
4. Output. While the count is below ``2^A`` the block's tracking spread
   :math:`\theta_t` and its spread :math:`\hat\theta` are both zero.
   Otherwise the cosine ``q`` of the mean vector is formed as below, the
   table index is ``(q + 4096) >> 3``, and the magnitude is
   ``ACOS_TABLE[index]``. Entry ``i`` holds
   :math:`2^{16}/(2\pi) \cdot \arccos((8i + 4 - 4096)/4096)/4`, rounded half
   away from zero. Near zero the table is coarse (its last entry is 115, about
   0.011 rad), so when ``q >= 4032`` the magnitude is taken from the sine
   instead, as ``rnd(p0*2608, 12)`` with ``p0`` below. The sign comes from the vote, which is positive when the
   held entries sum to zero or more, and gives :math:`\theta_t`. The spread
   :math:`\hat\theta` is :math:`\theta_t`, or zero when the magnitude is below
   ``SPREAD.DEADZONE``. While the vote is empty, :math:`\hat\theta` takes
   the positive sign as above but :math:`\theta_t` is zero, because the
   unwrapper must not follow a guessed sign (this happens in 16QAM when the
   first spread samples come from blocks without a qualifying middle
   symbol).

The cosine of the mean vector is taken without a divide. Let ``a = |SC|``,
``b = |SS|`` and ``m = max(a, b)``. When ``m`` is zero, ``q = 4095``.
Otherwise, with ``n`` the position of the leading one of ``m`` (bit 0 is
position 0)::

  a1 = a >> (n - 11),  b1 = b >> (n - 11)     when n >= 11
  a1 = a << (11 - n),  b1 = b << (11 - n)     when n <  11
  E  = a1*a1 + b1*b1                          (2^22 <= E < 2^25)
  F  = E >> 2 and k = 1 when E >= 2^24, else F = E and k = 0
  R  = RSQRT_TABLE[(F >> 14) - 256]
  q0 = min(rnd(a1*R, 12 + k), 4095)
  q  = q0 when SC >= 0, else -q0
  p0 = min(rnd(b1*R, 12 + k), 4095)

When ``m`` is zero, ``p0`` is zero as well. ``p0`` is the sine of the mean
angle scaled to 4096, and ``2608/4096`` turns it into angle units of the
spread (:math:`2^{16}/(2\pi \cdot 4 \cdot 4096)`). Below ``q = 4032``
(:math:`4\theta` under 0.18 rad) the arcsine differs from its argument by
less than 3 angle units of spread. ``RSQRT_TABLE`` has 768 entries, and entry ``j`` holds
:math:`\mathrm{round}(2^{24}/\sqrt{(j + 256.5) \cdot 2^{14}})`, which lies
between 4096 and 8192. The shift keeps the larger of ``a1`` and ``b1`` in
``[2048, 4096)`` and drops the bits below, so ``q`` is within about 0.12% of
the exact cosine, under 0.001 rad of spread at the 0.1 rad deadzone. A
``SC`` that is zero or positive counts as positive.

Both results are the block's phase change from its head to its tail, in
``[-8192, 8192]``. The section angles take :math:`\hat\theta`, so the deadzone
keeps noise out of the compensation at a small residual, and the unwrapper
takes :math:`\theta_t`, which follows the residual below the deadzone as
well. Because the table is indexed by the cosine, a spread beyond
:math:`\pi/4` (a fourth power beyond :math:`\pi`) folds back and its magnitude
saturates without a sign error. A block without a spread sample leaves the sums
unchanged, and one without a direction sample leaves the vote unchanged. An
empty vote counts as positive, so right after a clear the sign is positive
until direction samples arrive.

Unwrap
------

Each polarization keeps a history angle :math:`\varphi_h` (16 bits signed),
the previous block's tracking spread :math:`\theta_p` and a quadrant count
``k`` (modulo 4), all zero after reset. The history is the middle phase of the
last block, in the frame of the count ``k``, and the lead/lag comparison of
*Low Complexity Carrier Recovery System Design for Baudrate Sampled Coherent
Datacenter Interconnects*, section II-C, is made against it. Every block,
with an estimate or without, updates the state in symbol order. It also
keeps an advance :math:`\delta`, the mean step of the SBPS angle from one
block to the next (below). The rules take the block's own advance
:math:`\delta_b`, which is :math:`\delta` as it stands after the block's
new-frequency step and before the block's own pair.

For a block with an SBPS estimate :math:`\hat\varphi` and tracking spread
:math:`\theta_t`::

  D2   = 2*(φh - φ) + θp + θt        when θt is not zero
  D2   = 2*(φh - φ) + 2*δb           when θt is zero and b >= 2
  D2   = 2*(φh - φ)                  when θt is zero and b < 2
  step = +1 when D2 > 16384, -1 when D2 < -16384, else 0
  k    = (k + step) mod 4
  φh   = φ + ((D2 - 32768*step + 2) >>> 2)     when θt is not zero
  φh   = φ                                    when θt is zero
  θp   = θt

``D2`` is twice the lead of the history, :math:`\varphi_h + \theta_p/2`,
minus the lag of this block, :math:`\hat\varphi - \theta_t/2`. The step is
that difference rounded to a multiple of :math:`\pi/2` and limited to ±1, with
an exact tie giving no step. The new history lies halfway between the block's
own angle and the angle the old history predicted for it, in the frame of the
new count. One outlying estimate therefore moves the next comparison by half
its error rather than all of it. In 16QAM an SBPS estimate can be 0.6 rad off
its neighbours under noise, and with the block's own angle as the history the
comparison with the next block then crossed the threshold a second time and
left the count a quarter turn off. The halfway history lags a drift that the
prediction leaves out by one block's advance, so ``D2`` settles at four
times the missing drift instead of twice.

While :math:`\theta_t` is zero (the average fills, the vote is empty, or
the spread rounds to zero) the history is the block's own angle, as in the
paper, and the advance stands in for the spread. ``D2`` is then twice the
history moved on by one block's advance, minus the block's angle. Without
the advance each comparison would carry one block of residual advance
(0.4 rad at dfTs = 1e-3) and leave only :math:`\pi/4` minus that for noise.
Until two batches are complete (``b < 2``) the advance is zero, a value
carried across a far change, or a single step, so the comparison goes
without it. With the small batches that follow, the term adds some noise at
a residual near zero, most at WINDOW 8 in 16QAM, while at a large residual
it removes most of the wrong counts. The history stays within [-12288, 12287] and
``D2`` within ±57342, so 16 bits signed hold the history and 17 bits signed
hold ``D2``.

Advance
~~~~~~~

Each polarization keeps the advance :math:`\delta` (14 bits signed), a batch
sum ``U`` (22 bits signed), a batch count ``m`` (0 to 255), a batch size
exponent ``b`` (0 to ``ADV_LOG2_MAX`` = 8), the angle :math:`\varphi_l` of
the last block with an estimate and a pair flag, all zero after reset. Every
block updates them in symbol order, after a restart has acted on the
history and count:

1. New frequency. When the block carries the NCO's new-frequency flag with
   the step ``Δ`` (``freq_step``, below), its own advance :math:`\delta_b`
   is the low 14 bits of :math:`\delta - ((Δ + 1) >>> 1)` read as a signed
   number, because half of the step into the flagged block runs at the old
   frequency. Then :math:`\delta` becomes the low 14 bits of
   :math:`\delta - Δ` read as a signed number and the pair flag is
   cleared. When the flag's ``freq_far`` bit is set, ``U``, ``m`` and ``b``
   are cleared as well. A block without the flag has
   :math:`\delta_b = \delta`.
2. The block's comparison or prediction takes :math:`\delta_b`.
3. A block with an estimate: when the pair flag is set, the innovation
   ``e`` is the low 14 bits of :math:`\hat\varphi - \varphi_l - \delta`
   read as a signed number (the step less the advance, wrapped into
   ``[-8192, 8192)``), and::

     U = U + e
     when m + 1 = 2^b:  δ = low 14 bits of δ + ((U + ((1 << b) >> 1)) >>> b),
                        U = 0,  m = 0,  b = min(b + 1, ADV_LOG2_MAX)
     otherwise:         m = m + 1

   Then :math:`\varphi_l = \hat\varphi` and the pair flag is set.
4. A block without an estimate clears the pair flag.

The advance is thus the advance before plus the rounded mean innovation of
the last complete batch, and the batches grow from one pair after reset to
256. Without gaps the steps of a batch come from consecutive blocks, so
their sum is the last angle minus the first, and the mean carries the noise
of two SBPS angles divided by the batch size. A gap inside a batch adds the
noise of two more angles. We wrap the step less the advance rather
than the step itself, so that only an error of :math:`\pi/4` from the
expected step wraps. At dfTs = 1e-3 the step is already 0.40 rad, and a
16QAM estimate 0.4 rad off its neighbours would otherwise wrap one of its
two steps and move the sum by a quarter turn. ``U`` stays within
:math:`\pm 2^{21}`.

The NCO removes a line offset of ``F`` (turns per symbol times 2^24, as
``NCO_FREQ``), so the angle advances per block by a quarter of the
residual, and a new frequency changes the advance by a quarter of its
change. With the flag, mrd_nco sends ``freq_step``, the low 14 bits of
``(F_new - F_old + 2) >>> 2`` read as a signed number, where ``F_old`` is the
frequency of the block before the flagged one. It sets ``freq_far`` when
that rounded change lies outside ``[-8192, 8191]``. For a smaller change
:math:`\delta - Δ` is the advance at the new frequency, modulo a quarter
turn like the SBPS angle, so the prediction needs no new pair. The step
into the flagged block mixes the two frequencies and is not used (the pair
flag is cleared). On the symbol grid the flagged block's own advance moves by
63/128 of ``Δ`` rather than half, because symbol 0 of the flagged block is
still reached by an ``F_old`` increment and its middle lies 31.5 increments
after the change. The half step is therefore off by ``Δ/128``, at most 64
units (0.006 rad). The open batch is kept across such a flag, because the
advance and the carrier both move by ``Δ``, so an innovation before the flag
and one after it measure the same error of the advance. This matters when
flags come more often than a full batch closes. With PARALLEL 16,
``FEST.SIZE`` 0 and ``FEST.INTERVAL_US`` 8 the NCO flags about every 830
blocks, and once more than about 14% of the words are invalid these hold
fewer than 256 pairs. If every flag cleared the batch, no batch would close
any more and the advance would keep the drift of the line between flags for
good. A far change (an eighth of a turn per block or more, a change of the
NCO frequency beyond about 1.95e-3 turn per symbol) comes from acquisition,
a restart or a manual write far from the line's offset, where the old
advance can be noise, so the batches start again from one pair. For such a
change the half step of the flagged block is not half the true change
either. A restart keeps the advance, its
batch, the last angle and the pair flag, because the carrier runs on
through it. When the restart also sets the NCO to zero (``NCO_CTRL.MANUAL``
clear), that block is flagged and the flag acts as above.

Prediction
~~~~~~~~~~

A block without an estimate (an invalid block) has its middle phase
predicted from the history and the advance::

  a    = φh + δb
  step = +1 when a >= 8192, -1 when a < -8192, else 0
  k    = (k + step) mod 4
  φh   = a - 16384*step
  θp   = θt

The prediction takes :math:`\delta_b` at every ``b``, while ``D2`` leaves it
out below ``b = 2``. A predicted block has no angle of its own, so the
advance is all it has, and right after a far change the old advance moved by
the NCO's step is still exact for the part of the step that the NCO made.
``D2`` has the block's angle and only needs the advance as a correction, so
it does without one that rests on a single pair.

Sections
~~~~~~~~

The block is split into ``N = 1 << SPREAD.SECTIONS`` sections (1, 2, 4, 8 or
16) of ``64/N`` symbols. Its angle :math:`\varphi_c` is :math:`\hat\varphi`
for a block with an estimate and the new :math:`\varphi_h` for a block
without one, and its spread is :math:`\hat\theta` in either case. Section
``q`` (0 to ``N-1``) is rotated by::

  off   = (θ*(2q + 1 - N) + N) >>> (log2(N) + 1)
  alpha = (φc + off) mod 2^16
  idx   = ((alpha + 32) >> 6) mod 1024
  y.re  = rnd(r.re*COS_TABLE[idx] + r.im*SIN_TABLE[idx], 12)
  y.im  = rnd(r.im*COS_TABLE[idx] - r.re*SIN_TABLE[idx], 12)

where ``off`` is :math:`\hat\theta (2q+1-N)/(2N)` rounded half up, and
``COS_TABLE[i]`` and ``SIN_TABLE[i]`` hold :math:`4096\cos(2\pi i/1024)` and
:math:`4096\sin(2\pi i/1024)`, rounded half away from zero. The quadrant is
then applied by swap and negate, multiplying by :math:`e^{-jk\pi/2}` with the
block's new count: ``k = 1`` gives ``(y.im, -y.re)``, ``k = 2`` gives
``(-y.re, -y.im)`` and ``k = 3`` gives ``(-y.im, y.re)``. Outputs are 11-bit
signed (``mrd_cr_sym_t``) and never overflow.

Blocks without an estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~

A block gets an SBPS estimate only when every word that holds it is valid.
At 64 and 128 a block lies inside one word, so a block without an estimate
has no valid symbol and nothing of it is decided, but its prediction still
carries the history and the count across the gap. At 16 and 32 a block spans
four or two words, and the valid words of a block with one invalid word are
still decided with the predicted angle. With one word in ten invalid at 16,
a third of the blocks have no estimate (1 - 0.9^4).

The prediction moves the history by the advance once per block, so after a
run of ``g`` blocks without an estimate its error is ``g`` times the error
of the advance, plus whatever the carrier phase did that no drift describes.
The advance is a mean over up to 256 consecutive steps, so its error from
noise on the SBPS angles is that of two angles divided by the batch size.
At a residual of zero the steps average to zero and a run keeps the phase.
The tracking spread is no such estimate. Its magnitude comes from the
arccos of an average of a few head and tail samples and its sign from the
vote, so at a small residual it has a floor from the noise of the average
(about 90 angle units rms in 16QAM and 55 in QPSK at 20 dB with 512
samples) and a random sign, and a
prediction built from it drifts by that much every block. The advance
also does not depend on ``AVG_LOG2``, so a short spread average, whose
tracking spread in 16QAM comes from few samples, does not move the
prediction.

What no prediction follows is the phase noise of the lasers. At 0.5 MHz
total linewidth and 53.125 GBd the carrier phase walks by 0.062 rad rms per
block, so across a run of ``g`` blocks it moves by :math:`0.062\sqrt{g}`
rad rms, and runs of a few tens of blocks reach :math:`\pi/4` with a
probability that a prediction cannot lower. The advance lags a residual
that changes without a new-frequency flag by up to two batches (512 pairs
at full size, and more blocks when some have no estimate), with or without
near flags in between. During that
time a run of ``g`` blocks without an estimate is off by ``g`` times the
change of the advance, so it leaves the count a quarter turn off once
``g`` times the change of dfTs passes 1.95e-3 (for example 20 blocks after
an unflagged change of 1e-4). Right after reset or a far new frequency the
advance rests on a few pairs, and the first batch is a single step.

The floating-point model follows the same rule. The table gives its bit
errors with random invalid words after the first 2^17 symbols, no noise and
the register defaults, and in the clear rows a clear every 1024 blocks from
the first gap on, a new frequency and a change of ``AVG_LOG2`` (9 to 8 and
back) in turn, with the residual unchanged.

.. list-table::
   :header-rows: 1

   * - Format, PARALLEL
     - dfTs
     - Invalid words
     - Bits compared
     - Errors, slips, losses
   * - QPSK, 16
     - 1e-4, 2e-4, 5e-4, 1e-3
     - 0 to 20%
     - 5.58e7
     - 0
   * - 16QAM, 16
     - 1e-4, 2e-4, 5e-4, 1e-3
     - 0 to 20%
     - 1.12e8
     - 0
   * - QPSK, 128
     - 2e-4, 5e-4, 1e-3
     - 5%, 10%
     - 8.6e6
     - 0
   * - QPSK, 16, clears
     - 1e-4, 2e-4, 5e-4, 1e-3
     - 0 to 20%
     - 1.30e8
     - 0
   * - 16QAM, 16, clears
     - 1e-4, 2e-4, 5e-4, 1e-3
     - 0 to 20%
     - 2.60e8
     - 0

The figures come from::

  python3 dv/model/mrd_gap_errors.py --format 0
  python3 dv/model/mrd_gap_errors.py --format 1
  python3 dv/model/mrd_gap_errors.py --format 0 --parallel 128 --dfts 2e-4 5e-4 1e-3 --invalid 0.05 0.1 --seeds 1
  python3 dv/model/mrd_gap_errors.py --format 0 --symbols 1048576 --clear-blocks 1024
  python3 dv/model/mrd_gap_errors.py --format 1 --symbols 1048576 --clear-blocks 1024

With noise the model still slips in rare runs inside a refill. At the SNR
of BER 1e-3 with 0.5 MHz linewidth, dfTs = ±1e-3, 5% and 10% invalid words
(random or in bursts of 7) and a clear every 1024 blocks, 16 points of
2^20 symbols gave 2 slips, both in QPSK at +1e-3 with 10% random invalid
words, 526 and 627 blocks after a clear::

  python3 dv/model/mrd_gap_errors.py --format 0 --snr 9.95 --lw 0.5e6 --dfts 1e-3 -0.001 --invalid 0.05 0.1 --clear-blocks 1024 --symbols 1048576 --seeds 4
  python3 dv/model/mrd_gap_errors.py --format 0 --snr 9.95 --lw 0.5e6 --dfts 1e-3 -0.001 --invalid 0.05 0.1 --burst 7 --clear-blocks 1024 --symbols 1048576 --seeds 4

and the same two with ``--format 1 --snr 16.88``.

At a high SNR the walk is what makes bit errors with random invalid words,
even in runs of one or two blocks, and the blocks with an estimate have
none. In 16QAM at 26 dB with 0.5 MHz, dfTs = -2e-4 and one word in ten
invalid at 16, the model gives a BER of 1.5e-4 at the register defaults and
2.0e-4 with ``RING_L`` 1, ``AVG_LOG2`` 3, ``WINDOW`` 1, seven stages and
two sections, all of it in the valid words of blocks without an estimate.
About half of it would remain with any prediction from past blocks.
Starting from the last block's own angle with the true advance gives
7.6e-5 and 8.0e-5 on the same lines, and the walk alone predicts 7.8e-5 for
a starting angle 0.02 rad rms off (``dv/model/mrd_walk_ber.py``). The rest
comes from the history. After a block with a tracking spread it lies halfway between the
block's angle and the old prediction, so it keeps half of the walk that the
old prediction missed. In the steps of the top-level sweep that had a
tracking spread it was 0.03 to 0.06 rad rms off the carrier, where the SBPS
angles were 0.016 to 0.038 rad off. With ``AVG_LOG2`` 0 and ``RING_L`` 1 the
tracking spread of a single sample makes it worse, 2.9e-4 to 5.0e-4 at
25.8 dB with a slip in 2^20 symbols at six of the eight settings tried.
Predicting the first block of a run from the last block's own angle
instead, with everything else unchanged, gives 8.2e-5 and 8.7e-5 at the two
settings at 26 dB, and 1.0e-4 without the slip at the worst of the eight.
At the SNR of BER 1e-3 (the random rows of the refill points above, two
seeds) it has 2 to 6% fewer errors in predicted blocks and no slip either,
and the noise-free rows tried stay at zero::

  python3 dv/model/mrd_gap_errors.py --format 1 --snr 26 --lw 0.5e6 --dfts=-2e-4 --invalid 0.1 --seeds 8 --predict spec
  python3 dv/model/mrd_gap_errors.py --format 1 --snr 26 --lw 0.5e6 --dfts=-2e-4 --invalid 0.1 --ring-l 1 --avg-log2 3 --window 1 --stages 7 --sections 1 --seeds 8 --predict spec
  python3 dv/model/mrd_gap_errors.py --format 1 --snr 25.8 --lw 0.5e6 --dfts=-2e-4 --invalid 0.1 --ring-l 1 --avg-log2 0 --window 2 --stages 4 --skip 65536 --predict spec
  python3 dv/model/mrd_walk_ber.py --base-error 0.02

and the same with ``--predict known`` and ``--predict last``.

Configuration per block
-----------------------

``FORMAT``, ``JOINT_POL``, ``STAGES``, ``WINDOW``, ``AVG_LOG2``, ``RING_L``,
``DEADZONE`` and ``SECTIONS`` are per-block settings. A commit marks the word
and slot where new settings begin (``mrd_side_t.commit`` and
``commit_slot``), and a block uses the new settings when it starts at or after
that symbol. A block that straddles the point keeps the old settings.

Restart
-------

A restart (``ACTION.RESTART`` or the sequencer) is a one-cycle pulse. A pulse
in cycle ``t`` acts on every block whose last word is at the carrier-recovery
input in cycle ``t`` or later. Those blocks see the spread sums, counts and
votes and the unwrap history, previous tracking spread and quadrant counts as
after reset, while the advance, its batch, the last angle and the pair flag are kept
(Advance). Blocks whose last
word entered before cycle ``t`` finish under the old state. Each unit delays
the pulse to the pipeline stage where its state is updated, so the rule holds
although the state sits deep in the pipeline.

Timing
------

Let a block's last word be at the carrier-recovery input in cycle ``t``.
Its SBPS angles and its spread values are available in cycle
``t + LAT_SBPS`` (30). A data word that enters in cycle ``u`` leaves the
unwrap unit in cycle ``u + lat_cr(PARALLEL)``, which is
``words_per_block - 1 + LAT_SBPS + LAT_UNWRAP``: 36 at 64 and 128, 37 at 32
and 39 at 16.

Error rate at the test points
-----------------------------

The carrier recovery costs some SNR against coherent detection, and the
16QAM test points with impairments show it. The table gives 16QAM error
rates at the register defaults (six stages, a window of 32, four sections).
The model columns come from the floating-point model on a NumPy plant
(``dv/model/mrd_float_plant.py``, eight seeds of 2^19 symbols per
polarization, the first 2^16 left out), and the RTL column from the
top-level testbench at 16 over 2^20 symbols (2^18 in the last row).

.. list-table::
   :header-rows: 1

   * - Plant
     - AWGN
     - Model, true phase removed
     - Model
     - RTL
   * - 18 dB, dfTs = 1e-4, 0.5 MHz, ISI 0.05, skew 0.02
     - 1.43e-4
     - 1.00e-3
     - 1.47e-3
     - 1.43e-3
   * - The same without ISI and skew
     - 1.43e-4
     - 1.46e-4
     - 2.7e-4
     - 2.8e-4
   * - 19 dB, dfTs = 1e-3, 0.5 MHz
     - 2.52e-5
     - 2.8e-5
     - 1.15e-4
     - 1.27e-4

The first row is dominated by the ISI, which the test leaves in the signal
because it keeps the centre-spike taps. With the true phase removed the
model already has seven times the AWGN rate, and the carrier recovery adds
about 0.35 dB on top, 1.8 dB in all. Seven stages, one or sixteen sections,
no ADC rounding, or the front-end estimators turned off change the rate by
less than the counting noise. The noisy test therefore takes its upper
bound from the model at 0.2 dB less SNR (1.7e-3 at 17.8 dB) instead of
from an AWGN penalty.

At dfTs = 1e-3 the steady-state cost is 0.86 dB. About a third of it comes
from turning each quarter block by one angle, and sixteen sections bring the
model to 7.3e-5. Note that the spread is zero until its average holds
2^AVG_LOG2 samples, which takes about 670 blocks in 16QAM because a block
without a qualifying head or tail gives no sample. Until then each block is
turned by one angle and its edges are up to 0.2 rad off. Frame lock comes
well before that (about 24,000 symbols at 16), so a count started at lock
reads 3.3e-4 over 2^18 symbols. The traffic tests start counting after
twice the average length.
