Modulator loop results
======================

These are the modulator targets measured on the loop RTL itself. The
testbench ``dv/unit/snr/tb_hk_snr.sv`` drives the loop wrapper ``hk_loop``
(``hk_lf``, ``hk_qz`` and ``hk_stab``), writes a bank into set 1 through
``reg_prep_*``, waits for ``lf_prep_done`` and activates the set with a bank
swap tap at lane 0. From the swap sample on, ``nco_x`` carries a tone that the
testbench reads from a file one block per cycle (20 bits, 18 fraction bits),
and ``qz_dec`` is dumped for every block. Because the restart zeroes the loop
at the swap sample, the floating-point model (``dv/model/hkmodel/floatloop.py``)
and the bit-exact model (``dv/model/hkmodel/loop.py``) can start from zero
state on exactly the same quantized input, and we compare the bitstreams
directly. ``hk_loop`` has no port for the restart flag, so the testbench reads
``stab_restart`` of ``hk_stab`` by its hierarchical name to place each restart
on its block.

How the figures are made
------------------------

SNR and in-band noise use the functions of the floating-point model, as
described in *Loop coefficient design*, section "Floating-point loop and
SNR". The tone sits on the odd FFT bin next to the carrier. The banks and the
peak-SNR amplitudes come from ``dv/tests/cases/snr_points.txt``, which
``make snr-cases`` (``dv/unit/snr/make_cases.py``) writes from the amplitude
sweep of ``dv/model/snr_points.py``. The sweep runs the floating-point loop
at four tone phases per level on a 2 dB grid. A level counts as stable only
when none of the four runs restarts, and the peak is the stable level with
the highest mean SNR.

Each test writes its inputs into its build folder, runs the simulation and
calls ``dv/unit/snr/snr_run.py check`` on the dump. The test prints every
figure with its target and passes only when all targets are met.

