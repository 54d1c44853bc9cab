Loop coefficient design
=======================

A bank is designed from a digital band-stop filter. We take the band-stop
design of SciPy (``butter``, ``cheby1``, ``cheby2`` or ``ellip`` with
``btype='bandstop'``) of half the modulator order, with band edges at the
carrier plus and minus half the bandwidth, and use it as the noise transfer
function after scaling it to ``NTF(inf) = 1``. The scaling only sets the gain
to one in the zero-pole-gain form, so the zeros and poles are exactly those of
SciPy. The design code is ``dv/model/hkmodel/coef.py``.

Design steps
------------

The NTF zeros come in conjugate pairs on the unit circle. Each pair at ``w_i``
gives one resonator with ``K_i = -2 cos(w_i)``. The resonator chain then fixes
the denominator ``D(z)`` of ``L``, and the numerator ``N(z)`` is a linear
combination of the transfer functions from ``u`` to each state. Because
``NTF = D / (D + N)``, we match the coefficients of ``D + N`` to the SciPy
denominator, which gives 2M linear equations for the 2M feedforward
coefficients ``alpha_i`` and ``beta_i``.

The state scales come from the floating-point loop. We run it with a tone of
amplitude 0.5 at the carrier, halving the amplitude while the states exceed
1e6. If every level exceeds it, we take the run at 0.5 with a bound of 1e12,
because the last resonators near the band edges reach 1e8 in a bounded loop.
We then pick for each resonator the smallest ``sigma_i`` that keeps the
observed state maximum below 1 after scaling. This first choice is capped at
15, so that ``CFG`` bits 27:24 stay clear, and lowered where ``a_i = alpha_i
2^sigma_i`` or ``b_i = beta_i 2^sigma_i`` would pass 896, the largest word. We
keep it when the bank prepares with a threshold above every scaled state
maximum.

Otherwise we search. The derived constants scale exactly with the state
scales (F by ``2^(sigma_l - sigma_i)``, G by ``2^-sigma_i``, R by
``2^sigma_l``, h not at all), so one floating-point set of F, G, R and h
predicts the constants, row sums and threshold exponent of every scale vector.
We rank all vectors in a window of eight below the wanted scales by threshold
headroom (the exponent minus the largest scaled state maximum, in octaves),
drop those with a constant past the 24-bit range, a feedforward word past 896
or a scale step down of more than 15, and quantize the best eight in turn
until one prepares. Near the band edges this is what picks scales above 15.
For example the Butterworth bank at 0.02 with bandwidth 0.01 and order 8 gets
``sigma = (5, 12, 20, 29)`` with a threshold of 8.0 (see Band edges).

Quantization to three-digit words is done in this order:

1. ``K_c`` is the mean of the ``K_i``, rounded to a six-digit value as
   ``KC0`` (nearest word) plus ``KC1`` (nearest word to the remainder).
2. Each ``D_i`` is the nearest word to ``K_i - K_c``. Rounding to the nearest
   word is also the best choice for the zero frequency, because each zero
   depends on its own ``K_i`` only.
3. ``alpha_i`` and ``beta_i`` are solved again for the realized ``K_i``, so the
   poles would be exact with unquantized feedforward words.
4. For each ``a_i`` and ``b_i`` we take the word just below and just above the
   wanted value and try every combination (at most 256 for order 8). The
   combination with the smallest maximum deviation of ``|NTF|`` from the design,
   over 4096 frequencies, is kept.

The result is a register image (``CFG``, ``KC0``, ``KC1``, ``D0`` to ``D3``,
``A0`` to ``A3``, ``B0`` to ``B3``) and the realized coefficients, realized
zero frequencies and the NTF deviation. The threshold and the error flag come
from the bit-exact expansion engine in ``dv/model/hkmodel/loop.py``.

Word format
~~~~~~~~~~~

A digit position is a 6-bit two's complement number, and positions -8 to 31
weigh 2^9 down to 2^-30. The negative positions are there for the feedforward
words. Without them a word stops at 3.5, so an ``alpha_i`` of 2.3 caps
``sigma_i`` at 0 and leaves the scaled state far above 1. The word table of the
design tool lists the encodings with positions 0 to 31 first, so a value that
has both kinds is written with bit 5 clear.
The inverse Chebyshev bank of order 8 at 0.4 uses one, ``A0 = 0xC481FF`` (the
digits -4, +1 and -1/8, where ``0xFF`` is -4 at position -1).

Each state scale has a fifth bit in ``CFG`` bits 27:24. The order-6 and order-8
chains near DC or Nyquist spread their state maxima over 2^20 and more, which
four bits cannot cover. The engine shifts ``p_(i-1)`` left by at most 15
places into the 64-bit sum, so a scale that steps down by more than 15 is an
error, and the design tool never picks one.

Threshold rule
~~~~~~~~~~~~~~

The rule bounds a state entry by ``SF * THR + 3 * SG`` and a base value by
``SR * THR + 3 * SH + 2^20``, with 2^7 LSBs for rounding. The factor 3 is the
largest ``|x - y|``, because x can be 2 in magnitude. The state bound is 2^25
LSBs, half of the 26-bit state range, and the base bound is 2^28 LSBs, half of
the 29-bit base range. The checker ``hk_lf_sva`` asserts both in every loop
test. The overload limit on base values is 2^27, so a base value between 2^27
and 2^28 is caught as an overload and never wraps.

The base word was 28 bits wide before, with bounds of 2^24 and ``3 * 2^25``.
That rule gave the inverse Chebyshev test point of order 4 only a threshold of
2.0, because ``3 * SH`` alone took 279 of the 384 that a base value could
reach. With the wider word the same bank qualifies at e = 4.

The bound is a worst case over all inputs. ``loop_full_scale`` drives every x
to +2 or -2 on the test bank that uses the largest share of its bound, and
its ``pre.log`` names that bank and the share (``butter_0.076_0.015_4``,
98.0 %).

Example
~~~~~~~

The elliptic bank at 0.1 with bandwidth 0.01 and order 6 has its zeros at
0.09949, 0.09989 and 0.10030 of the output rate (SciPy 0.09949, 0.09989 and
0.10030, largest difference 9e-7). The observed state maxima 4.6, 82 and 5007
give ``sigma = (3, 7, 13)``, so ``CFG = 0x000D7302``. The maximum NTF magnitude
deviation is 0.035 and the threshold is ``2^23`` LSBs (32.0). ``make loop-snr``
prints the scales, the threshold, the zero error and the deviation of every
test point.

.. list-table::
   :header-rows: 1

   * - register
     - value
     - digits
   * - ``KC0``
     - ``0xC4C2C1``
     - -1, -1/2, -1/8
   * - ``KC1``
     - ``0x8D8A89``
     - 2^-8, 2^-9, 2^-12
   * - ``D0``
     - ``0x908BC9``
     - -2^-8, 2^-10, 2^-15
   * - ``A0``, ``B0``
     - ``0xCBC981``, ``0xC6C4C1``
     - 1, -2^-8, -2^-10 and -1, -1/8, -1/32

Floating-point loop and SNR
---------------------------

``dv/model/hkmodel/floatloop.py`` runs the single-path equations with the
quantized coefficients in double precision. The inner loop is a small C file
compiled with ``gcc -O2`` into ``build/loop`` and loaded with ``ctypes``. The
overload rule is the same as in the hardware: the scaled states are tested at
every eighth sample against the bank threshold, and a state beyond it restarts
the loop with zero state eight samples later.

The in-band SNR uses a Hann window over 65536 samples and a tone on an odd FFT
bin next to the carrier. The signal is the power in the tone bin and three bins
either side. The noise is the power of the other bins between the carrier
minus and plus half the bandwidth, scaled up for the bins taken by the signal.

The linear prediction treats the quantizer as ``y = kappa v + e``. We take the
least-squares gain ``kappa = E|v| / E[v^2]`` from the same run and assume
``e`` white with the remaining power ``1 - kappa E|v|``. The predicted
in-band noise is that power integrated over the band through
``D / (D + kappa N)``. Note that ``kappa`` depends on the input amplitude, so
the prediction is made at the amplitude 10 dB below the peak-SNR amplitude.

Results of the twelve points
----------------------------

The table was measured with ``make loop-snr``, which runs
``dv/model/snr_points.py`` (about 5 s) and writes ``build/loop/snr_points.rst``.
The input sweeps from -40 to +2 dBFS in 2 dB steps, where 0 dBFS is a tone of
amplitude 1. Every level runs at the four tone phases 0, pi/2, pi and 3 pi/2
of the cosine at the first of the 65,536 samples, and it is stable when none
of the four runs has an overload restart. The SNR is the mean of the four. The
stable range starts at -40 dBFS in every stable case.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - stable to (dBFS)
     - peak at (dBFS)
     - peak SNR (dB)
     - SNR 10 dB below (dB)
     - predicted - measured (dB)
     - within 2 dB
   * - Butterworth, 0.3, 0.02
     - 4
     - 0
     - 0
     - 39.3
     - 34.6
     - +0.8
     - yes
   * - Butterworth, 0.3, 0.02
     - 6
     - 0
     - -4
     - 38.2
     - 29.0
     - -1.1
     - yes
   * - Butterworth, 0.3, 0.02
     - 8
     - 0
     - -2
     - 36.2
     - 29.9
     - +0.0
     - yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 4
     - 0
     - 0
     - 48.6
     - 43.9
     - +2.5
     - no
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 6
     - 0
     - -4
     - 45.9
     - 37.5
     - -0.8
     - yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 8
     - 0
     - -4
     - 44.3
     - 35.6
     - -0.5
     - yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 4
     - -2
     - -10
     - 53.3
     - 46.3
     - +2.1
     - no
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 6
     - unstable
     - -
     - -
     - -
     - -
     - -
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 8
     - -14
     - -14
     - 88.4
     - 79.2
     - +1.3
     - yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 4
     - 0
     - 0
     - 49.5
     - 45.9
     - +2.7
     - no
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 6
     - 0
     - -4
     - 46.4
     - 37.6
     - -0.7
     - yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 8
     - 0
     - -4
     - 44.6
     - 36.1
     - -1.0
     - yes

