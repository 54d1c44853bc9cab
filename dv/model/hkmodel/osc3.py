"""Bit-exact model of the OSC1 slot loop with a step of three rounds."""

import bisect
from dataclasses import dataclass, field

import numpy as np

from . import loop, osc
from .loop import FRAC, WIDE_FRAC, rsh, signed, fits
from .osc import (SLOTS, STATES, O1, O2, LOOP_STATES, IC_W, K0_W, K0_FRAC, K1_W, K1_FRAC,  # noqa: F401
                  K1_DIGITS, SLOT_DELAY, START_DELAY, DITHER_DELAY, SlotRegs, slot_regs,
                  radix4_digits, shifted, push_check)

# Word widths
K_W = 24
S_W = 26
B_W = 29
PARTIAL_W = 36
OSC_W = 65
OSC_FRAC = 56
OSC_PARTIAL_W = 70
BLOCK_W = 90
BLOCK_FRAC = 84
DIGITS = K_W // 2
BLOCK_DIGITS = BLOCK_W // 2

OSC_LIMIT = 2 << OSC_FRAC
BASE_LIMIT = 1 << 27

# Step geometry
STEP = 3
G_TAPS = (2, 3, 4)
DISTANCES = (3, 4, 5)
H_TAPS = 7
L_TAPS = 3
Z_TAPS = 5
STATE_RUN = 5
INPUT_RUN = 6
IC_RUN = 4
NARROW = WIDE_FRAC - FRAC

# The words of sample t are tested in the cycle that selects t - 1, and a
# flag there restarts from (t - 1) + 4 on.
RESTART_AFTER = 3

MAXIMA = ("state", "osc", "base", "sum", "partial", "osc_partial", "base_partial")


# Constant sets

@dataclass
class SlotSet3:
    f: np.ndarray = field(default_factory=lambda: np.zeros((STATES, STATES), dtype=object))
    r: np.ndarray = field(default_factory=lambda: np.zeros((len(DISTANCES), STATES), dtype=object))
    g: np.ndarray = field(default_factory=lambda: np.zeros((len(G_TAPS), STATES), dtype=object))
    h: np.ndarray = field(default_factory=lambda: np.zeros(H_TAPS, dtype=object))
    g_stop: np.ndarray = field(default_factory=lambda: np.zeros((len(G_TAPS), STATES), dtype=object))
    h_stop: np.ndarray = field(default_factory=lambda: np.zeros(H_TAPS, dtype=object))
    l: np.ndarray = field(default_factory=lambda: np.zeros((L_TAPS, STATES), dtype=object))
    z: np.ndarray = field(default_factory=lambda: np.zeros(Z_TAPS, dtype=object))
    ic1: int = 0
    ic2: int = 0
    thr: int = loop.RESET_THR
    mask: int = 0
    error: bool = False
    wide: bool = True
    in_range: bool = True
    exponent: int = None
    cause: int = 0
    sums: dict = field(default_factory=dict)
    maxima: dict = field(default_factory=dict)

    def __post_init__(self):
        self.digits()

    def digits(self):
        self.fd = np.array([[radix4_digits(int(c), K_W, DIGITS) for c in row]
                            for row in self.f[:O1]], dtype=np.int64)
        self.rd = np.array([[radix4_digits(int(c), K_W, DIGITS) for c in row]
                            for row in self.r], dtype=np.int64)
        self.bd = [[radix4_digits(int(self.f[O1 + i][O1 + j]), BLOCK_W, BLOCK_DIGITS)
                    for j in range(2)] for i in range(2)]
        self.taps = {True: ([[int(v) for v in row] for row in self.g], [int(v) for v in self.h]),
                     False: ([[int(v) for v in row] for row in self.g_stop],
                             [int(v) for v in self.h_stop])}
        self.starts = [[int(v) for v in row] for row in self.l]
        self.bases = [int(v) for v in self.z]
        return self

    def variant(self, running):
        """G_2 to G_4 and h_0 to h_6 of a running slot, or of a stopped one (k0 = 0)."""
        return self.taps[bool(running)]


def zero_sets():
    return [SlotSet3() for _ in range(SLOTS)]


def matrix_power_vector(k1, vector, power):
    """A_o^power times an integer vector, with k1 on 28 fraction bits.

    Each power adds 28 fraction bits to the result, so every entry is exact.
    """
    one = 1 << K1_FRAC
    o1, o2 = vector
    for _ in range(power):
        o1 = o1 * one - k1 * o2
        o2 = o2 * one + o1
    return [o1, o2]


