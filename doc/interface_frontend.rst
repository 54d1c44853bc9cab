Front end
---------

The interpolator raises I and Q from 150 MS/s to 2.4 GS/s in three stages: an
11-tap halfband to 300 MS/s, a 7-tap halfband to 600 MS/s and a 13-tap
four-phase stage (the fourth power of a four-sample moving sum, with taps 1, 4,
10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1 over 64 per phase) to 2.4 GS/s. The
halfband taps are constants from a committed generator. Over +-10 MHz the
passband ripple is at most 0.05 dB, and every image is at least 70 dB down.
The interpolator output ``int_i``, ``int_q`` has 18 bits with 16 fraction
bits.

The NCO and upconverter form, for every sample t,
``x(t) = gain(t) * (I(t) cos(phase(t)) - Q(t) sin(phase(t)))`` with
``phase(t) = phase(t-1) + w(t)`` modulo 2^32, where ``w(t)`` is the word in
effect at sample t. The output ``x`` has 20 bits with 18 fraction bits and
saturates.

Everything below is integer arithmetic on whole words, so a model written from
this section matches ``int_i``, ``int_q`` and ``nco_x`` bit for bit. ``rsh`` is
the rounded shift of the loop section (Number formats), and ``sat20`` clamps to
-2^19 ... 2^19 - 1.

Interpolator words
~~~~~~~~~~~~~~~~~~

I and Q pass through the same filters independently. Every stage rounds once,
at its output.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - word
     - bits
     - fraction
     - rate
   * - input ``u``
     - 16
     - 15
     - 150 MS/s, slot times T (multiples of 16)
   * - halfband 1 output ``a``
     - 20
     - 18
     - 300 MS/s, times multiple of 8
   * - halfband 2 output ``b``
     - 20
     - 18
     - 600 MS/s, times multiple of 4
   * - output ``y`` (``int_i``, ``int_q``)
     - 18
     - 16
     - 2.4 GS/s, every sample

Both halfbands are equiripple designs with gain 2, made with the half-band
trick: a type II filter of half the length is fitted by Remez exchange to 1
over 0 to 10 MHz, its taps are rounded to integers over 2^16, and the two middle
taps are corrected so that the side taps sum to exactly 2^16. The center tap is
then exactly 1, so one output phase of each halfband is a plain copy of its
input. The generator is ``scripts/gen_int_taps.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - filter
     - taps, integers over 2^16
   * - halfband 1
     - 811, 0, -6525, 0, 38482, 65536, 38482, 0, -6525, 0, 811
   * - halfband 2
     - -4130, 0, 36898, 65536, 36898, 0, -4130
   * - four-phase
     - 1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1 (over 64 per phase)

Interpolator arithmetic
~~~~~~~~~~~~~~~~~~~~~~~

``u(T)`` is the word of slot T. It is zero for every slot below the first slot
released since reset or since the last sync load (slot 128 after reset,
``V + 128`` after a load at V), and it is zero at every time that is not a
slot. With ``c = (811, -6525, 38482, 38482, -6525, 811)`` and
``d = (-4130, 36898, 36898, -4130)``:

::

    a(s) = rsh(sum_(j=0..5) c_j u(s - 16j), 13)     s = 0 mod 16
    a(s) = u(s - 40) << 3                            s = 8 mod 16

    b(s) = rsh(sum_(j=0..3) d_j a(s - 8j), 16)      s = 0 mod 8
    b(s) = a(s - 12)                                 s = 4 mod 8

    y(t) = rsh(sum_(i=0..12) g_i b(t - i), 8)       b = 0 off multiples of 4

where ``g`` is the four-phase tap list. Written out for the four lanes of
block n:

::

    y(4n)   = rsh(b(4n) + 31 b(4n-4) + 31 b(4n-8) + b(4n-12), 8)
    y(4n+1) = rsh(4 b(4n) + 40 b(4n-4) + 20 b(4n-8), 8)
    y(4n+2) = rsh(10 b(4n) + 44 b(4n-4) + 10 b(4n-8), 8)
    y(4n+3) = rsh(20 b(4n) + 40 b(4n-4) + 4 b(4n-8), 8)

The response of slot T starts at sample T, ends at T + 116 and peaks at
T + 58, which is ``L_TX``. For example a single input of 16384 (0.5) in slot
256 gives ``y(256) = 0`` after rounding, nonzero outputs from sample 257 to
371 and the largest, 31300, at sample 314.

There is no saturation in the interpolator. The largest sum of tap magnitudes
of any output phase is 1.398 for a and b and 1.368 for y, so a full-scale
input cannot reach 2 in any word.

In the cycle with ``t_out + 56 = t`` (t a multiple of 4), lane k of ``int_i``
and ``int_q`` holds ``y(t + k)``. The input of slot T is on ``ing_i``,
``ing_q`` with ``ing_stb`` in the cycle with ``t_out + 128 = T``, so the
interpolator has a latency of exactly 18 cycles.

Measured on the generated taps by ``py:dv/unit/int/test_int_taps.py`` (in
``make test``), the passband ripple over +-10 MHz is 0.015 dB and the highest
image (at 150 MHz +-10 MHz) is 115.8 dB down.

NCO phase, word and gain
~~~~~~~~~~~~~~~~~~~~~~~~

The phase, the word w and the gain are defined per sample.

* After reset ``phase(0) = 0``, ``w = 0`` and ``gain = 0``.
* ``phase(t) = phase(t-1) + w(t)`` modulo 2^32 for every other sample.
* A retune for sample T sets ``w(t) = FTW`` for ``t >= T``, so
  ``phase(T) = phase(T-1) + FTW``. With phase reset, ``phase(T) = PW << 16``
  instead, and the new word is added from ``T + 1`` on.