Eight of the eleven measured points are predicted within 2 dB at 10 dB below
the peak. The Chebyshev, inverse Chebyshev and elliptic points of order 4 are
predicted 2.1 to 2.7 dB high.

Stability findings
------------------

The band edges of these designs are the ripple or -3 dB points of the
band-stop filter, so the NTF is only a fraction of a dB down at the edges of
the band. The in-band noise is dominated by the band edges, which is why the
Butterworth, Chebyshev and elliptic points stay between 36 and 50 dB and lose
SNR as the order grows. The same designs have an out-of-band NTF gain close
to 1, so they remain stable up to full scale.

The inverse Chebyshev points behave differently at each order, because the
out-of-band gain of the NTF scaled to ``NTF(inf) = 1`` falls with the order
(9.1 at order 4, 2.3 at order 6 and 1.6 at order 8).

* At order 6 the loop is unstable. Without a threshold its quantizer input
  reaches about 2e6 at every level from -40 to -6 dBFS. The bank prepares with
  a threshold of 8.0 and restarts at every level.
* At order 4 the floating-point loop is bounded (state maxima of 9.2 and 63
  for a tone of 0.5, quantizer input near 50). With the scales ``(0, 3)`` the
  bank gets a threshold of 16.0 against scaled state maxima near 8 at that
  tone, and it runs without overload up to -2 dBFS with a peak SNR of 53.3 dB
  at -10 dBFS. The sums that set its threshold are worked out in the
  specification, section "Expansion engine".
* At order 8 the loop is stable up to -14 dBFS and reaches 88.4 dB, because
  its 80 dB stopband covers the whole band. The design now picks the scales
  ``(2, 5, 8, 11)`` with a threshold of 8.0.

*Time-interleaved variable bandpass sigma-delta modulators*, Table 8, reports
the inverse Chebyshev point at 0.4 unstable at order 6 and 8 for two and four
paths, and gives SNRs at order 4. We agree at orders 4 and 6. Our single-path
order-8 bank is stable in a reduced range.

Note that the realized inverse Chebyshev NTF of order 4 deviates from the
design by 0.88 in magnitude (near its peak of 9). Its poles are very sensitive
to the feedforward words, and three-digit words cannot place them closer.

Wider words and other roundings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inverse Chebyshev bank of order 4 misses Target 3 at -10 dBFS by
-4.77 dB (*Modulator loop results*, section "SNR at the test points"). This
is the second attempt at it. We tried wider words and other roundings of the
derived constants in a model of the block machine whose constant and state
fraction bits are parameters (``dv/unit/snr/const_width.py``, run by ``make
snr-const-width`` outside CI in about nine minutes). At 18 and 18 bits it
takes the engine's constants and makes every decision of the bit-exact model,
which the script checks before its tables. At other widths each constant is
rounded once from its exact value and keeps the range of -32 to 32, and the
threshold keeps its value in loop units, as the threshold rule gives at any
width. Every figure of this section is printed by that target.

The first table gives the mean SNR difference to the floating-point loop over
the phases of ``run-snr_points`` (four of 65536 samples) and of
``snr-points-long`` (eight of 262144 samples). In parentheses is the number of
runs in which every decision equals that of the floating-point loop. Widths
are written as constant over state fraction bits.

.. list-table::
   :header-rows: 1

   * - widths
     - 4 runs, -10 dBFS
     - 4 runs, -20 dBFS
     - 8 long runs, -10 dBFS
     - 8 long runs, -20 dBFS
   * - 18/18 (specified)
     - -4.77 (0)
     - -0.21 (0)
     - +1.14 (0)
     - +0.22 (0)
   * - 24/18
     - -2.96 (0)
     - -0.57 (0)
     - +1.21 (0)
     - +0.00 (0)
   * - 20/20
     - -1.64 (0)
     - -1.35 (0)
     - +0.91 (0)
     - +0.04 (0)
   * - 22/22
     - -0.88 (0)
     - -0.44 (0)
     - +1.30 (0)
     - +0.02 (0)
   * - 24/24
     - -0.13 (2)
     - +0.41 (2)
     - +1.45 (0)
     - -0.11 (0)
   * - 26/26
     - -0.92 (1)
     - +0.37 (2)
     - +1.00 (1)
     - -0.25 (0)
   * - 28/28
     - +0.00 (4)
     - +0.37 (3)
     - +0.08 (4)
     - +0.15 (2)
   * - 30/30
     - +0.00 (4)
     - +0.00 (4)
     - +0.00 (8)
     - +0.00 (8)

The difference does not fall steadily with the width. A run either keeps every
decision of the floating-point loop, and then its difference is zero, or it
departs at some sample and becomes another run of the same loop, whose SNR is
a new draw. Wider constants alone do not keep a run on the floating-point
decisions (24/18 keeps none), because the rounded state products make it depart
just as early. Only 28 bits and more in both words keep most runs.

Moving the four phases shows how large that draw is. The second table
repeats the measurement on 32 sets of four phases 90 degrees apart, set k
offset from the test's phases by (k + 0.5) 90/32 degrees.

.. list-table::
   :header-rows: 1

   * - widths
     - -10 dBFS, mean of the sets
     - spread of the set means
     - sets beyond 1 dB
     - runs that keep every decision
   * - 18/18
     - -0.14
     - 1.10
     - 11 of 32
     - 0 of 128
   * - 22/22
     - +0.21
     - 1.26
     - 14 of 32
     - 1 of 128
   * - 24/24
     - +0.17
     - 0.68
     - 3 of 32
     - 35 of 128
   * - 26/26
     - +0.05
     - 0.74
     - 4 of 32
     - 85 of 128
   * - 28/28
     - +0.13
     - 0.61
     - 1 of 32
     - 108 of 128
   * - 30/30
     - +0.08
     - 0.29
     - 1 of 32
     - 118 of 128

At -20 dBFS the specified widths miss in 7 of 32 sets, and 28/28 and 30/30 in
none. Over 64 phases the fixed-point loop at the specified widths is +0.25 dB
(standard error 0.33 dB) from the floating-point loop at -10 dBFS and -0.17 dB
(0.16 dB) at -20 dBFS, so it loses no measurable SNR on average. What sets this
point apart is the floating-point loop itself. The SNR of one run has a
standard deviation of 1.93 dB at -10 dBFS and 0.77 dB at -20 dBFS, against 0.21
to 0.56 dB at the other levels except the order-8 inverse Chebyshev bank at -14
dBFS. The test's four phases sit 2.5 dB above the mean of the 64 phases (54.13
against 51.58 dB). The inputs at 0 and 180 degrees are exact negatives, so the
floating-point loop gives them the same SNR, and the four phases hold only
three different floating-point runs. One of the four fixed-point runs also
restarted on overload, which none of the 64 did.

We also tried other roundings of the constants. The block machine is the
unrolling of a sample-rate loop only when F, R, G and h are exact powers of one
matrix. No rounding to a finite word achieves that in general, because the 95
constants of an order-4 bank would all have to fall on the grid of the constant
word while they depend on only the 24 entries of A, b and c. We compared, in
the block machine in double precision, each constant rounded once (the
specified rule), R computed from the rounded F (``R_k = c' A^k F``, so the
decisions of a block agree with the next chain state), and the engine recursion
with its word rounded to the constant width at every step. The rounded F moves
the eigenvalues of ``A^8`` by 2.6e-6 at 18 bits, no more than the rounding
itself. At 18 bits neither other rounding keeps a single run on the
floating-point decisions, and at 24 bits they keep about as many runs as the
specified one (in parentheses, of four).

.. list-table::
   :header-rows: 1

   * - rounding
     - 18 bits, -10 / -20 dBFS
     - 24 bits, -10 / -20 dBFS
   * - each constant once
     - -3.53 (0) / -1.37 (0)
     - -0.05 (1) / +0.40 (3)
   * - R from the rounded F
     - -3.53 (0) / -1.35 (0)
     - -0.05 (1) / +0.40 (3)
   * - rounded engine recursion
     - -3.44 (0) / -0.63 (0)
     - -0.45 (1) / +0.00 (4)

At the other 20 levels every width with equal constant and state bits stays
within 1 dB over the four phases. In the long runs 20/20 and 28/28 restart on
overload in one and two of the eight runs of the order-8 inverse Chebyshev
bank at -14 dBFS (-7.68 and -15.14 dB), and the other widths stay within
0.71 dB at every level. That level is as fragile in the floating-point loop,
which restarts in 4 of 64 runs with a standard deviation of 14.7 dB per run.
The one level where the specified widths lose SNR on average is the same bank
at -24 dBFS, by 0.63 dB (standard error 0.05 dB over 64 phases). With 22 bits
and more in both words it is within 0.21 dB in both measurements.

So 30 fraction bits in both words would pass both measurements at every level,
and they pass because the fixed-point loop then makes the decisions of the
floating-point loop in every run of this bank, not because the 18-bit loop
loses SNR. On other phases 30/30 still misses in 1 of 32 sets. The cost would
be:

