The observation path (``hk_obs``) measures the power of the bitstream in a
narrow band around a frequency of our choice, so that software can watch the
carrier and the shaped noise without an external receiver. It has two
identical channels. We normally tune channel 0 to the carrier (in-band power)
and channel 1 somewhere in the shaped noise (out-of-band power), but the
channels do not know which is which. Each channel multiplies the decisions by
its own complex LO, decimates the result with a fifth-order CIC filter and
adds up ``I^2 + Q^2`` over a programmed number of decimated samples. All
arithmetic is exact integer arithmetic, so the reference model reproduces
every result bit for bit.

The decisions are taken from the decision register (D = 1), before the mute.
A measurement therefore sees the loop while the output is muted, and mute,
retune, gain, dither and bank swap commands have no effect on a measurement
other than through the decisions themselves. The channel's LO is its own and
is not affected by a retune of the transmit NCO.

Measurement
~~~~~~~~~~~

A measurement of channel ``c`` is started by writing one to
``OBSc_CTRL.START``. Let cycle ``a`` be the cycle in which the access phase of
that write begins. The first sample of the measurement is

::

    s0 = t_out(a + 1) + 4

that is lane 0 of the block that is in the decision register in cycle
``a + 1``. Samples are numbered from the start, ``n = t - s0``, and
``y(n)`` is the decision of sample ``s0 + n`` as +1 or -1 (bit 1 is +1).
Decisions before ``s0`` do not take part in the measurement in any way.

The setup of the channel is read in cycle ``a``. It consists of the LO word
``FTW`` (``OBSc_FTW``, 32 bits), the decimation ratio ``R = 2^r`` with
``r = OBSc_SETUP.RATIO_LOG2`` (4 to 10, so R is 16 to 1024) and the number
of accumulated decimated samples ``L = OBSc_SETUP.LENGTH + 1`` (1 to 65536).
The setup registers can be written at any time, also while the channel is
busy. Such a write changes the register but not the running measurement,
which keeps the setup it read in cycle ``a``. The next ``START`` takes the new
value.

LO and mixer
^^^^^^^^^^^^

The LO phase of sample n is ``theta(n) = n * FTW`` modulo 2^32, so the phase
is zero at the first sample whatever happened before. The top ten bits
``p(n) = theta(n) >> 22`` address a quarter-wave table of 256 entries:

::

    TAB[m] = min(floor(2^15 cos(2 pi (m + 1/2) / 1024) + 1/2), 2^15 - 1),   m = 0 .. 255

Only ``TAB[0]`` is clamped (from 32768 to 32767). ``TAB[255]`` is 101. With
``q = p[9:8]`` and ``a = p[7:0]`` the cosine ``C(p)`` and sine ``S(p)`` of the
LO are:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``q``
     - ``C(p)``
     - ``S(p)``
   * - 0
     - ``TAB[a]``
     - ``TAB[255 - a]``
   * - 1
     - ``-TAB[255 - a]``
     - ``TAB[a]``
   * - 2
     - ``-TAB[a]``
     - ``-TAB[255 - a]``
   * - 3
     - ``TAB[255 - a]``
     - ``-TAB[a]``

The table point sits at the center of each phase step, so the LO is
``exp(j 2 pi (p + 1/2) / 1024)`` in 16-bit signed values with 15 fraction
bits, and ``S(p) = C((p - 256) mod 1024)``. The table is
``rtl/hk_obs_table.v``, written by ``scripts/gen_obs_table.py``. A word that
is a multiple of 2^22 lands on the table's phase grid every sample, so its LO
carries only the amplitude rounding of the table. Any other word also carries
the spurs of the ten-bit phase truncation, which fold shaped noise into the
band. For a noise measurement we therefore choose the nearest multiple of
2^22 (a grid of ``fs/1024``, 2.34 MHz at 2.4 GS/s).

The mixer takes the sign of the LO from the decision and needs no multiplier:

::

    vI(n) =  y(n) * C(p(n))
    vQ(n) = -y(n) * S(p(n))

so a tone at the LO frequency comes out at zero frequency. ``vI`` and ``vQ``
lie in ``[-32767, 32767]``.

CIC decimator
^^^^^^^^^^^^^

Each of ``vI`` and ``vQ`` is decimated by a CIC filter of order N = 5 and
ratio R, with zero history before ``s0``:

::

    H(z)  = ((1 - z^-R) / (1 - z^-1))^5 = sum_{i=0}^{5(R-1)} h_i z^-i
    c(k)  = sum_{i=0}^{5(R-1)} h_i v((k+1) R - 1 - i),   v(n) = 0 for n < 0

Decimated sample k is therefore taken at sample ``n = (k+1) R - 1``, the last
sample of the k-th group of R samples. The CIC gain is ``R^5 = 2^(5r)``, so
``|c(k)| <= 32767 * 2^(5r)`` and c fits 66 bits at r = 10. Every integrator
and comb is 66 bits wide and wraps modulo 2^66, which leaves c exact at every
ratio. The first four decimated samples (k = 0 to 3) reach back before
``s0`` and are never used.

