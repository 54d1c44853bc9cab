"""Bit-exact model of the OSC1 loop: slot constant sets and the one-lane block machine."""

import bisect
from dataclasses import dataclass, field

import numpy as np

from . import loop
from .loop import FRAC, K_W, S_W, B_W, rsh, signed, fits

SLOTS = 3
STATES = 10
O1, O2 = 8, 9
LOOP_STATES = loop.STATES
WIDE_FRAC = loop.WIDE_FRAC
IC_W = 20
K0_W = 32
K0_FRAC = 28
K1_W = 30
K1_FRAC = 28
K1_DIGITS = 16
SLOT_DELAY = 16
START_DELAY = 3
DITHER_DELAY = 4

# Oscillator entries and the constants that write them
OSC_FRAC = 56
OSC_W = 62
OSC_LIMIT = 2 << OSC_FRAC
DIGITS = K_W // 2
BLOCK_DIGITS = OSC_W // 2


# Slot words of a bank image

@dataclass
class SlotRegs:
    k0: int = 0
    k1: int = 0
    ic1: int = 0
    ic2: int = 0


def with_slot_words(image, words):
    """A copy of a bank image with the slot words of slots 0 to 2, None for none."""
    image = dict(image)
    for s, regs in enumerate(words):
        if regs is not None:
            image.update({f"K0_{s}": regs.k0, f"K1_{s}": regs.k1,
                          f"IC1_{s}": regs.ic1, f"IC2_{s}": regs.ic2})
    return image


def slot_regs(image):
    """Slot words of slots 0 to 2, from names such as K0_1 or BANK1_K0_1."""
    fields = loop.bank_fields(image)
    regs = []
    for s in range(SLOTS):
        regs.append(SlotRegs(k0=fields.get(f"K0_{s}", 0) & 0xFFFFFFFF,
                             k1=fields.get(f"K1_{s}", 0) & ((1 << K1_W) - 1),
                             ic1=fields.get(f"IC1_{s}", 0) & 0xFFFFF,
                             ic2=fields.get(f"IC2_{s}", 0) & 0xFFFFF))
    return regs


# Expansion engine with the oscillator states

@dataclass
class SlotSet:
    f: np.ndarray = field(default_factory=lambda: np.zeros((STATES, STATES), dtype=np.int64))
    r: np.ndarray = field(default_factory=lambda: np.zeros((2, STATES), dtype=np.int64))
    g: np.ndarray = field(default_factory=lambda: np.zeros((2, STATES), dtype=np.int64))
    h: np.ndarray = field(default_factory=lambda: np.zeros(3, dtype=np.int64))
    g_stop: np.ndarray = field(default_factory=lambda: np.zeros((2, STATES), dtype=np.int64))
    h_stop: np.ndarray = field(default_factory=lambda: np.zeros(3, dtype=np.int64))
    l: np.ndarray = field(default_factory=lambda: np.zeros(STATES, dtype=np.int64))
    z: np.ndarray = field(default_factory=lambda: np.zeros(3, dtype=np.int64))
    ic1: int = 0
    ic2: int = 0
    thr: int = loop.RESET_THR
    mask: int = 0
    error: bool = False
    wide: bool = True
    exponent: int = None
    cause: int = 0

    def __post_init__(self):
        self.digits()

    def digits(self):
        self.fd = np.array([[radix4_digits(int(c), K_W) for c in row] for row in self.f[:O1]],
                           dtype=np.int64)
        self.rd = np.array([[radix4_digits(int(c), K_W) for c in row] for row in self.r],
                           dtype=np.int64)
        self.block = [[radix4_digits(int(self.f[O1 + i][O1 + j]), OSC_W, BLOCK_DIGITS)
                       for j in range(2)] for i in range(2)]
        return self

    def variant(self, running):
        """G and h of the running slot, or of the stopped one (k0 = 0)."""
        return (self.g, self.h) if running else (self.g_stop, self.h_stop)

    @property
    def initial(self):
        state = [0] * STATES
        state[O1] = self.ic1 << (OSC_FRAC - FRAC)
        state[O2] = self.ic2 << (OSC_FRAC - FRAC)
        return state