.. list-table::
   :header-rows: 1

   * - item
     - specified
     - 30/30
   * - derived constant
     - 24 bits, 18 fraction bits
     - 36 bits, 30 fraction bits
   * - state
     - 26 bits
     - 38 bits
   * - base value, candidate offset
     - 29 bits
     - 41 bits
   * - radix-4 rows of one product
     - 12
     - 18
   * - terms of one state entry
     - 106 of 26 bits
     - 154 of 38 bits
   * - engine word
     - 48 bits, 32 fraction bits
     - 60 bits, 44 fraction bits

A state entry sums 8 products, two x partial sums and 8 decision terms, so its
tree carries about 2.1 times the bits, and the base trees grow alike. The
threshold rule keeps its form, with the bounds at 2^37 and 2^40 LSBs and
``THR = 2^(30+e)``, and gives each of the thirteen banks of the SNR tests its
present exponent. Its rounding margin of 2^7 LSBs stays above the largest
rounding errors, 121 LSBs for a state entry and 122 for a base value.

The specification keeps its widths. The miss at -10 dBFS is the spread of the
SNR of single runs and a rare overload restart, and not a loss of the
fixed-point loop.

Band edges
----------

Centers of 0.02 and 0.48 are the hardest banks to hold. A resonator close to DC
or Nyquist has a large gain over a wide band around its zero, and each
resonator of the chain multiplies it, so the state maxima of an order-8 chain
run from about 10 to 1e8. The table lists every family at orders 2 to 8 and
bandwidths 0.01 and 0.02, at both ends. It was written by ``make loop-edges``
(``dv/unit/eng/edge_banks.py``, about one minute) into
``build/loop/edge_banks.rst``. *Stable to* is the top of the range from -40
dBFS up, in 2 dB steps, in which the floating-point loop with the bank's
threshold runs 65536 samples without an overload restart. *Unstable* marks a
loop whose quantizer input exceeds 100 at every level from -40 to -6 dBFS
without a threshold (the smallest of these peaks in parentheses), and
*overloads* a bank that restarts already at -40 dBFS.
The two centers mirror each other, and where their scales or thresholds differ
both are given (0.02 first).

.. list-table::
   :header-rows: 1

   * - family
     - bandwidth
     - order
     - sigma
     - THR
     - stable to at 0.02 (dBFS)
     - stable to at 0.48 (dBFS)
   * - Butterworth
     - 0.01
     - 2
     - 7
     - 8
     - 2
     - 2
   * - Butterworth
     - 0.01
     - 4
     - 6, 13
     - 8
     - 2
     - 2
   * - Butterworth
     - 0.01
     - 6
     - 5, 12, 21
     - 8
     - 0
     - 0
   * - Butterworth
     - 0.01
     - 8
     - 5, 12, 20, 29
     - 8
     - 0
     - 0
   * - Butterworth
     - 0.02
     - 2
     - 6
     - 8
     - 2
     - 2
   * - Butterworth
     - 0.02
     - 4
     - 5, 12
     - 4
     - 2
     - 2
   * - Butterworth
     - 0.02
     - 6
     - 5, 12, 19
     - 4
     - 0
     - 0
   * - Butterworth
     - 0.02
     - 8
     - 5, 11, 18, 25
     - 4
     - -2
     - -2
   * - Chebyshev 0.5 dB
     - 0.01
     - 2
     - 8
     - 8
     - 2
     - 2
   * - Chebyshev 0.5 dB
     - 0.01
     - 4
     - 6, 14
     - 8
     - 2
     - 2
   * - Chebyshev 0.5 dB
     - 0.01
     - 6
     - 5, 13, 21
     - 8
     - 0
     - 0
   * - Chebyshev 0.5 dB
     - 0.01
     - 8
     - 5, 12, 19, 28
     - 8
     - 0
     - 0
   * - Chebyshev 0.5 dB
     - 0.02
     - 2
     - 7
     - 8
     - 2
     - 2
   * - Chebyshev 0.5 dB
     - 0.02
     - 4
     - 5, 12
     - 4
     - 2
     - 2
   * - Chebyshev 0.5 dB
     - 0.02
     - 6
     - 5, 12, 19
     - 4
     - 0
     - 0
   * - Chebyshev 0.5 dB
     - 0.02
     - 8
     - 5, 11, 17, 24
     - 4
     - -18
     - -6
   * - inverse Chebyshev 80 dB
     - 0.01
     - 2
     - 4
     - 8
     - 2
     - 2
   * - inverse Chebyshev 80 dB
     - 0.01
     - 4
     - 1, 6 / 1, 7
     - 4
     - overloads
     - overloads
   * - inverse Chebyshev 80 dB
     - 0.01
     - 6
     - 9, 11, 15
     - -
     - unstable (2e+06)
     - unstable (2e+06)
   * - inverse Chebyshev 80 dB
     - 0.01
     - 8
     - 2, 7, 13, 19 / 2, 7, 13, 21
     - 4
     - overloads
     - overloads
   * - inverse Chebyshev 80 dB
     - 0.02
     - 2
     - 4
     - 8
     - 2
     - 2
   * - inverse Chebyshev 80 dB
     - 0.02
     - 4
     - 0, 6 / 0, 7
     - 1 / 2
     - unstable (9e+02)
     - unstable (9e+02)
   * - inverse Chebyshev 80 dB
     - 0.02
     - 6
     - 8, 9, 14 / 8, 9, 15
     - -
     - unstable (3e+06)
     - unstable (3e+06)
   * - inverse Chebyshev 80 dB
     - 0.02
     - 8
     - 8, 10, 15, 15
     - -
     - unstable (1e+06)
     - unstable (1e+06)
   * - elliptic 1 dB, 80 dB
     - 0.01
     - 2
     - 8
     - 8
     - 2
     - 2
   * - elliptic 1 dB, 80 dB
     - 0.01
     - 4
     - 6, 14
     - 8
     - 2
     - 2
   * - elliptic 1 dB, 80 dB
     - 0.01
     - 6
     - 5, 13, 21
     - 8
     - 0
     - 0
   * - elliptic 1 dB, 80 dB
     - 0.01
     - 8
     - 5, 12, 19, 27
     - 4
     - 0
     - 0
   * - elliptic 1 dB, 80 dB
     - 0.02
     - 2
     - 7
     - 8
     - 2
     - 2
   * - elliptic 1 dB, 80 dB
     - 0.02
     - 4
     - 5, 12
     - 4
     - 2
     - 2
   * - elliptic 1 dB, 80 dB
     - 0.02
     - 6
     - 5, 12, 19 / 5, 11, 19
     - 4
     - 0
     - 0
   * - elliptic 1 dB, 80 dB
     - 0.02
     - 8
     - 5, 10, 17, 24 / 4, 11, 17, 24
     - 4
     - -2
     - -2

Every Butterworth, Chebyshev and elliptic bank prepares and runs at least up
to -18 dBFS, and all but three up to 0 or +2 dBFS. Order 8 at bandwidth 0.02
is the weak spot, where the realized loop wanders further at low levels than
the design loop whose maxima set the scales. The inverse Chebyshev banks of
order 2 prepare and run, and the banks of order 6 and those of order 4 and 8
at bandwidth 0.02 are unstable.

The inverse Chebyshev banks of order 4 and 8 at bandwidth 0.01 have a stable
floating-point loop but overload at every level. They prepare with a threshold
of 4.0, where both inequalities of the threshold rule fail one step higher:

.. list-table::
   :header-rows: 1

   * - bank
     - sigma
     - SF
     - SR
     - SH
     - state side at e = 3
     - base side at e = 3
     - scaled state maximum, -40 to -20 dBFS
     - largest ``|v|``
   * - order 4 at 0.02
     - 1, 6
     - 18.7
     - 89.2
     - 131.8
     - 200.3
     - 1112.6
     - 53.7
     - 28
   * - order 4 at 0.48
     - 1, 7
     - 17.8
     - 94.8
     - 130.1
     - 190.1
     - 1153.0
     - 24.0
     - 27
   * - order 8 at 0.02
     - 2, 7, 13, 19
     - 20.5
     - 137.3
     - 65.6
     - 189.9
     - 1299.5
     - 14.6
     - 1.2
   * - order 8 at 0.48
     - 2, 7, 13, 21
     - 19.0
     - 155.2
     - 63.7
     - 175.8
     - 1436.7
     - 7.7
     - 1.2

The state maxima are those of the quantized bank without a threshold, over
the 2 dB steps from -40 to -20 dBFS. The bounds are 128 and 1024 in these
units. Resonators this close to DC or Nyquist make the F rows sum to about
20 at these scales. We also ranked every scale vector up to 24 below the
wanted scales with the threshold rule, against the state maxima of the design
loop at -40, -30 and -20 dBFS, and the best one still leaves the threshold
4.1, 3.1, 2.4 and 0.9 octaves below them. At order 4 the three-digit
feedforward words move the NTF by 6.4 and 5.0 in magnitude from the design,
but the design loop at the same scales reaches 69 and 34, so the words are
not the cause. Before the 29-bit
base word the order-4 banks ended with ``PREP_ERROR``, and the Butterworth
and Chebyshev banks of order 8 at bandwidth 0.02 overloaded at -20 dBFS. The
latter now run.

``dv/model/tests/test_coef_edges.py`` designs every bank, prepares it in the
model and in the engine reference (``dv/unit/eng/eng_ref.py``), and requires
every bank whose floating-point loop is stable to prepare and to run at -20
dBFS without an overload restart. It fails for the four inverse Chebyshev banks
named above and is in the known failures. ``eng_edge_banks`` prepares all 64
banks in the RTL and compares every constant, the threshold and the error flag
with the engine reference.