We chose order 5 because the decisions carry shaped noise that rises steeply
away from the center. At loop order 8 the four NTF zero pairs around the
center make the noise power rise with the eighth power of the offset, which
after downconversion looks like a fourth-order lowpass modulator. A CIC
needs one order more than that so that the noise folded in from the bands
around multiples of ``fs/R`` stays below the noise that is really in band.
Orders 2 to 6 of the loop need less, and order 5 serves them all.

Each decimated sample is normalized to 24 bits with rounding (half up):

::

    u(k) = floor((c(k) + 2^(sh - 1)) / 2^sh),   sh = 5r - 8

so u holds the filter's mean output in units of 2^-8 of an LO step. Because
``|c(k)| <= 32767 * 2^(5r)``, ``|u(k)| <= 8388352 < 2^23``, and no
saturation is needed.

Power accumulator
^^^^^^^^^^^^^^^^^

The result of the measurement is

::

    POWER = sum_{k=4}^{L+3} (uI(k)^2 + uQ(k)^2)

as a 64-bit unsigned integer. One term is below 2^47 and there are at most
2^16 terms, so POWER is below 2^63 and never wraps.

As a rough guide, ``POWER / (L * 2^45)`` is the power of the real bitstream
near the LO frequency, on a scale where a full-scale bitstream has power 1. A
real tone of amplitude A near the LO reads ``A^2 / 2``, because mixing leaves
``A/2`` at zero frequency. This holds for tones well away from zero and
``fs/2``, at least ``fs/R`` from either. At zero and ``fs/2`` the tone and its
image mix to the same frequency and the reading doubles (the example below
reads 2.0 for an all +1 stream). Broad noise reads its one-sided power
spectral density times the CIC's noise bandwidth, which is 0.430 to 0.431
``fs/R`` (about -3.66 dB relative to ``fs/R``) at every ratio. A tone and
noise of equal power in ``fs/R`` therefore do not read the same. The CIC droop
and the table rounding are not corrected.

Timing
^^^^^^

A measurement uses the samples ``s0`` to ``s0 + (L + 4) R - 1``. Its last
sample is in the decision register in cycle ``a + (L + 4) R / 4``. The
measurement ends ``LAT = 48`` cycles later, in cycle

::

    e = a + (L + 4) R / 4 + 48

and at the edge that ends cycle e the channel's ``BUSY`` clears, ``DONE``
sets, ``POWER`` takes the new result and ``IRQ_STATUS.OBS_DONE`` sets. A read
whose access phase begins in cycle ``e + 1`` or later sees all four. The
channel is *busy* in cycles ``a + 1`` to ``e``, and ``BUSY`` reads one
exactly then. ``BUSY`` and ``DONE`` are never both set.

For example, with ``R = 64`` and ``L = 16`` a measurement covers 1280 samples
and ends 368 cycles after its start.

Events during a measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event in a cycle in which the channel is busy
     - outcome
   * - ``START`` of the same channel
     - the running measurement is abandoned without a result or ``DONE``, and a new one starts from this write (``DONE`` and ``ABORTED`` stay clear)
   * - write to ``OBSc_FTW`` or ``OBSc_SETUP`` of the same channel
     - the register takes the write, and the measurement goes on with the setup it read at its start
   * - sync load (the cycle before the load cycle, in which ``time_restart`` is high)
     - the measurement is aborted at the end of that cycle: ``BUSY`` clears, ``ABORTED`` sets, ``POWER`` keeps its old value and ``OBS_DONE`` is not raised
   * - ``START`` and a sync load in the same cycle
     - the new measurement starts (``s0`` lies in the new timebase) and is not aborted, and ``ABORTED`` stays clear
   * - the channel's last busy cycle e and a ``START`` or sync load in it
     - the ``START`` or the load decides as above, the measurement does not complete
   * - retune, gain, mute, dither, bank swap, overload restart
     - nothing, the measurement goes on with the decisions as they are
   * - anything on the other channel
     - nothing, the channels are independent

A start when the channel is not busy clears ``DONE`` and ``ABORTED`` and sets
``BUSY``. A reset clears both channels: ``BUSY``, ``DONE`` and ``ABORTED``
read zero and ``POWER`` is zero.

Reading the result
~~~~~~~~~~~~~~~~~~

``POWER`` is 64 bits, read as ``OBSc_POWER_LO`` then ``OBSc_POWER_HI``. A read
of ``OBSc_POWER_LO`` returns bits 31:0 and copies bits 63:32 of the same
result into ``OBSc_POWER_HI``, so the pair always belongs to one measurement
even if another ends between the two reads. ``OBSc_POWER_HI`` reads the copy
and is zero after reset.

Example
~~~~~~~