def oscillator_rows(k0, k1, ic1, ic2):
    """Exact block of F (84 fraction bits) and rows 8 and 9 of G_t and L_j (56 fraction bits)."""
    columns = [matrix_power_vector(k1, unit, STEP) for unit in ((1, 0), (0, 1))]
    block = [[columns[j][i] for j in range(2)] for i in range(2)]
    g = {t: [rsh(k0 * v, K0_FRAC + K1_FRAC * t - OSC_FRAC)
             for v in matrix_power_vector(k1, (1, 1), t)] for t in G_TAPS}
    l = {j: [rsh(v, FRAC + K1_FRAC * j - OSC_FRAC)
             for v in matrix_power_vector(k1, (ic1, ic2), j)] for j in range(L_TAPS)}
    return block, g, l


@dataclass
class SharedRuns:
    """Runs of a bank that do not depend on the slot words."""
    states: dict
    stopped: tuple
    wide: bool
    steps: int


def engine_run(bank, start, k1_digits, steps):
    """States A^t v for t = 0 to steps and their outputs c' A^t v, and whether they fit 48 bits."""
    states = [list(start)]
    for _ in range(steps):
        states.append(osc._engine_step(states[-1], bank, k1_digits))
    outputs = [osc._engine_output(state, bank) for state in states]
    wide = all(fits(v, loop.WIDE_W) for state in states for v in state)
    return states, outputs, wide


def unit(l, value):
    state = [0] * STATES
    state[l] = value
    return state


def shared_runs(bank):
    zero_k1 = [0] * K1_DIGITS
    states = {}
    wide = True
    for l in range(2 * bank.resonators):
        run = engine_run(bank, unit(l, 1 << WIDE_FRAC), zero_k1, STATE_RUN)
        states[l] = run[:2]
        wide = wide and run[2]
    stopped = engine_run(bank, unit(0, rsh(1 << WIDE_FRAC, bank.sigma[0])), zero_k1, INPUT_RUN)
    return SharedRuns(states, stopped[:2], wide and stopped[2],
                      len(states) * STATE_RUN + INPUT_RUN)


