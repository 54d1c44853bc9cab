import math
import pathlib
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import coef, loop, osc, osc3  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
ONE = 1 << loop.FRAC
SWAP = 20
WORDS = [of.program_tone(0.3, 0.25), of.program_tone(0.3004, 0.2, 0.4, k0=-5e-5),
         of.program_tone(0.2996, 0.15, -2.0, k0=1e-5)]

# The exact loop is driven with the model's own decisions, so the two quantizer
# inputs differ only by the roundings of the constants and products. Over the
# first 40 rounds after a restart they stay below 1.1e-4 in these runs, and a
# term that a restart keeps or drops wrongly moves v by 0.01 or more.
EXACT_ROUNDS = 40
EXACT_TOLERANCE = 2.0 ** -10


@pytest.fixture(scope="module")
def order6():
    return coef.read_image(CASES / "osc1_bank_o6_c30.txt")


def ic2_of(regs):
    return loop.signed(regs.ic2, osc3.IC_W)


def slot_time(slots, slot, phase, after, t_sync=0):
    """First sample at or after after that is on slot and in a round of phase."""
    t = after
    while ((t - t_sync) % slots != slot or ((t - t_sync) // slots) % 3 != phase):
        t += 1
    return t


def new_model(image, slots, words=WORDS, seed=1):
    model = osc3.OscModel3(seed=seed)
    assert not model.prepare(osc.with_slot_words(image, words))[0].error
    if slots != 1:
        model.write_slots(slots)
    return model


def step_to(model, end, events, record):
    """Steps up to sample end - 1, recording (view, y) by sample."""
    while model.t < end:
        y = model.step(**events.get(model.t, {}))
        record[model.last.t] = (model.last, y)
    return record


def starts_of(slots, running=None):
    running = range(slots) if running is None else running
    return {48 + 64 * s + (s - (48 + 64 * s)) % slots: {"osc": (1, s)} for s in running}


def tone_events(slots, running=None):
    events = {SWAP: {"swap": True}}
    events.update(starts_of(slots, running))
    return events


# Exact single-path loop with the oscillator

class ExactSlot:
    """One slot of the single-path loop in exact arithmetic, from a restart."""

    def __init__(self, image, regs, running):
        k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
        self.k = [Fraction(v) for v in k]
        self.a = [Fraction(v) for v in a]
        self.b = [Fraction(v) for v in b]
        self.gain = [Fraction(1, 1 << sigma[0])] + [Fraction(2) ** (sigma[i - 1] - sigma[i])
                                                    for i in range(1, len(k))]
        self.k0 = Fraction(loop.signed(regs.k0, osc3.K0_W), 1 << osc3.K0_FRAC) * running
        self.k1 = Fraction(regs.k1, 1 << osc3.K1_FRAC)
        self.p = [Fraction(0)] * len(k)
        self.q = [Fraction(0)] * len(k)
        self.o1, self.o2 = (Fraction(loop.signed(v, osc3.IC_W), ONE) * running
                            for v in (regs.ic1, regs.ic2))

    def v(self, dither):
        return self.o2 + dither + sum(a * p + b * q for a, b, p, q in zip(self.a, self.b, self.p, self.q))

    def step(self, y):
        feed = [self.gain[0] * (self.o2 - y)] + [self.gain[i] * self.p[i - 1]
                                                 for i in range(1, len(self.k))]
        self.p, self.q = [-k * p - q + f for k, p, q, f in zip(self.k, self.p, self.q, feed)], self.p
        self.o1 = self.o1 - self.k1 * self.o2 - self.k0 * y
        self.o2 = self.o2 + self.o1


def quantizer_input(view, previous):
    low, high = view.candidates
    return low if previous is None or previous > 0 else high


def assert_exact(record, image, regs, running, first, slots):
    """From the slot's restart at first, the quantizer inputs follow the exact loop."""
    exact = ExactSlot(image, regs, running)
    previous = None
    for n in range(EXACT_ROUNDS):
        view, y = record[first + n * slots]
        if n:
            assert not view.restart, (first, n)
        v = quantizer_input(view, previous)
        assert abs(v / ONE - exact.v(Fraction(view.dither, ONE))) < EXACT_TOLERANCE, (first, n)
        assert y == (1 if v >= 0 else -1)
        exact.step(y)
        previous = y


# Constant sets

@pytest.mark.parametrize("k1", [0, 1, 102533220, 0x0C000000, 0x2FFFFFFF, 0x3FFFFFFF, 0x3E8F5C28])
def test_oscillator_cube_is_exact(k1):
    k0 = loop.signed(0xFFFFF2A6, 32)
    ic1, ic2 = loop.signed(0x80000, 20), 0x7FFFF
    block, g_rows, l_rows = osc3.oscillator_rows(k0, k1, ic1, ic2)
    k = Fraction(k1, 1 << 28)
    a_o = [[Fraction(1), -k], [Fraction(1), 1 - k]]

    def times(m, n):
        return [[sum(m[i][x] * n[x][j] for x in range(2)) for j in range(2)] for i in range(2)]
    powers = {1: a_o}
    for t in range(2, 5):
        powers[t] = times(powers[t - 1], a_o)
    assert [[Fraction(v, 1 << osc3.BLOCK_FRAC) for v in row] for row in block] == powers[3]
    assert block[0][0] * block[1][1] - block[0][1] * block[1][0] == 1 << (2 * osc3.BLOCK_FRAC)
    assert all(osc3.fits(v, osc3.BLOCK_W) for row in block for v in row)

    half = Fraction(1, 1 << (osc3.OSC_FRAC + 1))
    k0_real = Fraction(k0, 1 << 28)
    for t in osc3.G_TAPS:
        exact = [k0_real * (powers[t][i][0] + powers[t][i][1]) for i in range(2)]
        assert all(abs(Fraction(g, 1 << osc3.OSC_FRAC) - e) <= half for g, e in zip(g_rows[t], exact))
    ic = [Fraction(ic1, ONE), Fraction(ic2, ONE)]
    for j in (1, 2):
        exact = [powers[j][i][0] * ic[0] + powers[j][i][1] * ic[1] for i in range(2)]
        assert all(abs(Fraction(v, 1 << osc3.OSC_FRAC) - e) <= half for v, e in zip(l_rows[j], exact))
    assert l_rows[0] == [ic1 << 38, ic2 << 38]


def test_slot_sets_match_matrix_powers(order6):
    sets = osc3.prepare(osc.with_slot_words(order6, WORDS))
    power = np.linalg.matrix_power
    tolerance = 1.0 / ONE
    scale = np.array([ONE] * 8 + [2.0 ** osc3.OSC_FRAC] * 2)
    for regs, cset in zip(WORDS, sets):
        assert cset.cause == 0 and cset.mask == 0x3F
        a_mat, b_vec, c_vec, initial = of.slot_matrices(order6, regs)
        assert np.allclose(cset.f[:8].astype(float) / ONE, power(a_mat, 3)[:8], rtol=0, atol=tolerance)
        assert not cset.f[8:, :8].any()
        for row, d in enumerate(osc3.DISTANCES):
            assert np.allclose(cset.r[row].astype(float) / ONE, c_vec @ power(a_mat, d), atol=tolerance)
        for running, g, h in ((True, cset.g, cset.h), (False, cset.g_stop, cset.h_stop)):
            b_run = of.slot_matrices(order6, regs, running)[1]
            for row, t in enumerate(osc3.G_TAPS):
                assert np.allclose(g[row].astype(float) / scale, power(a_mat, t) @ b_run,
                                   rtol=0, atol=tolerance)
            for t in range(osc3.H_TAPS):
                assert float(h[t]) / ONE == pytest.approx(c_vec @ power(a_mat, t) @ b_run, abs=tolerance)
        assert not cset.g_stop[:, 8:].any()
        for j in range(osc3.L_TAPS):
            assert np.allclose(cset.l[j].astype(float) / scale, power(a_mat, j) @ initial,
                               rtol=0, atol=tolerance)
        for j in range(osc3.Z_TAPS):
            assert float(cset.z[j]) / ONE == pytest.approx(c_vec @ power(a_mat, j) @ initial,
                                                          abs=tolerance)

    # The runs of the loop-filter states and the stopped run are shared
    for cset in sets[1:]:
        assert np.array_equal(cset.f[:8, :8], sets[0].f[:8, :8])
        assert np.array_equal(cset.h_stop, sets[0].h_stop)


def test_slot_threshold_rule(order6):
    for cset in osc3.prepare(osc.with_slot_words(order6, WORDS)):
        f = np.abs(cset.f[:8]).astype(float)
        sf = f[:, :8].sum(axis=1).max()
        sg = max((np.abs(g[:, :8]).astype(float).sum(axis=0) + f[:, 8:].sum(axis=1)).max()
                 for g in (cset.g, cset.g_stop))
        sr = np.abs(cset.r[:, :8]).astype(float).sum(axis=1).max()
        sh = max(np.abs(h).sum() for h in (cset.h, cset.h_stop)) \
            + np.abs(cset.r[:, 8:]).astype(float).sum(axis=1).max()

        def ok(e):
            return (sf * 2.0 ** e + 3 * sg + 2 ** 7 <= 2 ** 25
                    and sr * 2.0 ** e + 3 * sh + 2 ** 20 + 2 ** 7 <= 2 ** 28)
        e = cset.exponent
        assert ok(e) and (e == 5 or not ok(e + 1))
        assert cset.thr == 1 << (18 + e) and sg <= cset.thr


# Stopped slots

@pytest.mark.parametrize("slots", [1, 2, 3])
def test_stopped_slot_is_the_loop_with_x_zero(order6, slots):
    count = 1200
    stopped, _ = osc3.run(osc.with_slot_words(order6, WORDS), [], slots, count, swap_at=SWAP)
    firsts = [min(t for t in range(SWAP, SWAP + slots) if t % slots == s) for s in range(slots)]
    zero = [osc3.SlotRegs()] * 3
    idle, _ = osc3.run(osc.with_slot_words(order6, zero), zero, slots, count,
                       starts=list(enumerate(firsts)), swap_at=SWAP)
    assert np.array_equal(stopped, idle)

    record = step_to(new_model(order6, slots), 400, {SWAP: {"swap": True}}, {})
    for s, first in enumerate(firsts):
        assert all(view.state[8:] == [0, 0] for view, _ in record.values()
                   if view.slot == s and view.state is not None and view.t >= first)
        assert_exact(record, order6, WORDS[s], 0, first, slots)


# Restarts at each phase

@pytest.mark.parametrize("slots", [1, 2, 3])
def test_start_on_each_slot_at_each_phase(order6, slots):
    others = tone_events(slots)
    plain = step_to(new_model(order6, slots), 900, others, {})
    for s in range(slots):
        for phase in range(3):
            start = slot_time(slots, s, phase, 400)
            events = tone_events(slots, [x for x in range(slots) if x != s])
            events[start] = {"osc": (1, s)}
            record = step_to(new_model(order6, slots), 900, events, {})
            view = record[start][0]
            assert view.restart and view.phase == phase
            assert view.base == ic2_of(WORDS[s]) + view.dither
            assert_exact(record, order6, WORDS[s], 1, start, slots)
            for t in range(SWAP, 900):
                if record[t][0].slot != s:
                    assert record[t][1] == plain[t][1], (s, phase, t)


def upset(model, slot, target, kind):
    """Force a flag on one word of the slot, beyond its limit but inside its word."""
    slot_loop = model.loops[slot]
    if kind == "base":
        normal = slot_loop.base

        def base(r, dither):
            total, partial, h0, rec = normal(r, dither)
            if r == target:
                total = osc3.BASE_LIMIT + abs(total)
            return total, partial, h0, rec
        slot_loop.base = base
    else:
        normal = slot_loop.state_point
        entry = 0 if kind == "state" else osc3.O2

        def state_point(r):
            state, partial, cset = normal(r)
            if r == target:
                state = list(state)
                state[entry] = (osc3.OSC_LIMIT if entry >= osc3.O1 else cset.thr) + 1
            return state, partial, cset
        slot_loop.state_point = state_point


OVERLOADS = [("base", 0), ("base", 1), ("base", 2), ("state", 0), ("osc", 0)]


@pytest.mark.parametrize("slots", [1, 2, 3])
def test_overload_restart_at_each_phase(order6, slots):
    running = [s for s in range(slots) if s != 2]
    phases = set()
    for kind, phase in OVERLOADS:
        events = tone_events(slots, running)
        model = new_model(order6, slots)
        record = step_to(model, 400, events, {})
        flagged = slot_time(slots, 0, phase, 400)
        upset(model, 0, (flagged // slots), kind)
        step_to(model, 1000, events, record)

        flags = [view.t for view, _ in record.values() if view.state_flag or view.base_flag]
        assert flags == [flagged] and model.overload_count == 1
        assert record[flagged][0].flag_sample == flagged - 1
        restarts = {}
        for s in range(slots):
            rho = min(t for t in range(flagged + 4 - 1, flagged + 3 + slots) if t % slots == s)
            view = record[rho][0]
            assert view.restart and view.slot == s
            assert view.base == (s in running) * ic2_of(WORDS[s]) + view.dither
            if view.state is not None:
                assert view.state[:8] == [0] * 8
            restarts[s] = rho
            phases.add((s, view.phase))

        # The overload restart of sample c + 4 reaches only its second tree cycle
        late = record[flagged + 3][0]
        assert late.partial_base != 0
        if late.state is not None:
            regs = WORDS[late.slot]
            assert any(late.partial_state) and late.state[8:] == \
                [v << 38 for v in (loop.signed(regs.ic1, 20), ic2_of(regs))]

        # A run with timed restarts there continues bit for bit
        fresh_events = tone_events(slots, running)
        for s, rho in restarts.items():
            fresh_events[rho] = {"osc": (int(s in running), s)}
        fresh = step_to(new_model(order6, slots), 1000, fresh_events, {})
        for s, rho in restarts.items():
            assert all(record[t][1] == fresh[t][1] for t in range(rho, 1000, slots)), (kind, s)
            assert_exact(record, order6, WORDS[s], int(s in running), rho, slots)
    assert phases == {(s, p) for s in range(slots) for p in range(3)}


@pytest.mark.parametrize("slots", [1, 2, 3])
def test_sync_load_at_each_phase(order6, slots):
    v = 1 << 36
    for phase in range(3):
        runs = []
        for history in (0, 1):
            events = tone_events(slots)
            if history:
                events = {SWAP: {"swap": True}, 700: {"dither": (1, 4)}, 750: {"dither": (0, 0)}}
                for s in range(slots):
                    start = slot_time(slots, s, (s + 1) % 3, 300 + 100 * (slots - s))
                    events[start] = {"osc": (1, s)}
            last = slot_time(slots, 0, phase, 800 + 40 * history)
            model = new_model(order6, slots)
            step_to(model, last + 1, events, {})
            assert model.last.phase == phase
            model.load(v)
            record = step_to(model, v + 300, {}, {})
            restarted = {view.slot: (view.t - v, view.round) for view, _ in record.values()
                         if view.restart}
            assert restarted == {s: (3 + (s - 3) % slots, (3 + (s - 3) % slots) // slots)
                                 for s in range(slots)}
            for s, (offset, _) in restarted.items():
                assert record[v + offset][0].base == ic2_of(WORDS[s])
                assert_exact(record, order6, WORDS[s], 1, v + offset, slots)
            runs.append([record[t][1] for t in range(v + 3, v + 300)])
        assert runs[0] == runs[1]


# Rounds, ranges and slot counts

def test_round_renumbers_at_a_slot_count_change():
    model = osc3.OscModel3()
    for _ in range(1000 - osc3.SLOT_DELAY):
        model.step()
    model.write_slots(2)
    record = step_to(model, 1100, {}, {})
    assert record[1000][0].round == 500 and record[1000][0].phase == 2
    assert record[999][0].round == 999 and record[999][0].phase == 0
    for t in range(1000, 1100):
        view = record[t][0]
        assert (view.slot, view.round) == (t % 2, t // 2)
        assert view.restart == (t < 1002)


def test_a_wrapping_state_raises(order6):
    model = new_model(order6, 1)
    step_to(model, 200, tone_events(1), {})
    slot_loop = model.loops[0]
    normal = slot_loop.state_point

    def state_point(r):
        state, partial, cset = normal(r)
        return [1 << 25] + state[1:], partial, cset
    slot_loop.state_point = state_point
    with pytest.raises(OverflowError):
        step_to(model, 210, {}, {})


def test_tone_of_one_slot(order6):
    count = 1 << 13
    regs = WORDS[0]
    y, model = osc3.run(osc.with_slot_words(order6, [regs]), [regs], 1, 48 + 256 + count,
                        starts=[(0, 48)], swap_at=SWAP)
    assert model.overload_count == 0
    measured = of.measure_tone(y[48 + 256:].astype(float), of.slot_tone(regs).freq)
    assert abs(20 * math.log10(measured.amplitude / of.slot_tone(regs).amplitude)) < 0.1
    assert abs(measured.freq - of.slot_tone(regs).freq) * count < 0.01
