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


# Agreement with an FFT

def cic_response(freq, ratio):
    """|H(f)|^2 of the normalized CIC, f in cycles per sample."""
    freq = np.asarray(freq, dtype=float)
    s = np.sin(np.pi * freq)
    small = np.abs(s) < 1e-12
    h = np.where(small, 1.0, np.sin(np.pi * freq * ratio) / (ratio * np.where(small, 1.0, s)))
    return np.abs(h) ** (2 * ORDER)


FFT_LENGTH_MIN = 16


def cic_taps(ratio_log2):
    taps = np.ones(1)
    for _ in range(ORDER):
        taps = np.convolve(taps, np.ones(1 << ratio_log2))
    return taps


def filtered(decisions, ftw, ratio_log2, length):
    """g(n) over the block, the CIC filter run circularly with the LO phase not reduced mod N."""
    y = as_signs(decisions)[:span(ratio_log2, length)].astype(float)
    count = y.size
    lo_freq = (ftw & 0xFFFFFFFF) / 2.0 ** 32
    taps = cic_taps(ratio_log2)
    taps = taps / taps.sum() * np.exp(2j * np.pi * lo_freq * np.arange(taps.size))
    g = np.fft.ifft(np.fft.fft(y) * np.fft.fft(taps, count))
    return g * np.exp(-2j * np.pi * lo_freq * np.arange(count))


def fft_reference(decisions, ftw, ratio_log2, length):
    """F_c and the phase spread s_c of one measurement's own N = (L + 4) R decisions."""
    if length < FFT_LENGTH_MIN:
        raise ValueError("the FFT comparison needs L >= %d, got %d" % (FFT_LENGTH_MIN, length))
    y = as_signs(decisions)[:span(ratio_log2, length)].astype(float)
    count = y.size
    ratio = 1 << ratio_log2
    lo_freq = (ftw & 0xFFFFFFFF) / 2.0 ** 32
    weight = cic_response(np.arange(count) / count - lo_freq, ratio)
    band = float(np.sum(np.abs(np.fft.fft(y)) ** 2 * weight)) / count ** 2

    # P_c(phi) at n = (k + 1) R - 1 - phi for k = 4 .. L + 3, phi = 0 is the register's phase
    power_of = np.abs(filtered(decisions, ftw, ratio_log2, length)) ** 2
    instants = (np.arange(WARMUP, length + WARMUP) + 1) * ratio - 1
    phases = np.array([np.mean(power_of[instants - phase]) for phase in range(ratio)])
    return band, float(np.std(phases) / np.mean(phases))


def register_power(result, length):
    """P_c, the register's mean |g|^2 on the scale of F_c."""
    return result / (length * 2.0 ** 46)


def rounding_bound(result, length):
    """Relative error of POWER from rounding u to 24 bits."""
    result = max(result, 1)
    return math.sqrt(2.0 * length / result) + length / (2.0 * result)


def warmup_weight(length):
    return 5.0 / (length + WARMUP)


def ratio_tolerance_db(spreads, roundings, lengths):
    """Allowed difference between the register and FFT ratios of two channels, in dB."""
    statistical = math.sqrt(sum(s * s for s in spreads)
                            + sum(warmup_weight(length) ** 2 for length in lengths))
    return 10 * math.log10(1 + 4 * statistical + sum(roundings)) + 0.001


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

    def __init__(self, lanes=4, with_data=True):
        self.lanes = lanes
        self.with_data = with_data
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
            if self.with_data and channel.busy and run.start_cycle < cycle <= run.last_cycle:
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
                # Without data the result is the run itself, resolved once the decisions are known
                channel.power = run
                if self.with_data:
                    channel.power = power(run.bits, run.ftw, run.ratio_log2, run.length)
                channel.busy = 0
                channel.done = 1
                channel.run = None
                self.finished.append((index, run, channel.power))
        return seen


# Registers at APB, for the top-level model

BASE = 0x200
STRIDE = 0x40
CTRL, STATUS, FTW, SETUP, POWER_LO, POWER_HI = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
SETUP_RESET = RATIO_MIN


