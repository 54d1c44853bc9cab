"""Checks of the three-block machine model."""

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import loop, loop3  # noqa: E402

ONE = 1 << loop.FRAC
CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
FIRST = "ellip_0.1_0.01_4"
SECOND = "ellip_0.1_0.01_6"


def read_banks(name):
    return loop.read_bank_records(CASES / name)


@pytest.fixture(scope="module")
def points():
    return read_banks("loop_banks_points.txt")


def tone(amplitude, freq, count, phase=0.3):
    x = amplitude * np.cos(2 * np.pi * freq * np.arange(count) + phase)
    return np.clip(np.round(x * ONE), -(1 << 19), (1 << 19) - 1).astype(int)


def new_model(first, second=None):
    model = loop3.Loop3Model(seed=1)
    model.prepare(first, set_index=0)
    model.prepare(first if second is None else second, set_index=1)
    return model


def run(model, x, swaps=(), stop=None, dither=None):
    """Run blocks of x from the model's next block. swaps holds (block, lane) pairs."""
    swaps = dict(swaps)
    first = model.block
    y, v, views = [], [], []
    count = len(x) // 4 if stop is None else stop
    for index in range(count):
        n = first + index
        command = dither if index == 0 else None
        y += model.run_block(x[4 * index:4 * index + 4], swap_lane=swaps.get(n),
                             dither=command)
        v += model.last.v if model.last.valid else [None] * 4
        views.append(model.last)
    return np.array(y), v, views


def matrices(image):
    """A, b, c of the scaled single-path loop in floating point."""
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    m = len(k)
    big = np.zeros((8, 8))
    for i in range(m):
        big[2 * i, 2 * i] = -k[i]
        big[2 * i, 2 * i + 1] = -1.0
        big[2 * i + 1, 2 * i] = 1.0
        if i:
            big[2 * i, 2 * i - 2] = 2.0 ** (sigma[i - 1] - sigma[i])
    bvec = np.zeros(8)
    bvec[0] = 2.0 ** -sigma[0]
    cvec = np.zeros(8)
    for i in range(m):
        cvec[2 * i], cvec[2 * i + 1] = a[i], b[i]
    return big, bvec, cvec


def single_path(image, x, y, start):
    """Float single-path quantizer inputs from zero state at sample start, with given decisions."""
    big, bvec, cvec = matrices(image)
    state = np.zeros(8)
    v = np.full(len(x), np.nan)
    for t in range(start, len(x)):
        v[t] = x[t] / ONE + cvec @ state
        state = big @ state + bvec * (x[t] / ONE - y[t])
    return v


# Preparation

def test_constants_match_release_engine(points):
    image = points["ellip_0.1_0.01_6"]
    old, new = loop.prepare(image), loop3.prepare3(image)
    assert list(new.h[:15]) == list(old.h)
    for t in range(8):
        assert list(new.g[t]) == list(old.g[7 - t])
    for t in range(12, 16):
        assert list(new.r[t - 12]) == list(old.r[t - 8])
    assert new.steps == 6 * 24 + 31 and new.cause == 0


def test_threshold_example_of_the_specification(points):
    cset = loop3.prepare3(points["cheby2_0.4_0.01_4"])
    assert cset.sums == {"SF": 1205522, "SG": 6569192, "SR": 13236544, "SH": 93768741}
    assert cset.exponent == 5 and cset.thr == 1 << 23 and cset.cause == 0


def test_products_use_thirteen_digits():
    rng = np.random.default_rng(3)
    for _ in range(200):
        c = int(rng.integers(-(1 << 24), 1 << 24))
        s = int(rng.integers(-(1 << 27), 1 << 27))
        assert abs(loop3.prod(c, s) - c * s / ONE) <= 10
    assert loop3.radix4_digits(-(1 << 24))[-1] == -1


# Ordinary operation