def radix4_digits(c, width, count=DIGITS):
    """The count signed radix-4 digits of a two's complement constant."""
    c &= (1 << width) - 1
    bits = [(c >> i) & 1 for i in range(width)] + [0] * (2 * count - width)
    return [-2 * bits[2 * d + 1] + bits[2 * d] + (bits[2 * d - 1] if d else 0)
            for d in range(width // 2)] + [0] * (count - width // 2)


def shifted(state):
    """rsh(S_l, f_l - 2d) for d = 0 to DIGITS-1, with f_l the fraction bits of entry l.

    These are the digit terms of a product into an 18-bit target with an
    18-bit constant.
    """
    rows = []
    for l, value in enumerate(state):
        frac = OSC_FRAC if l >= O1 else FRAC
        rows.append([rsh(int(value), frac - 2 * d) for d in range(DIGITS)])
    return np.array(rows, dtype=np.int64)


def block_products(block, state):
    """Rows 8 and 9 of the chain step from the oscillator entries, in exact integers.

    The terms rsh(S_l, 56 - 2d) of the last digits are shifted left and pass
    64 bits, so this part stays out of numpy.
    """
    terms = [[rsh(int(state[l]), OSC_FRAC - 2 * d) for d in range(BLOCK_DIGITS)]
             for l in (O1, O2)]
    return [sum(c * term for j in range(2) for c, term in zip(block[i][j], terms[j]))
            for i in range(2)]


def _engine_step(state, bank, k1_digits):
    new = loop._engine_step(state[:loop.STATES], bank) + [0, 0]
    sigma_1 = bank.sigma[0]
    new[0] += rsh(state[O2], sigma_1)
    o1 = state[O1]
    for d, digit in enumerate(k1_digits):
        o1 -= digit * rsh(state[O2], K1_FRAC - 2 * d)
    new[O1] = o1
    new[O2] = state[O2] + o1
    return new


def _engine_output(state, bank):
    return state[O2] + loop._engine_output(state[:loop.STATES], bank)


def oscillator_rows(k0, k1, ic1, ic2):
    """Exact rows 8 and 9 of F, G_0, G_1 and L, with 56 fraction bits.

    k0 and k1 have 28 fraction bits and the initial conditions 18, so every
    product below is exact in its word.
    """
    one = 1 << K1_FRAC
    f = [[(one - k1) << 28, -k1 * (2 * one - k1)],
         [(2 * one - k1) << 28, (one << 28) - 3 * (k1 << 28) + k1 * k1]]
    g0 = [k0 * (one - k1), k0 * (2 * one - k1)]
    g1 = [k0 << 28, k0 << 28]
    l = [(ic1 << 38) - ((k1 * ic2) << 10), ((ic1 + ic2) << 38) - ((k1 * ic2) << 10)]
    return f, g0, g1, l


def prepare_slot(bank, regs):
    m = bank.resonators
    indices = list(range(2 * m)) + [O1, O2]
    out = SlotSet(mask=(1 << (2 * m)) - 1)
    out.ic1 = signed(regs.ic1, IC_W)
    out.ic2 = signed(regs.ic2, IC_W)
    k0 = signed(regs.k0, K0_W)
    k1 = regs.k1 & ((1 << K1_W) - 1)
    k1_digits = radix4_digits(k1, 2 * K1_DIGITS, K1_DIGITS)
    one = 1 << WIDE_FRAC
    in_range = True

    def narrow(w):
        nonlocal in_range
        value = rsh(w, WIDE_FRAC - FRAC)
        if not fits(value, K_W):
            in_range = False
        return value

    # Every state a run reads, as a step's input or an output's, must fit the
    # 48-bit word of the engine
    def wide(state):
        out.wide = out.wide and all(fits(v, loop.WIDE_W) for v in state)
        return state

    def step(state):
        return _engine_step(wide(state), bank, k1_digits)

    def output(state):
        return _engine_output(wide(state), bank)

    # State columns, loop-filter rows and outputs
    for l in indices:
        state = [0] * STATES
        state[l] = one
        state = step(step(state))
        for i in range(O1):
            out.f[i][l] = narrow(state[i])
        out.r[0][l] = narrow(output(state))
        out.r[1][l] = narrow(output(step(state)))

    # Decision input, running and stopped
    for g, h, k0_entry in ((out.g, out.h, k0 << (WIDE_FRAC - K0_FRAC)), (out.g_stop, out.h_stop, 0)):
        state = [0] * STATES
        state[0] = rsh(one, bank.sigma[0])
        state[O1] = state[O2] = k0_entry
        for t in range(3):
            if t < 2:
                for i in range(O1):
                    g[1 - t][i] = narrow(state[i])
            h[t] = narrow(output(state))
            state = step(state)

    # Initial conditions
    state = [0] * STATES
    state[O1] = out.ic1 << (WIDE_FRAC - FRAC)
    state[O2] = out.ic2 << (WIDE_FRAC - FRAC)
    state = step(state)
    for i in range(O1):
        out.l[i] = narrow(state[i])
    out.z[1] = narrow(output(state))
    out.z[2] = narrow(output(step(state)))

    # Oscillator rows
    f, g0, g1, l = oscillator_rows(k0, k1, out.ic1, out.ic2)
    for i in range(2):
        if not all(fits(value, OSC_W) for value in (f[i][0], f[i][1], g0[i], g1[i], l[i])):
            in_range = False
            continue
        out.f[O1 + i][O1:] = f[i]
        out.g[0][O1 + i], out.g[1][O1 + i], out.l[O1 + i] = g0[i], g1[i], l[i]

    # Threshold, with the oscillator columns counted as inputs
    loop_f = np.abs(out.f[:O1])
    sf = int(loop_f[:, :O1].sum(axis=1).max())
    sg = max(int((np.abs(g[:, :O1]).sum(axis=0) + loop_f[:, O1:].sum(axis=1)).max())
             for g in (out.g, out.g_stop))
    sr = int(np.abs(out.r[:, :O1]).sum(axis=1).max())
    sh = max(int(np.abs(h).sum()) for h in (out.h, out.h_stop)) \
        + int(np.abs(out.r[:, O1:]).sum(axis=1).max())
    out.exponent = loop._threshold_exponent(sf, sg, sr, sh)
    out.cause = loop.prep_cause(out.wide, 0, in_range, out.exponent, sg)
    out.error = out.cause != 0
    if out.exponent is not None and (not out.error or out.cause == loop.CAUSE_INPUT_SUM):
        out.thr = 1 << (FRAC + out.exponent)
    return out.digits()


def prepare(image, words=None, resonators=loop.MAX_RES):
    """The three slot sets of a bank. words overrides the slot words of the image.

    A loop with fewer resonators runs the first of them, as loop.prepare does.

    If any set is out of range or has no threshold, or the bank is outside the
    format or a run leaves the 48-bit word, every set carries the error flag,
    as PREP_ERROR covers the whole bank. Every set also carries the bank's
    cause: its format condition, else the first run condition that holds in
    any set.
    """
    bank = loop.decode_bank(image, resonators)
    regs = slot_regs(image) if words is None else list(words)
    regs = [regs[s] if s < len(regs) and regs[s] is not None else SlotRegs()
            for s in range(SLOTS)]
    sets = [prepare_slot(bank, r) for r in regs]
    causes = [cset.cause for cset in sets if cset.cause]
    cause = loop.format_cause(bank) or min(causes, default=0)
    if cause:
        for cset in sets:
            cset.error = True
            cset.cause = cause
    return sets


def zero_sets():
    return [SlotSet() for _ in range(SLOTS)]


# Block machine of one slot

@dataclass
class Restart:
    cset: SlotSet
    running: bool


@dataclass
class SampleView:
    t: int = 0
    slot: int = 0
    round: int = 0
    base: int = 0
    dither: int = 0
    state: list = None
    state_flag: bool = False
    base_flag: bool = False
    restart: bool = False
    valid: bool = True


class SlotLoop:
    """Rounds, decisions, chain states and restarts of one slot."""

    def __init__(self):
        self.y = {}
        self.states = {}
        self.restarts = {}
        self.rounds = []

    def restart(self, r, cset, running):
        if r not in self.restarts:
            bisect.insort(self.rounds, r)
        self.restarts[r] = Restart(cset, running)

    def latest(self, r):
        i = bisect.bisect_right(self.rounds, r)
        if i == 0:
            return None, None
        rho = self.rounds[i - 1]
        return rho, self.restarts[rho]

    def chain_state(self, r):
        rho, rec = self.latest(r)
        cs = rec.cset
        g = 1 if rec.running else 0
        gain, _ = cs.variant(rec.running)
        if rho == r:
            state = [g * v for v in cs.initial]
        elif rho == r - 1:
            state = [g * int(cs.l[i]) - int(gain[1][i]) * self.y[rho] for i in range(STATES)]
        else:
            previous, terms = self.states[r - 2]
            acc = [int(v) for v in np.einsum("ild,ld->i", cs.fd, terms)]
            acc += block_products(cs.block, previous)
            state = [int(acc[i]) - int(gain[0][i]) * self.y[r - 2]
                     - int(gain[1][i]) * self.y[r - 1] for i in range(STATES)]

        # A stopped slot keeps its oscillator entries at zero
        if not rec.running:
            state[O1] = state[O2] = 0
        return state, cs

    def base(self, r, d):
        rho, rec = self.latest(r)
        cs = rec.cset
        g = 1 if rec.running else 0
        _, h = cs.variant(rec.running)
        total = d
        source = r - 2 if r % 2 == 0 else r - 3
        row = 0 if r % 2 == 0 else 1
        if source >= rho:
            total += int(np.einsum("ld,ld->", cs.rd[row], self.states[source][1]))
        for back in range(1, 4 if r % 2 else 3):
            if r - back >= rho:
                total -= int(h[back - 1]) * self.y[r - back]
        if r == rho:
            total += g * cs.ic2
        elif r == rho + 1:
            total += g * int(cs.z[1])
        elif r == rho + 2 and rho % 2:
            total += g * int(cs.z[2])
        return total, cs

    def trim(self, r):
        keep = r - 8
        for table in (self.y, self.states):
            for old in [k for k in table if k < keep]:
                del table[old]
        while len(self.rounds) > 1 and self.rounds[1] < keep:
            del self.restarts[self.rounds.pop(0)]


class OscModel:
    """The OSC1 loop from reset, one output sample per step.

    Events of a sample are given to step(): a bank swap, an oscillator start
    or stop (start, slot) and a dither command (enable, level). The caller is
    responsible for the write-time checks, so a start off its slot is an
    error here. write_slots() and load() model an accepted OSC_SLOTS write and
    an armed sync load.
    """

    def __init__(self, seed=1):
        self.seed = seed
        self.reset()

    def reset(self):
        self.sets = [zero_sets(), zero_sets()]
        self.active = 0
        self.slots = 1
        self.running = [False] * SLOTS
        self.dither_enable = False
        self.dither_level = 0
        self.overload_count = 0
        self.slot_changes = []
        self._start(0)

    def _start(self, v):
        self.t = v
        self.t_sync = v
        self.dither_source = loop.DitherSource(self.seed, v + DITHER_DELAY)
        self._clear_slots()
        self._request(v + START_DELAY)
        self.last = SampleView()

    def _clear_slots(self):
        self.loops = [SlotLoop() for _ in range(SLOTS)]
        self.requests = []
        self.previous = [None] * SLOTS

    def _request(self, rho):
        bisect.insort(self.requests, rho)

    def load(self, v):
        if v % 16:
            raise ValueError("load value must be a multiple of 16")
        if self.slot_changes:
            self.slots = self.slot_changes[-1][1]
            self.slot_changes = []
        self._start(v)

    def write_slots(self, n):
        """OSC_SLOTS write whose access phase begins at the current sample."""
        if not 1 <= n <= SLOTS or any(self.running):
            raise ValueError("OSC_SLOTS write refused")
        self.slot_changes.append((self.t + SLOT_DELAY, n))

    def prepare(self, image, words=None):
        sets = prepare(image, words)
        self.sets[1 - self.active] = sets
        return sets

    def slot_of(self, t):
        return self.distance(t) % self.slots

    def distance(self, t):
        return (t - self.t_sync) % (1 << 64)

    # One sample

    def step(self, swap=False, osc=None, dither=None):
        t = self.t
        view = SampleView(t=t)

        if self.slot_changes and self.slot_changes[0][0] == t:
            self.slots = self.slot_changes.pop(0)[1]
            self._clear_slots()
            self._request(t)

        s = self.slot_of(t)
        r = self.distance(t) // self.slots
        view.slot, view.round = s, r
        slot_loop = self.loops[s]

        if swap:
            self.active = 1 - self.active
            self._request(t)
        restart = self._pending(s, t)
        if osc is not None:
            start, target = osc
            if target != s:
                raise ValueError(f"oscillator command for slot {target} at {t} is on slot {s}")
            self.running[s] = bool(start)
            restart = True
        if restart:
            slot_loop.restart(r, self.sets[self.active][s], self.running[s])
        view.restart = restart
        self.previous[s] = t

        # Dither of this sample
        if dither is not None:
            self.dither_enable, self.dither_level = bool(dither[0]), int(dither[1])
        value = self.dither_source.value(t)
        d = value << self.dither_level if self.dither_enable else 0
        view.dither = d

        if slot_loop.latest(r)[0] is None:
            view.valid = False
            slot_loop.y[r] = 1
            self.last = view
            self.t += 1
            return 1

        # Chain state and base of this round
        if r % 2 == 0:
            state, cs = slot_loop.chain_state(r)
            for l, value in enumerate(state):
                if not fits(value, OSC_W if l >= O1 else S_W):
                    raise OverflowError(f"slot {s} state {l} = {value} of round {r} wraps")
            slot_loop.states[r] = (state, shifted(state))
            view.state = state
            for l in range(LOOP_STATES):
                if cs.mask >> l & 1 and (state[l] > cs.thr or state[l] < -cs.thr):
                    view.state_flag = True
            for l in (O1, O2):
                if state[l] > OSC_LIMIT or state[l] < -OSC_LIMIT:
                    view.state_flag = True
        base, cs = slot_loop.base(r, d)
        if not fits(base, B_W):
            raise OverflowError(f"slot {s} base {base} of round {r} wraps")
        view.base = base
        view.base_flag = base >= loop.BASE_LIMIT or base < -loop.BASE_LIMIT
        y = 1 if base >= 0 else -1
        slot_loop.y[r] = y

        if view.state_flag or view.base_flag:
            self.overload_count += 1
            self._request(t + 2)

        slot_loop.trim(r)
        self.last = view
        self.t += 1
        return y

    def _pending(self, s, t):
        """True if a restart of every slot falls on this slot's sample."""
        low = self.previous[s]
        i = bisect.bisect_right(self.requests, t)
        found = i > 0 and (low is None or self.requests[i - 1] > low)
        while len(self.requests) > 1 and self.requests[0] < t - 2 * SLOTS - 4:
            self.requests.pop(0)
        return found


# Convenience runs

def run(image, words, slots, count, starts=(), stops=(), swap_at=8, seed=1, dither=None,
        model_class=None):
    """Bit-exact decisions of samples 0 to count-1 after reset.

    The bank is written to bank 1 with its slot words, prepared and swapped
    in at swap_at, N is set by an OSC_SLOTS write right after reset (it takes
    effect at sample 16), and starts and stops are (slot, T) pairs. Samples
    before the first start carry the idle loop. Returns the decisions and
    the model.
    """
    model = (model_class or OscModel)(seed=seed)
    sets = model.prepare(with_slot_words(image, words))
    if sets[0].error:
        raise ValueError("bank preparation fails")
    if slots != 1:
        model.write_slots(slots)
    events = {}
    for s, t in starts:
        events.setdefault(t, {})["osc"] = (1, s)
    for s, t in stops:
        events.setdefault(t, {})["osc"] = (0, s)
    if swap_at is not None:
        events.setdefault(swap_at, {})["swap"] = True
    if dither is not None:
        events.setdefault(dither[0], {})["dither"] = dither[1:]
    y = np.zeros(count, dtype=np.int8)
    for t in range(count):
        y[t] = model.step(**events.get(t, {}))
    return y, model


def push_check(t, slot, t_sync, slots):
    """Checks 1 and 2 of an oscillator push: None, 'slot' or 'off_slot'.

    'slot' is refused with PSLVERR alone, 'off_slot' also counts in
    CNT_OSC_SLOT. The difference of the two times is taken modulo 2^64, as
    t_out wraps there.
    """
    if not 0 <= slot < slots:
        return "slot"
    if ((t - t_sync) % (1 << 64)) % slots != slot:
        return "off_slot"
    return None