def owns(addr):
    return BASE <= addr & 0xFFC < 0x300


def decode(addr):
    """(channel, offset) of a register, None for a reserved address."""
    addr &= 0xFFC
    channel, offset = divmod(addr - BASE, STRIDE)
    if channel < CHANNELS and offset <= POWER_HI:
        return channel, offset
    return None


class ObsRegisters:
    """hk_obs behind hk_reg, for one run between resets. Results of reads are
    filled in by resolve() once the decisions of the run are known."""

    def __init__(self, lanes=4):
        self.unit = ObsModel(lanes, with_data=False)
        self.ftw = [0] * CHANNELS
        self.setup = [SETUP_RESET] * CHANNELS
        self.copy = [0] * CHANNELS
        self.starts = [0] * CHANNELS
        self.last_cycle = None
        self.reads = []             # (access, value or ("low" | "high", result))
        self.events = []            # (cycle, what) for the scenario checks

    def setups(self):
        return [Setup(self.ftw[ch], self.setup[ch] & 0xF, self.setup[ch] >> 16)
                for ch in range(CHANNELS)]

    def access(self, access, cycle):
        """APB access whose access phase begins in this cycle, returns PSLVERR."""
        where = decode(access.addr)
        if where is None or (access.write and access.strobe != 0xF):
            return True
        channel, offset = where
        state = self.unit.channels[channel]
        if access.write:
            if offset == CTRL:
                if access.data & 1:
                    self.starts[channel] = 1
                    self.events.append((cycle, "start %d%s" % (channel, " busy" if state.busy else "")))
                return False
            if offset in (FTW, SETUP):
                value = access.data & 0xFFFFFFFF
                if offset == SETUP:
                    if not RATIO_MIN <= value & 0xF <= RATIO_MAX:
                        return True
                    value &= 0xFFFF000F

                # accepted while busy, the running measurement keeps the setup it read
                if state.busy:
                    self.events.append((cycle, "setup %d busy" % channel))
                self.pending = (channel, offset, value)
                return False
            return True
        if offset == CTRL:
            value = 0
        elif offset == STATUS:
            value = state.busy | state.done << 1 | state.aborted << 2
        elif offset == FTW:
            value = self.ftw[channel]
        elif offset == SETUP:
            value = self.setup[channel]
        elif offset == POWER_LO:
            value = ("low", state.power)
            self.copy[channel] = state.power
        else:
            value = ("high", self.copy[channel])
        self.reads.append((access, value))
        return False

    def step(self, cycle, restart):
        """Edge at the end of a cycle, returns the number of measurements that ended."""
        self.last_cycle = cycle
        starts, self.starts = self.starts, [0] * CHANNELS
        seen = self.unit.step(cycle, 0, int(restart), starts, self.setups())
        pending = getattr(self, "pending", None)
        if pending is not None:
            channel, offset, value = pending
            if offset == FTW:
                self.ftw[channel] = value
            else:
                self.setup[channel] = value
            self.pending = None
        if restart:
            self.events.append((cycle, "load"))
        ended = sum(outputs[3] for outputs in seen)
        for channel, outputs in enumerate(seen):
            if outputs[3]:
                self.events.append((cycle, "end %d" % channel))
        return ended

    def resolve(self, decisions_at):
        """Computes every result from decisions_at(cycle), the qz_dec word of a cycle."""
        lanes = self.unit.lanes
        for _, run, _ in self.unit.finished:
            if getattr(run, "result", None) is None:
                for cycle in range(run.start_cycle + 1, run.last_cycle + 1):
                    word = decisions_at(cycle)
                    run.bits.extend(word >> k & 1 for k in range(lanes))
                run.result = power(run.bits, run.ftw, run.ratio_log2, run.length)
        for access, value in self.reads:
            if isinstance(value, tuple):
                half, result = value
                result = result if isinstance(result, int) else result.result
                value = result & 0xFFFFFFFF if half == "low" else result >> 32
            access.rdata = value
            access.rmask = 0xFFFFFFFF
