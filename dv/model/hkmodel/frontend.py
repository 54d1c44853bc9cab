"""Interpolator and NCO of the front end, bit-exact."""

import math

import numpy as np

LEAD = 128
HB1 = (811, -6525, 38482, 38482, -6525, 811)
HB2 = (-4130, 36898, 36898, -4130)
FOUR_PHASE = (1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1)
X_MIN, X_MAX = -(1 << 19), (1 << 19) - 1
MASK32 = 0xFFFFFFFF

TABLE = [min(int(math.floor(2 ** 18 * math.cos((m + 0.5) * math.pi / 1024) + 0.5)), 2 ** 18 - 1)
         for m in range(512)]


def rsh(a, k):
    return (a + (1 << (k - 1))) >> k


def _rsh_array(values, k):
    return (values + (1 << (k - 1))) >> k


def _shift(values, amount):
    """values delayed by amount samples, zero filled."""
    out = np.zeros_like(values)
    if amount < len(values):
        out[amount:] = values[:len(values) - amount]
    return out


def interpolate_words(u, origin):
    """y of every sample from u on the sample grid.

    u is an int64 array indexed by sample - origin, nonzero only at slots,
    and origin is a multiple of 16.
    """
    count = len(u)
    index = np.arange(count)

    # halfband 1, 300 MS/s
    a = np.zeros(count, dtype=np.int64)
    acc = sum(c * _shift(u, 16 * j) for j, c in enumerate(HB1))
    on_slot = index % 16 == 0
    a[on_slot] = _rsh_array(acc[on_slot], 13)
    half = index % 16 == 8
    a[half] = _shift(u, 40)[half] << 3

    # halfband 2, 600 MS/s
    b = np.zeros(count, dtype=np.int64)
    acc = sum(d * _shift(a, 8 * j) for j, d in enumerate(HB2))
    even = index % 8 == 0
    b[even] = _rsh_array(acc[even], 16)
    odd = index % 8 == 4
    b[odd] = _shift(a, 12)[odd]

    # four-phase stage, 2.4 GS/s
    acc = sum(g * _shift(b, i) for i, g in enumerate(FOUR_PHASE))
    return _rsh_array(acc, 8)


def interpolate(releases, start, count):
    """int_i, int_q of samples start .. start + count - 1.

    releases maps a slot time to its (i, q). Slots below start + 128 are
    never released after a restart, so they are left out.
    """
    first = start + LEAD
    results = []
    for part in (0, 1):
        u = np.zeros(count, dtype=np.int64)
        for slot, pair in releases.items():
            if first <= slot < start + count:
                u[slot - start] = pair[part]
        results.append([int(v) for v in interpolate_words(u, start)])
    return results[0], results[1]


def upconvert(i, q, phase, gain):
    """x of one sample (18 fraction bits) from int_i, int_q, phase and gain."""
    gained_i = rsh(gain * i, 15)
    gained_q = rsh(gain * q, 15)

    quadrant = (phase >> 30) & 3
    rotated_i, rotated_q = ((gained_i, gained_q), (-gained_q, gained_i),
                            (-gained_i, -gained_q), (gained_q, -gained_i))[quadrant]

    step = (phase >> 21) & 0x1FF
    cosine = TABLE[step]
    sine = TABLE[511 - step]
    residual = 2 * ((phase >> 9) & 0xFFF) - 4095
    delta = rsh(residual * 25736, 14)
    error_i = rsh(delta * rotated_i, 18)
    error_q = rsh(delta * rotated_q, 18)

    acc = 16 * (rotated_i * cosine - rotated_q * sine) - (error_q * cosine + error_i * sine)
    return max(X_MIN, min(X_MAX, rsh(acc, 20)))