.. list-table::
   :header-rows: 1
   :widths: 22 44 22 12

   * - make target
     - measures
     - runs
     - in CI
   * - ``run-snr_points``
     - Target 3, mean SNR difference over four tone phases at the peak-SNR
       amplitude and 10 dB below
     - 80 runs of 65536 samples
     - yes
   * - ``run-snr_shape``
     - in-band noise against the linear prediction, without and with dither
     - 20 runs of 65536 samples
     - yes
   * - ``run-snr_quarter``
     - R12, SNR and spurs at multiples of fs/4, center 0.25
     - 4 runs of 65536 samples
     - yes
   * - ``run-snr_recovery``
     - Target 4, recovery after overload
     - 1 run of 32768 samples
     - yes
   * - ``snr-points-long``
     - Target 3 over eight tone phases of longer runs
     - 160 runs of 262144 samples
     - no
   * - ``snr-const-rounding``
     - the block machine in floating point with exact and with rounded
       constants, inverse Chebyshev order 4 at -10 and -20 dBFS and elliptic
       order 4 at 0 dBFS
     - 12 runs of 65536 samples, no simulation
     - no
   * - ``snr-const-width``
     - the block machine with wider constant and state words and with other
       constant roundings (*Loop coefficient design*, section "Wider words and
       other roundings")
     - about 5,000 runs, no simulation
     - no

All five share one testbench image, which takes about four minutes to build
with two jobs on a busy machine. Once built, ``run-snr_points`` simulates for
about four minutes, the other CI tests for less than one, and
``snr-points-long`` for about half an hour.

SNR at the test points
----------------------

Target 3 asks for the RTL SNR within 1 dB of the floating-point model at the
same amplitude. A single run of 65536 samples is not precise enough for that.
The SNR of a run moves with the phase of the tone, and the fixed-point and
floating-point loops part ways after their first differing decision, so the
difference of two single runs scatters by up to 1.1 dB (standard deviation,
last column below). We therefore run every point and level at four tone
phases (0, 90, 180 and 270 degrees), feed the RTL and the floating-point
model the same four inputs, and judge the mean of the four differences.
Levels are in dBFS, where 0 dBFS is a tone of amplitude 1. One run restarted
on overload, in the RTL and in the bit-exact model alike, and none in the
floating-point model. Measured with ``make run-snr_points``.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - level (dBFS)
     - RTL mean (dB)
     - float mean (dB)
     - mean difference (dB)
     - spread of the difference, std (dB)
     - within 1 dB
   * - Butterworth, 0.3, 0.02
     - 4
     - 0 / -10
     - 39.2 / 34.3
     - 39.2 / 34.6
     - -0.00 / -0.32
     - 0.58 / 0.25
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 6
     - -4 / -14
     - 37.8 / 29.2
     - 38.1 / 29.3
     - -0.23 / -0.10
     - 0.40 / 0.22
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 8
     - -2 / -12
     - 36.4 / 30.3
     - 35.9 / 30.1
     - +0.48 / +0.26
     - 0.67 / 0.16
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 4
     - 0 / -10
     - 48.5 / 44.3
     - 48.5 / 44.9
     - +0.05 / -0.61
     - 0.30 / 0.51
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 6
     - -4 / -14
     - 45.9 / 38.1
     - 45.6 / 38.2
     - +0.32 / -0.07
     - 0.31 / 0.34
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 8
     - -4 / -14
     - 44.2 / 35.8
     - 43.9 / 35.5
     - +0.26 / +0.29
     - 0.70 / 0.44
     - yes / yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 4
     - -10 / -20
     - 49.4 / 47.4
     - 54.1 / 47.6
     - -4.77 / -0.21
     - 4.55 / 1.12
     - **no** / yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 6
     - unstable
     - \-
     - \-
     - \-
     - \-
     - not measured
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 8
     - -14 / -24
     - 87.9 / 78.7
     - 88.3 / 79.5
     - -0.40 / -0.78
     - 0.25 / 0.23
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 4
     - 0 / -10
     - 49.5 / 45.2
     - 49.6 / 45.2
     - -0.05 / +0.08
     - 0.98 / 0.69
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 6
     - -4 / -14
     - 46.1 / 38.1
     - 46.2 / 38.0
     - -0.04 / +0.09
     - 0.98 / 0.40
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 8
     - -4 / -14
     - 44.4 / 36.0
     - 44.9 / 35.8
     - -0.55 / +0.15
     - 1.09 / 0.81
     - yes / yes


Twenty-one of the twenty-two means meet the target, so ``snr_points`` fails.
The standard error of a mean is the spread divided by two, at most 0.56 dB
for the points that meet it.

The miss is the inverse Chebyshev bank of order 4 at -10 dBFS, its peak-SNR
level, with a mean difference of -4.77 dB. For every point that misses, the
test also runs the bit-exact model on the same inputs, and the four RTL runs
of this one equal it in every sample, so the loss belongs to the fixed-point
loop of the specification and not to the RTL. Two things add up:

* In the run at a tone phase of 270 degrees the scaled state of the
  fixed-point loop reaches 17.8 at block 4084, above the bank's threshold of
  16.0, and the loop restarts once. That run loses 11.5 dB. The
  floating-point loop on the same input peaks at 10.2 and never restarts, and
  the fixed-point loop peaks at 8.4 to 10.1 in the other three runs (state
  peaks of the bit-exact model from ``make snr-const-rounding``).
* The other three runs have the same signal power as the floating-point loop
  but 1.7 to 3.3 dB more in-band noise.

The difference comes from the rounding of the derived constants to 18 fraction
bits, to which this bank is very sensitive. ``make snr-const-rounding``
(``dv/unit/snr/const_rounding.py``, outside CI) runs the block machine in
floating point on the same inputs, once with the exact constants and once with
the constants of ``loop.prepare``, and without any rounding of products or
partial sums. With the exact constants it equals the single-path loop to 0.01
dB in every run. With the rounded constants, whose largest error is 1.9e-6, it
loses 2.6 to 5.7 dB per run at -10 dBFS (3.5 dB on the mean) and 1.4 dB on the
mean at -20 dBFS. The same check on the elliptic bank of order 4 at 0 dBFS
scatters by up to 1.7 dB per run with a mean of +0.3 dB. This bank has the
largest out-of-band NTF gain of the test points (9.1) and poles that are very
sensitive to its coefficients (see *Loop coefficient design*, section
"Stability findings"), so a change far below the constant LSB moves its in-band
noise. The direction is not fixed. At -20 dBFS the RTL is within 0.21 dB, with
one phase 1.45 dB better than the floating-point loop, and in the longer runs
below the RTL is 1.14 dB better than the floating-point loop at -10 dBFS.

Wider words do not remove the miss (*Loop coefficient design*, section "Wider
words and other roundings", ``make snr-const-width``). The rounding only makes
each fixed-point run depart from the floating-point decisions, and the SNR of
a single run at this level scatters by 1.93 dB (standard deviation over 64
phases). Averaged over those 64 phases the fixed-point loop is +0.25 dB
(standard error 0.33 dB) from the floating-point loop, and 11 of 32 other sets
of four phases would miss the target. Only 30 fraction bits in both the
constant and the state words pass both measurements above, by making every
decision of the floating-point loop, at about twice the bits in the loop
trees.

The inverse Chebyshev bank of order 8 now meets the target at both levels
(-0.40 and -0.78 dB). Its scales changed with the threshold rule, to
``(2, 5, 8, 11)`` with a threshold of 8.0, and before that it missed by
-1.00 dB at -24 dBFS.

The inverse Chebyshev bank of order 6 cannot be measured. It is unstable, and
without any threshold the quantizer input of the floating-point loop grows
past a thousand times the decision size already at -40 dBFS (``make
loop-snr``), which agrees with *Time-interleaved variable bandpass
sigma-delta modulators*, Table 8. The test prints it with its cause and does
not count it as a failure.

Longer runs
~~~~~~~~~~~

``make snr-points-long`` repeats the measurement outside CI with eight tone
phases of 262144 samples each, on the same banks and levels.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - level (dBFS)
     - mean difference (dB)
     - spread of the difference, std (dB)
     - within 1 dB
   * - Butterworth, 0.3, 0.02
     - 4
     - 0 / -10
     - +0.04 / +0.11
     - 0.21 / 0.25
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 6
     - -4 / -14
     - -0.05 / +0.02
     - 0.13 / 0.17
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 8
     - -2 / -12
     - +0.00 / -0.09
     - 0.20 / 0.32
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 4
     - 0 / -10
     - -0.21 / -0.08
     - 0.40 / 0.31
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 6
     - -4 / -14
     - -0.24 / -0.09
     - 0.32 / 0.30
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 8
     - -4 / -14
     - +0.13 / +0.22
     - 0.27 / 0.26
     - yes / yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 4
     - -10 / -20
     - +1.14 / +0.22
     - 1.15 / 0.61
     - **no** / yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 8
     - -14 / -24
     - -0.45 / -0.71
     - 0.17 / 0.15
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 4
     - 0 / -10
     - -0.05 / +0.12
     - 0.48 / 0.29
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 6
     - -4 / -14
     - -0.27 / -0.21
     - 0.27 / 0.26
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 8
     - -4 / -14
     - -0.34 / -0.05
     - 0.31 / 0.22
     - yes / yes


With eight phases of four times the length, every level but one has a spread
of 0.13 to 0.61 dB and a mean difference within 0.71 dB. The inverse
Chebyshev bank of order 8 is at -0.45 and -0.71 dB, so with its new scales it
meets the target here too.

The inverse Chebyshev bank of order 4 at -10 dBFS misses again, but now the
RTL is 1.14 dB above the floating-point model (spread 1.15 dB, the eight runs
from -0.55 to +2.69 dB). One RTL run of the eight restarts on overload and the
floating-point loop never does. The RTL equals the bit-exact model in all
eight runs. The floating-point model itself comes out at 50.6 dB here against
54.1 dB in the 65536-sample runs, so at this level the SNR of a run depends
strongly on the run, and the rounding of the constants moves the fixed-point
loop up or down by more than the target.

Noise shape
-----------

The shaped noise is compared at 10 dB below the peak-SNR amplitude. We
measure the noise power of the RTL bitstream in three bands centered on the
carrier, of one, two and four times the bandwidth B, with the tone bins left
out and the rest scaled up as for the SNR. The prediction is the linear model
of ``floatloop.predicted_noise``, integrated over the same band. It treats the
quantizer as ``y = kappa v + e``, with ``kappa = E|v| / E[v^2]`` taken from
the floating-point run on the same input and ``e`` white with the power
``1 - kappa E|v|``. With dither the source also contains ``kappa^2 E[d^2]``,
because the dither enters at the quantizer input next to ``v``. Every band
must be within 2 dB. Each point runs once without dither and once with dither
at level 7 (``d`` uniform within 2^-4). Measured with ``make run-snr_shape``.

The table gives the measured minus the predicted power in dB, with the
floating-point model in parentheses. The last two columns come from the
floating-point run without dither: ``kappa``, and the in-band density of
``e = y - kappa v`` over its mean density.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - level
     - dither
     - 1 B
     - 2 B
     - 4 B
     - within 2 dB
     - kappa
     - e in band (dB)
   * - Butterworth
     - 4
     - -10
     - off / on
     - -1.1 (-1.1) / -0.1 (-0.2)
     - -0.9 (-0.7) / +0.0 (-0.1)
     - -0.4 (-0.3) / +0.1 (-0.1)
     - yes / yes
     - 7.6
     - -1.0
   * - Butterworth
     - 6
     - -14
     - off / on
     - +0.9 (+0.5) / +0.2 (-0.1)
     - +0.7 (+0.4) / +0.3 (+0.2)
     - +0.3 (-0.1) / +0.3 (+0.2)
     - yes / yes
     - 5.7
     - +0.4
   * - Butterworth
     - 8
     - -12
     - off / on
     - -0.5 (-0.3) / -0.0 (-1.0)
     - -0.3 (-0.2) / -0.2 (-0.4)
     - +0.4 (+0.4) / +0.0 (+0.2)
     - yes / yes
     - 4.3
     - -0.5
   * - Chebyshev
     - 4
     - -10
     - off / on
     - -3.1 (-3.4) / +0.3 (+0.2)
     - -2.2 (-2.1) / +0.1 (+0.0)
     - -2.5 (-2.2) / +0.5 (+0.4)
     - **no** / yes
     - 20.6
     - -2.4
   * - Chebyshev
     - 6
     - -14
     - off / on
     - -0.3 (-0.1) / +0.7 (+0.0)
     - +0.5 (+0.3) / -0.4 (-0.3)
     - +0.7 (+0.3) / +0.1 (-0.1)
     - yes / yes
     - 10.9
     - +0.5
   * - Chebyshev
     - 8
     - -14
     - off / on
     - +1.5 (+1.5) / +0.6 (+0.3)
     - +1.1 (+1.0) / +0.2 (+0.1)
     - +0.9 (+0.9) / +0.3 (-0.2)
     - yes / yes
     - 8.5
     - +0.6
   * - inverse Chebyshev
     - 4
     - -20
     - off / on
     - -1.7 (-2.6) / -2.4 (-2.0)
     - -1.8 (-2.2) / -2.1 (-1.6)
     - -1.1 (-1.5) / -0.8 (+0.8)
     - yes / **no**
     - 0.2
     - -2.4
   * - inverse Chebyshev
     - 8
     - -24
     - off / on
     - -0.7 (-1.7) / -0.5 (-1.0)
     - -1.5 (-1.5) / -1.7 (-1.9)
     - -1.7 (-1.1) / -1.3 (-1.8)
     - yes / yes
     - 1.5
     - -1.5
   * - elliptic
     - 4
     - -10
     - off / on
     - -2.4 (-2.0) / +0.4 (+0.2)
     - -2.2 (-2.3) / +0.2 (+0.2)
     - -2.5 (-2.6) / +0.4 (+0.1)
     - **no** / yes
     - 19.6
     - -1.9
   * - elliptic
     - 6
     - -14
     - off / on
     - -0.0 (+0.5) / +0.6 (+0.7)
     - +0.3 (+0.6) / +0.2 (+0.3)
     - +0.6 (+0.4) / +0.1 (+0.1)
     - yes / yes
     - 9.5
     - +0.7
   * - elliptic
     - 8
     - -14
     - off / on
     - +0.7 (+1.4) / -0.9 (+0.2)
     - +1.0 (+0.8) / +0.2 (+0.1)
     - +1.1 (+0.8) / +0.1 (+0.5)
     - yes / yes
     - 8.6
     - +0.7

Nineteen of the twenty-two runs track the prediction, so ``snr_shape`` fails.
The Chebyshev and elliptic banks of order 4 without dither have less in-band
noise than predicted, by up to 3.1 dB, and the floating-point loop shows the
same. The inverse Chebyshev bank of order 4 misses with dither by 0.4 dB in
the narrowest band (-2.4 dB, floating-point model -2.0 dB).

Here is why. Because ``e`` is defined as ``y - kappa v``, the loop equations
give the output noise exactly as ``e`` shaped by ``D / (D + kappa N)``. The
one assumption that can fail is that ``e`` is white. At these two points it
is not, and its density in the band is 2.4 and 1.9 dB below its mean. They
are also the two banks with by far the highest quantizer gain (``kappa``
near 20, so the quantizer input is only a few percent of the decision size).
The other points have ``kappa`` from 0.2 to 10.9. Eight of them have in-band
densities within 1.5 dB of the mean, and the inverse Chebyshev bank of order 4
has -2.4 dB but stays within 2 dB without dither (-1.7 dB).

*Time-interleaved variable bandpass sigma-delta modulators*, section 3.8
(Chebyshev NTFs), finds deeper notches with Chebyshev NTFs than expected and
attributes them to limit-cycle tones. We looked for such tones in ``e``. The
carrier harmonics, where the quantization tones of section 3.11.1 of the same
thesis fall, hold 5.9 % of the power of ``e`` at the Chebyshev point and
0.9 % at the elliptic point. That is about as much as at the banks of order
6 and 8 of the same families, which track, so tones at the carrier harmonics
do not explain the miss.

Dither makes ``e`` white (in-band density within 0.7 dB of its mean at every
point but the inverse Chebyshev ones, at -1.3 dB at order 8 and -2.2 dB at
order 4), and then the other ten points track the prediction within 1.7 dB. The
inverse Chebyshev bank of order 4 has ``kappa`` near 0.2, because its quantizer
input reaches about 36 at -20 dBFS, and dither at level 7 (within 2^-4) is far
too small to whiten an error of that size. The dither costs SNR, for example
about 10 dB at the Chebyshev point of order 4 (44.9 dB without and 35.1 dB with
dither), so it is not a remedy for the target. We keep the prediction as it is
for the undithered runs, because its white-noise assumption is simply not met
there, and the 2 dB target stays.

Spurs at a quarter of the output rate
-------------------------------------

Requirement R12 is measured with the Butterworth bank at center 0.25,
bandwidth 0.02 and order 6, whose three zero pairs all sit exactly at fs/4
(``K_i = 0``). The tone is placed a quarter bandwidth above the center so
that the fs/4 bin is clear of its main lobe. We run the peak-SNR level
(-2 dBFS) and 10 dB below, each without and with dither. Dither is level 7,
switched on by a dither tap before the swap. The generator runs from the reset
seed 1, because ``DITHER_SEED`` is only taken at a sync load. The
floating-point model gets the same dither values from the dither source of
the bit-exact model, and the dithered RTL runs are also compared with the
bit-exact model sample by sample.

The spur figure is the power in the fs/4 bin and one bin either side, over
the mean in-band noise power per bin (tone and fs/4 bins left out). A tone at
fs/4 fails the check when this exceeds 10 dB. DC and fs/2 lie far out of
band, where the shaped noise is about 40 dB above the in-band floor, so there
we report the excess over the local floor (N/64 bins either side) and set no
limit. Every spur figure has the floating-point model in parentheses. The SNR
must again be within 1 dB of the floating-point model. Measured with
``make run-snr_quarter``.

.. list-table::
   :header-rows: 1

   * - dither
     - level
     - RTL SNR (dB)
     - float SNR (dB)
     - fs/4 over in-band floor (dB)
     - DC over local floor (dB)
     - fs/2 over local floor (dB)
     - targets met
   * - off
     - -2
     - 43.1
     - 43.4
     - -45.0 (-84.5)
     - -12.1 (-13.1)
     - 26.9 (26.7)
     - yes
   * - off
     - -12
     - 31.3
     - 31.2
     - -46.7 (-86.0)
     - 9.1 (11.8)
     - 8.5 (10.1)
     - yes
   * - on
     - -2
     - 39.6
     - 39.4
     - -48.6 (-88.4)
     - -14.3 (-6.4)
     - 24.0 (23.8)
     - yes
   * - on
     - -12
     - 29.6
     - 29.3
     - -48.4 (-88.0)
     - 7.0 (7.7)
     - 7.4 (6.6)
     - yes

The dithered runs match the bit-exact model in every sample. There is no
tone at fs/4. The figure is far below zero because the triple NTF zero makes
the noise near fs/4 much lower than the band average. The floating-point loop
is about 40 dB lower still there, so the rounding of the block machine fills
the notch, and because the dithered RTL runs equal the bit-exact model, that
floor belongs to the arithmetic of the specification. The lines at fs/2
appear in the floating-point loop too, so they belong to the single-path
modulator and not to the four-lane realization. As a check of the method,
``dv/unit/snr/test_snr_run.py`` adds a -50 dBFS tone at fs/4 to the input and
the check flags it.

Overload recovery
-----------------

Target 4 is measured with the Butterworth bank at 0.3, bandwidth 0.02,
order 4, which is stable up to 0 dBFS. A tone at -10 dBFS is interrupted
three times by the same tone at amplitude 1.9 (+5.6 dBFS). The RTL bitstream
is compared sample by sample with the bit-exact model on the same input. For
each overload flag we count the samples from the start of the flagged block
to the first sample after which every bit matches up to the next flag.
Measured with ``make run-snr_recovery``.

.. list-table::
   :header-rows: 1

   * - overload input (blocks after the swap)
     - flags in the model
     - RTL restarts at the same blocks
     - samples to match again
   * - 1536 to 1791
     - 6
     - 6
     - 0
   * - 3328 to 3391
     - 1
     - 1
     - 0
   * - 4928 to 5439
     - 12
     - 12
     - 0

All 32768 samples match, including those around the 19 restarts, and
``stab_overload`` pulsed 19 times. The recovery is therefore 0 samples
against the limit of 64. Each RTL restart was taken from ``stab_restart`` one
cycle after the flag and matched the flagged block of the model, so the
restart lands at 4n + 8 as specified. There are fewer restarts than with the
28-bit base word (27), because the bank's threshold rose from 16.0 to 32.0.

Known limits
------------

The quantizer gain of the noise prediction is taken from the floating-point
run, because the RTL quantizer input is not dumped. The bound checkers of the
three units are not compiled into this testbench, because they slow the long
runs by about a quarter and the loop unit tests already run them.

OSC1 tones and the observation path
-----------------------------------

These figures check the OSC1 bitstream against the oscillator of *Signal
generation using high-order delta-sigma modulation*, sections 3.1 to 3.5, as
the specification states it, against the floating-point OSC1 model and
against the observation path model. Every run uses the Butterworth bank at
0.3, bandwidth 0.02, order 6 (at the slot rate) with ``k0 = 0``, and the slot
tones below. The tones sit on even bins of 2^15 slot samples, 80 bins apart,
so every analysis window holds whole cycles. The amplitudes stay at the
stable limit of 0.25 for order 6 or below it.

.. list-table::
   :header-rows: 1

   * - slot
     - bin of 2^15
     - frequency (slot rate)
     - amplitude
     - phase (rad)
   * - 0
     - 9830
     - 0.29998779
     - 0.25
     - pi/2
   * - 1
     - 9750
     - 0.29754639
     - 0.2
     - 0.4
   * - 2
     - 9910
     - 0.30242920
     - 0.15
     - -2.0

``dv/tests/cases/osc1_measure.py`` holds the scenarios and the analysis. A
scenario brings the block up through APB with the OSC1 top-level model, swaps
the bank in, unmutes and starts each slot on its own sample, 64 samples or
more after the previous start. The analysis of a slot begins 256 of its own
samples after its start. Before the run the script measures the model's
bitstream, which the testbench then compares with the DUT bit for bit. After
the run the testbench calls ``check.sh`` through ``+check``, which measures its
dump of ``out_lane`` the same way.

Tones and their images
~~~~~~~~~~~~~~~~~~~~~~

Each slot's tone is measured in its own samples. Its N images at
``(W + 2 pi j) / N`` are measured in the complex envelope of the testbench's
amplifier model (class ``amplifier`` of ``hk_tb_pkg``: demodulation at a
carrier and a 257-tap Blackman windowed sinc with cutoff 0.02). The script
rebuilds that envelope from the bitstream with the same taps, puts the
carrier on the image of the band center, and divides out the filter's gain
at each image, which differs from 1 by less than 0.0003 there. A Hann-weighted
phasor gives the amplitude and the phase at the middle of the window, and
the frequency is the one that maximizes the phasor within one bin.

The expected tone comes from the slot words. W is ``arccos(1 - k/2)`` with
``k = k1`` as rounded to 28 fraction bits, and A and the phase come from the
rounded ``IC1`` and ``IC2``. Each image has amplitude A/N, and an image above
half the output rate is seen folded with its phase mirrored. The limit of each
figure is the sum of three terms:

* Noise. For a one-sided noise density S near the tone, the in-phase and
  quadrature parts of the phasor each have the variance
  ``S sum(w^2) / sum(w)^2``, and the frequency, which is the weighted slope of
  the phase, has the variance ``S sum(n^2 w^2) / (A^2 sum(n^2 w)^2)`` in
  rad^2 per sample^2. We take S from the linear prediction of
  ``oscfloat.predicted_noise``, as the larger of its mean over the band and
  its largest value within 4 bins of the tone, raise it by 2 dB (the
  tolerance of that prediction) and allow 5 standard deviations. In the
  bitstream each slot's noise fills 1/N of the samples, so the density at an
  image is the mean of the slots' densities.
* Signal gain. The thesis takes STF = 1, which holds for a quantizer of unit
  gain. The one-bit quantizer has an effective gain kappa of about 6 here, and
  the linear model then gives ``STF = 1 - (1 - kappa) NTF_kappa``, which is 1
  only on the NTF zeros. We allow ``|1 - STF|`` at the tone, raised by 2 dB,
  on amplitude and on phase.
* Method. The same analysis run on the noiseless expected signal gives the
  error of the window, the search and the envelope, which is added as is.

For slot 0, on the NTF zeros, the limits come to 0.004 bins, 0.050 dB and
0.0058 rad over 2^15 samples. Slots 1 and 2 lie 80 bins off the center, where
the signal gain term dominates. There the tones come out 0.04 to 0.06 dB low
and about 0.01 rad off, and the linear model predicts 0.064 dB and 0.013 rad
for slot 1, so this is the quantizer and not the oscillator.
``dv/model/tests/test_osc1_measure.py`` checks the noise terms against 300
white-noise draws (each spread within 20 % of the formula) and shows that a
tone one degree late fails its slot and its images.

The table gives the worst figure of each kind relative to its limit, measured
on the bit-exact model with ``osc1_measure.py model <test>``, the run that
``py:dv/model/tests/test_osc1_measure.py`` makes in ``make test``. Frequencies
are in bins of the window (2^15 slot samples, or N 2^15 output samples for the
images).

.. list-table::
   :header-rows: 1

   * - N
     - measured in
     - frequency (bins)
     - amplitude (dB)
     - phase (rad)
   * - 1
     - slot samples and envelope
     - 0.00000 (limit 0.00400)
     - 0.00000 (limit 0.050)
     - 0.000005 (limit 0.0058)
   * - 2
     - slot samples
     - 0.00004 (limit 0.00475)
     - -0.057 (limit 0.218)
     - 0.0114 (limit 0.0254)
   * - 2
     - envelope, 4 images
     - -0.00007 (limit 0.00690)
     - -0.057 (limit 0.244)
     - 0.0115 (limit 0.0285)
   * - 3
     - slot samples
     - -0.00006 (limit 0.00607)
     - -0.058 (limit 0.218)
     - 0.0113 (limit 0.0254)
   * - 3
     - envelope, 9 images
     - -0.00020 (limit 0.00826)
     - -0.058 (limit 0.261)
     - 0.0115 (limit 0.0305)

Three tones at once
~~~~~~~~~~~~~~~~~~~

With N = 3 and all three slots running, each slot's in-band SNR is taken with
``floatloop.snr_db`` on its own samples in 0.3 +- 0.01 of the slot rate, and
its in-band noise is compared with ``oscfloat.predicted_noise``, which is the
NTF' of section 3.2 with the quantizer gain of the floating-point run. The
testbench takes at most 2^18 cycles, so the DUT gives five windows of 2^14
samples per slot. One window scatters by up to 0.7 dB, which is close to the
1 dB target, so we compare the mean over the five windows with the mean of the
floating-point model over 40 windows of the same run. Measured on the
bit-exact model with ``osc1_measure.py model osc1_multitone``, which
``py:dv/model/tests/test_osc1_measure.py`` also runs:

.. list-table::
   :header-rows: 1

   * - slot
     - SNR (dB)
     - float SNR (dB)
     - difference (dB)
     - noise against prediction (dB)
   * - 0
     - 31.51
     - 31.66
     - -0.15
     - -0.18
   * - 1
     - 29.10
     - 29.22
     - -0.12
     - +0.62
   * - 2
     - 27.14
     - 26.71
     - +0.43
     - +0.52

The targets are 1 dB for the SNR and 2 dB for the noise.

Observation path
~~~~~~~~~~~~~~~~

With N = 1 a tone of amplitude 0.25 sits at 307/1024 of the output rate, on
the LO grid. Channel 0 is tuned to it and channel 1 to 369/1024 in the shaped
noise, both with r = 5 and L = 1020, started by two writes 8 cycles apart.
``hk_obs`` has one lane here, so ``s0 = t_out(a + 1) + 1``. The expected
``POWER_LO`` and ``POWER_HI`` reads come from ``obs.py`` on the model's
decisions, and the testbench compares them bit for bit. The tone channel
reads ``A^2/2`` plus the noise that the CIC passes, which we predict from the
linear model and raise by 2 dB, and its limit adds the tone-noise cross term
at 5 standard deviations, the rounding bound of the specification and
0.001 dB for the table. The ratio of the channels is held to the FFT as in
the specification. On the bit-exact model (``osc1_measure.py model
osc1_obs_tone``, which ``py:dv/model/tests/test_osc1_measure.py`` also runs)
the tone reads 0.031261 against 0.031250 (+0.0015 dB, limit 0.029 dB), and the
ratio is 7.471 dB against 7.478 dB from the FFT (limit 0.120 dB).

Recovery from an amplitude beyond the stable one
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``osc1_overload_tone`` starts three slots with slot 0 at amplitude 1.25, five
times the stable 0.25 of the specification, and the other two at their
tones above. The loop overloads every 12 samples. Before the run the script
checks on the model that every restart reloads the initial conditions of
every running slot (base value IC2, loop-filter states zero, and the
oscillator pair at IC1 and IC2 or one step from them). A timed swap placed on
an overload restart brings in bank 0 with the stable tones, and no overload
follows it. After the run, recovery is the number of samples after the last
overload restart until the DUT's bitstream equals the model's for the rest of
the run, and each slot and its images are measured as in
``osc1_tone_measure_n3``, starting 256 rounds after the swap.

With k0 = 0 these tones do not overload below an amplitude of about 1.15 in
either model, so the stable 0.25 of the specification is a conservative
figure there.

Top-level runs
~~~~~~~~~~~~~~

Each top-level test writes its scenario, checks the model's figures, runs
``tb_hk_osc1`` with ``+dump=lanes.txt`` and lets the testbench call
``check.sh`` on the dump through ``+check``. It passes only when every output
bit, marker, irq and read equals the model, the ``POWER`` reads included, and
every figure of the DUT's bitstream is within its limit. The test also fails
before its run if the testbench has no ``+check`` plusarg, so that it cannot
pass on the bits alone. All six passed:

.. list-table::
   :header-rows: 1

   * - make target
     - cycles
     - worst figures against their limits
   * - ``run-osc1_tone_measure_n1``
     - 38,097
     - 0.00000 bins, 0.00000 dB, 0.000005 rad (limits 0.00400, 0.050, 0.0058)
   * - ``run-osc1_tone_measure_n2``
     - 71,226
     - -0.00007 bins (0.00690), -0.057 dB (0.218), 0.0114 rad (0.0254)
   * - ``run-osc1_tone_measure_n3``
     - 104,346
     - 0.00015 bins (0.00826), -0.057 dB (0.218), 0.0114 rad (0.0254)
   * - ``run-osc1_multitone``
     - 251,802
     - SNR against float +0.07, +0.32 and +0.47 dB (1 dB), noise against
       prediction -0.39, +0.14 and +0.47 dB (2 dB)
   * - ``run-osc1_obs_tone``
     - 38,085
     - tone reading +0.0017 dB (0.029 dB), ratio against the FFT -0.008 dB
       (0.120 dB)
   * - ``run-osc1_overload_tone``
     - 109,055
     - 403 overloads, 1,209 slot restarts with their initial conditions,
       recovery 0 samples (64), then -0.00029 bins (0.01102), -0.060 dB
       (0.261), 0.0116 rad (0.0305)

TX4D dual-band points
---------------------

TX4D feeds the loop with the sum of two carriers, so its banks notch the noise
at two centers (*Loop coefficient design*, section "Dual-band banks"). The
three dual-band points are measured on the same testbench as the single-band
points. ``tb_hk_snr`` drives ``KC2`` and ``KC3`` into ``reg_prep_kc_b`` and
the band bits (bit 24 of each ``D`` word) into ``reg_prep_band``. The banks
and each band's peak-SNR level come from ``dv/tests/cases/snr_dual.txt``,
which ``make snr-cases`` writes from the sweep of ``make loop-snr``.

Each band has its own tone a quarter bandwidth above its center, and both
tones have the same level per tone. A point runs at each band's peak-SNR
level and 10 dB below, at four tone phases, and every band is judged at its
own two levels with the targets of one band. Its SNR and in-band noise are
taken in its own window (center plus and minus half the bandwidth), where the
other band's tone never falls.

.. list-table::
   :header-rows: 1
   :widths: 18 34 28 20

   * - make target
     - measures
     - runs
     - run time
   * - ``run-snr_dual_points``
     - SNR of each band against the floating-point model, mean over four
       tone phases
     - 32 runs of 65536 samples
     - 75 s
   * - ``run-snr_dual_shape``
     - in-band noise of each band against the linear prediction, without and
       with dither at level 7, and the dithered bitstreams against the
       bit-exact model
     - 8 runs of 65536 samples
     - 115 s
   * - ``run-snr_dual_recovery``
     - recovery after overload at the Butterworth point of order 8
     - 1 run of 32768 samples
     - 6 s

The run times were taken on a busy machine after the image was built, and the
image is the one of the single-band SNR tests. Most of the time of
``run-snr_dual_shape`` goes to the bit-exact model, which the check runs on
each dithered input.

The table gives, per band, the peak-SNR level and the level 10 dB below it.
The noise column is the in-band noise of the RTL minus the linear prediction
at the lower level, without dither and, in parentheses, with dither. The
difference column is the mean of the four phase differences, and the target
is 1 dB for it and 2 dB for the noise.

.. list-table::
   :header-rows: 1

   * - point
     - band
     - level (dBFS)
     - RTL SNR (dB)
     - float SNR (dB)
     - difference (dB)
     - noise against prediction (dB)
     - targets met
   * - Butterworth, order 8, 0.15 and 0.35
     - 0.15
     - -4 / -14
     - 37.5 / 30.8
     - 37.5 / 30.7
     - +0.04 / +0.05
     - +0.7 (+0.5)
     - yes
   * - Butterworth, order 8, 0.15 and 0.35
     - 0.35
     - -4 / -14
     - 38.2 / 31.2
     - 38.2 / 31.2
     - +0.04 / -0.06
     - +0.8 (-0.1)
     - yes
   * - Chebyshev 0.5 dB, order 8, 0.2 and 0.23
     - 0.2
     - -6 / -16
     - 37.4 / 28.6
     - 37.2 / 28.6
     - +0.25 / +0.09
     - +0.6 (+0.4)
     - yes
   * - Chebyshev 0.5 dB, order 8, 0.2 and 0.23
     - 0.23
     - -4 / -14
     - 37.3 / 30.3
     - 37.8 / 30.0
     - -0.48 / +0.30
     - +0.8 (-0.7)
     - yes
   * - Butterworth, order 4, 0.05 and 0.45
     - 0.05
     - -6 / -16
     - 35.9 / 29.4
     - 36.5 / 29.0
     - -0.65 / +0.36
     - +0.3 (-0.3)
     - yes
   * - Butterworth, order 4, 0.05 and 0.45
     - 0.45
     - -6 / -16
     - 35.6 / 29.4
     - 36.2 / 29.1
     - -0.61 / +0.28
     - +0.5 (-0.3)
     - yes

No run restarted, in the RTL or in the floating-point model. The four
dithered runs of ``run-snr_dual_shape`` equal the bit-exact model in every
sample. The widest
spread of the phase differences is 1.09 dB (standard deviation, Chebyshev
point at 0.2, -6 dBFS). The two bands of the Chebyshev point peak at
different levels, so that point runs at four levels.

For the recovery run both tones of the Butterworth point of order 8 start at
-14 dBFS and are raised to 0.95 each (a sum of up to 1.9) on the blocks of
the single-band recovery schedule. The model flags 17 overloads, six in the
first loud stretch and eleven in the third, and none in the 64-block
stretch. The RTL restarts at the same 17 blocks with 17 ``stab_overload``
pulses, and all 32768 samples equal the bit-exact model, so the recovery is 0
samples against the limit of 64.

Three-block machine in the model
--------------------------------

The three-block machine that replaces the two-block machine of release 1.0
(*Loop coefficient design*, section "Three-block machine") exists so far only
as a bit-exact model, ``dv/model/hkmodel/loop3.py``, written from the
specification (*Hakodate-DSM interface specification*, section "Modulator
loop"). ``make loop3-study`` runs ``dv/model/loop3_study.py`` on four
processes and writes ``build/loop/loop3_study.rst`` in about four minutes.
It prepares every bank of the four bank files (points, dual, edge and random)
with the expansion engine of release 1.0 and with that of the new machine,
and runs the bit-exact model at the eleven stable test points and the three
dual-band points. Each point runs at the peak-SNR level of
``dv/tests/cases/snr_points.txt`` or ``snr_dual.txt`` and 10 dB below, at four
tone phases of 65536 samples, against the floating-point loop with the
overload check of the new machine (``dv/model/hkmodel/floatloop3.py``). Every
figure of this section comes from ``make loop3-study``.

The widths are those of the specification:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - word
     - release 1.0 (bits)
     - new (bits)
   * - resolved state ``W``
     - 26
     - 28
   * - base word, quantizer sum, hypothesis word, in-block offset
     - 29
     - 32
   * - partial word of the first tree cycle
     - none
     - 38
   * - derived constant
     - 24
     - 25

Every bank that release 1.0 supports stays supported. The new machine
supports 12 of the 12 test points, 16 of 17 dual-band banks, 52 of 64 edge
banks and 27 of 28 random banks, against 11, 15, 52 and 27 in release 1.0. Two
banks that release 1.0 refuses for ``SG > THR`` are now accepted: the
inverse Chebyshev test point at 0.4 and order 6 (exponent 3 before, 5 now,
with SG = 20.93 and SH = 344.23) and the dual-band inverse Chebyshev bank at
0.096 and 0.428 of order 6 (exponent 2 before, 5 now, SG = 12.23). One refused
bank changes its cause. The inverse Chebyshev edge bank at 0.02 with
bandwidth 0.02 and order 4 finds no exponent (code 5) instead of failing
``SG > THR`` (code 6), because its SG of 172.57 leaves no room in the state
bound. Its floating-point loop is unstable, so it stays refused either way.
The twelve edge banks that the new machine refuses are exactly those the
specification names. With a 27-bit state four banks that release 1.0 supports
would be lost, and with a 31-bit base word one, the dual-band inverse
Chebyshev bank at 0.269 and 0.429 of order 6.

The SNR figures are means over the four phases, and the spread is the
standard deviation of the four differences. The dual-band points give one
row per band at that band's own two levels.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - band
     - level (dBFS)
     - bit-exact mean (dB)
     - float mean (dB)
     - mean difference (dB)
     - spread of the difference, std (dB)
   * - Butterworth, 0.3, 0.02
     - 4
     - 0.3
     - 0 / -10
     - 39.4 / 34.4
     - 39.2 / 34.6
     - +0.15 / -0.24
     - 0.25 / 0.08
   * - Butterworth, 0.3, 0.02
     - 6
     - 0.3
     - -4 / -14
     - 38.1 / 29.2
     - 38.1 / 29.3
     - +0.09 / -0.08
     - 0.21 / 0.09
   * - Butterworth, 0.3, 0.02
     - 8
     - 0.3
     - -2 / -12
     - 36.4 / 30.1
     - 35.9 / 30.1
     - +0.46 / +0.04
     - 0.47 / 0.59
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 4
     - 0.4
     - 0 / -10
     - 48.4 / 44.3
     - 48.5 / 44.9
     - -0.03 / -0.58
     - 0.44 / 0.41
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 6
     - 0.4
     - -4 / -14
     - 46.0 / 38.2
     - 45.6 / 38.2
     - +0.47 / -0.01
     - 0.32 / 0.11
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 8
     - 0.4
     - -4 / -14
     - 44.3 / 35.8
     - 43.9 / 35.5
     - +0.36 / +0.30
     - 0.28 / 1.10
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 4
     - 0.4
     - -10 / -20
     - 52.8 / 47.4
     - 54.1 / 47.6
     - -1.29 / -0.22
     - 0.39 / 1.95
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 8
     - 0.4
     - -14 / -24
     - 87.6 / 78.5
     - 88.3 / 79.5
     - -0.73 / -0.94
     - 0.24 / 0.33
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 4
     - 0.1
     - 0 / -10
     - 49.4 / 45.5
     - 49.6 / 45.2
     - -0.17 / +0.36
     - 0.78 / 0.31
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 6
     - 0.1
     - -4 / -14
     - 46.3 / 38.4
     - 46.2 / 38.0
     - +0.10 / +0.44
     - 0.64 / 0.75
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 8
     - 0.1
     - -4 / -14
     - 44.3 / 36.0
     - 44.9 / 35.8
     - -0.61 / +0.16
     - 0.92 / 0.81
   * - Butterworth, 0.15 and 0.35
     - 8
     - -
     - -4 / -14
     - 37.5 / 30.9
     - 37.5 / 30.7
     - -0.01 / +0.15
     - 0.56 / 0.13
   * - Butterworth, 0.15 and 0.35
     - 8
     - -
     - -4 / -14
     - 38.1 / 31.2
     - 38.2 / 31.2
     - -0.06 / -0.06
     - 0.48 / 0.34
   * - Chebyshev 0.5 dB, 0.2 and 0.23
     - 8
     - -
     - -6 / -16
     - 37.4 / 28.4
     - 37.2 / 28.6
     - +0.22 / -0.17
     - 0.46 / 0.17
   * - Chebyshev 0.5 dB, 0.2 and 0.23
     - 8
     - -
     - -4 / -14
     - 37.7 / 30.1
     - 37.8 / 30.0
     - -0.12 / +0.14
     - 0.43 / 0.26
   * - Butterworth, 0.05 and 0.45
     - 4
     - -
     - -6 / -16
     - 36.1 / 29.0
     - 36.5 / 29.0
     - -0.46 / -0.06
     - 0.20 / 0.20

No run restarted, in the bit-exact model or in the floating-point loop.
Every mean difference is within 1 dB except that of the inverse Chebyshev
point of order 4 at -10 dBFS, at -1.29 dB. This is the point that misses the
target by 4.77 dB in the RTL of release 1.0 (see "SNR at the test points"),
and it is known to be sensitive to the rounding of its constants. The largest
words of all these runs come from the same point: 11.65 for ``W`` (the state
range is 512), 75.37 for a base word and 98.79 for a quantizer sum (range
8192), and 17.09 and 129.54 for the partial words of the state and base trees
(range 2^19), all in loop units.

The inverse Chebyshev point at 0.4 and order 6 gets ``THR`` = 32 in the new
machine. Its floating-point loop is unstable, and we ran it at five levels,
two tone phases of 16384 samples each. It restarts at every level, as the
specification states, and no word wraps:

.. list-table::
   :header-rows: 1

   * - level (dBFS)
     - restarts per 1000 samples, bit-exact
     - restarts per 1000 samples, float
     - largest ``W``
     - largest base word
   * - -40
     - 4.4
     - 4.2
     - 56.02
     - 917.88
   * - -30
     - 4.1
     - 4.1
     - 57.40
     - 1016.73
   * - -20
     - 3.8
     - 3.8
     - 53.07
     - 1013.51
   * - -10
     - 4.1
     - 4.4
     - 59.38
     - 939.97
   * - 0
     - 6.4
     - 6.3
     - 59.28
     - 1316.60

Its base words stay below the base limit of 4096, so every restart comes
from a state flag.

Several things were not run. No RTL of this machine exists yet, so none of
these figures is an RTL measurement. The study runs neither dither, bank
swaps, sync loads nor forced overloads. These are checked only by the model
tests of ``dv/model/tests/test_loop3.py``, which compare the model with the
exact arithmetic of the single-path loop and with runs from zero at every
restart. The floating-point reference has no base compare, and no run is
longer than 65536 samples.

One-lane machine in the model
-----------------------------

The one-lane machine of OSC1 (*Loop coefficient design*, section "Three-block
machine", part "One-lane machine of OSC1") exists so far only as a bit-exact
model, ``dv/model/hkmodel/osc3.py``, written from the specification (*OSC1
build*, sections "Restarts", "Slot loop arithmetic" and "Slot constant
sets"). Each slot runs the three-round step on its own rounds, with the
oscillator block of F kept exact and every word checked against the width of
the specification. ``make osc3-study`` runs ``dv/model/osc3_study.py`` on four
processes and writes ``build/loop/osc3_study.rst`` in about a minute. Every
figure of this section comes from it. No RTL of the new machine exists, so
nothing here was run in simulation, and every ``osc1_*`` test still compares
the RTL with the model of release 1.0.

The study takes the banks and slot words straight from the OSC1 generators:
it builds every scenario of ``osc1_scenarios.py`` and
``osc1_meet_scenarios.py`` with its seed, records each bank they prepare, and
adds the plans of ``osc1_measure.py``. That gives 17 pairs of bank and slot
words on three banks: the Butterworth banks at 0.3 of orders 4 and 6, and the
inverse Chebyshev bank at 0.465 of order 8 that ``osc1_bank_refuse`` must see
refused.

Every slot set of the two Butterworth banks keeps exponent 5 (``THR`` = 32.0)
and stays supported. The step's sums are a little larger than in release 1.0,
the largest being those of an unused slot (all slot words zero) of the
order-6 bank:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - bank
     - SF
     - SG
     - SR
     - SH
   * - Butterworth, order 4
     - 1.68 / 1.75
     - 1.22 / 1.37
     - 2.22 / 2.20
     - 3.09 / 3.59
   * - Butterworth, order 6
     - 1.74 / 1.88
     - 2.44 / 2.75
     - 2.76 / 2.40
     - 4.08 / 6.58
   * - inverse Chebyshev, 0.465, order 8
     - 4.96 / 6.89
     - 8.82 / 26.87
     - 56.95 / 67.22
     - 36.44 / 113.69

Each cell gives release 1.0 / new, in loop units, as the largest over the
slot sets. The one change of support is the cause of the refused bank. Its
three sets go from exponent 3 with ``SG > THR`` (code 6) to exponent 2 with a
constant out of range (code 4), because an ``R`` constant reaches 63.22 and
needs 25 bits. The bank stays refused, but ``PREP_CAUSE`` of ``osc1_bank_refuse``
changes from 6 to 4, and the generator, which checks for code 6, will need
the new cause. The widest constant of a supported set is 22 bits, so the 24-bit
constants, 26-bit states and 29-bit base words of the specification hold for
every bank the tests use. The oscillator words keep well inside their range:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - slot words
     - block of F
     - G rows 8, 9
     - L rows 8, 9
     - cause
   * - words of the tests, largest
     - 11.11
     - 0.00
     - 5.03
     - supported
   * - K1 just below 4, IC1 = 2, IC2 = -2
     - 12.00
     - 0.00
     - 22.00
     - supported
   * - the same with K0 = 4.78 (order-4 bank)
     - 12.00
     - 43.02
     - 22.00
     - supported
   * - K1 just below 4, K0 = +8 or -8
     - 12.00
     - 72.00
     - 10.00
     - constant range

The ranges are 32 for the block and 128 for the G and L rows. K0 = 4.78 is
about the largest that the order-4 bank prepares with at this K1. For that
slot a resolved oscillator entry is bounded by 17 times 2.0 (largest row sum
of the block times the compare limit) plus 21 times 4.78 (the three G terms),
which is 134.6. That was above the 128 of the 64-bit word first planned, so
the oscillator entries of the specification have 65 bits (256), which holds
the bound of 34 plus 21 times 8 for every accepted ``K0``. No run came near
it. Such a K0 is far beyond the stability limit of 5e-5, which the hardware
does not check.

The tone measurements of ``osc1_measure.py`` were run on the bitstream of the
new model with the limits and methods those tests use today, at full length
(33,201 to 246,833 samples). No run restarted. The table gives the slot tone
closest to its limits in each test (slot 0 at N = 1, slot 1 at N = 2 and 3),
with the limit in parentheses:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - measurement
     - frequency (bins)
     - amplitude (dB)
     - phase (rad)
   * - ``osc1_tone_measure_n1``
     - 0.0000 (0.0040)
     - +0.0001 (0.0503)
     - 0.00000 (0.00580)
   * - ``osc1_tone_measure_n2``
     - 0.0000 (0.0048)
     - -0.0573 (0.2179)
     - +0.01136 (0.02540)
   * - ``osc1_tone_measure_n3``
     - -0.0001 (0.0048)
     - -0.0567 (0.2179)
     - +0.01121 (0.02540)

Every frequency, amplitude and phase of every slot and image is inside its
limit, and the figures differ from those of release 1.0 by at most 0.003 dB
and 0.0004 rad. The amplitude and phase offsets of slots 1 and 2 are the
signal transfer of the loop away from the NTF zeros, as in release 1.0. The
multitone run gives, per slot, the mean over five windows against the
floating-point loop (limit 1 dB) and the in-band noise against the linear
prediction (limit 2 dB):

.. list-table::
   :header-rows: 1
   :widths: 12 16 18 18 18 18

   * - slot
     - tone
     - SNR (dB)
     - float SNR (dB)
     - difference (dB)
     - noise against prediction (dB)
   * - 0
     - 0.299988
     - 31.66
     - 31.66
     - -0.00
     - -0.32
   * - 1
     - 0.297546
     - 29.16
     - 29.22
     - -0.06
     - +0.53
   * - 2
     - 0.302429
     - 26.31
     - 26.71
     - -0.39
     - +1.33

Release 1.0 gives -0.15, -0.12 and +0.43 dB for the SNR and -0.18, +0.62 and
+0.52 dB for the noise, so every limit still holds, with slot 2's noise the
closest at 0.67 dB below its limit.

The largest words come from the tone runs and five runs past the stable
amplitude: the tones of ``osc1_overload``, ``osc1_overload_swap``,
``osc1_start_restart`` and ``osc1_overload_tone`` for 24,000 samples each, and
6,000 samples with the edge words of the table above.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - word
     - largest
     - range
   * - resolved state, loop-filter entries
     - 32.07
     - 128
   * - resolved state, oscillator entries
     - 57.90
     - 256
   * - base word
     - 92.87
     - 1024
   * - quantizer sum
     - 97.60
     - 1024
   * - partial word, loop-filter entries
     - 32.13
     - 131072
   * - partial word, oscillator entries
     - 199.06
     - 8192
   * - partial word, base
     - 101.33
     - 131072

The oscillator maxima come from the run with K0 = 4.78, which restarts 992
times in 6,000 samples. The overload runs restart 13, 1,330, 2,657 and 887
times on the new machine against 12, 2,992, 3,979 and 1,994 in release 1.0.
The restart sample and the roundings differ between the machines, and the
counts are not a test limit.

The model's own tests (``py:dv/model/tests/test_osc3.py``) check the
oscillator cube exactly, the slot sets against matrix powers, a stopped slot
against the loop with x = 0, and restarts on each phase at N = 1, 2 and 3 (a
start on every slot, an overload restart of every slot from state, base and
oscillator flags, and a sync load) against the exact single-path loop in
rational arithmetic and against runs started at the restart sample. Not run:
any RTL, the top-level OSC1 tests on the new machine, the two-instance and
``OSC_SLOTS`` cases of review rows OS2 and OS7, and the long drift runs of
release 1.0.
