"""Bit-exact model of the observation path (hk_obs)."""

import math

import numpy as np

CHANNELS = 2
ORDER = 5
LAT = 48
RATIO_MIN = 4
RATIO_MAX = 10
LENGTH_MAX = 1 << 16
WARMUP = 4
U_BITS = 24
MASK64 = (1 << 64) - 1


def quarter_table():
    table = []
    for m in range(256):
        value = math.floor(2 ** 15 * math.cos(2 * math.pi * (m + 0.5) / 1024) + 0.5)
        table.append(min(value, 2 ** 15 - 1))
    return table


TAB = quarter_table()


def lo(p):
    """(C, S) of a ten-bit LO phase."""
    q, a = p >> 8 & 3, p & 0xFF
    if q == 0:
        return TAB[a], TAB[255 - a]
    if q == 1:
        return -TAB[255 - a], TAB[a]
    if q == 2:
        return -TAB[a], -TAB[255 - a]
    return TAB[255 - a], -TAB[a]


COS = np.array([lo(p)[0] for p in range(1024)], dtype=np.int64)
SIN = np.array([lo(p)[1] for p in range(1024)], dtype=np.int64)


def span(ratio_log2, length):
    """Samples used by one measurement."""
    return (length + WARMUP) << ratio_log2


def end_offset(ratio_log2, length, lanes=4):
    """Cycles from the start's access cycle a to the end cycle e."""
    return span(ratio_log2, length) // lanes + LAT


def as_signs(decisions):
    y = np.asarray(decisions, dtype=np.int64)
    if y.size and y.min() >= 0:
        y = 2 * y - 1
    return y


def mix(decisions, ftw):
    y = as_signs(decisions)
    n = np.arange(y.size, dtype=np.uint64)
    theta = (n * np.uint64(ftw & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    p = (theta >> np.uint64(22)).astype(np.int64)
    return y * COS[p], -y * SIN[p]


def _cic_part(x, ratio_log2, count):
    # Integrators and combs wrap modulo 2^64. The output of each part is below
    # 2^58 in magnitude, so the wrapped arithmetic leaves it exact.
    acc = x.astype(np.int64).view(np.uint64)
    for _ in range(ORDER):
        acc = np.cumsum(acc, dtype=np.uint64)
    ratio = 1 << ratio_log2
    picked = acc[ratio - 1::ratio][:count].copy()
    for _ in range(ORDER):
        previous = np.concatenate(([np.uint64(0)], picked[:-1]))
        picked = picked - previous
    return [int(value) for value in picked.view(np.int64)]


def cic(v, ratio_log2, count):
    """Decimated CIC outputs c(0) to c(count-1), exact Python integers."""
    v = np.asarray(v, dtype=np.int64)
    high = _cic_part(v >> 8, ratio_log2, count)
    low = _cic_part(v & 0xFF, ratio_log2, count)
    return [256 * h + l for h, l in zip(high, low)]


def cic_direct(v, ratio_log2, count):
    """The same outputs from the impulse response, for the self-checks."""
    ratio = 1 << ratio_log2
    h = [1]
    for _ in range(ORDER):
        widened = [0] * (len(h) + ratio - 1)
        for i, value in enumerate(h):
            for j in range(ratio):
                widened[i + j] += value
        h = widened
    out = []
    for k in range(count):
        n = (k + 1) * ratio - 1
        out.append(sum(h[i] * int(v[n - i]) for i in range(len(h)) if n - i >= 0))
    return out


def normalize(c, ratio_log2):
    shift = ORDER * ratio_log2 - 8
    return (c + (1 << (shift - 1))) >> shift


def power(decisions, ftw, ratio_log2, length):
    """POWER of one measurement. decisions holds at least span() samples from s0."""
    count = length + WARMUP
    needed = span(ratio_log2, length)
    y = as_signs(decisions)[:needed]
    if y.size < needed:
        raise ValueError("measurement needs %d decisions, got %d" % (needed, y.size))
    v_i, v_q = mix(y, ftw)
    u_i = [normalize(c, ratio_log2) for c in cic(v_i, ratio_log2, count)]
    u_q = [normalize(c, ratio_log2) for c in cic(v_q, ratio_log2, count)]
    return sum(a * a + b * b for a, b in zip(u_i[WARMUP:], u_q[WARMUP:]))


def decimated(decisions, ftw, ratio_log2, length):
    """uI(k) and uQ(k) for k = 4 to L+3, for measurements of the bitstream."""
    count = length + WARMUP
    v_i, v_q = mix(as_signs(decisions)[:span(ratio_log2, length)], ftw)
    u_i = [normalize(c, ratio_log2) for c in cic(v_i, ratio_log2, count)]
    u_q = [normalize(c, ratio_log2) for c in cic(v_q, ratio_log2, count)]
    return u_i[WARMUP:], u_q[WARMUP:]


class Setup:
    def __init__(self, ftw=0, ratio_log2=RATIO_MIN, length=0):
        self.ftw = ftw & 0xFFFFFFFF
        self.ratio_log2 = ratio_log2
        self.length = length        # LENGTH field, L - 1


class Run:
    def __init__(self, start_cycle, setup, lanes):
        self.start_cycle = start_cycle
        self.ftw = setup.ftw
        self.ratio_log2 = setup.ratio_log2
        self.length = setup.length + 1
        self.last_cycle = start_cycle + span(self.ratio_log2, self.length) // lanes
        self.end_cycle = start_cycle + end_offset(self.ratio_log2, self.length, lanes)
        self.bits = []


class Channel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.busy = 0
        self.done = 0
        self.aborted = 0
        self.power = 0
        self.run = None


class ObsModel:
    """Cycle model of hk_obs at its ports. Outputs of a cycle come from step()."""

    def __init__(self, lanes=4):
        self.lanes = lanes
        self.channels = [Channel() for _ in range(CHANNELS)]
        self.finished = []          # (channel, run, power) of every completed measurement

    def reset(self):
        for channel in self.channels:
            channel.reset()

    def step(self, cycle, decisions, restart, start, setups):
        """One cycle. decisions is the qz_dec word, start one bit per channel.

        Returns the registered outputs seen in this cycle and obs_end, then
        applies the edge that ends the cycle.
        """
        seen = []
        for index, channel in enumerate(self.channels):
            run = channel.run
            ending = bool(channel.busy and run.end_cycle == cycle
                          and not start[index] and not restart)
            seen.append((channel.busy, channel.done, channel.aborted, int(ending), channel.power))

        for index, channel in enumerate(self.channels):
            run = channel.run

            # decisions of this cycle
            if channel.busy and run.start_cycle < cycle <= run.last_cycle:
                for k in range(self.lanes):
                    run.bits.append(decisions >> k & 1)

            # edge at the end of the cycle
            if start[index]:
                channel.run = Run(cycle, setups[index], self.lanes)
                channel.busy = 1
                channel.done = 0
                channel.aborted = 0
            elif channel.busy and restart:
                channel.busy = 0
                channel.aborted = 1
                channel.run = None
            elif channel.busy and run.end_cycle == cycle:
                channel.power = power(run.bits, run.ftw, run.ratio_log2, run.length)
                channel.busy = 0
                channel.done = 1
                channel.run = None
                self.finished.append((index, run, channel.power))
        return seen
