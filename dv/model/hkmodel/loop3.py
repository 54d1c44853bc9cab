"""Bit-exact model of the three-block machine of the four-lane loop."""

from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

from . import loop
from .loop import (FRAC, WIDE_FRAC, WIDE_W, STATES, CAUSE_WIDE, CAUSE_POSITION,  # noqa: F401
                   CAUSE_SCALE_STEP, CAUSE_RANGE, CAUSE_NO_EXPONENT, CAUSE_INPUT_SUM,
                   rsh, fits, signed, decode_bank, format_cause, prep_cause,
                   _engine_step, _engine_output, DitherSource)

# Word widths
K_W = 25
S_W = 28
B_W = 32
P_W = 38
X_W = 20
D_W = 20

# Threshold rule and overload
STATE_BOUND = 1 << 27
BASE_BOUND = 1 << 31
BASE_LIMIT = 1 << 30
E_MAX, E_MIN = 5, -8
INPUT_MARGIN = 1 << 20
ROUNDING_MARGIN = 1 << 7
RESET_THR = 1 << 23

# Step geometry
STEP = 3
F_POWER = 12
G_TAPS = 20
R_FIRST, R_LAST = 12, 23
H_TAPS = 31
STATE_RUN = 24
INPUT_RUN = 31
DIGITS = (K_W + 1) // 2
BLOCK_WRAP = 1 << 62
TIME_WRAP = 1 << 64


# Constant sets

