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
effect at sample t. The output ``x`` has 18 bits with 16 fraction bits and
saturates.