With ``FTW = 0``, ``r = 4``, ``LENGTH = 0`` and decisions that are all +1
(``y = +1``, as in a unit testbench), the phase stays at 0, so ``C = 32767``,
``S = 101``, ``vI = 32767`` and ``vQ = -101`` on every sample. Then
``c = v * 2^20``, ``uI = 8388352`` and ``uQ = -25856``, and the single term
gives ``POWER = 70365117808640`` (``0x00003FFF_27DA0000``).

Agreement with an FFT
~~~~~~~~~~~~~~~~~~~~~

The ratio of two results, such as in-band over out-of-band power, can be
checked against an FFT of the bitstream. The two channels are started by
separate writes and never cover the same samples, so each channel is compared
with its own. For channel ``c`` we take the ``N = (L + 4) R`` decisions of
samples ``s0`` to ``s0 + N - 1`` with no window (rectangular) and weight their
periodogram by the channel's CIC response around the LO:

::

    Y(m) = sum_{n=0}^{N-1} y(n) exp(-j 2 pi m n / N)
    F_c  = (1 / N^2) sum_{m=0}^{N-1} |Y(m)|^2 |H(m / N - FTW / 2^32)|^2
    H(f) = (sin(pi f R) / (R sin(pi f)))^5,   H(0) = 1
    P_c  = POWER / (L * 2^46)

By Parseval, ``F_c`` is the mean of ``|g(n)|^2`` over ``n = 0 .. N-1``,
where g is the mixed bitstream filtered by H circularly over the block:

::

    g(n) = R^-5 sum_{i=0}^{5(R-1)} h_i y((n - i) mod N) exp(-j 2 pi (n - i) FTW / 2^32)

The LO phase ``(n - i) FTW`` is not reduced modulo N, and g differs from the
register's filter only for ``n < 5(R-1)``, where the block wraps. ``P_c`` is
the mean of ``|g|^2`` at the decimation instants ``n = (k+1) R - 1``, up to
rounding and the table.

We use the weighted sum and not a band of ``fs/R`` because the CIC weights a
narrow tone and broad noise differently (see the noise bandwidth above), and
a brick-wall band reads a tone over shaped noise several dB off. We use no
window because a window weights the samples unevenly and breaks the equality
with the time mean. The comparison needs an LO word that is a multiple of
2^22, because off the grid the phase truncation spurs add power that H does
not describe.

The two ratios must agree within

::

    | 10 log10(P_0 / P_1) - 10 log10(F_0 / F_1) | <= 10 log10(1 + delta) + 0.001 dB
    delta = 4 sqrt(s_0^2 + s_1^2 + w_0^2 + w_1^2) + rho_0 + rho_1,   w_c = 5 / (L_c + 4)

for ``L >= 16`` on both channels. The terms come from four effects:

- Decimation phase. ``POWER`` takes g at one phase of R, while ``F_c``
  averages all R. With g as above, we form
  ``P_c(phi) = (1/L) sum_{k=4}^{L+3} |g((k+1) R - 1 - phi)|^2`` for
  ``phi = 0 .. R-1``, so ``P_c(0)`` is the register's own phase. ``s_c`` is
  the standard deviation of ``P_c(phi)`` over phi divided by its mean.
- Warm-up. ``F_c`` also averages the first 4R samples, which ``POWER`` does
  not use and where the circular filter mixes the end of the block into its
  start. They carry a weight of ``4 / (L + 4)``. Their mean power lies between
  zero and the steady power for a tone, and for noise it is the mean of about
  three independent CIC outputs, which exceeds six times the average with a
  probability near 10^-5. We allow it anywhere from zero to six times the
  average, so ``4 w_c`` bounds this term.
- Rounding of u. Each component moves by at most ``|u| + 1/4`` in ``u^2``, so
  by Cauchy-Schwarz the relative error of ``POWER`` is at most
  ``rho_c = sqrt(2 L / POWER) + L / (2 POWER)``.
- Table magnitude. ``|C(p) + j S(p)|`` is within 1.5 LSB of 2^15 at every
  phase, 0.0004 dB in power per channel, and 0.001 dB covers both.

The phase and warm-up terms are statistical and assume a steady input (a
tone, noise that is smooth across the CIC passband, or both), and they are
added as independent errors at four standard deviations. Below ``L = 16`` the
warm-up samples are too large a share of the FFT for a useful bound, and the
comparison is not defined.

For example, with ``L = 64`` on both channels, ``s_0 = 0``, ``s_1 = 0.005``
and ``POWER / L = 10^8``, we get ``w_c = 0.0735``, ``delta = 0.417`` and a
tolerance of 1.51 dB. At ``L = 4096`` and ``s_1 = 0.0005`` it is 0.033 dB. The
top-level test of this comparison is ``tx4_obs_tone``
(``make run-tx4_obs_tone``), with a carrier and the shaped noise of an order-4
loop.