@dataclass
class ConstSet3:
    f: np.ndarray = field(default_factory=lambda: np.zeros((8, 8), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((G_TAPS, 8), dtype=np.int64))
    r: np.ndarray = field(default_factory=lambda: np.zeros((R_LAST - R_FIRST + 1, 8),
                                                           dtype=np.int64))
    h: np.ndarray = field(default_factory=lambda: np.zeros(H_TAPS, dtype=np.int64))
    thr: int = RESET_THR
    mask: int = 0
    error: bool = False
    exponent: int = None
    cause: int = 0
    in_range: bool = True
    wide_ok: bool = True
    format_code: int = 0
    sums: dict = field(default_factory=dict)
    maxima: dict = field(default_factory=dict)
    kbits: int = 1
    steps: int = 0


def signed_width(value):
    return (value if value >= 0 else -value - 1).bit_length() + 1


def threshold_exponent(sf, sg, sr, sh, state_bound=STATE_BOUND, base_bound=BASE_BOUND):
    for e in range(E_MAX, E_MIN - 1, -1):
        # scaled by 2^8 so that negative exponents stay integer
        if (sf << (e + 8)) + ((3 * sg + ROUNDING_MARGIN) << 8) > state_bound << 8:
            continue
        if (sr << (e + 8)) + ((3 * sh + INPUT_MARGIN + ROUNDING_MARGIN) << 8) > base_bound << 8:
            continue
        return e
    return None


def prepare3(image, resonators=loop.MAX_RES):
    bank = decode_bank(image, resonators)
    n_states = 2 * bank.resonators
    out = ConstSet3(mask=(1 << n_states) - 1)
    one = 1 << WIDE_FRAC
    wide_ok = True
    f = np.zeros((8, 8), dtype=object)
    r = np.zeros((R_LAST - R_FIRST + 1, 8), dtype=object)
    g = np.zeros((G_TAPS, 8), dtype=object)
    h = np.zeros(H_TAPS, dtype=object)
    steps = 0

    def check_wide(state):
        nonlocal wide_ok
        wide_ok = wide_ok and all(fits(value, WIDE_W) for value in state[:n_states])

    def narrow(w):
        return rsh(w, WIDE_FRAC - FRAC)

    # state runs: F and R_12 .. R_23
    for l in range(n_states):
        state = [0] * STATES
        state[l] = one
        for t in range(STATE_RUN):
            check_wide(state)
            if t == F_POWER:
                for i in range(n_states):
                    f[i][l] = narrow(state[i])
            if t >= R_FIRST:
                r[t - R_FIRST][l] = narrow(_engine_output(state, bank))
            if t < STATE_RUN - 1:
                state = _engine_step(state, bank)
            steps += 1

    # input run: G_0 .. G_19 and h_0 .. h_30
    state = [0] * STATES
    state[0] = rsh(one, bank.sigma[0])
    for t in range(INPUT_RUN):
        check_wide(state)
        if t < G_TAPS:
            for i in range(n_states):
                g[t][i] = narrow(state[i])
        h[t] = narrow(_engine_output(state, bank))
        if t < INPUT_RUN - 1:
            state = _engine_step(state, bank)
        steps += 1

    tables = {"F": f, "G": g, "R": r, "H": h}
    out.maxima = {name: int(np.abs(t).max()) for name, t in tables.items()}
    out.kbits = max(signed_width(int(v)) for t in tables.values() for v in t.ravel())
    out.in_range = all(fits(int(v), K_W) for t in tables.values() for v in t.ravel())
    sf = int(np.abs(f).sum(axis=1).max())
    sg = int(np.abs(g).sum(axis=0).max())
    sr = int(np.abs(r).sum(axis=1).max())
    sh = int(np.abs(h).sum())
    out.sums = {"SF": sf, "SG": sg, "SR": sr, "SH": sh}
    out.exponent = threshold_exponent(sf, sg, sr, sh)
    if out.exponent is not None:
        out.thr = 1 << (FRAC + out.exponent)
    out.wide_ok = wide_ok
    out.format_code = format_cause(bank)
    out.cause = prep_cause(wide_ok, out.format_code, out.in_range, out.exponent, sg)
    out.error = out.cause != 0
    out.steps = steps

    def wrap(table):
        return np.vectorize(lambda v: signed(int(v), K_W), otypes=[np.int64])(table)
    out.f, out.g, out.r, out.h = wrap(f), wrap(g), wrap(r), wrap(h)
    return out


# Products

def radix4_digits(c):
    """Digits c_d, d = 0 to 12, of a 25-bit constant, with c[25] = c[24]."""
    c = signed(c, K_W) & ((1 << (2 * DIGITS)) - 1)
    digits = []
    for d in range(DIGITS):
        low = (c >> (2 * d - 1)) & 1 if d > 0 else 0
        digits.append(-2 * ((c >> (2 * d + 1)) & 1) + ((c >> (2 * d)) & 1) + low)
    return digits


def digit_table(constants):
    flat = np.asarray(constants, dtype=np.int64).ravel()
    table = np.array([radix4_digits(int(c)) for c in flat], dtype=np.int64)
    return table.reshape(np.shape(constants) + (DIGITS,))


def shifted_state(state):
    """rsh(s, 18 - 2d) for every digit d, shape (8, 13)."""
    s = np.asarray(state, dtype=np.int64)
    cols = []
    for d in range(DIGITS):
        k = FRAC - 2 * d
        cols.append(s << -k if k <= 0 else (s + (1 << (k - 1))) >> k)
    return np.stack(cols, axis=1)


def prod(c, s):
    return sum(cd * rsh(s, FRAC - 2 * d) for d, cd in enumerate(radix4_digits(c)))


def _round(values):
    return (values + (1 << (FRAC - 1))) >> FRAC


class _Prepared:
    """A constant set with the tap tables of the trees."""

    def __init__(self, cset):
        self.cset = cset
        self.mask = cset.mask
        self.thr = cset.thr
        self.in_range = cset.in_range
        self.fd = digit_table(cset.f)                     # (8, 8, 13)
        self.rd = digit_table(cset.r)                     # (12, 8, 13)
        g = np.asarray(cset.g, dtype=np.int64)
        h = np.asarray(cset.h, dtype=np.int64)
        self.h = [int(v) for v in h]

        # state step: x of blocks M..M+2 and y of blocks M-2..M into W(M+3)
        self.gx = np.stack([g[11 - 4 * b - np.arange(4)] for b in range(3)])   # (3, 4, 8)
        self.gy = np.stack([g[19 - 4 * b - np.arange(4)] for b in range(3)])

        # base of block n over the samples of blocks m-2 .. n, tap h_(t-1-s)
        self.taps = {}
        for d in (3, 4, 5):
            width = 4 * (d + 3)
            table = np.zeros((4, width), dtype=np.int64)
            for k in range(4):
                for index in range(width):
                    lag = 4 * d + 7 + k - index
                    if lag >= 0:
                        table[k, index] = h[lag]
            self.taps[d] = table


# Block machine

NEVER = -(1 << 80)
STAT_KEYS = ("W", "B", "partial_W", "partial_B", "hypothesis", "offset", "quantizer", "v")


@dataclass
class BlockView3:
    block: int = 0
    phase: int = 0
    base: list = field(default_factory=list)
    v: list = field(default_factory=list)
    partial_base: list = field(default_factory=list)
    state: list = None
    partial_state: list = None
    state_flag: bool = False
    base_flag: bool = False
    restarts: list = field(default_factory=list)
    dither: list = field(default_factory=list)
    bank: int = 0
    valid: bool = True


class Loop3Model:
    def __init__(self, seed=1, resonators=loop.MAX_RES):
        self.seed = seed
        self.resonators = resonators
        self.reset()

    # Timeline control

    def reset(self):
        self.sets = [_Prepared(ConstSet3()), _Prepared(ConstSet3())]
        self.active = 0
        self.dither_enable = False
        self.dither_level = 0
        self.overload_count = 0
        self.dropped_flags = 0
        self.stats = {key: 0 for key in STAT_KEYS}
        self.restart_log = []
        self._start(0)

    def load(self, v):
        if v % 16 or not 0 <= v < TIME_WRAP:
            raise ValueError("load value must be a multiple of 16 below 2^64")

        # The last two blocks run were decided in the two cycles before the
        # load cycle and never reach the lane port. Their flags (cycles L-3
        # and L-2) are dropped and their swaps undone.
        for n in (self.block - 2, self.block - 1):
            if self.flagged.get(n):
                self.overload_count -= 1
                self.dropped_flags += 1
            self.active ^= self.swapped.get(n, 0)
        self._start(v)

    def _start(self, t0):
        self.block = t0 // 4
        self.x = {}
        self.y = {}
        self.states = {}
        self.times = []
        self.banks = {}
        self.kinds = {}
        self.pending = set()
        self.flagged = {}
        self.swapped = {}
        self.dither_source = DitherSource(self.seed, t0 + 16)
        self.first_sample = t0 + 12
        self.rotation = self.first_sample // 4
        self._add_restart(self.first_sample, self.active, "start")
        self.last = BlockView3()

    def prepare(self, image, set_index=None):
        cset = prepare3(image, self.resonators)
        index = 1 - self.active if set_index is None else set_index
        self.sets[index] = _Prepared(cset)
        return cset

    def phase(self, n):
        return ((n - self.rotation) % BLOCK_WRAP) % STEP

    # Restarts

    def _add_restart(self, t, set_index, kind):
        if t not in self.banks:
            self.times.insert(bisect_right(self.times, t), t)
        self.banks[t] = set_index
        self.kinds[t] = kind

    def _rho(self, t, skip=None):
        """Latest restart at or below t, and its bank, leaving out the restart at skip."""
        index = bisect_right(self.times, t) - 1
        if index >= 0 and self.times[index] == skip:
            index -= 1
        if index < 0:
            return NEVER, self.active
        r = self.times[index]
        return r, self.banks[r]

    def _bank(self, index):
        cs = self.sets[index]
        if not cs.in_range:
            raise OverflowError(f"a constant of set {index} wraps {K_W} bits")
        return cs

    def _note(self, key, value):
        value = abs(int(value))
        if value > self.stats[key]:
            self.stats[key] = value

    def _check(self, value, width, what):
        if not fits(int(value), width):
            raise OverflowError(f"{what} {int(value)} wraps {width} bits")

    def _window(self, table, first, count):
        return np.array([table[t] if t in table else 0 for t in range(first, first + count)],
                        dtype=np.int64)

    # Resolved state

    def _state_words(self, m_new, rho, set_index):
        """Partial and resolved word of W(m_new) under restart rho and bank."""
        cs = self._bank(set_index)
        start = 4 * (m_new - 5)
        keep = np.arange(20) >= min(max(rho - start, 0), 20)
        x = (self._window(self.x, start, 20) * keep)[8:].reshape(3, 4)
        y = (self._window(self.y, start, 20) * keep)[:12].reshape(3, 4)
        total = np.zeros(STATES, dtype=np.int64)
        prev = m_new - STEP
        if 4 * prev >= rho:
            total += np.einsum("ild,ld->i", cs.fd, self.states[prev][2])
        xsums = _round(np.einsum("bji,bj->bi", cs.gx, x))
        yrows = np.einsum("bji,bj->bi", cs.gy, y)
        partial = total + xsums[0] + xsums[1] - yrows[0] - yrows[1]
        full = partial + xsums[2] - yrows[2]
        return [int(v) for v in partial], [int(v) for v in full]

    def _resolve(self, n, view):
        t0 = 4 * n
        rho, set_index = self._rho(t0 - 1)
        partial, state = None, None
        if t0 in self.banks:
            if self.kinds[t0] == "overload":
                partial, _ = self._state_words(n, rho, set_index)
            state = [0] * STATES
            set_index = self.banks[t0]
        else:
            partial, state = self._state_words(n, rho, set_index)
        if partial is None:
            partial = [0] * STATES
        for value in partial:
            self._note("partial_W", value)
            self._check(value, P_W, f"state partial word of block {n}")
        for value in state:
            self._note("W", value)
            self._check(value, S_W, f"state of block {n}")
        self.states[n] = (state, set_index, shifted_state(state))
        view.state, view.partial_state = list(state), list(partial)
        cs = self.sets[set_index]
        view.state_flag = any(cs.mask >> l & 1 and abs(state[l]) > cs.thr
                              for l in range(STATES))

    # Base words

    def _base_terms(self, n, rhos, banks):
        """Base word, partial word, hypothesis taps and offset taps of every lane."""
        d = STEP + self.phase(n)
        m = n - d
        start = 4 * (m - 2)
        width = 4 * (d + 3)
        first = np.array([min(max(r - start, 0), width) for r in rhos])
        keep = np.arange(width)[None, :] >= first[:, None]
        sets = [self._bank(b) for b in banks]
        taps = np.stack([cs.taps[d][k] for k, cs in enumerate(sets)]) * keep

        products = np.zeros(4, dtype=np.int64)
        for k in range(4):
            if 4 * m >= rhos[k]:
                products[k] = np.einsum("ld,ld->", sets[k].rd[4 * d + k - R_FIRST],
                                        self.states[m][2])

        x = self._window(self.x, start, width)
        y = self._window(self.y, start, width - 4)
        xsums = _round((taps[:, 8:] * x[8:]).reshape(4, d + 1, 4).sum(axis=2))
        yrows = taps[:, :4 * (d + 1)] * y[:4 * (d + 1)]
        base = products + xsums.sum(axis=1) - yrows.sum(axis=1)
        partial = (products + xsums[:, :d - 1].sum(axis=1)
                   - yrows[:, :4 * (d - 1)].sum(axis=1))
        hypothesis = taps[:, 4 * (d + 1):4 * (d + 2)]
        offsets = taps[:, 4 * (d + 2):]
        return base, partial, hypothesis, offsets, y[4 * (d + 1):4 * (d + 2)]

    # One block

    def run_block(self, x4, swap_lane=None, dither=None):
        n = self.block
        t0 = 4 * n
        view = BlockView3(block=n, phase=self.phase(n))
        for k in range(4):
            self._check(x4[k], X_W, f"x of sample {t0 + k}")
            self.x[t0 + k] = int(x4[k])

        # restarts of this block, a swap winning over an overload at its sample
        if n in self.pending:
            if t0 not in self.banks:
                self._add_restart(t0, self._rho(t0)[1], "overload")
            view.restarts.append((0, "overload"))
        if swap_lane is not None:
            if t0 + swap_lane < self.first_sample:
                raise ValueError("a swap before the restart of a reset or load cannot be commanded")
            self.active = 1 - self.active
            self.swapped[n] = 1
            self._add_restart(t0 + swap_lane, self.active, "swap")
            view.restarts.append((swap_lane, "swap"))
        if t0 == self.first_sample:
            view.restarts.append((0, "start"))
        for lane, kind in view.restarts:
            self.restart_log.append((t0 + lane, kind))

        # dither
        d4 = []
        for k in range(4):
            if dither is not None and dither[0] == k:
                self.dither_enable = bool(dither[1])
                self.dither_level = int(dither[2])
            r = self.dither_source.value(t0 + k)
            d4.append(r << self.dither_level if self.dither_enable else 0)
            self._check(d4[-1], D_W, f"dither of sample {t0 + k}")
        view.dither = d4

        if t0 < self.first_sample:
            view.valid = False
            for k in range(4):
                self.y[t0 + k] = 1
            self.last = view
            self.block += 1
            return [1, 1, 1, 1]

        # W(n), compared in the cycle that decides block n - 1
        if view.phase == 0:
            self._resolve(n, view)

        # base words, compared in the cycle that decides block n - 1
        rhos, banks = zip(*(self._rho(t0 + k) for k in range(4)))
        base, partial, hyp_taps, off_taps, y_prev = self._base_terms(n, rhos, banks)
        if t0 in self.banks and self.kinds[t0] == "overload":
            # the first tree cycle runs before this restart reaches its masks
            early = [self._rho(t0 + k, skip=t0) for k in range(4)]
            partial = self._base_terms(n, *zip(*early))[1]
        base = base + np.array(x4, dtype=np.int64) + np.array(d4, dtype=np.int64)

        y4 = []
        for k in range(4):
            t = t0 + k
            b = int(base[k])
            self._note("partial_B", partial[k])
            self._check(partial[k], P_W, f"base partial word of sample {t}")
            self._note("B", b)
            self._check(b, B_W, f"base word of sample {t}")
            if b >= BASE_LIMIT or b < -BASE_LIMIT:
                view.base_flag = True

            # quantizer: every hypothesis word and in-block offset
            spread_h = int(np.abs(hyp_taps[k]).sum())
            spread_o = int(np.abs(off_taps[k, :k]).sum())
            self._note("hypothesis", spread_h)
            self._check(spread_h, B_W, f"hypothesis word of sample {t}")
            self._note("offset", spread_o)
            self._check(spread_o, B_W, f"in-block offset of sample {t}")
            for extreme in (b + spread_h + spread_o, b - spread_h - spread_o):
                self._note("quantizer", extreme)
                self._check(extreme, B_W, f"quantizer sum of sample {t}")
            v = b - int(hyp_taps[k] @ y_prev)
            for i in range(k):
                v -= int(off_taps[k, i]) * y4[i]
            self._note("v", v)
            view.v.append(v)
            view.base.append(b)
            view.partial_base.append(int(partial[k]))
            y4.append(1 if v >= 0 else -1)
        view.bank = banks[3]
        for k in range(4):
            self.y[t0 + k] = y4[k]

        # flags of the cycle that decides block n - 1 restart lane 0 of block n + 3
        if view.state_flag or view.base_flag:
            self.pending.add(n + 3)
            self.overload_count += 1
            self.flagged[n] = True

        self.last = view
        self.block += 1
        if n % 16 == 0:
            self._trim(n)
        return y4

    def _trim(self, n):
        keep = 4 * (n - 12)
        for table in (self.x, self.y):
            for t in [t for t in table if t < keep]:
                del table[t]
        for m in [m for m in self.states if m < n - 12]:
            del self.states[m]
        for table in (self.flagged, self.swapped):
            for m in [m for m in table if m < n - 4]:
                del table[m]
        self.pending = {b for b in self.pending if b >= n}
        old = [r for r in self.times if r < keep]
        for r in old[:-1]:
            self.times.remove(r)
            del self.banks[r]
            del self.kinds[r]
