"""Bit-exact model of the modulator loop (hk_lf, hk_qz, hk_stab).

Usage::

    from hkmodel.loop import LoopModel, prepare, decode_bank

    model = LoopModel(seed=1)          # reset: t_out = 0, zero set active
    status = model.prepare(image)      # image: dict register -> value
    y4 = model.run_block(x4, swap_lane=2, dither=(1, True, 6))

``run_block`` decides the next block (samples 4n to 4n+3) from its four NCO
words ``x4`` (signed integers with 18 fraction bits) and returns the four
decisions as +1 or -1. Optional events of the block are a bank swap at
``swap_lane`` (the prepared set becomes active) and a dither command
``(lane, enable, level)``. ``model.load(V)`` models a sync load, after which
the next block is ``V / 4``. After every block ``model.last`` holds the debug
view: block index, base values, candidate offsets, the chain state resolved
in that block (even blocks), the overload flags and the restarts applied.

``prepare(image)`` runs the expansion engine alone and returns a ``ConstSet``
(derived constants, threshold, mask, the error flag and its cause code).

A dual-band bank (KC2, KC3 and bit 24 of D_i) takes its second center for
every resonator whose band bit is set. An image without KC2 and KC3 reads
them as zero. A loop built with fewer resonators (``LoopModel(resonators=1)``,
or ``prepare(image, resonators=1)``) runs a bank of a higher order at the
order it has room for, on the first resonators of the bank.
"""

import pathlib
from dataclasses import dataclass, field

import numpy as np

FRAC = 18
S_W = 26
B_W = 29
K_W = 24
CSD_W = 24
WIDE_FRAC = 32
WIDE_W = 48
MAX_RES = 4
STATES = 8
HTAPS = 15
RESET_THR = 1 << 23
BASE_LIMIT = 1 << 27
STATE_BOUND = 1 << 25
BASE_BOUND = 1 << 28
INPUT_MARGIN = 1 << 20
ROUNDING_MARGIN = 1 << 7
POSITION_MIN = -8
SCALE_STEP_MAX = 15

# PREP_CAUSE codes, in the order of the error list
CAUSE_WIDE, CAUSE_POSITION, CAUSE_SCALE_STEP, CAUSE_RANGE, CAUSE_NO_EXPONENT, \
    CAUSE_INPUT_SUM = range(1, 7)

BANK_FIELDS = (["CFG", "KC0", "KC1"] + [f"D{i}" for i in range(4)]
               + [f"A{i}" for i in range(4)] + [f"B{i}" for i in range(4)])
BANK_OFFSET = {name: 4 * i for i, name in enumerate(BANK_FIELDS)}

# The second center sits apart from the bank rows (BANKb_KC2 at 0x180 + 0x40b),
# so BANK_OFFSET keeps the fifteen rows. A bank record of the text files is the
# rows followed by KC2 and KC3.
KC_B_FIELDS = ["KC2", "KC3"]
RECORD_FIELDS = BANK_FIELDS + KC_B_FIELDS
BAND_BIT = 24


def read_bank_records(path, fields=RECORD_FIELDS):
    """Banks of a text file, one a line: a label and the register words in hex."""
    banks = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        label, *words = line.split()
        banks[label] = {name: int(word, 16) for name, word in zip(fields, words)}
    return banks


def rsh(a, k):
    if k <= 0:
        return a << -k
    return (a + (1 << (k - 1))) >> k


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


# Three-digit words

def decode_word(word):
    """List of (sign, position) for the nonzero digits of a 24-bit word."""
    digits = []
    for slot in range(3):
        field_value = (word >> (8 * slot)) & 0xFF
        if field_value & 0x80:
            position = signed(field_value & 0x3F, 6)
            digits.append((-1 if field_value & 0x40 else 1, position))
    return digits


def encode_word(digits):
    word = 0
    for slot, (sign, position) in enumerate(digits):
        word |= (0x80 | (0x40 if sign < 0 else 0) | (position & 0x3F)) << (8 * slot)
    return word


def word_value(word):
    return sum(sign * 2.0 ** (1 - position) for sign, position in decode_word(word))


# Bank images