Bit-exact model and unit tests
------------------------------

``dv/model/hkmodel/loop.py`` implements the expansion engine and the block
machine of the specification on whole integers, and is shared with the
top-level model. ``dv/unit/loop`` holds the unit testbench of ``hk_lf``,
``hk_qz`` and ``hk_stab``. For every test the model writes the stimulus and
the expected values of each cycle before the simulation starts.

.. list-table::
   :header-rows: 1

   * - test
     - plans
     - what it covers
   * - ``loop_basic``
     - zero, prep, dither, load, load_edge, load_swap_edge
     - reset restart at sample 12 and the all-zero set, two banks that end
       preparation with an error, dither commands at every lane with levels
       0 to 11, sync loads mid-run keeping the active bank and dither
       setting, and dither commands and bank swaps in the last cycles before
       a load, which the load undoes
   * - ``loop_swap_lanes``
     - swap_lanes
     - bank swaps at lanes 0, 1, 2 and 3, each to a different bank
   * - ``loop_random_1``
     - random_banks twice
     - eight random banks (orders 2 to 8), swaps at random lanes, input
       levels 0.05 to 0.6, random dither
   * - ``loop_random_2``
     - random_banks, edge_banks
     - four random banks, then the banks at 0.02 and 0.48
   * - ``loop_overload``
     - overload, overload_swap
     - an input ramp to 2.2 with repeated overload restarts, then swaps placed
       on overload restarts at lane 0 (one restart with the new bank) and at
       lanes 1 to 3 (two restarts in one block)
   * - ``loop_full_scale``
     - full_scale
     - every x at +2 or -2 (a clipped tone at the carrier, then at a wandering
       frequency) with dither at level 11, on the test bank whose threshold
       rule uses the largest share of its bound, so that the state and base
       bounds of ``hk_lf_sva`` are checked at full-scale input
   * - ``loop_res1``
     - random_banks, higher_banks, overload
     - the loop built with one resonator (``-GRES=1``), the one that is laid
       out: two random order-2 banks, one bank of a higher order that runs on
       its first resonator, and an input ramp into overload restarts
   * - ``loop1_res1`` (``dv/unit/loop1``)
     - n3, prepared
     - the one-lane slot loop built with one resonator, three tones on the
       first resonator of the order-4 test bank, prepared by the real
       constant sets and slot engine

Each plan starts from a reset, and Verilator randomizes the initial state of
the first one. With ``--res`` the generator runs the model at that resonator
count, draws its random banks from those it can run whole, and checks that the
model leaves every state above them at zero. The bank images are in ``dv/tests/cases/loop_banks_*.txt``
and are written by ``dv/unit/loop/make_banks.py``. A swap always comes 4200
cycles after its preparation started, because the specification allows
preparation to take 4096 cycles.

Note that ``DITHER_SEED`` reads 1 after reset, so the dither sequence after a
reset always starts from seed 1. The testbench drives a random seed from the
first cycle on, and the hardware must pick it up only at a sync load.

The generated C++ of ``hk_lf`` is large. With the default ``-Os`` a build
takes over ten minutes, so the tests compile at ``-O1`` in eight files (about
two minutes, 5 s of simulation per test).

Every cycle the testbench compares ``qz_dec`` with the model, the base values
of the block at D = 2 (sum plus carry), ``lf_state`` when
``lf_state_valid`` is high, ``qz_dither``, ``stab_restart`` and the number of
``stab_overload`` pulses (one per restart, in the flag cycle or the next).

The pytest files ``dv/model/tests/test_coef.py`` and
``dv/model/tests/test_loop.py`` check the realized zeros of the inverse
Chebyshev and elliptic banks against SciPy within 0.0005 of the output rate,
compare the bit-exact and the float loop (SNR within 1 dB at -20 dBFS), and
check the engine against matrix powers and the restart rules by running the
model twice with different histories.

The engine has a testbench of its own in ``dv/unit/eng``. The ``eng_cset``
tests prepare random banks, ``eng_edge_banks`` the 64 band-edge banks, and
``eng_format`` the limits of the bank format: digit positions -8, -9 and -32,
a reserved digit in an unused word, scale steps down of 6, 15 and 16, and
random banks with scales up to 31 and feedforward digits at negative
positions. Expected values come from ``dv/unit/eng/eng_ref.py``.

Dual-band banks
---------------

A dual-band bank (see the specification, section "Dual-band banks") carries
two centers, so one bank can notch the noise at both carriers of TX4D. We
design it as the product of two band-stop filters of the chosen family, one
per center, each with the bandwidth of its band. Each half is the SciPy
design of the single-band steps above, scaled to ``NTF(inf) = 1``, and the
product keeps that. The zeros of the product are those of the two halves and
its denominator is the product of their denominators.

The order is split between the halves as follows:

.. list-table::
   :header-rows: 1

   * - order
     - resonators at the first center
     - resonators at the second center
   * - 4
     - 1
     - 1
   * - 6
     - 2
     - 1
   * - 8
     - 2
     - 2

The resonators of the first center come first in the chain and keep their
band bit clear. The second center's resonators follow with the band bit set
in their ``D`` words. The feedforward coefficients are then solved for the
whole chain exactly as for one band, because the chain does not care where
its zeros sit. Quantization also follows the single-band order, with one
change in step 1. Each center is the mean of the ``K_i`` of its own band,
rounded into ``KC0`` and ``KC1`` for the first and into ``KC2`` and ``KC3``
for the second, and each ``D_i`` is taken from the center of its band. The
state scales come from the floating-point loop driven by both tones at once,
each at half the amplitude of the single-band run.

Out-of-band gain
~~~~~~~~~~~~~~~~

With ``NTF(inf) = 1`` the out-of-band gain of a band-stop half is one over
the gain of the SciPy filter at infinity, and the product multiplies the two.
A narrower stop band has a gain at infinity closer to 1, so narrowing both
halves lowers the out-of-band gain of the product. We use this when a
product is unstable. After quantization the floating-point loop is run
without a threshold with both tones at every level from -40 to -6 dBFS
(2 dB steps, 16384 samples). If its quantizer input passes 100 or a scaled state
passes 1e6 at every one of these levels, the bank is designed again with each
half's bandwidth multiplied by ``1 - 0.1 s`` at step s, up to s = 5. The
in-band windows keep the nominal bandwidths. ``make loop-snr`` prints the
step of every point. The out-of-band gains of the three test points are 1.06
to 1.14, and none of them needed a step.

Example
~~~~~~~

The Chebyshev 0.5 dB bank of order 8 at 0.2 and 0.23, bandwidth 0.01 each,
has its zero pairs at 0.19997 (twice) and 0.22999 (twice). They match the
SciPy design within 9e-10 of the output rate, and the NTF magnitude deviates
from the design by 0.014 at most. The scales are ``sigma = (3, 7, 9, 11)``
(``CFG = 0x00B97303``) and the threshold is 32.0.

.. list-table::
   :header-rows: 1

   * - register
     - value
     - digits
   * - ``KC0``, ``KC1``
     - ``0x88C4C2``, ``0xCFCECB``
     - -1/2, -1/8, 2^-7 and -2^-10, -2^-13, -2^-14
   * - ``KC2``, ``KC3``
     - ``0x8DCBC3``, ``0xD693CF``
     - -1/4, -2^-10, 2^-12 and -2^-14, 2^-18, -2^-21
   * - ``D0``, ``D1``
     - ``0x00DA9692``
     - 2^-17, 2^-21, -2^-25
   * - ``D2``, ``D3``
     - ``0x01DC9AD8``
     - band bit, -2^-23, 2^-25, -2^-27

The Butterworth bank of order 8 at 0.15 and 0.35 realizes its zeros within
7e-9, but its NTF deviates from the design by 0.37. The realized peak near
the band edge at 0.155 is 1.23 against 0.79 in the design. As with the
inverse Chebyshev bank of order 4, its poles are sensitive to the feedforward
words and three digits cannot place them closer. The Butterworth bank of
order 4 at 0.05 and 0.45 deviates by 0.018.

Tones and levels
~~~~~~~~~~~~~~~~

Each band gets its own tone, on the odd FFT bin next to a quarter bandwidth
above its center. We move the tones off the centers because centers that add
up to half the output rate (0.05 and 0.45) would otherwise give two tones
that mirror each other about fs/4, whose sum is zero on every odd sample.
Such an input is far from the white-error assumption of the linear
prediction. In one run of the bit-exact model at -16 dBFS without dither,
the in-band noise of both bands came out 5.3 dB below the prediction (1.6 and
2.0 dB below in the floating-point loop).

Both tones have the same level, given per tone in dBFS (0 dBFS is amplitude
1), and they are swept together from -40 to 0 dBFS in 2 dB steps. At 0 dBFS
their sum reaches 2, the input range. A level is stable when none of the four
tone phases restarts. Each band's peak-SNR level is the stable level with that
band's highest mean SNR, so the two bands of a point can have different
peaks. The in-band window of a band is its center plus and minus half its
bandwidth, and its SNR and the linear prediction are taken as for one band.

