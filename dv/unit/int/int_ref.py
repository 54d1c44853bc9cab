"""Bit-exact interpolator model, written from the front end section of the specification."""
import numpy as np

HB1 = (811, -6525, 38482, 38482, -6525, 811)
HB2 = (-4130, 36898, 36898, -4130)
FOUR_PHASE = (1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1)


def rsh(value, shift):
    """Rounded arithmetic shift right, works on ints and int64 arrays."""
    return (value + (1 << (shift - 1))) >> shift


def interpolate(slots):
    """Interpolate one channel.

    slots[m] is the input word (16 bits, 15 fraction bits) of slot 16 m, taken
    relative to the first slot after reset or sync. Returns y[t] for t = 0 to
    16 len(slots) - 1, 18 bits with 16 fraction bits.
    """
    x = np.asarray(slots, dtype=np.int64)
    count = len(x)

    def past(array, index):
        return array[index] if index >= 0 else 0

    # a(8k), k = 0 .. 2 count - 1
    a = np.zeros(2 * count, dtype=np.int64)
    for k in range(2 * count):
        if k % 2 == 0:
            m = k // 2
            total = sum(HB1[j] * int(past(x, m - j)) for j in range(6))
            a[k] = rsh(total, 13)
        else:
            a[k] = int(past(x, (k - 5) // 2)) << 3

    # b(4k), k = 0 .. 4 count - 1
    b = np.zeros(4 * count, dtype=np.int64)
    for k in range(4 * count):
        if k % 2 == 0:
            i = k // 2
            total = sum(HB2[j] * int(past(a, i - j)) for j in range(4))
            b[k] = rsh(total, 16)
        else:
            b[k] = int(past(a, (k - 3) // 2))

    # y(t)
    y = np.zeros(16 * count, dtype=np.int64)
    for t in range(16 * count):
        total = 0
        for i, tap in enumerate(FOUR_PHASE):
            s = t - i
            if s >= 0 and s % 4 == 0:
                total += tap * int(b[s // 4])
        y[t] = rsh(total, 8)
    return y


def interpolate_float(slots):
    """The same filters without rounding, in units of the input LSB times 2."""
    x = np.zeros(16 * len(slots))
    x[::16] = np.asarray(slots, dtype=float) / 2**15
    first = np.zeros(81)
    first[::8] = [HB1[0], 0, HB1[1], 0, HB1[2], 65536, HB1[3], 0, HB1[4], 0, HB1[5]]
    second = np.zeros(25)
    second[::4] = [HB2[0], 0, HB2[1], 65536, HB2[2], 0, HB2[3]]
    response = np.convolve(np.convolve(first, second), FOUR_PHASE) / (65536.0 * 65536.0 * 64.0)
    return np.convolve(x, response)[: len(x)]