@dataclass
class Bank:
    order: int
    sigma: list
    kc: list
    d: list
    a: list
    b: list
    kc_b: list = field(default_factory=lambda: [0, 0])
    band: list = field(default_factory=lambda: [0] * MAX_RES)

    @property
    def resonators(self):
        return self.order // 2

    @property
    def dual(self):
        return any(self.band[:self.resonators])

    def used_words(self):
        m = self.resonators
        centers = self.kc + (self.kc_b if self.dual else [])
        return centers + self.d[:m] + self.a[:m] + self.b[:m]

    def center_words(self, i):
        """KC0, KC1 or KC2, KC3, as the band bit of resonator i + 1 selects."""
        return self.kc_b if self.band[i] else self.kc


def bank_fields(image):
    """Accept names with or without a BANKn_ prefix."""
    fields = {}
    for name, value in image.items():
        key = name.split("_", 1)[1] if name.startswith("BANK") else name
        fields[key] = value
    return fields


def decode_bank(image, resonators=MAX_RES):
    """Bank of an image. Missing KC2 and KC3 read as zero, and bit 24 of D_i is the band bit."""
    fields = bank_fields(image)
    cfg = fields.get("CFG", 0)
    sigma = [(cfg >> (8 + 4 * i) & 0xF) | (cfg >> (24 + i) & 1) << 4 for i in range(MAX_RES)]
    d_words = [fields.get(f"D{i}", 0) for i in range(MAX_RES)]
    word_mask = (1 << CSD_W) - 1
    return Bank(order=2 * min((cfg & 3) + 1, resonators), sigma=sigma,
                kc=[fields.get("KC0", 0), fields.get("KC1", 0)],
                d=[word & word_mask for word in d_words],
                a=[fields.get(f"A{i}", 0) for i in range(MAX_RES)],
                b=[fields.get(f"B{i}", 0) for i in range(MAX_RES)],
                kc_b=[fields.get("KC2", 0) & word_mask, fields.get("KC3", 0) & word_mask],
                band=[word >> BAND_BIT & 1 for word in d_words])


def center_value(bank, i):
    words = bank.center_words(i)
    return word_value(words[0]) + word_value(words[1])


def bank_values(bank):
    """Real coefficients of a bank: K_i, a_i, b_i and sigma_i for i < M."""
    m = bank.resonators
    k = [center_value(bank, i) + word_value(bank.d[i]) for i in range(m)]
    a = [word_value(bank.a[i]) for i in range(m)]
    b = [word_value(bank.b[i]) for i in range(m)]
    return k, a, b, bank.sigma[:m]


# Expansion engine

