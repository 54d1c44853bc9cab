Modulator loop results
======================

These are the modulator targets measured on the loop RTL itself. The
testbench ``dv/unit/snr/tb_hk_snr.sv`` connects ``hk_lf``, ``hk_qz`` and
``hk_stab`` as on the *Unit ports* page, writes a bank into set 1 through
``reg_prep_*``, waits for ``lf_prep_done`` and activates the set with a bank
swap tap at lane 0. From the swap sample on, ``nco_x`` carries a tone read
from a file (20 bits, 18 fraction bits) and ``qz_dec`` is dumped for every
block. Because the restart zeroes the loop at the swap sample, the
floating-point model (``dv/model/hkmodel/floatloop.py``) and the bit-exact
model (``dv/model/hkmodel/loop.py``) can start from zero state on exactly
the same quantized input, and we compare the bitstreams directly.

How the figures are made
------------------------

SNR and in-band noise use the functions of the floating-point model, as
described in *Loop coefficient design*, section "Floating-point loop and
SNR". The tone sits on the odd bin next to the carrier and every run is 65536
samples long, except the recovery run (32768 samples). The banks and the
peak-SNR amplitudes come from ``dv/tests/cases/snr_points.txt``. That file is
written by ``make snr-cases`` (``dv/unit/snr/make_cases.py``) from the
amplitude sweep of ``dv/model/snr_points.py``, so the peak is on a 2 dB grid.

Each test generates its input in its build folder, runs the simulation and
calls ``dv/unit/snr/snr_run.py check`` on the dump. The test prints every
figure with its target and passes only when all targets are met.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - make target
     - measures
     - runs
   * - ``run-snr_points``
     - Target 3, SNR at the peak-SNR amplitude and 10 dB below
     - 20 runs of 65536 samples
   * - ``run-snr_shape``
     - in-band noise against the linear prediction
     - 10 runs of 65536 samples
   * - ``run-snr_quarter``
     - R12, SNR and spurs at multiples of fs/4, center 0.25
     - 4 runs of 65536 samples
   * - ``run-snr_recovery``
     - Target 4, recovery after overload
     - 1 run of 32768 samples
   * - ``snr-scatter``
     - spread of the SNR over the tone phase (not a test)
     - 4 phases per point, both models

Each test builds its own copy of the testbench, which takes about a minute and
a half with two jobs. Once built, ``run-snr_points`` runs in about 35 s on one
core and the others in less.

SNR at the test points
----------------------

Target 3 asks for the RTL SNR within 1 dB of the floating-point model at the
same amplitude. Levels are in dBFS, where 0 dBFS is a tone of amplitude 1.
No run restarted on overload, in the RTL or in the model. Measured with
``make run-snr_points``.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - level
     - RTL SNR (dB)
     - float SNR (dB)
     - difference (dB)
     - within 1 dB
   * - Butterworth, 0.3, 0.02
     - 4
     - 0 / -10
     - 38.4 / 34.6
     - 38.9 / 34.6
     - -0.5 / -0.0
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 6
     - -4 / -14
     - 37.8 / 28.9
     - 37.8 / 29.3
     - +0.0 / -0.4
     - yes / yes
   * - Butterworth, 0.3, 0.02
     - 8
     - -2 / -12
     - 36.8 / 30.1
     - 35.6 / 29.9
     - +1.1 / +0.2
     - **no** / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 4
     - 0 / -10
     - 48.4 / 44.9
     - 48.7 / 45.2
     - -0.3 / -0.3
     - yes / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 6
     - 0 / -10
     - 47.2 / 42.6
     - 46.0 / 42.4
     - +1.2 / +0.2
     - **no** / yes
   * - Chebyshev 0.5 dB, 0.4, 0.01
     - 8
     - -4 / -14
     - 43.7 / 34.8
     - 44.2 / 34.8
     - -0.5 / +0.0
     - yes / yes
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 4
     - unstable
     - unmeasurable
     - unmeasurable
     - -
     - -
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 6
     - unstable
     - unmeasurable
     - unmeasurable
     - -
     - -
   * - inverse Chebyshev 80 dB, 0.4, 0.01
     - 8
     - -12 / -22
     - 89.4 / 80.3
     - 89.2 / 81.0
     - +0.2 / -0.7
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 4
     - 0 / -10
     - 50.1 / 45.4
     - 49.1 / 45.0
     - +1.0 / +0.4
     - **no** / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 6
     - -4 / -14
     - 46.7 / 38.2
     - 45.9 / 37.7
     - +0.8 / +0.5
     - yes / yes
   * - elliptic 1 dB, 80 dB, 0.1, 0.01
     - 8
     - -4 / -14
     - 44.6 / 35.9
     - 44.2 / 35.2
     - +0.4 / +0.7
     - yes / yes

Seventeen of the twenty runs meet the target, so ``snr_points`` fails.

The inverse Chebyshev banks of order 4 and 6 are unstable in the
floating-point model at every level from -40 to +2 dBFS, which agrees with
*Time-interleaved variable bandpass sigma-delta modulators*, Table 8. They
are reported as unmeasurable. The test prints them with that citation and
does not count them as failures.

The misses are not RTL errors. The RTL bitstream equals the bit-exact model in
every sample of those runs, and a single 65536-sample measurement scatters
with the tone phase. ``make snr-scatter`` repeats runs at four tone phases in
both models. The table below was measured on the four runs that missed while
x still had 16 fraction bits, and it has not been repeated for the three
current misses:

.. list-table::
   :header-rows: 1

   * - point
     - level
     - float mean (dB)
     - bit-exact mean (dB)
     - float spread, std (dB)
     - RTL samples unlike the bit-exact model
   * - Chebyshev, order 6
     - 0
     - 45.8
     - 45.8
     - 0.58
     - 0
   * - inverse Chebyshev, order 8
     - -12
     - 90.1
     - 89.2
     - 0.29
     - 0
   * - elliptic, order 6
     - -14
     - 37.5
     - 38.1
     - 0.27
     - 0
   * - elliptic, order 8
     - -14
     - 35.7
     - 36.5
     - 0.68
     - 0

Averaged over the phase, the bit-exact loop is within 0.9 dB of the
floating-point loop at all four points. The inverse Chebyshev bank of order
8 loses 0.9 dB on average and about 1 dB in three of the four phases. That
loss belongs to the fixed-point loop at an SNR near 90 dB, not to the RTL, so
this point will stay at the edge of the target. The other three differences
are of the size of the spread. A longer run would narrow the spread but does
not fit the 60 s budget of one test.

Noise shape
-----------

The shaped noise is compared at 10 dB below the peak-SNR amplitude. We
measure the noise power of the RTL bitstream in three bands centered on the
carrier, of one, two and four times the bandwidth B, with the tone bins left
out and the rest scaled up as for the SNR. The prediction is the linear model
of ``floatloop.predicted_noise`` integrated over the same band, with the
quantizer gain taken from the floating-point run on the same input. Every
band must be within 2 dB. Measured with ``make run-snr_shape``. The table
gives the measured minus predicted power in dB, with the floating-point
model in parentheses.

.. list-table::
   :header-rows: 1

   * - point
     - order
     - level
     - 1 B
     - 2 B
     - 4 B
     - within 2 dB
   * - Butterworth
     - 4
     - -10
     - -0.8 (-0.7)
     - -0.7 (-1.0)
     - -0.4 (-0.3)
     - yes
   * - Butterworth
     - 6
     - -14
     - +0.1 (+0.6)
     - +0.8 (+0.6)
     - +0.3 (+0.2)
     - yes
   * - Butterworth
     - 8
     - -12
     - -0.4 (-0.4)
     - -0.2 (-0.1)
     - +0.3 (+0.2)
     - yes
   * - Chebyshev
     - 4
     - -10
     - -2.7 (-2.6)
     - -2.4 (-2.3)
     - -2.4 (-2.4)
     - **no**
   * - Chebyshev
     - 6
     - -10
     - -2.8 (-1.9)
     - -2.5 (-2.3)
     - -2.4 (-2.3)
     - **no**
   * - Chebyshev
     - 8
     - -14
     - +1.0 (+1.2)
     - +0.9 (+1.0)
     - +0.9 (+1.0)
     - yes
   * - inverse Chebyshev
     - 8
     - -22
     - -0.9 (-1.2)
     - -1.3 (-1.3)
     - -1.3 (-0.9)
     - yes
   * - elliptic
     - 4
     - -10
     - -2.2 (-2.1)
     - -2.0 (-1.7)
     - -2.4 (-2.0)
     - **no**
   * - elliptic
     - 6
     - -14
     - -0.4 (+0.7)
     - +0.5 (+0.6)
     - +0.4 (+0.3)
     - yes
   * - elliptic
     - 8
     - -14
     - +0.3 (+1.6)
     - +0.8 (+1.1)
     - +1.3 (+1.1)
     - yes

Seven of the ten points track the prediction, so ``snr_shape`` fails. The
table above was measured while x had 16 fraction bits. With 18 fraction bits
the same three points miss, by up to 3.1 dB, and the other seven pass. At the
three others the linear model overestimates the noise of the floating-point
loop as well, by 1.7 to 2.6 dB, and the RTL stays within 0.9 dB of the
floating-point loop in every band. The miss is in the linear model of the
one-bit quantizer for these banks, not in the RTL.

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
we report the excess over the local floor (N/64 bins either side) next to the
floating-point model and set no limit. The SNR must again be within 1 dB of
the floating-point model. Measured with ``make run-snr_quarter``.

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
     - 43.2
     - 42.9
     - -74.2
     - -14.7 (-7.3)
     - 27.1 (26.7)
     - yes
   * - off
     - -12
     - 31.3
     - 31.0
     - -73.1
     - 12.0 (12.6)
     - 10.2 (11.1)
     - yes
   * - on
     - -2
     - 39.3
     - 39.8
     - -78.1
     - -5.9 (-13.9)
     - 23.6 (23.9)
     - yes
   * - on
     - -12
     - 29.6
     - 29.5
     - -74.9
     - 9.6 (8.7)
     - 5.9 (5.9)
     - yes

The dithered runs match the bit-exact model in every sample. There is no
tone at fs/4. The figure is far below zero because the triple
NTF zero makes the noise near fs/4 much lower than the band average. The
lines at fs/2 appear in the floating-point loop too, so they belong to the
single-path modulator and not to the four-lane realization. As a check of
the method, ``dv/unit/snr/test_snr_run.py`` adds a -50 dBFS tone at fs/4 to
the input and the check flags it. At -12 dBFS the detection limit is near
-60 dBFS.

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
     - 8
     - 8
     - 0
   * - 3328 to 3391
     - 2
     - 2
     - 0
   * - 4928 to 5439
     - 17
     - 17
     - 0

All 32768 samples match, including those around the 27 restarts, and
``stab_overload`` pulsed 27 times. The recovery is therefore 0 samples
against the limit of 64. Note that each RTL restart was found from
``stab_restart`` one cycle after the flag and matched the flagged block of
the model, so the restart lands at 4n + 8 as specified.

Known limits
------------

Every SNR comes from one tone phase, so a single figure carries the spread
shown above. The quantizer gain of the noise prediction is taken from the
floating-point run, because the RTL quantizer input is not dumped. The
bound checkers of the three units are not compiled into this testbench,
because they slow the long runs by about a quarter and the loop unit tests
already run them.