Results of the dual-band points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured with ``make loop-snr``, which adds this table to
``build/loop/snr_points.rst``. *Stable to* is the top of the stable range of
the point, per tone.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - band
     - stable to (dBFS)
     - peak at (dBFS)
     - peak SNR (dB)
     - SNR 10 dB below (dB)
     - predicted - measured (dB)
     - within 2 dB
   * - Butterworth, 0.15 and 0.35, 0.01
     - 8
     - 0.15
     - -2
     - -4
     - 37.6
     - 30.2
     - -0.8
     - yes
   * - Butterworth, 0.15 and 0.35, 0.01
     - 8
     - 0.35
     - -2
     - -4
     - 37.5
     - 31.4
     - -0.4
     - yes
   * - Chebyshev 0.5 dB, 0.2 and 0.23, 0.01
     - 8
     - 0.2
     - 0
     - -6
     - 38.0
     - 28.5
     - -0.9
     - yes
   * - Chebyshev 0.5 dB, 0.2 and 0.23, 0.01
     - 8
     - 0.23
     - 0
     - -4
     - 38.0
     - 30.5
     - -0.6
     - yes
   * - Butterworth, 0.05 and 0.45, 0.01
     - 4
     - 0.05
     - 0
     - -6
     - 36.5
     - 29.4
     - -0.2
     - yes
   * - Butterworth, 0.05 and 0.45, 0.01
     - 4
     - 0.45
     - 0
     - -6
     - 36.5
     - 29.5
     - +0.4
     - yes

Every point is stable from -40 dBFS up to at least -2 dBFS per tone, and
every band is predicted within 1 dB at 10 dB below its peak.

Late decision term after the base register
------------------------------------------

In the four-lane loop core (``hk_lf_core``, TX4 and TX4D) the decisions of the
block at D = 2 leave ``hk_qz`` without a register in the tree cycle. Until
this change they entered the last compressor level of every base tree and
every state tree, so the quantizer loop ran from the base register through the
candidate sign and the three-level decision chain, then fanned out to all
``4 + 2 RES`` trees, through the 8:1 select of the decision word, the last 3:2
level and the restart mux back into the base register. In the placed loop
closure at one resonator (``make pnr-hk_loop_closure``, stage report of
detailed placement) that path kept 9.7 ps of setup slack at WC, and about
420 ps of it were buffers that placement put on the base words and on the
decisions to carry them across the core. Every tree needs every decision, so
register copies could not shorten that fanout.

We now add the late decision term one cycle later, after the pair registers,
from registered decisions:

* The trees reduce everything but the decision word of the block at D = 2 to
  a carry-save pair, which is registered as before (``base_sum`` and
  ``base_carry`` per base lane, ``state_sum`` and ``state_carry`` per state
  entry). ``hk_lf_tree`` no longer has a last level.
* In the same cycle ``hk_lf_late`` forms the eight decision words with
  ``y_3 = -1`` from the four registered pair words (``a_0 + a_1``,
  ``a_0 - a_1``, ``a_2 + a_3`` and ``a_3 - a_2`` of the masked constants) and
  registers them. There is one instance per base lane and one per state
  entry, placed beside the quantizer and beside stage A.
* Each base lane and each resonator has its own register copy of ``qz_y``.
  In the next cycle the copy selects the word (8:1 by ``y_0`` to ``y_2``, and
  ``~w + 1`` when ``y_3`` is +1, with the +1 in the free low bit of the carry
  word), and one 3:2 level adds it to the registered pair.
* ``lf_base_sum``, ``lf_base_carry``, ``lf_state_sum`` and ``lf_state_carry``
  are the outputs of those 3:2 levels. ``hk_qz``, ``hk_stab`` and stage A read
  the same values as before, one select and one 3:2 level after the registers
  instead of at them.