def prepare_slot(bank, regs, shared):
    out = SlotSet3(mask=(1 << (2 * bank.resonators)) - 1)
    out.ic1 = signed(regs.ic1, IC_W)
    out.ic2 = signed(regs.ic2, IC_W)
    k0 = signed(regs.k0, K0_W)
    k1 = regs.k1 & ((1 << K1_W) - 1)
    k1_digits = radix4_digits(k1, 2 * K1_DIGITS, K1_DIGITS)
    wide = shared.wide
    narrow = [[], []]

    def keep(value, table):
        narrow[table].append(value)
        return value

    # State runs, with the two oscillator columns of this slot
    runs = dict(shared.states)
    for l in (O1, O2):
        states, outputs, ok = engine_run(bank, unit(l, 1 << WIDE_FRAC), k1_digits, STATE_RUN)
        runs[l] = (states, outputs)
        wide = wide and ok
    for l, (states, outputs) in runs.items():
        for i in range(O1):
            out.f[i][l] = keep(rsh(states[STEP][i], NARROW), 0)
        for row, d in enumerate(DISTANCES):
            out.r[row][l] = keep(rsh(outputs[d], NARROW), 0)

    # Decision input, running and stopped
    start = unit(0, rsh(1 << WIDE_FRAC, bank.sigma[0]))
    start[O1] = start[O2] = k0 << (WIDE_FRAC - K0_FRAC)
    states, outputs, ok = engine_run(bank, start, k1_digits, INPUT_RUN)
    wide = wide and ok
    for g, h, (states, outputs) in ((out.g, out.h, (states, outputs)),
                                    (out.g_stop, out.h_stop, shared.stopped)):
        for row, t in enumerate(G_TAPS):
            for i in range(O1):
                g[row][i] = keep(rsh(states[t][i], NARROW), 0)
        for t in range(H_TAPS):
            h[t] = keep(rsh(outputs[t], NARROW), 0)

    # Initial conditions
    start = [0] * STATES
    start[O1] = out.ic1 << (WIDE_FRAC - FRAC)
    start[O2] = out.ic2 << (WIDE_FRAC - FRAC)
    states, outputs, ok = engine_run(bank, start, k1_digits, IC_RUN)
    wide = wide and ok
    for j in range(1, L_TAPS):
        for i in range(O1):
            out.l[j][i] = keep(rsh(states[j][i], NARROW), 0)
    out.z[0] = out.ic2
    for j in range(1, Z_TAPS):
        out.z[j] = keep(rsh(outputs[j], NARROW), 0)

    # Oscillator rows, exact
    block, g_rows, l_rows = oscillator_rows(k0, k1, out.ic1, out.ic2)
    for i in range(2):
        out.f[O1 + i][O1:] = block[i]
        for row, t in enumerate(G_TAPS):
            out.g[row][O1 + i] = keep(g_rows[t][i], 1)
        for j in range(L_TAPS):
            out.l[j][O1 + i] = l_rows[j][i] if j == 0 else keep(l_rows[j][i], 1)
    in_range = (all(fits(v, K_W) for v in narrow[0]) and all(fits(v, OSC_W) for v in narrow[1])
                and all(fits(v, BLOCK_W) for row in block for v in row))

    # Threshold, with the oscillator columns counted as inputs
    loop_f = np.abs(out.f[:O1])
    osc_columns = loop_f[:, O1:].sum(axis=1)
    sf = int(loop_f[:, :O1].sum(axis=1).max())
    sg = max(int((np.abs(g[:, :O1]).sum(axis=0) + osc_columns).max())
             for g in (out.g, out.g_stop))
    sr = int(np.abs(out.r[:, :O1]).sum(axis=1).max())
    sh = max(int(np.abs(h).sum()) for h in (out.h, out.h_stop)) \
        + int(np.abs(out.r[:, O1:]).sum(axis=1).max())
    out.sums = {"SF": sf, "SG": sg, "SR": sr, "SH": sh}
    out.maxima = {"F": int(np.abs(out.f[:O1]).max()), "R": int(np.abs(out.r).max()),
                  "G": int(max(np.abs(g[:, :O1]).max() for g in (out.g, out.g_stop))),
                  "h": int(max(np.abs(h).max() for h in (out.h, out.h_stop))),
                  "L": int(np.abs(out.l[1:, :O1]).max()), "Z": int(np.abs(out.z[1:]).max()),
                  "block": max(abs(v) for row in block for v in row),
                  "G_osc": max(abs(v) for t in G_TAPS for v in g_rows[t]),
                  "L_osc": max(abs(v) for j in (1, 2) for v in l_rows[j]),
                  "bits": max(signed_width(v) for v in narrow[0])}
    out.wide = wide
    out.in_range = in_range
    out.exponent = loop._threshold_exponent(sf, sg, sr, sh)
    if out.exponent is not None:
        out.thr = 1 << (FRAC + out.exponent)
    out.cause = loop.prep_cause(wide, 0, in_range, out.exponent, sg)
    out.error = out.cause != 0
    return out.digits()


def signed_width(value):
    return (value if value >= 0 else -value - 1).bit_length() + 1


def prepare(image, words=None, resonators=loop.MAX_RES):
    """The three slot sets of a bank, with the bank's cause in every set.

    words overrides the slot words of the image. The cause is the bank's
    format condition, else the first run condition that holds in any set.
    """
    bank = loop.decode_bank(image, resonators)
    regs = slot_regs(image) if words is None else list(words)
    regs = [regs[s] if s < len(regs) and regs[s] is not None else SlotRegs()
            for s in range(SLOTS)]
    shared = shared_runs(bank)
    sets = [prepare_slot(bank, r, shared) for r in regs]
    causes = [cset.cause for cset in sets if cset.cause]
    cause = loop.format_cause(bank) or min(causes, default=0)
    for cset in sets:
        cset.steps = shared.steps + 2 * STATE_RUN + INPUT_RUN + IC_RUN
        if cause:
            cset.error = True
            cset.cause = cause
    return sets


# Slot loop

@dataclass
class Restart:
    cset: SlotSet3
    running: bool
    early: bool


@dataclass
class Resolved:
    state: list
    shifted: np.ndarray
    terms: list


def resolved(state):
    terms = [[rsh(state[j], BLOCK_FRAC - 2 * d) for d in range(BLOCK_DIGITS)] for j in (O1, O2)]
    return Resolved(state, shifted(state), terms)


@dataclass
class SampleView:
    t: int = 0
    slot: int = 0
    round: int = 0
    phase: int = 0
    base: int = 0
    candidates: tuple = None
    dither: int = 0
    state: list = None
    partial_state: list = None
    partial_base: int = None
    state_flag: bool = False
    base_flag: bool = False
    flag_sample: int = None
    restart: bool = False
    valid: bool = True


def check(value, width, what):
    if not fits(value, width):
        raise OverflowError(f"{what} = {value} wraps its {width}-bit word")