@dataclass
class ConstSet:
    f: np.ndarray = field(default_factory=lambda: np.zeros((8, 8), dtype=np.int64))
    r: np.ndarray = field(default_factory=lambda: np.zeros((8, 8), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((8, 8), dtype=np.int64))
    h: np.ndarray = field(default_factory=lambda: np.zeros(15, dtype=np.int64))
    thr: int = RESET_THR
    mask: int = 0
    error: bool = False
    exponent: int = None
    cause: int = 0


def _engine_step(state, bank):
    m = bank.resonators
    new = [0] * STATES
    for i in range(m):
        p, q = state[2 * i], state[2 * i + 1]
        acc = -q
        center = bank.center_words(i)
        k_digits = decode_word(center[0]) + decode_word(center[1])
        for sign, position in k_digits + decode_word(bank.d[i]):
            acc -= sign * rsh(p, position - 1)
        if i > 0:
            acc += rsh(state[2 * i - 2], bank.sigma[i] - bank.sigma[i - 1])
        new[2 * i] = acc
        new[2 * i + 1] = p
    return new


def _engine_output(state, bank):
    acc = 0
    for i in range(bank.resonators):
        for sign, position in decode_word(bank.a[i]):
            acc += sign * rsh(state[2 * i], position - 1)
        for sign, position in decode_word(bank.b[i]):
            acc += sign * rsh(state[2 * i + 1], position - 1)
    return acc


def _threshold_exponent(sf, sg, sr, sh):
    for e in range(5, -9, -1):
        # scale by 2^8 so negative exponents stay integer
        if (sf << (e + 8)) + ((3 * sg + ROUNDING_MARGIN) << 8) > STATE_BOUND << 8:
            continue
        if (sr << (e + 8)) + ((3 * sh + INPUT_MARGIN + ROUNDING_MARGIN) << 8) > BASE_BOUND << 8:
            continue
        return e
    return None


def format_cause(bank):
    """A used digit below position -8 or a scale step the engine cannot shift, as a cause code."""
    for word in bank.used_words():
        if any(position < POSITION_MIN for _, position in decode_word(word)):
            return CAUSE_POSITION
    sigma = bank.sigma
    if any(sigma[i - 1] - sigma[i] > SCALE_STEP_MAX for i in range(1, bank.resonators)):
        return CAUSE_SCALE_STEP
    return 0


def format_error(bank):
    return format_cause(bank) != 0


def prep_cause(wide_ok, format_code, in_range, exponent, sg):
    """The format condition of a bank outside the format, else the first run condition that holds."""
    if format_code:
        return format_code
    if not wide_ok:
        return CAUSE_WIDE
    if not in_range:
        return CAUSE_RANGE
    if exponent is None:
        return CAUSE_NO_EXPONENT
    if sg > 1 << (FRAC + exponent):
        return CAUSE_INPUT_SUM
    return 0


def prepare(image, resonators=MAX_RES):
    bank = decode_bank(image, resonators)
    m = bank.resonators
    n_states = 2 * m
    out = ConstSet(mask=(1 << n_states) - 1)
    one = 1 << WIDE_FRAC
    wide_ok = True
    f = np.zeros((8, 8), dtype=object)
    r = np.zeros((8, 8), dtype=object)
    g = np.zeros((8, 8), dtype=object)
    h = np.zeros(HTAPS, dtype=object)

    def check_wide(state):
        nonlocal wide_ok
        wide_ok = wide_ok and all(fits(value, WIDE_W) for value in state[:n_states])

    def narrow(w):
        return rsh(w, WIDE_FRAC - FRAC)

    for l in range(n_states):
        state = [0] * STATES
        state[l] = one
        for t in range(16):
            check_wide(state)
            if t == 8:
                for i in range(n_states):
                    f[i][l] = narrow(state[i])
            if t >= 8:
                r[t - 8][l] = narrow(_engine_output(state, bank))
            state = _engine_step(state, bank)

    state = [0] * STATES
    state[0] = rsh(one, bank.sigma[0])
    for t in range(15):
        check_wide(state)
        if t < 8:
            for i in range(n_states):
                g[7 - t][i] = narrow(state[i])
        h[t] = narrow(_engine_output(state, bank))
        state = _engine_step(state, bank)

    # The threshold comes from the constants as computed, before any wrap
    in_range = all(fits(int(v), K_W) for table in (f, r, g, h) for v in table.ravel())
    sf = int(np.abs(f).sum(axis=1).max())
    sg = int(np.abs(g).sum(axis=0).max())
    sr = int(np.abs(r).sum(axis=1).max())
    sh = int(np.abs(h).sum())
    exponent = _threshold_exponent(sf, sg, sr, sh)
    out.exponent = exponent
    if exponent is not None:
        out.thr = 1 << (FRAC + exponent)
    out.cause = prep_cause(wide_ok, format_cause(bank), in_range, exponent, sg)
    out.error = out.cause != 0

    def wrap(table):
        return np.vectorize(lambda v: signed(int(v), K_W), otypes=[np.int64])(table)
    out.f, out.r, out.g, out.h = wrap(f), wrap(r), wrap(g), wrap(h)
    return out


# Products and partial sums

def radix4_digits(c):
    """Signed radix-4 digits c_d, d = 0 to 11, of a 24-bit constant."""
    c &= (1 << K_W) - 1
    bits = [(c >> i) & 1 for i in range(K_W)]
    digits = []
    for d in range(K_W // 2):
        low = bits[2 * d - 1] if d > 0 else 0
        digits.append(-2 * bits[2 * d + 1] + bits[2 * d] + low)
    return digits


def digit_table(constants):
    flat = np.asarray(constants, dtype=np.int64).ravel()
    table = np.array([radix4_digits(int(c)) for c in flat], dtype=np.int64)
    return table.reshape(np.shape(constants) + (K_W // 2,))


def shifted_state(state):
    """rsh(s, 18 - 2d) for d = 0 to 11, shape (8, 12)."""
    s = np.asarray(state, dtype=np.int64)
    cols = []
    for d in range(K_W // 2):
        k = FRAC - 2 * d
        cols.append(s << -k if k <= 0 else (s + (1 << (k - 1))) >> k)
    return np.stack(cols, axis=1)


def xsum(terms):
    return rsh(sum(terms), FRAC)


# Dither

class DitherSource:
    """Bit sequence of the dither generator, read one sample at a time."""

    def __init__(self, seed, origin=16):
        self.window = [(seed >> i) & 1 for i in range(31)]
        self.count = 0
        self.origin = origin

    def _next_bit(self):
        if self.count < 31:
            bit = self.window[self.count]
        else:
            bit = self.window[0] ^ self.window[3]
            self.window = self.window[1:] + [bit]
        self.count += 1
        return bit

    def value(self, t):
        """Signed 8-bit value of sample t, called for consecutive samples."""
        if t < self.origin:
            return 0
        r = 0
        for i in range(8):
            r |= self._next_bit() << i
        return r - 256 if r & 0x80 else r


# Block machine

class _Prepared:
    """A constant set with the digit tables the block machine uses."""

    def __init__(self, cset):
        self.cset = cset
        self.fd = digit_table(cset.f)
        self.rd = digit_table(cset.r)
        self.mask = cset.mask
        self.thr = cset.thr
        self.g = [int(v) for v in cset.g.ravel()]
        self.h = [int(v) for v in cset.h]


@dataclass
class BlockView:
    block: int = 0
    base: list = field(default_factory=list)
    offsets: list = field(default_factory=list)
    state: list = None
    state_flag: bool = False
    base_flag: bool = False
    restarts: list = field(default_factory=list)
    dither: list = field(default_factory=list)
    bank: int = 0
    valid: bool = True


class LoopModel:
    def __init__(self, seed=1, resonators=MAX_RES):
        self.seed = seed
        self.resonators = resonators
        self.reset()

    # Timeline control

    def reset(self):
        self.sets = [_Prepared(ConstSet()), _Prepared(ConstSet())]
        self.active = 0
        self.dither_enable = False
        self.dither_level = 0
        self.overload_count = 0
        self._start(0, self.seed)

    def load(self, v):
        if v % 16:
            raise ValueError("load value must be a multiple of 16")
        self._start(v, self.seed)

    def _start(self, t0, seed):
        self.block = t0 // 4
        self.x = {}
        self.y = {}
        self.states = {}
        self.restarts = {}
        self.dither_source = DitherSource(seed, t0 + 16)
        self.first_sample = t0 + 12
        self.pending_overloads = set()
        for b in range(self.block, self.block + 3):
            for k in range(4):
                self.x[4 * b + k] = 0
        self._add_restart(t0 + 12, self.active)
        self.last = BlockView()

    def prepare(self, image, set_index=None):
        cset = prepare(image, self.resonators)
        index = 1 - self.active if set_index is None else set_index
        self.sets[index] = _Prepared(cset)
        return cset

    def _add_restart(self, t, set_index):
        self.restarts[t] = set_index

    # Restart lookup

    def _rho(self, t):
        """Latest restart at or below t, with its set index."""
        best = None
        for r in self.restarts:
            if r <= t and (best is None or r > best):
                best = r
        if best is None:
            return None, self.active
        return best, self.restarts[best]

    # One block

    def run_block(self, x4, swap_lane=None, dither=None):
        n = self.block
        t0 = 4 * n
        view = BlockView(block=n)

        for k in range(4):
            self.x[t0 + k] = int(x4[k])

        # Restarts of this block
        if n in self.pending_overloads:
            if t0 not in self.restarts:
                _, set_index = self._rho(t0)
                self._add_restart(t0, set_index)
            view.restarts.append((0, "overload"))
        if swap_lane is not None:
            self.active = 1 - self.active
            self._add_restart(t0 + swap_lane, self.active)
            view.restarts.append((swap_lane, "swap"))
        if t0 == self.first_sample:
            view.restarts.append((0, "start"))

        # Dither of this block
        d4 = []
        for k in range(4):
            if dither is not None and dither[0] == k:
                self.dither_enable = bool(dither[1])
                self.dither_level = int(dither[2])
            r = self.dither_source.value(t0 + k)
            d4.append(r << self.dither_level if self.dither_enable else 0)
        view.dither = d4

        if t0 < self.first_sample:
            view.valid = False
            for k in range(4):
                self.y[t0 + k] = 1
            self.last = view
            self.block += 1
            return [1, 1, 1, 1]

        # Chain state resolved in this block
        if n % 2 == 0:
            self.states[n] = self._chain_state(n)
            state, set_index = self.states[n]
            view.state = list(state)
            cs = self.sets[set_index]
            for l in range(STATES):
                if cs.mask >> l & 1 and (state[l] > cs.thr or state[l] < -cs.thr):
                    view.state_flag = True

        # Bases and decisions
        y4 = []
        for k in range(4):
            t = t0 + k
            base, rho, set_index = self._base(t, d4[k])
            view.base.append(base)
            if base >= BASE_LIMIT or base < -BASE_LIMIT:
                view.base_flag = True
            h = self.sets[set_index].h
            v = base
            for i in range(k):
                if t0 + i >= rho:
                    v -= h[k - 1 - i] * y4[i]
            y4.append(1 if v >= 0 else -1)
            view.bank = set_index
        view.offsets = self._offsets(t0)
        for k in range(4):
            self.y[t0 + k] = y4[k]

        if view.state_flag or view.base_flag:
            self.pending_overloads.add(n + 2)
            self.overload_count += 1

        self.last = view
        self.block += 1
        self._trim(n)
        return y4

    def _offsets(self, t0):
        out = []
        for k in range(1, 4):
            rho, set_index = self._rho(t0 + k)
            rho = -1 << 62 if rho is None else rho
            h = self.sets[set_index].h
            for c in range(1 << k):
                acc = 0
                for i in range(k):
                    if t0 + i >= rho:
                        yi = 1 if c >> i & 1 else -1
                        acc -= h[k - 1 - i] * yi
                out.append(acc)
        return out

    def _trim(self, n):
        keep = 4 * (n - 8)
        for table in (self.x, self.y):
            for t in [t for t in table if t < keep]:
                del table[t]
        for m in [m for m in self.states if m < n - 8]:
            del self.states[m]
        old = [r for r in sorted(self.restarts) if r < keep]
        for r in old[:-1]:
            del self.restarts[r]

    def _chain_state(self, m):
        """S(m) and the set that computed it."""
        t = 4 * m
        if t in self.restarts:
            return [0] * STATES, self.restarts[t]
        rho, set_index = self._rho(t - 1)
        rho = -1 << 62 if rho is None else rho
        cs = self.sets[set_index]
        acc = np.zeros(STATES, dtype=np.int64)
        prev = m - 2
        if prev in self.states and 4 * prev >= rho:
            s_prev = shifted_state(self.states[prev][0])
            acc += np.einsum("ild,ld->i", cs.fd, s_prev)
        src0 = 4 * prev
        for i in range(STATES):
            total = int(acc[i])
            for block in range(2):
                terms = [cs.g[8 * j + i] * self.x[src0 + j]
                         for j in range(4 * block, 4 * block + 4) if src0 + j >= rho]
                total += xsum(terms)
            for j in range(8):
                if src0 + j >= rho:
                    total -= cs.g[8 * j + i] * self.y[src0 + j]
            acc[i] = total
        state = [int(v) for v in acc]
        for value in state:
            if not fits(value, S_W):
                raise OverflowError(f"chain state {value} of block {m} wraps")
        return state, set_index

    def _base(self, t, d):
        """base value of sample t, its restart time and set."""
        n, k = divmod(t, 4)
        m = n - 2 if n % 2 == 0 else n - 3
        span = 8 if n % 2 == 0 else 12
        rho, set_index = self._rho(t)
        rho = -1 << 62 if rho is None else rho
        cs = self.sets[set_index]
        h = cs.h
        row = k if n % 2 == 0 else k + 4
        total = self.x[t] + d

        if m in self.states and 4 * m >= rho:
            s_prev = shifted_state(self.states[m][0])
            total += int(np.einsum("ld,ld->", cs.rd[row], s_prev))

        src0 = 4 * m
        for block in range(span // 4):
            terms = [h[k + span - 1 - j] * self.x[src0 + j]
                     for j in range(4 * block, 4 * block + 4) if src0 + j >= rho]
            total += xsum(terms)
        for j in range(span):
            if src0 + j >= rho:
                total -= h[k + span - 1 - j] * self.y[src0 + j]
        terms = [h[k - 1 - i] * self.x[4 * n + i] for i in range(k) if 4 * n + i >= rho]
        total += xsum(terms)
        if not fits(total, B_W):
            raise OverflowError(f"base {total} of sample {t} wraps")
        return total, rho, set_index