In normal cycles both words of each output pair are bit for bit what the old
last level produced. The recursion stays one block per cycle and no pipeline
stage was added, so ``L_TX``, every value of the block machine (section "Block
machine" of the specification) and the bit-exact model are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 28 16 20 36

   * - register
     - one per
     - bits at ``RES = 4``
     - cleared by
   * - base pair
     - base lane
     - 4 x 2 x B_W
     - load, and an overload restart loads its restart words
   * - base half words and their kept flag (``hk_lf_late``)
     - base lane
     - 4 x (8 x B_W + 1)
     - load and overload restart, with the base pair
   * - state pair
     - state entry
     - 8 x 2 x S_W
     - load and overload restart
   * - state half words and their kept flag (``hk_lf_late``)
     - state entry
     - 8 x (8 x S_W + 1)
     - load and overload restart, with the state pair
   * - decision copies (``hk_copy_reg``)
     - base lane and resonator
     - 8 x 4
     - reset only

The half words and kept flags add 2,604 flops at ``RES = 4`` and the
decision copies 32. The copies are separate ``hk_copy_reg`` instances, whose
hierarchy the synthesis script keeps, so they are not merged with each other
or with the decision history ``y_d1``.

Each group of half words is cleared exactly when its pair is, at a load and at
an overload restart (``stab_restart``, which zeroes the chain state and gives
the base its restart words). Each late term takes the load from a restart copy
of its own, because a copy shared by all half words of the state entries would
drive about 1,700 clear inputs through one gate at ``RES = 4``, far above the
500 loads that the restart copies are held to. A bank swap needs no clear,
because the masks of the next tree cycle already drop the pair words of the
lanes before the swap, as they did when the word entered the trees.

A cleared term must be zero in both words whatever the decision copy holds.
Take a load while the copy holds ``y_3 = +1``. A zero half word would come out
as ``~0`` with a carry-in of 1, which is zero modulo 2^W but not in its bits,
and the load assertion of the ``hk_lf`` checker compares both words with zero.
So the clear also drops the kept flag, and the kept flag gates the negation.
The gate sits on ``y_3``, which only picks between the two halves after the
8:1 select and sets the carry bit, so it is not on the select path. Unlike
``y_d1``, the copies need no load clear.

After an overload restart the base pair holds the restart words and the late
term is zero, so the output pair is ``(s ^ c, (s & c) << 1)`` rather than
``(s, c)``. The value is the same, and every reader (``hk_qz_sign``, the base
and state compares of ``hk_stab``, stage A) adds the pair modulo 2^W, so no
output changes.

The quantizer loop is now the decision copy of a lane, its select and
negation, two 3:2 levels (the late word and the candidate offset), the sign
and the decision chain, and it stays within ``hk_qz`` and the four base lanes.
The decisions still travel to the copies at the state entries, but that path
ends at a register. Stage A and the base compare of ``hk_stab`` start one
select and one 3:2 level later. In the synthesis of the loop closure at one
resonator, before placement, stage A to the flag keeps 360.5 ps and is now the
worst loop path, and the quantizer loop keeps 385.9 ps (*Synthesis and
timing*, section "Loop closure at one resonator"). ``make synth``, ``make
synth-osc1`` and the placement of the closure at four resonators (``make
pnr-hk_loop_closure_r4``) have not been run on the change. If stage A falls
short after placement, the 3:2 level of the late word can be merged into the
first level of the stage A adder, or only the base trees can drop the late
word while the state trees keep it. The OSC1 slot core takes the decision of
its previous round from its own slot register at two and three slots, keeps
that decision in its last tree level and is not changed.

Tests of the change
~~~~~~~~~~~~~~~~~~~

After the change we ran every ``lf_core_*`` and ``loop_*`` test, the TX4 tests
``tx4_e2e_order2``, ``tx4_e2e_order8``, ``tx4_swap_overload``,
``tx4_swap_overload_lanes``, ``tx4_overload_fullscale``, ``tx4_sync_pending``,
``tx4_latency_swap`` and ``tx4_center_edges_o8``, the TX4D tests
``tx4d_e2e_order8``, ``tx4d_swap_overload`` and ``tx4d_overload_fullscale``,
and five ``osc1_*`` tests. All of them pass bit-exact against the unchanged
model. ``lf_core_r1`` now splits the base and state pair registers, the ones
in front of the late term. The vector generator of the loop core tests prints
the restarts it drives per lane and block parity. An overload flagged on block
n restarts lane 0 of block n + 2, which has the same parity, and a swap at
lane 0 of an even block lies exactly on a chain point. These are the counts of
the directed cases:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - tests and count
   * - overload flagged on an even block
     - ``lf_core_o8`` 35, ``lf_core_r1`` 18, ``lf_core_overload_swap`` 92, ``lf_core_overload_odd`` 239
   * - overload flagged on an odd block
     - ``lf_core_overload_odd`` 239
   * - load
     - ``lf_core_o8`` 35, ``lf_core_restart_lanes`` 20, ``lf_core_overload_odd`` 15, ``lf_core_o2``, ``lf_core_prep`` and ``lf_core_overload_swap`` 1 each
   * - swap at each lane, both parities
     - ``lf_core_restart_lanes``, 20 to 27 per lane and parity
   * - swap at lane 0 of an even block
     - ``lf_core_restart_lanes`` 20, ``lf_core_overload_swap`` 2

In the earlier tests the state compare fired first every time, and states are
compared only on even blocks, so none of them flagged an odd block.
``lf_core_overload_odd`` therefore runs a hand-made set with no states, whose
15 h taps alternate between +5,000,000 and -5,000,000. With x at half the
sample rate and amplitude 1.9, every x term of a base adds up, and the base
crosses 2^27 on blocks of both parities. Its largest base magnitude is
195,667,782, well inside the 29-bit register, so the range assertions hold.
The test also swaps through every lane to an order-4 bank and back, and loads
next to swaps.

Three-block machine
-------------------

This section is the plan of the four-lane loop of TX4 and TX4D that replaces
the two-block machine of release 1.0 (*Hakodate-DSM architecture*, section
"Loop timing with wires"). The placed loop closure at four resonators misses
600 MHz after the clock tree because the decisions and the resolved state both
cross the core inside a one-cycle recursion. In the new machine the only
one-cycle recursion is the decision select inside ``hk_qz``, the state
recursion takes three cycles, and a decision reaches a state tree only from a
register. The arithmetic is still the single-path loop of the bank and every
rounding is still on a resolved word, but the roundings fall on other blocks,
so every TX4 and TX4D bitstream changes from release 1.0. The one-lane slot
core of OSC1 keeps its machine until it gets a plan of its own (see OSC1
below).

Blocks and cycles
~~~~~~~~~~~~~~~~~

Block n holds samples 4n to 4n+3 and is decided in cycle n, when it is at
D = 2 as today. ``Y(n)`` is its registered decision word, which is on
``qz_dec`` in cycle n + 1 and on the lane port in cycle n + 2. The state is
kept at *state points*, one block in three. The rotation phase of block n is
the number of blocks from n_R to n, taken modulo 3, where n_R is the block of
the restart of the latest reset or sync load (block 3 after reset, block
V/4 + 3 after a load at V). The block count is a time difference and is
taken modulo 2^62 like every other, and the hardware keeps the phase in a
counter, so the phase runs on across the wrap of the timebase. The state
points are the blocks of phase 0, and ``W(M)`` is the resolved state word of
state point M.

For block n let m(n) be the latest state point at or below n - 3, so
``d = n - m(n) = 3 + phase(n)`` is 3, 4 or 5. The work on one block and one
state point is spread over these cycles:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - work
   * - n - 5
     - x of block n on ``nco_x`` (D = 7), swap tap of block n
   * - n - 4
     - restart control: masked taps of block n from the segment registers
   * - n - 3
     - first base tree cycle of block n: products ``R W(m)`` from the
       product copies, the x partial sums of source blocks m to n - 2 and the
       decision rows of blocks m - 2 to n - 4 (``Y(n-4)`` straight from
       ``qz_dec``), into the mid-tree pair. The masked taps reach ``hk_qz``
   * - n - 2
     - second base tree cycle, in the quantizer piece: the mid-tree pair, the
       own-block word, the x partial sum of block n - 1, the dither, the rows
       of ``Y(n-3)`` from ``qz_dec`` and, in the last level, the word of
       ``Y(n-2)`` straight from the select, into the base pair ``B(n)``.
       ``hk_qz`` forms the hypothesis and offset words of block n
   * - n - 1
     - candidate stage: ``B(n)`` plus one hypothesis word and one in-block
       offset per candidate, 240 signs, sixteen four-bit words, registered.
       ``hk_stab`` compares ``B(n)`` with the base limit
   * - n
     - select: ``Y(n-1)`` picks ``Y(n)`` from the sixteen words
   * - M - 4
     - stage A of ``W(M-3)`` in each state tree piece: carry-propagate add,
       threshold compare, load of every product copy
   * - M - 3
     - first state tree cycle of ``W(M)``: ``F W(M-3)``, x partial sums of
       blocks M - 3 and M - 2, decision rows of blocks M - 5 and M - 4
       (``Y(M-4)`` from ``qz_dec``), into the mid-tree pair. ``hk_stab`` ORs
       the flags of the state entries
   * - M - 2
     - second state tree cycle: the mid-tree pair, the x partial sum of block
       M - 1 and the rows of ``Y(M-3)``, into the state pair
   * - M - 1
     - stage A of ``W(M)``

Stage A of ``W(M)`` runs in cycle M - 1 and the first tree cycles that read
its copies run in cycle M, so the state recursion is three cycles: stage A
with the wire to the copies, then two tree cycles. The base of block n reads
``W(m)`` in cycle n - 3, and the latest state whose copies are loaded by then
is the one resolved in cycle n - 4, which is ``W(m(n))``.

Decision terms of each word
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decision is in ``qz_dec`` one cycle after its select, so the second tree
cycle of ``W(M)`` (cycle M - 2) can take ``Y(M-3)`` but not ``Y(M-2)`` or
``Y(M-1)``. Those two blocks are pushed into the next step: ``W(M+3)`` takes
them in its first tree cycle with the constants ``A^t b`` of their distance to
sample 4(M+3). So every resolved word holds x up to block M - 1 and decisions
up to block M - 3:

::

    W(M+3) = F W(M) + sum over samples s of blocks M to M+2 of G_(4M+11-s) x_s
                    - sum over samples s of blocks M-2 to M of G_(4M+11-s) y_s

    F = A^12,  G_t = A^t b for t = 0 to 19,  R_t = c' A^t,  h_t = c' A^t b

with the x terms of one source block rounded once, as today. The base word of
block n, with m = m(n) and d = n - m, is

::

    B_k(n) = R_(4d+k) W(m)
           + x partial sums of source blocks m to n-1 with h_(4n+k-1-s)
           + x_k + x partial sum of block n with h_(k-1-i), i < k
           + d_k
           - sum over samples s of blocks m-2 to n-2 of h_(4n+k-1-s) y_s

and the quantizer adds what the base word leaves out:

::

    v_k(n) = B_k(n) - sum_(j=0..3) h_(k+3-j) y_j(n-1) - sum_(i<k) h_(k-1-i) y_i(n)

The longest tap is ``h_30`` (decision of sample 4(m - 2) into lane 3 of a base
with d = 5). The machine uses F (64 words at order 8), G_0 to G_19 (160), R_12
to R_23 (96) and h_0 to h_30 (31), 351 words against 207 today. In exact
arithmetic ``v_k(n)`` is the quantizer input of the single-path loop, and only
the constants and the rounding points change.

Word widths
~~~~~~~~~~~

The longer look-ahead makes the sums of the threshold rule larger. For the
inverse Chebyshev 80 dB test point at 0.4 (order 4, the example of the
specification) the input sum of the base grows from ``SH = 93`` to 358, so
``3 SH`` alone passes the 29-bit base bound of 1024, and no scale helps,
because the h taps do not depend on the scales. The model searched the widths
over every bank of the test files (``make loop3-study``) with the rule's form
kept:

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - word
     - release 1.0
     - new
     - reason
   * - constant (F, G, R, h)
     - 24
     - 25
     - largest constant of a supported bank, about 38
   * - resolved state
     - 26
     - 28
     - 27 bits lose 4 supported banks
   * - base word and quantizer sums
     - 29
     - 32
     - 31 bits lose one dual-band bank
   * - partial word of the first tree cycle
     - none
     - 38
     - eight products of any 25-bit constant and any 28-bit state word

At these widths every bank that release 1.0 supports stays supported. Two
banks that release 1.0 refuses for ``SG > THR`` are now accepted, because the
wider state word allows a larger threshold: the inverse Chebyshev test point
at 0.4 and order 6, whose floating-point loop is unstable, and the dual-band
inverse Chebyshev bank at 0.096 and 0.428 of order 6. The first restarts at
every input level. A support rule that refused them again would have to
refuse other banks with them, so we keep the rule and record both.

Quantizer
~~~~~~~~~

The base word holds everything but the decisions of block n - 1 and the
in-block terms, so the candidate stage adds two words to the base pair, as the
decision step of release 1.0 does. For each of the sixteen values c of
``Y(n-1)`` and each lane k it adds the hypothesis word ``H_k(c)`` and each
in-block offset of lane k, takes 240 signs with the parallel-prefix sign tree,
resolves each value's lanes 0 to 3 with a three-level decision chain, and
registers the sixteen four-bit words. In cycle n the register ``Y(n-1)``
selects ``Y(n)`` from them. The select (a 16:1 mux of four bits) is the only
one-cycle recursion, and ``Y(n)`` is the only decision signal that leaves
``hk_qz``.

The candidate path (base pair register, two 3:2 levels, the sign, the decision
chain and a register) is the quantizer loop of release 1.0 without its
fan-out to the trees, the last tree level and the restart mux. That loop kept
387.7 ps before placement in ``make synth`` (*Synthesis and timing*, section
"Whole builds with the kept copies and the late decision term") with a select
and a 3:2 level more in front of the sign, so the candidate stage is expected
to keep more. A synthesis of ``hk_qz`` alone checks this before the trees are
built.

The decisions of block n - 2 enter the base word in the last 3:2 level of the
second base tree cycle, as one word per lane that the select output chooses
from eight formed words and their negations. That level and the base pair
registers sit in the quantizer's layout piece, so the select output never
leaves it, and the wire from the base trees is on the mid-tree pair, which has
the whole second tree cycle. The dither of block n is generated one cycle
earlier than today (dither generator at D = 5) and enters the same cycle.

The hypothesis words follow restarts (review row LT1). For lane k of block n,
``H_k(c) = - sum_j a_kj y_j(c)``, where ``a_kj`` is ``h_(k+3-j)`` of the bank
of ``rho(4n+k)`` if sample ``4(n-1)+j`` is at or above ``rho(4n+k)``, and zero
otherwise. The words of ``Y(n-2)`` and the rows of ``Y(n-3)`` use the taps
``h_(k+7-j)`` and ``h_(k+11-j)`` masked in the same way, and the in-block
offsets use ``h_0`` to ``h_2``. In cycle n - 4 the restart control masks these
taps (eighteen per lane) from the segment registers, which hold every swap
from the taps at D = 7 of blocks n - 1 and n, and adds the pair words
``a_k0 +/- a_k1`` and ``a_k2 +/- a_k3``. In cycle n - 3 they travel to
``hk_qz``, and in cycle n - 2 ``hk_qz`` forms the eight hypothesis words with
``y_3 = -1`` (the other eight are their negations, with the +1 in a free carry
bit), the eight words of ``Y(n-2)`` in the same way and the fifteen in-block
offset words. The only restarts that are not known in cycle n - 4 are overload
restarts at lane 0 of blocks n - 1 and n (flags of cycles n - 5 and n - 4) and
sync loads (below). An overload restart at lane 0 of block n - 1 drops the
``Y(n-2)`` and ``Y(n-3)`` terms of block n, one at lane 0 of block n also its
hypothesis words, and each clears what it drops from a registered copy of its
flag.

Restart, rotation and overload
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A restart at sample rho with bank B still makes the loop behave from rho on as
if the state were zero there. The rule of the specification is unchanged and
is applied per target word: a term whose source sample lies below the
target's latest restart is dropped, and every constant comes from that
restart's bank. For ``W(M+3)`` the target's restart is the latest at or below
4M + 11, so the masks cover the three blocks of the step and the two pushed
blocks before it. A restart exactly at 4(M + 3) makes ``W(M+3)`` zero. The
restart control computes the masks and constant selects of each tree one cycle
ahead from the segment registers, as today, with three rotation phases instead
of two block parities.

Stage A is split per state entry and sits in the entry's state tree piece, so
only the resolved word crosses a piece boundary (to the product copies) in the
state recursion. Each entry registers its own flag in cycle M - 1, and
``hk_stab`` ORs the flags in cycle M, where the restart control takes them for
the masks of cycle M + 1. ``hk_stab`` compares ``B(n)`` with the base limit in
cycle n - 1 inside the quantizer piece. So no flag waits for the select.

A flag raised in the cycle that decides block c restarts the loop at lane 0 of
block c + 4. For a state flag this is block M + 3, the first block whose base
or state is computed from ``W(M)``. Its first tree cycle (cycle M) has already
put ``F W(M)`` and ``R W(M)`` into two mid-tree pairs when the restart arrives,
and the second tree cycle clears them (review row LT2). The mid-tree registers
are therefore sized for the products of any resolved state word, so they
cannot wrap. The no-wrap property covers the state pairs, the resolved state,
the mid-tree pairs, the base pairs and the candidate sums. The loop runs
again 16 samples after the start of the block decided in the flag's cycle,
which is 12 samples after the start of a flagged base word's block, inside the
64-sample target.

The threshold rule keeps its form with the step's sums. With
``SF = max_i sum_l |F[i][l]|``, ``SG = max_i sum_t |G_t[i]|``,
``SR = max_t sum_l |R_t[l]|`` and ``SH = sum_t |h_t|``, the exponent is the
largest e for which ``SF 2^e + 3 SG + rounding`` fits the state bound and
``SR 2^e + 3 SH + 2^20 + rounding`` fits the base bound. A bank with ``SG > THR`` is refused.

Sync load and latency
~~~~~~~~~~~~~~~~~~~~~

The load's restart stays at sample V + 12, which is lane 0 of block
``n_R = V/4 + 3``, decided in cycle L + 1 after the load cycle L. The taps,
words and masks of blocks n_R to n_R + 3 are formed from cycle L - 3 on, so
the restart control takes the load from the registered armed pulse, which
``hk_time`` has from cycle L - 3, and not from the early restart of cycle
L - 1. From then on it forms the masks of every block from n_R on as for a
restart at V + 12 with the bank that is active at the lane port in the load
cycle, and it drops every swap whose sample has not reached the lane port
(review rows LT9 and LT10). The registers of a block that are already
formed are formed again. A flag raised in one of the three cycles before a
load cycle tests a block that the load drops, so it is dropped too: it is not
counted, raises no interrupt and restarts nothing. The unit page of the
new loop lists what the load keeps and what it zeros, register by register.

The own-block word is needed at D = 4 instead of D = 3. The x-term section
keeps its staging register at D = 6, where TX4D adds and clamps its two
bands, and then reduces the own-block products to one carry-save pair in one
stage and rounds them in the next, without the separate sum stage of the
other partial sums. Every other partial sum is used at D = 3 or later as
today. So ``nco_x`` stays at D = 7, no front-end tap moves, and ``L_TX``
stays 58 samples in TX4 and TX4D.

Layout pieces
~~~~~~~~~~~~~

Every path that crosses a piece starts at a register of one piece and ends at
a register of the other (review row LT4). The select, the candidate stage, the
second base tree cycle and the base pair registers sit in the quantizer
pieces. Cell figures are estimates from the measured cells per row of the
loop slice (*Synthesis and timing*, section "Loop slice"): 54 cells per
product row and 80 to 94 per compressor row, scaled by the wider words.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - piece
     - cells
     - crossings
   * - quantizer, hypotheses 0 to 7, second base tree cycle and the select
     - 45,000
     - in: mid-tree pairs, x words, masked taps; out: ``Y``, flag
   * - quantizer, hypotheses 8 to 15
     - 35,000
     - in: base pairs, words; out: eight registered words
   * - base tree of lane k, first cycle (four pieces)
     - 40,000 each
     - in: product copies, constant and mask registers, ``qz_dec``, x words;
       out: the mid-tree pair
   * - state trees with stage A, one piece per resonator pair of entries
     - 20,000 to 55,000
     - in: as the base trees; out: the resolved word to the copies, flags
   * - restart control, ``hk_stab`` and the tap masks
     - 40,000
     - in: flags, segment registers; out: masks, taps
   * - x-term section (ten pieces)
     - about 50,000 each
     - registered partial sums only
   * - constant sets (one piece each) and expansion engine
     - 55,000 each
     - registered words only

The loop grows from 714,961 cells to about 1.2 million: the x-term section
from 319,662 to about 500,000 (six target offsets per source block instead of
four, and wider taps), the trees, products and core logic from 302,725 to
about 420,000 (wider first tree cycle, three phases, twelve decision rows per
state entry), the quantizer to about 80,000 and the constant sets and engine
to about 160,000. TX4 then comes to about 1.45 million cells and TX4D to
about 1.6 million. The piece figures rise with the widths that the model
finds, and a piece that passes 60,000 cells is split again.

Preparation
~~~~~~~~~~~

The engine's runs grow from 143 steps (8 state runs of 16 steps and 15 input
steps) to 223 (8 state runs of 24 steps for F and R_12 to R_23, and 31 input
steps for G and h). Today an order-8 bank prepares in 2,181 cycles
(``eng_cset_seed3``), which is 15 cycles per step and 36 more, because the
words are written and summed while the runs go on. The new runs take about
3,381 cycles, inside the limit of 4,096. The range check of the wide word
covers every recorded step (``A^t e_l`` to t = 23, ``A^t b`` to t = 30).