@pytest.mark.parametrize("name", ["ellip_0.1_0.01_6", "cheby2_0.4_0.01_8"])
def test_exact_arithmetic_per_step(points, name):
    """Every W(M+3) and v_k(n) is its exact value from the model's W(m), within the
    rounding of the products, the xsums and the constants."""
    image = points[name]
    big, bvec, cvec = matrices(image)
    power = [np.linalg.matrix_power(big, t) for t in range(32)]
    x = tone(0.3, 0.1003, 1800)
    model = loop3.Loop3Model(seed=1)
    model.prepare(image, set_index=model.active)
    states, y, v, dither = {}, [], {}, []
    for n in range(len(x) // 4):
        y += model.run_block(x[4 * n:4 * n + 4], dither=(0, 1, 6) if n == 0 else None)
        dither += model.last.dither
        if model.last.valid:
            v.update({4 * n + k: model.last.v[k] for k in range(4)})
        if model.last.state is not None:
            states[n] = np.array(model.last.state) / ONE
    xs, ys, ds = x / ONE, np.array(y, dtype=float), np.array(dither) / ONE
    assert np.count_nonzero(ds) > 1000
    checked = 0
    for m, w in states.items():
        if m - 3 not in states or m < 9:
            continue
        w0 = states[m - 3]
        pred = power[12] @ w0
        pred += sum(power[4 * m - 1 - s] @ bvec * xs[s] for s in range(4 * m - 12, 4 * m))
        pred -= sum(power[4 * m - 1 - s] @ bvec * ys[s] for s in range(4 * m - 20, 4 * m - 8))
        bound = (110 + 0.5 * np.abs(w0).sum()) / ONE
        assert np.abs(pred - w).max() <= bound, (m, np.abs(pred - w).max())
        for d in range(3, 6):
            n = m - 3 + d
            for k in range(4):
                t = 4 * n + k
                if t not in v:
                    continue
                exact = cvec @ power[4 * d + k] @ w0 + xs[t] + ds[t]
                exact += sum(cvec @ power[t - 1 - s] @ bvec * xs[s]
                             for s in range(4 * (m - 3), t))
                exact -= sum(cvec @ power[t - 1 - s] @ bvec * ys[s]
                             for s in range(4 * (m - 3) - 8, t))
                bound = (150 + 0.5 * np.abs(w0).sum()) / ONE
                assert abs(v[t] / ONE - exact) <= bound, (t, v[t] / ONE - exact)
                checked += 1
    assert checked > 1200 and model.overload_count == 0


def test_single_path_drift(points):
    image = points[FIRST]
    x = tone(0.3, 0.1003, 600)
    y, v, _ = run(new_model(image), x)
    ref = single_path(image, x, y, 12)
    got = np.array([np.nan if value is None else value / ONE for value in v])
    # rounded constants change the recursion slightly, so the distance grows with time
    assert np.abs(got[12:] - ref[12:]).max() < 1e-2


def test_rotation_and_words_across_blocks(points):
    model = new_model(points[FIRST])
    _, _, views = run(model, tone(0.5, 0.1, 120))
    assert [view.block for view in views if view.state is not None][:4] == [3, 6, 9, 12]
    assert [view.phase for view in views[3:9]] == [0, 1, 2, 0, 1, 2]
    assert not any(view.valid for view in views[:3])
    assert set(model.stats) == set(loop3.STAT_KEYS)
    assert model.stats["partial_B"] > 0 and model.stats["quantizer"] >= model.stats["B"]


# Swaps

def swap_case(points, target, block, lane):
    """Model with FIRST in set 0 and SECOND in set 1, swapping into target at (block, lane).
    For target set 0 an earlier swap at block 9 makes set 1 active first."""
    swaps = {(9, 0)} if target == 0 else set()
    return new_model(points[FIRST], points[SECOND]), swaps | {(block, lane)}


@pytest.mark.parametrize("target", [1, 0])
@pytest.mark.parametrize("phase", [0, 1, 2])
@pytest.mark.parametrize("lane", [0, 1, 2, 3])
def test_swap_every_lane_of_a_step(points, target, phase, lane):
    block = 3 + 3 * 10 + phase
    t_swap = 4 * block + lane
    new_image = points[FIRST] if target == 0 else points[SECOND]
    x = tone(0.4, 0.1, 4 * block + 160)
    other = x.copy()
    other[:t_swap] = tone(0.7, 0.23, t_swap, phase=1.1)

    model, swaps = swap_case(points, target, block, lane)
    y_a, v_a, views = run(model, x, swaps)
    model, _ = swap_case(points, target, block, lane)
    _, v_b, _ = run(model, other, swaps)
    model, _ = swap_case(points, target, block, lane)
    _, v_c, _ = run(model, x, swaps - {(block, lane)})
    assert views[block].restarts == [(lane, "swap")]
    assert views[block].bank == target

    # before the swap nothing changes, after it nothing of the past leaks in
    assert v_a[:t_swap] == v_c[:t_swap]
    assert v_a[t_swap:] == v_b[t_swap:]
    assert v_a[t_swap] == x[t_swap]

    # the first words after the swap are the new bank's loop from zero
    ref = single_path(new_image, x, y_a, t_swap)
    got = np.array([value / ONE for value in v_a[t_swap:]])
    assert np.abs(got[:24] - ref[t_swap:t_swap + 24]).max() * ONE < 40
    assert np.abs(got - ref[t_swap:]).max() < 2e-3
    assert model.overload_count == 0


def first_state_flag(image, thr, x):
    model = new_model(image)
    model.sets[0].thr = thr
    for n in range(len(x) // 4):
        model.run_block(x[4 * n:4 * n + 4])
        if model.last.state_flag:
            return n
    return None


@pytest.mark.parametrize("lane", [1, 2, 3])
def test_swap_in_the_block_of_an_overload_restart(points, lane):
    first, second = points[FIRST], points[SECOND]
    x = tone(0.5, 0.1, 400)
    flagged = first_state_flag(first, 1 << 16, x)
    restart = flagged + 3
    t0 = 4 * restart

    def forced(xin, swap):
        model = new_model(first, second)
        model.sets[0].thr = 1 << 16
        return model, run(model, xin, {(restart, lane)} if swap else set())

    _, (_, v_plain, views_plain) = forced(x, False)
    model, (y, v, views) = forced(x, True)
    view = views[restart]
    assert view.restarts == [(0, "overload"), (lane, "swap")]
    assert view.state == [0] * 8

    # lanes below the swap run from zero with the old bank, the others with the new one
    for k in range(4):
        start = 0 if k < lane else lane
        h = model.sets[0 if k < lane else 1].h
        expect = x[t0 + k] + loop.rsh(sum(h[k - 1 - i] * x[t0 + i] for i in range(start, k)),
                                      loop.FRAC)
        expect -= sum(h[k - 1 - i] * y[t0 + i] for i in range(start, k))
        assert v[t0 + k] == expect

    # the first tree cycle does not see the overload restart yet, but it sees the swap
    assert view.partial_base[:lane] == views_plain[restart].partial_base[:lane]
    assert all(value != 0 for value in view.partial_base[:lane])
    assert view.partial_base[lane:] == [0] * (4 - lane)

    # nothing before the swap leaks in
    other = x.copy()
    other[:t0 + lane] = tone(0.7, 0.23, t0 + lane, phase=1.1)
    _, (_, v_other, _) = forced(other, True)
    assert v_other[t0 + lane:] == v[t0 + lane:]
    assert v_plain[:t0] == v[:t0]


# Overloads

def test_state_overload_restarts_three_blocks_later(points):
    x = tone(0.5, 0.1, 400)
    flagged = first_state_flag(points[FIRST], 1 << 12, x)
    model = new_model(points[FIRST])
    model.sets[0].thr = 1 << 12
    _, _, views = run(model, x)
    assert views[flagged].state_flag and model.overload_count > 0
    assert (0, "overload") in views[flagged + 3].restarts
    assert views[flagged + 3].state == [0] * 8
    assert views[flagged + 3].v[0] == x[4 * flagged + 12]
    # the partial word of W(M+3) is formed before the restart reaches the tree
    assert any(views[flagged + 3].partial_state)


def test_base_overload_restarts_three_blocks_later(points, monkeypatch):
    x = tone(0.6, 0.1, 400)
    _, _, views = run(new_model(points[FIRST]), x)
    peaks = [max(abs(b) for b in view.base) if view.valid else 0 for view in views]
    flagged = int(np.argmax(peaks))
    monkeypatch.setattr(loop3, "BASE_LIMIT", peaks[flagged])
    model = new_model(points[FIRST])
    _, v, views = run(model, x, stop=flagged + 4)
    assert views[flagged].base_flag and not any(view.base_flag for view in views[:flagged])
    assert model.overload_count == 1
    assert views[flagged + 3].restarts == [(0, "overload")]
    assert v[4 * flagged + 12] == x[4 * flagged + 12]


def test_flags_of_one_cycle_make_one_restart(points, monkeypatch):
    count = 1600
    ramp = np.linspace(0.05, 0.9, count) * np.cos(2 * np.pi * 0.1 * np.arange(count) + 0.3)
    x = np.round(ramp * ONE).astype(int)
    _, _, views = run(new_model(points[FIRST]), x)
    peaks = [max(abs(b) for b in view.base) if view.valid else 0 for view in views]
    states = [max(map(abs, view.state)) if view.state is not None else 0 for view in views]
    both = [n for n, view in enumerate(views) if view.state is not None
            and peaks[n] > max(peaks[:n]) and states[n] > max(states[:n])]
    assert both
    flagged = both[0]

    monkeypatch.setattr(loop3, "BASE_LIMIT", peaks[flagged] - 1)
    model = new_model(points[FIRST])
    model.sets[0].thr = states[flagged] - 1
    _, _, views = run(model, x, stop=flagged + 1)
    assert views[flagged].state_flag and views[flagged].base_flag
    assert model.overload_count == 1 and model.pending == {flagged + 3}
    _, _, views = run(model, x[4 * flagged + 4:], stop=3)
    assert views[2].restarts == [(0, "overload")]
    assert [kind for _, kind in model.restart_log].count("overload") == 1


@pytest.mark.parametrize("before", [1, 2, 3, 4])
def test_flag_in_the_cycles_before_a_load(points, before):
    """A flag raised in cycle L - before. Flags of cycle c come from the words of block
    c + 1, and the last block run before the load is decided in cycle L - 1."""
    image = points[FIRST]
    x = tone(0.5, 0.1, 800)
    flagged = first_state_flag(image, 1 << 12, x)
    last = flagged + before - 2
    value = 4096

    twin = new_model(image)
    twin.sets[0].thr = 1 << 12
    run(twin, x, stop=last + 2)
    assert twin.overload_count == 1

    model = new_model(image)
    model.sets[0].thr = 1 << 12
    run(model, x, stop=last + 1)
    model.load(value)
    expect = 1 if before == 4 else 0
    assert model.overload_count == expect
    assert model.dropped_flags == (1 if before in (2, 3) else 0)

    # the loop after the load is that of a clean load in every case
    after = tone(0.3, 0.1, 400)
    clean = new_model(image)
    clean.load(value)
    y0, v0, _ = run(clean, after)
    model.sets[0].thr = clean.sets[0].thr
    y1, v1, _ = run(model, after)
    assert v1 == v0 and list(y1) == list(y0)
    assert not [t for t, kind in model.restart_log if kind == "overload" and t >= value]


# Loads

@pytest.mark.parametrize("phase", [0, 1, 2])
def test_load_at_each_rotation_phase(points, phase):
    image = points[FIRST]
    x = tone(0.5, 0.1, 600)
    model = new_model(image)
    run(model, tone(0.4, 0.13, 4 * (40 + phase)))
    assert model.phase(model.block - 1) == (40 + phase - 1 - 3) % 3
    model.load(8192)
    assert model.rotation == 8192 // 4 + 3
    y1, v1, views = run(model, x)
    clean = new_model(image)
    clean.load(8192)
    y0, v0, _ = run(clean, x)
    assert v1 == v0 and list(y1) == list(y0)
    assert [view.block - 2048 for view in views if view.state is not None][:3] == [3, 6, 9]


@pytest.mark.parametrize("back", [1, 2, 3])
@pytest.mark.parametrize("lane", [0, 1, 2, 3])
def test_swap_in_flight_at_a_load(points, back, lane):
    """A swap in the last block that reached the lane port (three back) stays, and one in
    the two blocks decided after it is undone."""
    first, second = points[FIRST], points[SECOND]
    x = tone(0.4, 0.1, 400)
    model = new_model(first, second)
    blocks = 40
    run(model, tone(0.4, 0.13, 4 * blocks), {(blocks - back, lane)})
    model.load(4096)
    kept = back == 3
    assert model.active == (1 if kept else 0)
    y1, v1, _ = run(model, x)

    clean = loop3.Loop3Model(seed=1)
    clean.prepare(second if kept else first, set_index=0)
    clean.load(4096)
    y0, v0, _ = run(clean, x)
    assert v1 == v0 and list(y1) == list(y0)


def test_load_across_the_wrap(points):
    image = points[FIRST]
    value = (1 << 64) - 4096
    x = tone(0.5, 0.1, 4 * 1100)
    results = []
    for v_load in (value, 4096):
        model = new_model(image)
        model.load(v_load)
        y, v, views = run(model, x, dither=(0, 1, 7))
        results.append((list(y), v, [view.phase for view in views], [view.dither for view in views]))
    assert results[0] == results[1]
    model = new_model(image)
    model.load(value)
    _, _, views = run(model, x[:4 * 1030])
    wrap = [view for view in views if view.block == 1 << 62][0]
    assert wrap.phase == (1024 - 3) % 3 and views[1023].phase == (1023 - 3) % 3
    assert model.rotation == value // 4 + 3


def test_load_with_a_pending_overload_restart(points):
    """A flag of cycle L - 4 is counted, and its restart falls before the load's restart."""
    image = points[FIRST]
    x = tone(0.5, 0.1, 800)
    flagged = first_state_flag(image, 1 << 12, x)
    model = new_model(image)
    model.sets[0].thr = 1 << 12
    run(model, x, stop=flagged + 3)
    assert flagged + 3 in model.pending
    model.load(4096)
    assert model.overload_count == 1 and not model.pending


# Ranges

def test_word_wraps_raise(points, monkeypatch):
    model = new_model(points["cheby2_0.4_0.01_6"])
    model.sets[0].thr = 1 << 40
    monkeypatch.setattr(loop3, "BASE_LIMIT", 1 << 40)
    with pytest.raises(OverflowError, match="wraps"):
        run(model, tone(0.5, 0.4, 8000))


def test_swap_before_the_restart_is_refused(points):
    model = new_model(points[FIRST], points[SECOND])
    with pytest.raises(ValueError):
        model.run_block([0, 0, 0, 0], swap_lane=1)