class SlotLoop:
    """Rounds, decisions, resolved states and restarts of one slot."""

    def __init__(self):
        self.y = {}
        self.states = {}
        self.restarts = {}
        self.rounds = []

    def restart(self, r, cset, running, early):
        if r not in self.restarts:
            bisect.insort(self.rounds, r)
        self.restarts[r] = Restart(cset, running, early)

    def latest(self, r):
        i = bisect.bisect_right(self.rounds, r)
        if i == 0:
            return None, None
        rho = self.rounds[i - 1]
        return rho, self.restarts[rho]

    def first_cycle(self, r):
        """The restart that the first tree cycle of round r applies.

        An overload restart found only at round r itself comes too late for
        its partial words, so they are formed under the restart before it.
        """
        rho, rec = self.latest(r)
        if rho == r and not rec.early:
            return self.latest(r - 1)
        return rho, rec

    # Words of a round

    def state_partial(self, target, rho, rec):
        """State products and the decision terms of rounds target - 5 and target - 4."""
        cs = rec.cset
        gain, _ = cs.variant(rec.running)
        source = target - STEP
        part = [0] * STATES
        if source >= rho:
            w = self.states[source]
            part[:O1] = [int(v) for v in np.einsum("ild,ld->i", cs.fd, w.shifted)]
            if rec.running:
                for i in range(2):
                    part[O1 + i] = sum(c * term for j in range(2)
                                       for c, term in zip(cs.bd[i][j], w.terms[j]))
        for row, back in ((2, 5), (1, 4)):
            if target - back >= rho:
                y = self.y[target - back]
                part = [p - gain[row][i] * y for i, p in enumerate(part)]
        if not rec.running:
            part[O1] = part[O2] = 0
        return part

    def state_point(self, target):
        rho, rec = self.latest(target)
        state = self.state_partial(target, rho, rec)
        partial = state
        early_rho, early_rec = self.first_cycle(target)
        if early_rho != rho and early_rec is not None:
            partial = self.state_partial(target, early_rho, early_rec)
        gain, _ = rec.cset.variant(rec.running)
        if target - STEP >= rho:
            y = self.y[target - STEP]
            state = [v - gain[0][i] * y for i, v in enumerate(state)]
        if target - STEP < rho:
            start = rec.cset.starts[target - rho]
            state = [v + rec.running * start[i] for i, v in enumerate(state)]
        if not rec.running:
            state[O1] = state[O2] = 0
        return state, partial, rec.cset

    def base_partial(self, r, m, rho, rec):
        """State products and the decision terms of rounds m - 2 to r - 4."""
        cs = rec.cset
        _, h = cs.variant(rec.running)
        total = 0
        if m >= rho:
            total += int((cs.rd[r - m - STEP] * self.states[m].shifted).sum())
        for source in range(max(m - 2, rho), r - 3):
            total -= h[r - 1 - source] * self.y[source]
        return total

    def base(self, r, dither):
        rho, rec = self.latest(r)
        m = r - STEP - (r - STEP) % STEP
        total = self.base_partial(r, m, rho, rec)
        partial = total
        early_rho, early_rec = self.first_cycle(r)
        if early_rho != rho and early_rec is not None:
            partial = self.base_partial(r, m, early_rho, early_rec)
        _, h = rec.cset.variant(rec.running)
        for source in (r - 3, r - 2):
            if source >= rho:
                total -= h[r - 1 - source] * self.y[source]
        total += dither
        if m < rho:
            total += rec.running * rec.cset.bases[r - rho]
        h0 = h[0] if r - 1 >= rho else 0
        return total, partial, h0, rec

    def trim(self, r):
        keep = r - 8
        for table in (self.y, self.states):
            for old in [k for k in table if k < keep]:
                del table[old]
        while len(self.rounds) > 1 and self.rounds[1] < keep:
            del self.restarts[self.rounds.pop(0)]