* A gain command for sample T sets ``gain(t)`` for ``t >= T``.
* A sync load at V sets ``phase(V) = NCO_PHASE0`` (the register value in the
  last cycle before the load cycle), and w and gain return to the values in
  effect at the lane port in that cycle. A retune or gain command whose sample
  had not reached the lane port is undone completely, including its phase
  reset. After a load the phase is therefore
  ``phase(V + k) = NCO_PHASE0 + k * w`` with the restored word, up to the next
  retune. Samples below ``V + 128`` have ``I = Q = 0``, so their x is zero
  whatever the phase.

The retune and gain taps reach ``hk_nco`` with the block at D = 14. Lane k of
``nco_x`` in the cycle with ``t_out + 28 = t`` holds ``x(t + k)``, seven cycles
after that block held ``int_i``, ``int_q`` of the same samples.

NCO arithmetic
~~~~~~~~~~~~~~

The phase is split into a quadrant, a table address and a residual that
rotates the table point by a first-order correction. The table holds the cosine
at the center of each of 512 steps of the first quadrant, rounded to 18
fraction bits:

::

    TAB[m] = min(floor(2^18 cos((m + 1/2) pi / 1024) + 1/2), 2^18 - 1),   m = 0 .. 511

Only ``TAB[0]`` is clamped (from 262144 to 262143), so every entry fits 18 bits
unsigned. ``TAB[511]`` is 402. The generator is ``scripts/gen_nco_table.py``.
For one sample with ``I = int_i`` and ``Q = int_q`` (16 fraction bits), the
16-bit gain and the phase p:

::

    Ig = rsh(gain * I, 15)          Qg = rsh(gain * Q, 15)      (19 bits, 16 fraction)

    q  = p[31:30]
    (Ir, Qr) = (Ig, Qg), (-Qg, Ig), (-Ig, -Qg), (Qg, -Ig)   for q = 0, 1, 2, 3

    m  = p[29:21]
    C  = TAB[m]                     S  = TAB[511 - m]
    r  = 2 * p[20:9] - 4095                                 (odd, -4095 .. 4095)
    delta = rsh(r * 25736, 14)                         (radians, 22 fraction)
    eI = rsh(delta * Ir, 18)        eQ = rsh(delta * Qr, 18)    (20 fraction)

    acc = 16 * (Ir * C - Qr * S) - (eQ * C + eI * S)       (38 fraction)
    x   = sat20(rsh(acc, 20))

``Ig`` lies between -262140 and 262138, so the quadrant turn cannot overflow
19 bits. ``delta`` lies within +-6432 and ``eI``, ``eQ`` within +-6433. The
residual r measures the distance from the table point in steps of 2^8 phase
LSBs, centered so that the truncated bits p[8:0] average out, and 25736 is
``2 pi * 2^12`` rounded. In words: the gain is applied first, the quadrant is a
swap and negation of the gained pair, and ``(Ir, Qr)`` is rotated by the small
angle ``delta`` before it is multiplied by the table point, all in one sum that
is rounded once.

Example: ``I = 32768`` (0.5), ``Q = 0``, ``gain = 32768`` (1.0) and
``p = 0x15555555`` (30 degrees) give ``Ig = 32768``, ``m = 170``,
``r = 2 * 2730 - 4095 = 1365``, ``C = 227090``, ``S = 130956``,
``delta = 2144``, ``eI = 268``, ``acc = 119060561920 - 35096208 =
119025465712`` and ``x = 113512`` (0.433014, against 0.5 cos 30 = 0.433013).

Arithmetic error
~~~~~~~~~~~~~~~~

The error of the whole front end against the same filters and the exact phase
without rounding is measured by ``dv/unit/nco/fe_error.py``. It drives a
3.1 MHz complex tone at 0.9 of full scale with unit gain over 131072 samples,
on eight carrier words: 0x2468ACE1, 0x5A3C96E7, 0x7FFFFFFF, 0x0ACE1357,
0x3C000001 and the words for 0.1, 0.3 and 0.4 of the output rate (0x1999999A,
0x4CCCCCCD, 0x66666666). It fits out the static gain and phase error and
reports the remaining error in the 20 MHz around the carrier relative to a
full-scale sine (power 1/2), and the largest error spur relative to the tone.
``py:dv/unit/nco/test_nco_table.py`` runs it in ``make test`` and checks the
20 MHz band of every word. The band can be set with ``--band`` (in MHz), which
gives the 24 MHz and 48 MHz figures below. The table gives the worst case over
the eight words.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - figure
     - reached
     - target
   * - error in the 20 MHz band
     - -120.4 dBFS
     - below -110 dBFS
   * - largest spur
     - -116.0 dBc
     - below -100 dBc
   * - static gain error
     - -115.4 dB
     - none

With 18 fraction bits in x, the final rounding adds little to this error. If
we leave it out of the model, the 24 MHz figure improves by only about 0.2 dB,
so nearly all of the remaining error is rounded in the stages ahead of it. In a
48 MHz band the worst case is -117.1 dBFS.

Against the modulator's own in-band noise, the margin is smallest at the
inverse-Chebyshev order-8 test point. Its peak SNR of 87.9 dB at -14 dBFS
(``make run-snr_points``, *Modulator loop results*) puts the in-band noise at
about -101.9 dBFS over its 24 MHz band, where the front-end error is about
-119.8 dBFS. That is 17.9 dB lower, which meets the 15 dB that the front end
must keep. Every other test point has a peak SNR of at most 55 dB at -10 dBFS
or above, so its margin is above 50 dB.
