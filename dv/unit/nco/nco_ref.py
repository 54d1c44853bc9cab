"""Bit-exact NCO and upconverter model, written from the front end section of the specification."""
import math

import numpy as np

MASK32 = (1 << 32) - 1
TABLE = [min(int(math.floor(2**18 * math.cos((i + 0.5) * math.pi / 1024) + 0.5)), 2**18 - 1) for i in range(512)]
DELTA_GAIN = 25736
X_MAX = (1 << 19) - 1
X_MIN = -(1 << 19)


def rsh(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def mix(i_word, q_word, phase, gain):
    """x (18 fraction bits) of one sample from int_i, int_q (16 fraction bits), the phase and the gain."""
    i_gain = rsh(gain * i_word, 15)
    q_gain = rsh(gain * q_word, 15)

    quadrant = (phase >> 30) & 3
    if quadrant == 0:
        i_rot, q_rot = i_gain, q_gain
    elif quadrant == 1:
        i_rot, q_rot = -q_gain, i_gain
    elif quadrant == 2:
        i_rot, q_rot = -i_gain, -q_gain
    else:
        i_rot, q_rot = q_gain, -i_gain

    address = (phase >> 21) & 511
    cosine = TABLE[address]
    sine = TABLE[511 - address]
    residual = 2 * ((phase >> 9) & 4095) - 4095
    delta = rsh(residual * DELTA_GAIN, 14)
    i_err = rsh(delta * i_rot, 18)
    q_err = rsh(delta * q_rot, 18)

    total = 16 * (i_rot * cosine - q_rot * sine) - (q_err * cosine + i_err * sine)
    return max(X_MIN, min(X_MAX, rsh(total, 20)))


def mix_array(i_words, q_words, phases, gains):
    return np.array([mix(int(i), int(q), int(p), int(g)) for i, q, p, g in zip(i_words, q_words, phases, gains)], dtype=np.int64)


class Nco:
    """Phase, word and gain per sample, with retune and gain events by sample index."""

    def __init__(self, word=0, gain=0, phase=0, start=0):
        self.word = word
        self.gain = gain
        self.start = start
        self.start_phase = phase

    def run(self, count, retunes=(), gains=()):
        """Words, phases and gains for samples start .. start + count - 1.

        retunes: (time, ftw, pword, preset); gains: (time, value).
        """
        retune_at = {time: (ftw, pword, preset) for time, ftw, pword, preset in retunes}
        gain_at = dict(gains)
        phases = np.zeros(count, dtype=np.int64)
        gain_out = np.zeros(count, dtype=np.int64)
        word = self.word
        gain = self.gain
        phase = self.start_phase
        for n in range(count):
            t = self.start + n
            preset = False
            if t in retune_at:
                word, pword, preset = retune_at[t]
            if t in gain_at:
                gain = gain_at[t]
            if n == 0:
                phase = self.start_phase
            elif preset:
                phase = (pword << 16) & MASK32
            else:
                phase = (phase + word) & MASK32
            if n == 0 and preset:
                phase = (pword << 16) & MASK32
            phases[n] = phase
            gain_out[n] = gain
        return phases, gain_out