OSC1
~~~~

The parts above change the four-lane loop only. OSC1 gets the same machine
in a part of its own (One-lane machine of OSC1, below), because a step of three
rounds makes the exact oscillator rows cubic in ``k1`` (84 fraction bits
against the 56 of today), so its words and restart constants need their own
design and review. Until that part is built, the one-lane paths of ``hk_qz``
and ``hk_stab``, the slot core and the slot engine stay as they are, and the
engine pieces that both engines share keep the one-lane results bit for bit.

Units of the four-lane machine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL keeps the unit split of today and changes what the four-lane units
hold. The four-lane widths get localparams of their own beside those that
the one-lane loop keeps (``HK_S_W``, ``HK_B_W`` and ``HK_K_W`` stay 26, 29
and 24 bits for OSC1), and ``hk_lf_late`` goes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - what it holds in the new machine
   * - ``hk_time``
     - a registered load-ahead output from the armed pulse (cycle L - 3), with
       the load value, beside today's early restart
   * - ``hk_lf_seg``
     - the segment registers of the blocks from D = 7 down to the candidate
       stage (restart lanes and banks), the rotation counter of the block at
       D = 7, the overload restarts at c + 4, and the load as a restart at
       V + 12 that undoes the swaps not yet on the lane port
   * - ``hk_lf_mask`` (new)
     - the restart control: registered masks and constant selects of the
       first and second tree cycles of every base lane and state entry, and
       the eighteen masked taps per lane and their pair words for ``hk_qz``
   * - ``hk_lf_xterm``
     - x partial sums per source block for six target offsets of the base
       (the own block through five blocks ahead) and per position of the
       source block in its step for the state, and the own-block word at D = 4
   * - ``hk_lf_base`` (new, one per lane)
     - the first base tree cycle: product copies of ``W(m)``, the R products
       of the block's phase, x words and decision rows, into the mid-tree
       pair
   * - ``hk_lf_state`` (new, one per resonator)
     - both state tree cycles of its two entries, stage A with the threshold
       compare, the entries' flags, and the resolved word toward the copies
   * - ``hk_qz``
     - the second base tree cycle with the dither and the word of
       ``Y(n-2)``, the base pairs, the hypothesis, ``Y(n-2)`` and offset words,
       the 240 signs, sixteen decision chains, the select and ``qz_dec``, with
       the dither generator at D = 5
   * - ``hk_stab``
     - the OR of the state flags, the base compare in the candidate stage,
       the flag register and its count, dropped in the three cycles before a
       load cycle
   * - ``hk_lf_cset``, ``hk_lf_engine``
     - the constant families F (64 words), G (160), R (96) and h (31) per set
       at 25 bits, the longer runs and the new threshold bounds. The engine
       pieces shared with the slot engine keep the one-lane results

One-lane machine of OSC1
~~~~~~~~~~~~~~~~~~~~~~~~