class OscModel3:
    """The OSC1 loop from reset, one output sample per step.

    The interface is that of osc.OscModel. Events of a sample go to step():
    a bank swap, an oscillator start or stop (start, slot) and a dither
    command (enable, level). write_slots() and load() model an accepted
    OSC_SLOTS write and an armed sync load, and the caller makes the
    write-time checks.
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
        self.maxima = dict.fromkeys(MAXIMA, 0)
        self._start(0)

    def _start(self, v):
        self.t = v
        self.t_sync = v
        self.dither_source = loop.DitherSource(self.seed, v + DITHER_DELAY)
        self.requests = []
        self._clear_slots(v)
        self._request(v + START_DELAY, overload=False)
        self.last = SampleView()

    def _clear_slots(self, t):
        self.loops = [SlotLoop() for _ in range(SLOTS)]
        self.served = [t - 1] * SLOTS

    def _request(self, rho, overload):
        bisect.insort(self.requests, (rho, overload))

    def load(self, v):
        """Sync load at V, after the last sample of the old timebase has been stepped.

        Flags raised in the three cycles before the load cycle test samples
        beyond the last one stepped, so the model never raises them.
        """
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

    def distance(self, t):
        return (t - self.t_sync) % (1 << 64)

    def slot_of(self, t):
        return self.distance(t) % self.slots

    def round_of(self, t):
        return self.distance(t) // self.slots

    # One sample

    def step(self, swap=False, osc=None, dither=None):
        t = self.t
        view = SampleView(t=t)

        if self.slot_changes and self.slot_changes[0][0] == t:
            self.slots = self.slot_changes.pop(0)[1]
            self._clear_slots(t)
            self._request(t, overload=False)

        s = self.slot_of(t)
        r = self.round_of(t)
        view.slot, view.round, view.phase = s, r, r % STEP
        slot_loop = self.loops[s]

        # Restarts that reach this slot here
        if swap:
            self.active = 1 - self.active
            self._request(t, overload=False)
        found = [(rho, overload) for rho, overload in self.requests if self.served[s] < rho <= t]
        restart = bool(found)
        early = any(not overload or rho < t for rho, overload in found)
        if osc is not None:
            start, target = osc
            if target != s:
                raise ValueError(f"oscillator command for slot {target} at {t} is on slot {s}")
            self.running[s] = bool(start)
            restart = early = True
        if restart:
            slot_loop.restart(r, self.sets[self.active][s], self.running[s], early)
        view.restart = restart
        self.served[s] = t
        oldest = min(self.served[:self.slots])
        self.requests = [entry for entry in self.requests if entry[0] > oldest]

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

        if r % STEP == 0:
            self._state_point(slot_loop, s, r, view)
        self._base(slot_loop, s, r, d, view)

        if view.state_flag or view.base_flag:
            self.overload_count += 1
            view.flag_sample = t - 1
            self._request(t + RESTART_AFTER, overload=True)

        slot_loop.trim(r)
        self.last = view
        self.t += 1
        return slot_loop.y[r]

    def _state_point(self, slot_loop, s, r, view):
        state, partial, cs = slot_loop.state_point(r)
        where = f"slot {s} round {r}"
        for l in range(STATES):
            osc_entry = l >= O1
            check(partial[l], OSC_PARTIAL_W if osc_entry else PARTIAL_W,
                  f"{where} partial state {l}")
            check(state[l], OSC_W if osc_entry else S_W, f"{where} state {l}")
        self._note("partial", max(abs(v) for v in partial[:O1]))
        self._note("osc_partial", max(abs(v) for v in partial[O1:]))
        self._note("state", max(abs(v) for v in state[:O1]))
        self._note("osc", max(abs(v) for v in state[O1:]))
        slot_loop.states[r] = resolved(state)
        view.state, view.partial_state = state, partial
        view.state_flag = any(cs.mask >> l & 1 and (state[l] > cs.thr or state[l] < -cs.thr)
                              for l in range(LOOP_STATES)) \
            or any(state[l] > OSC_LIMIT or state[l] < -OSC_LIMIT for l in (O1, O2))

    def _base(self, slot_loop, s, r, d, view):
        base, partial, h0, rec = slot_loop.base(r, d)
        where = f"slot {s} round {r}"
        check(partial, PARTIAL_W, f"{where} partial base")
        check(base, B_W, f"{where} base")
        candidates = (base - h0, base + h0)
        for value in candidates:
            check(value, B_W, f"{where} quantizer sum")
        self._note("base_partial", abs(partial))
        self._note("base", abs(base))
        self._note("sum", max(abs(v) for v in candidates))
        view.base, view.partial_base, view.candidates = base, partial, candidates
        view.base_flag = base >= BASE_LIMIT or base < -BASE_LIMIT
        v = base if h0 == 0 else candidates[0] if slot_loop.y[r - 1] > 0 else candidates[1]
        slot_loop.y[r] = 1 if v >= 0 else -1

    def _note(self, key, value):
        if value > self.maxima[key]:
            self.maxima[key] = value


OscModel = OscModel3


# Convenience runs

def run(image, words, slots, count, **events):
    """Decisions of samples 0 to count-1 after reset, as osc.run, on this machine."""
    return osc.run(image, words, slots, count, model_class=OscModel3, **events)