The slot core of OSC1 misses 600 MHz with wires by more than the four-lane
loop: in the placed one-lane closure its tree cycle keeps -269.3 ps after the
clock tree (*Synthesis and timing*, section "One-lane loop closure of OSC1,
placed"). Its tree cycle computes the next state, the base and the partial
base from the state resolved in the cycle before, and at N = 1 the decision of
the previous round enters the last tree level in the same cycle. So the slot
core gets the machine above at one lane, run per slot on the slot's rounds.
This part of the plan follows the four-lane plan and its review, and it keeps
every oscillator port, the slot rotation and the timed starts as they are.

**Rounds and state points.** Sample t belongs to slot ``u mod N`` and round
``floor(u / N)``, with u counted from the last load or reset and N the slot
count in effect at t, as today. The state points of a slot are its rounds r
with ``r mod 3 = 0``. So after a slot-count change the rounds are numbered
from the same u with the new N, and every slot restarts there anyway. A
counter of u modulo 18, cleared at reset and at every load, gives the slot
and the phase of every sample for N = 1, 2 and 3, so every slot's rotation is
anchored at the load and two chips agree after the same armed sync (review
row LT3).

**Words of a step.** ``W_s(R)`` is the resolved state of slot s at state point
R, with the ten entries of today (eight loop-filter states, ``o1`` at index 8
and ``o2`` at index 9). With one sample per block, the four-lane formulas
become

::

    W(R+3) = F W(R) - G_4 y(R-2) - G_3 y(R-1) - G_2 y(R)
    B(r)   = R_d W(m) - sum over rounds r' from m-2 to r-2 of h_(r-1-r') y(r') + d(r)
    v(r)   = B(r) - h_0 y(r-1)

    F = A^3,  G_t = A^t b (t = 2 to 4),  R_d = c' A^d (d = 3 to 5),  h_t (t = 0 to 6)

with m the latest state point at or below r - 3 and ``d = r - m``, where y,
d and the constants are the slot's own, in the running or stopped variant, as
today. There is no x term, because the oscillator is part of the state.

**Quantizer.** ``hk_qz`` registers the two candidates ``sign(B(r) - h_0)`` and
``sign(B(r) + h_0)`` in cycle t - 1, and in cycle t the slot's previous
decision ``y(r-1)`` picks one. At N = 1 that decision is the select register
itself, so the select is the only one-cycle recursion. At N = 2 and 3 it comes
from the slot's decision register.

**Pipeline and slots.** Every stage works on the sample of its cycle, as the
four-lane stages work on blocks: the first base tree cycle at t - 3, the
second at t - 2, the candidates at t - 1 and the select at t. For a state
point the first and second state tree cycles run at ``t_R - 3`` and
``t_R - 2`` and stage A at ``t_R - 1``, where ``t_R`` is the sample of round
R. Each cycle therefore serves exactly one slot, and two slots never meet in
a stage. The product copies are loaded at the end of cycle t - 4 with
``W_s(m)`` of the slot of sample t: straight from stage A when that word is
resolved in that cycle (N = 1 with d = 3, the recursion of three cycles), and
from the slot's registers otherwise. At N = 2 and 3 stage A resolves the next
state point of a slot before a round with d = 5 has read the one before, so
each slot keeps its last two resolved states and the copies take the one
that the round's phase names (review row OS1). A slot also keeps its last
seven decisions and a restart record (pending, phase, running bit and bank of
its latest restart). At N = 1 the decisions of rounds r - 4 and r - 3 come from
``qz_dec`` and that of round r - 2 from the select output into the last 3:2
level of the second base tree cycle, inside the quantizer piece. At N = 2 and
3 every decision comes from the slot's registers. So no decision enters a
state tree other than from a register.

**Oscillator.** ``o1`` and ``o2`` stay states of the machine, ``k1`` is a
state coefficient and ``+/- k0`` a decision-selected constant, as today. A
step of three rounds makes the oscillator block of F the cube of
``[[1, -k], [1, 1 - k]]`` in ``k1``, with entries such as
``1 - 6 k1 + 5 k1^2 - k1^3``. With ``k1`` on 28 fraction bits these need 84
fraction bits, so the four entries are kept exact in words of 90 bits, and
preparation writes them from ``k1``, ``k1^2`` and ``k1^3`` as it writes today's
squares. The determinant of the block stays exactly 1, so the tone neither
gains nor loses amplitude. The ``k0`` terms of G (up to ``k0 k1^4``) and the
initial-condition terms are rounded to the 56 fraction bits of the oscillator
entries. They act as inputs, so their rounding adds a noise of about 2^-57
per round and no drift. The oscillator entries keep 62 bits with 56 fraction
bits, and their products take 45 radix-4 digits of the 90-bit constants
instead of 31.

The three-round step lets an oscillator entry grow further between two
compares. With ``K1`` near 4 and initial conditions near 2, ``o1`` reaches
33.5 three rounds after a start, before the compare with 2.0 can act, and the
``k0`` terms of G_4 reach 72 for a legal ``K0`` (review rows OS4 and OS5). So
the oscillator entries get 65 bits with 56 fraction bits (-256 to 256, for
``|k0|`` up to its register limit of 8), their G and L words 64 bits, and the
partial words of the oscillator entries 70 bits.
Stage A of a 64-bit oscillator entry is longer than the cycle allows with its
wire, so its low 32 bits are resolved in the second tree cycle, and stage A
adds the high half and the registered carry (review row OS3).

**Restarts and initial conditions.** A restart of a slot at round rho drops
the terms of rounds below rho and adds the initial conditions ``g I``, as
today, but at any of the three phases. ``W`` at the slot's first state point
at or after rho gets ``g A^j I`` for its distance j of 0 to 2 (written
``L_j``, with ``L_0 = I``), and a base word whose ``W(m)`` lies before rho gets
``g c' A^j I`` for ``j = r - rho`` of 0 to 4 (``Z_j``, with ``Z_0 = IC2``).
Timed starts and stops, swaps and slot-count changes are known at the loop
input (D = 7), five cycles before their sample is selected, so the masks are
formed in time as in the four-lane machine. An overload flag in the cycle that
selects sample c restarts every slot at its first sample at or after c + 4
with its initial conditions. The restart of sample c + 4 reaches its base
word only in the second tree cycle, so that cycle puts the slot's restart
term in place of the partial word (``g Z_0 + d`` for a base word and ``g I``
for a state point), and a timed restart of a later sample is a later restart
and wins for its slot (review row OS6). The sync load restarts every slot at V + 3 and
reaches the restart control from the registered armed pulse, and flags in the
three cycles before a load cycle are dropped, as in the four-lane machine.
The masks of the first samples after a load are formed from the cycle of the
armed pulse on, so they need the slot count of the load then. A write of
``OSC_SLOTS`` whose access phase begins between an armed pulse and its load
cycle is therefore refused with PSLVERR, and the slot count of the load is
known at the pulse (review row OS2).

**Constant sets and preparation.** A slot set holds F (10 x 10, the
oscillator block exact), G_2 to G_4, R_3 to R_5 and h_0 to h_6 in both
variants, L_1, L_2 and Z_1 to Z_4. The runs of the eight loop-filter states do
not depend on the slot words, because no loop-filter state feeds the
oscillator, so they are run once per bank and shared by the three slots, and
the stopped input run (``k0 = 0``) is shared in the same way. The exact
oscillator block needs ``k1^2`` and ``k1^3``, and the ``k0`` terms of G need
``k0`` times powers of ``k1`` up to the fourth, each a few multiplying passes
by the radix-4 digits of ``K1``.
A slot step takes 19 cycles. Today's runs are 36 steps per slot, and the
longest preparation of ``eng1_slot_sets`` takes 2,969 cycles, so the exact
oscillator rows, conversions and threshold searches take about 920. The new
runs are 8 state runs of 5 steps and the stopped input run of 6, and per slot
2 oscillator state runs of 5 steps, the running input run of 6 and one
initial-condition run of 4, which is
106 steps or about 2,000 cycles, with the stopped run shared. With the cube
of the oscillator block the total comes to about 3,100 cycles, inside the
4,096-cycle limit. The threshold
rule and the support rule take the step's sums, and the one-lane model finds
the widths, which we expect to stay at 26, 29 and 24 bits because the longest
tap is ``h_6``.

**What changes for users.** Every OSC1 bitstream changes from release 1.0,
as the four-lane ones do. An overload restarts every slot at its first sample
at or after c + 4 instead of n + 2, the dither generator moves to D = 5, the
dither origin stays ``V + 4``, and ``OSC_SLOTS`` is refused between an armed
pulse and its load. The oscillator ports, the slot rotation, the timed starts
and the tone measurement limits stay as they are.

**Cells and pieces.** The slot core has 322,476 cells today in the one-lane
closure. The new core has the same products (F of ten entries with its
lower-triangular loop-filter block, R of three phases instead of two), two
candidates, decision rows of up to six rounds, the wider oscillator products
and a second tree cycle, which we estimate at about 380,000 cells. Its pieces
are the base tree with the quantizer, the state trees with stage A in four
pieces by resonator, the oscillator entries, the slot registers with the
restart control, and the six slot sets, each under 60,000 cells, with the
slot registers and copies at every crossing.

Order of work
~~~~~~~~~~~~~

The specification and both models change first, and the model runs all
twelve SNR points, the three dual-band points and the band-edge banks at 0.02
and 0.48 on the new machine before any RTL. Then every unit of the four-lane
loop changes at once, with no switch back to the release 1.0 schedule. The
tests of *Test plan* gain the swap and restart cases of review rows LT1 to
LT3, the two-instance reset offsets and the latency checks.
