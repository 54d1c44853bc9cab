import math
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import coef, floatloop, loop, osc  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

ONE = 1 << loop.FRAC
CENTER, BANDWIDTH = 0.3, 0.02

# Three tones inside the Butterworth band at 0.3 of the slot rate
TONES = [(0.3, 0.5, math.pi / 2), (0.3004, 0.3, 0.4), (0.3008, 0.25, -2.0)]

FREQ_BINS = 0.01
AMPLITUDE_DB = 0.1
PHASE_RAD = 0.01


@pytest.fixture(scope="module")
def butter6():
    return coef.design_bank("butter", CENTER, BANDWIDTH, 6)


@pytest.fixture(scope="module")
def ellip6():
    return coef.design_bank("ellip", 0.1, 0.01, 6)


def ic2_of(regs):
    return loop.signed(regs.ic2, osc.IC_W)


def wrap(angle):
    return (angle + math.pi) % (2 * math.pi) - math.pi


def check_tone(y, expected, count):
    measured = of.measure_tone(y, expected.freq)
    assert abs(measured.freq - expected.freq) * count < FREQ_BINS, (measured, expected)
    assert abs(20 * math.log10(measured.amplitude / expected.amplitude)) < AMPLITUDE_DB, \
        (measured, expected)
    assert abs(wrap(measured.phase - expected.phase)) < PHASE_RAD, (measured, expected)


def step_run(model, count, events=None):
    events = events or {}
    y = []
    views = []
    for t in range(model.t, model.t + count):
        y.append(model.step(**events.get(t, {})))
        views.append(model.last)
    return np.array(y), views


def started_model(image, words, slots, starts, seed=1, swap_at=20):
    """Model after reset with the bank swapped in, N set and the given starts pending."""
    model = osc.OscModel(seed=seed)
    assert not model.prepare(osc.with_slot_words(image, words))[0].error
    if slots != 1:
        model.write_slots(slots)
    events = {swap_at: {"swap": True}}
    for s, t in starts:
        events.setdefault(t, {})["osc"] = (1, s)
    return model, events


# Linear model of the tone

@pytest.mark.parametrize("freq,amplitude,phase", [(0.1, 0.5, math.pi / 2), (0.31, 0.2, -2.5),
                                                  (0.02, 0.7, 0.3), (0.45, 0.1, 3.0)])
def test_resonator_equations(freq, amplitude, phase):
    k = of.loop_gain(freq)
    ic1, ic2 = of.initial_conditions(k, amplitude, phase)
    predicted = of.tone(k, ic1, ic2)
    assert predicted.freq == pytest.approx(freq)
    assert predicted.amplitude == pytest.approx(amplitude)
    assert wrap(predicted.phase - phase) == pytest.approx(0.0, abs=1e-9)

    o1, o2 = ic1, ic2
    for n in range(200):
        assert o2 == pytest.approx(amplitude * math.sin(2 * math.pi * freq * n + phase), abs=1e-9)
        o1 -= k * o2
        o2 += o1


def test_example_slot_words():
    regs = of.program_tone(0.1, 0.5)
    assert regs.k1 == 0x061C8864 == 102533220
    assert regs.k0 == 0
    assert regs.ic2 == 0x20000
    assert regs.ic1 == 0x061C9
    k0, k1, ic1, ic2 = of.slot_values(regs)
    assert k1 == pytest.approx(0.3819660113, abs=2.0 ** -29)
    assert ic1 == pytest.approx(0.0954915, abs=2.0 ** -19)
    assert of.slot_tone(regs).freq == pytest.approx(0.0999999998, abs=1e-10)

    cset = osc.prepare(coef.design_bank("ellip", 0.1, 0.01, 6).image, [regs])[0]
    assert cset.f[9][9] / 2.0 ** osc.OSC_FRAC == pytest.approx(3.3855e-9, abs=1e-13)
    assert not cset.g[0][8:].any() and not cset.g[1][8:].any()


@pytest.mark.parametrize("freq", np.linspace(0.001, 0.499, 199))
def test_k1_places_the_tone(freq):
    regs = of.program_tone(freq, 0.5)
    k0, k1, _, _ = of.slot_values(regs)
    assert k0 == 0
    assert abs(k1 - of.loop_gain(freq)) <= 2.0 ** -29


def test_ntf_prime_zero_and_pole():
    k0, k1 = -0.002, 0.39
    zero = math.acos(1 - k1 / 2) / (2 * math.pi)
    pole = math.acos(1 - (k0 + k1) / 2) / (2 * math.pi)
    assert abs(of.resonator_factor([zero], k0, k1)[0]) < 1e-9
    assert abs(of.resonator_factor([pole + 1e-7], k0, k1)[0]) > 1e3
    assert abs(of.resonator_factor([0.45], k0, k1)[0]) == pytest.approx(1.0, abs=0.01)


def test_bitstream_images():
    freqs, amplitude = of.bitstream_tones(of.Tone(0.3, 0.6, 0.0), 3)
    assert freqs == pytest.approx([0.1, 1.3 / 3, 1 - 2.3 / 3])
    assert amplitude == pytest.approx(0.2)


# Slot constant sets

def scaled(values, fine):
    """Constants in real units, entries 8 and 9 with fine fraction bits."""
    values = np.asarray(values, dtype=float)
    scale = np.full(values.shape[-1], float(ONE))
    scale[osc.O1:] = 2.0 ** fine
    return values / scale


def test_slot_set_matches_matrix_powers(butter6):
    words = [of.program_tone(*spec) for spec in TONES]
    sets = osc.prepare(butter6.image, words)
    tolerance = 4.0 / ONE
    exact = 2.0 ** -40
    power = np.linalg.matrix_power
    for regs, cset in zip(words, sets):
        assert not cset.error
        a_mat, b_vec, c_vec, initial = of.slot_matrices(butter6.image, regs)
        f_real = scaled(cset.f.T, osc.OSC_FRAC).T
        assert np.allclose(f_real, power(a_mat, 2), atol=tolerance)
        assert np.allclose(f_real[8:], power(a_mat, 2)[8:], rtol=0, atol=exact)
        assert not cset.f[8:, :8].any()
        for k in range(2):
            assert np.allclose(cset.r[k] / ONE, c_vec @ power(a_mat, k + 2), atol=tolerance)
            g_real = scaled(cset.g[k], osc.OSC_FRAC)
            assert np.allclose(g_real, power(a_mat, 1 - k) @ b_vec, atol=tolerance)
            assert np.allclose(g_real[8:], (power(a_mat, 1 - k) @ b_vec)[8:], rtol=0, atol=exact)
        for t in range(3):
            assert cset.h[t] / ONE == pytest.approx(c_vec @ power(a_mat, t) @ b_vec, abs=tolerance)
        l_real = scaled(cset.l, osc.OSC_FRAC)
        assert np.allclose(l_real, a_mat @ initial, atol=tolerance)
        assert np.allclose(l_real[8:], (a_mat @ initial)[8:], rtol=0, atol=exact)
        assert cset.z[1] / ONE == pytest.approx(c_vec @ a_mat @ initial, abs=tolerance)
        assert cset.z[2] / ONE == pytest.approx(c_vec @ power(a_mat, 2) @ initial, abs=tolerance)
        assert (cset.ic1, cset.ic2) == (loop.signed(regs.ic1, 20), loop.signed(regs.ic2, 20))
        assert cset.mask == 0x3F

        # Stopped variant, from b with k0 = 0
        b_vec[8:] = 0
        for k in range(2):
            g_real = scaled(cset.g_stop[k], osc.OSC_FRAC)
            assert np.allclose(g_real, power(a_mat, 1 - k) @ b_vec, atol=tolerance)
            assert not cset.g_stop[k][8:].any()
        for t in range(3):
            assert cset.h_stop[t] / ONE == pytest.approx(c_vec @ power(a_mat, t) @ b_vec,
                                                         abs=tolerance)


def test_oscillator_loop_lossless(butter6):
    """The oscillator loop through the decision keeps its determinant at 1 within 2^-40."""
    for spec in TONES:
        regs = of.program_tone(*spec)
        cset = osc.prepare(butter6.image, [regs])[0]
        k0, k1, _, _ = of.slot_values(regs)
        block = cset.f[8:, 8:] / 2.0 ** osc.OSC_FRAC
        g0 = cset.g[0][8:] / 2.0 ** osc.OSC_FRAC
        g1 = cset.g[1][8:] / 2.0 ** osc.OSC_FRAC
        through = block - np.outer(g0, [0, 1]) - np.outer(g1, [1, 1 - k0 - k1])
        assert abs(np.linalg.det(through) - 1) < 2.0 ** -40, spec


def test_slot_threshold_rule(butter6):
    cset = osc.prepare(butter6.image, [of.program_tone(*TONES[0])])[0]
    e = cset.exponent
    f = np.abs(cset.f[:8])
    sf = f[:, :8].sum(axis=1).max()
    sg = (np.abs(cset.g[:, :8]).sum(axis=0) + f[:, 8:].sum(axis=1)).max()
    sr = np.abs(cset.r[:, :8]).sum(axis=1).max()
    sh = np.abs(cset.h).sum() + np.abs(cset.r[:, 8:]).sum(axis=1).max()

    def ok(x):
        return (sf * 2.0 ** x + 3 * sg + 2 ** 7 <= 2 ** 25
                and sr * 2.0 ** x + 3 * sh + 2 ** 20 + 2 ** 7 <= 2 ** 28)
    assert ok(e) and (e == 5 or not ok(e + 1))
    assert cset.thr == 1 << (18 + e)


def test_radix4_digits_rebuild_constants():
    rng = np.random.default_rng(3)
    for width, count in ((osc.OSC_W, osc.BLOCK_DIGITS), (loop.K_W, osc.DIGITS),
                         (2 * osc.K1_DIGITS, osc.K1_DIGITS)):
        for c in rng.integers(-(1 << (width - 1)), 1 << (width - 1), 300):
            digits = osc.radix4_digits(int(c), width, count)
            assert len(digits) == count
            assert sum(d * 4 ** i for i, d in enumerate(digits)) == c


def test_block_machine_tracks_float_loop(ellip6):
    """Quantizer inputs of the bit-exact model stay close to the float loop."""
    words = [of.program_tone(0.1, 0.5)]
    start = 40
    model, events = started_model(ellip6.image, words, 1, [(0, start)], swap_at=8)
    float_run = of.run(ellip6.image, words, 1, 300, starts=[(0, start)], restart_all=[3, 8])
    y, views = step_run(model, 300, events)
    agree = start
    while agree < 300 and y[agree] == float_run.y[agree]:
        assert abs(views[agree].base / ONE - float_run.v[agree]) < 1e-2, agree
        agree += 1
    assert agree > start + 100
    assert views[start].base == ic2_of(words[0])


# Tones in the float model and the bit-exact model

@pytest.mark.parametrize("slots", [1, 2, 3])
def test_one_tone_per_slot(butter6, slots):
    count = 1 << 14
    words = [of.program_tone(*spec) for spec in TONES[:slots]]
    starts = [(s, 48 + s) for s in range(slots)]
    run = of.run(butter6.image, words, slots, 48 + slots * count, starts=starts,
                 restart_all=[20])
    assert run.overloads == 0
    for s, regs in enumerate(words):
        check_tone(run.y[48 + s::slots][:count], of.slot_tone(regs), count)

    # Images of each tone in the bitstream
    stream = run.y[48:48 + slots * count]
    for s, regs in enumerate(words):
        expected = of.slot_tone(regs)
        freqs, amplitude = of.bitstream_tones(expected, slots)
        for freq in freqs:
            measured, _ = of.demodulate(stream, freq)
            assert abs(20 * math.log10(measured / amplitude)) < AMPLITUDE_DB, (s, freq)


def test_three_tones_bit_exact_against_float(butter6):
    count = 1 << 15
    slots = 3
    words = [of.program_tone(*spec) for spec in TONES]
    starts = [(s, 48 + s) for s in range(slots)]
    total = 48 + slots * count
    run = of.run(butter6.image, words, slots, total, starts=starts, restart_all=[20])
    exact, model = osc.run(butter6.image, words, slots, total, starts=starts, swap_at=20)
    assert run.overloads == 0 and model.overload_count == 0
    realized = loop.bank_values(loop.decode_bank(butter6.image))

    for s, regs in enumerate(words):
        expected = of.slot_tone(regs)
        k0, k1, _, _ = of.slot_values(regs)
        tone_bin = int(round(expected.freq * count))
        real = run.y[48 + s::slots][:count]
        bits = exact[48 + s::slots][:count].astype(float)

        real_snr = floatloop.snr_db(real, CENTER, BANDWIDTH, tone_bin)
        exact_snr = floatloop.snr_db(bits, CENTER, BANDWIDTH, tone_bin)
        assert abs(real_snr - exact_snr) < 1.0, (s, real_snr, exact_snr)

        _, noise = floatloop.band_power(real, CENTER, BANDWIDTH, tone_bin)
        predicted = of.predicted_noise(realized, k0, k1, run.v[48 + s::slots][:count],
                                       CENTER, BANDWIDTH, expected.freq,
                                       (floatloop.SIGNAL_BINS + 0.5) / count)
        assert abs(10 * math.log10(noise / predicted)) < 2.0, (s, noise, predicted)


# Restarts

def inject_upset(model, slot, entry=0):
    """Make the slot's next chain state one LSB beyond its limit.

    The state is tested in the cycle that resolves it, so exactly one flag
    follows, and one LSB over the limit cannot wrap a later word.
    """
    slot_loop = model.loops[slot]
    normal = slot_loop.chain_state
    target = max(slot_loop.states) + 2

    def upset(r):
        state, cset = normal(r)
        if r == target:
            state = list(state)
            state[entry] = (osc.OSC_LIMIT if entry >= osc.O1 else cset.thr) + 1
        return state, cset
    slot_loop.chain_state = upset


@pytest.mark.parametrize("slots", [1, 3])
def test_overload_restart_brings_tone_back(butter6, slots):
    words = [of.program_tone(*spec) for spec in TONES[:slots]]
    starts = [(s, 48 + s) for s in range(slots)]
    model, events = started_model(butter6.image, words, slots, starts)
    step_run(model, 600, events)
    inject_upset(model, 0)

    count = 4096
    y, views = step_run(model, slots * (count + 8))
    flags = [v.t for v in views if v.state_flag or v.base_flag]
    assert len(flags) == 1 and model.overload_count == 1
    assert views[flags[0] - views[0].t].slot == 0
    restarted = {v.slot: v.t for v in views if v.restart}
    assert sorted(restarted.values()) == list(range(flags[0] + 2, flags[0] + 2 + slots))
    for v in views:
        if v.restart:
            assert v.base == ic2_of(words[v.slot])

    # From its restart each slot repeats a run started fresh at that sample
    reference, events = started_model(butter6.image, words, slots,
                                      [(s, t) for s, t in restarted.items()])
    y_ref, _ = step_run(reference, views[-1].t + 1, events)
    first = views[0].t
    for s, t in restarted.items():
        assert np.array_equal(y[t - first::slots], y_ref[t::slots]), s
        bits = y[t - first::slots][:count].astype(float)
        check_tone(bits, of.slot_tone(words[s]), count)


def test_oscillator_entry_limit(butter6):
    words = [of.program_tone(*TONES[0])]
    model, events = started_model(butter6.image, words, 1, [(0, 48)])
    step_run(model, 300, events)
    inject_upset(model, 0, osc.O2)
    _, views = step_run(model, 40)
    flags = [v.t for v in views if v.state_flag or v.base_flag]
    assert len(flags) == 1
    restart = [v for v in views if v.restart]
    assert [v.t for v in restart] == [flags[0] + 2]
    assert restart[0].base == ic2_of(words[0])


def test_stopped_slot_keeps_no_oscillator_state(ellip6):
    words = [of.program_tone(0.1, 0.5), of.program_tone(0.1, 0.3, 0.4)]
    model, events = started_model(ellip6.image, words, 2, [(0, 40)], swap_at=20)
    float_run = of.run(ellip6.image, words, 2, 400, starts=[(0, 40)], restart_all=[16, 20])
    y, views = step_run(model, 400, events)
    idle = [v for v in views if v.slot == 1 and v.t >= 24]
    assert all(v.state[8] == v.state[9] == 0 for v in idle if v.state is not None)
    assert any(v.state[9] != 0 for v in views if v.slot == 0 and v.state is not None)

    # The float loop follows the idle slot
    for v in idle[:40]:
        assert y[v.t] == float_run.y[v.t]
        assert abs(v.base / ONE - float_run.v[v.t]) < 1e-3, v.t


def test_float_overload_reloads_initial_conditions(butter6):
    """A tone beyond the stable amplitude overloads, and every restart reloads it."""
    words = [of.program_tone(0.3, 1.6)]
    run = of.run(butter6.image, words, 1, 20000, starts=[(0, 48)])
    assert run.overloads > 0
    ic2 = of.slot_values(words[0])[3]
    for t in run.restarts:
        assert run.x[t] == pytest.approx(ic2)


def test_bank_swap_loads_new_initial_conditions(butter6):
    old = [of.program_tone(0.3, 0.5)]
    new = [of.program_tone(0.3004, 0.3, 0.4)]
    model, events = started_model(butter6.image, old, 1, [(0, 48)])
    step_run(model, 200, events)
    assert not model.prepare(osc.with_slot_words(butter6.image, new))[0].error
    y, views = step_run(model, 4096, {model.t + 10: {"swap": True}})
    swap = views[10]
    assert swap.restart and swap.base == ic2_of(new[0])
    check_tone(y[10:10 + 2048].astype(float), of.slot_tone(new[0]), 2048)


def test_start_on_a_swap_loads_the_new_bank(butter6):
    old = [of.program_tone(0.3, 0.5)]
    new = [of.program_tone(0.3004, 0.3, 0.4)]
    model, events = started_model(butter6.image, old, 1, [])
    step_run(model, 100, events)
    assert not model.prepare(osc.with_slot_words(butter6.image, new))[0].error
    t = model.t + 10
    _, views = step_run(model, 20, {t: {"swap": True, "osc": (1, 0)}})
    assert views[10].restart and views[10].base == ic2_of(new[0])


def test_start_of_a_running_slot_starts_it_again(butter6):
    words = [of.program_tone(*spec) for spec in TONES[:2]]
    twice, events = started_model(butter6.image, words, 2, [(0, 48), (1, 49), (1, 301)])
    once, events_once = started_model(butter6.image, words, 2, [(0, 48), (1, 301)])
    y_twice, _ = step_run(twice, 1500, events)
    y_once, _ = step_run(once, 1500, events_once)
    assert np.array_equal(y_twice[301::2], y_once[301::2])
    assert np.array_equal(y_twice[0::2], y_once[0::2])
    assert not np.array_equal(y_twice[49:301:2], y_once[49:301:2])


# Starts, stops and slots

def test_push_check():
    assert osc.push_check(100, 1, 0, 3) is None
    assert osc.push_check(100, 0, 0, 3) == "off_slot"
    assert osc.push_check(100, 2, 0, 3) == "off_slot"
    assert osc.push_check(99, 0, 0, 3) is None
    assert osc.push_check(100, 0, 16, 3) is None
    assert osc.push_check(100, 3, 0, 3) == "slot"
    assert osc.push_check(100, 1, 0, 1) == "slot"
    assert osc.push_check(5, 0, 0, 1) is None

    # The difference is taken modulo 2^64
    t_sync = (1 << 64) - 16
    assert osc.push_check(t_sync + 2, 2, t_sync, 3) is None
    assert osc.push_check(t_sync - 1, 2, t_sync, 3) == "off_slot"
    assert osc.push_check(t_sync - 1, ((1 << 64) - 1) % 3, t_sync, 3) is None
    t_sync = (1 << 64) - (1 << 20)
    assert osc.push_check((1 << 64) - 1, 0, t_sync, 3) is None
    assert osc.push_check(0, 1, t_sync, 3) is None
    assert osc.push_check(0, 0, t_sync, 3) == "off_slot"


def test_slots_across_the_wrap():
    model = osc.OscModel()
    model.write_slots(3)
    for _ in range(20):
        model.step()
    v = (1 << 64) - 32
    model.load(v)
    _, views = step_run(model, 64)
    for n, w in enumerate(views):
        assert (w.slot, w.round) == (n % 3, n // 3)
    assert views[31].t == (1 << 64) - 1 and views[31].slot == 1
    assert views[32].slot == 2 and ((0 - v) % 3) != 2


@pytest.mark.parametrize("slots", [1, 2, 3])
def test_start_on_exact_sample(butter6, slots):
    words = [of.program_tone(*spec) for spec in TONES[:slots]]
    slot = slots - 1
    start = 48 + slots * 5 + slot
    model, events = started_model(butter6.image, words, slots, [(slot, start)])
    _, views = step_run(model, start + 4 * slots, events)
    cset = model.sets[model.active][slot]
    first = views[start]
    assert first.t == start and first.slot == slot and first.restart
    assert first.base == ic2_of(words[slot])
    y_first = 1 if first.base >= 0 else -1
    assert views[start + slots].base == cset.z[1] - cset.h[0] * y_first
    for t in range(start - slots + 1, start):
        assert not views[t].restart


def test_dither_follows_output_samples(butter6):
    words = [of.program_tone(*spec) for spec in TONES]
    seed = 0x2345671
    model, events = started_model(butter6.image, words, 3, [(2, 62)], seed=seed)
    events[30] = {"dither": (1, 6)}
    _, views = step_run(model, 120, events)
    source = loop.DitherSource(seed, origin=osc.DITHER_DELAY)
    for v in views:
        value = source.value(v.t)
        assert v.dither == (value << 6 if v.t >= 30 else 0), v.t
    assert views[62].base == ic2_of(words[2]) + views[62].dither
    assert any(v.dither for v in views)


def test_off_slot_start_is_an_error_in_the_model(butter6):
    words = [of.program_tone(*spec) for spec in TONES]
    model, events = started_model(butter6.image, words, 3, [])
    step_run(model, 60, events)
    slot = model.slot_of(model.t)
    with pytest.raises(ValueError):
        model.step(osc=(1, (slot + 1) % 3))


def test_start_restarts_its_slot_alone(butter6):
    words = [of.program_tone(*spec) for spec in TONES]
    common = [(0, 48), (2, 50)]
    model_a, events_a = started_model(butter6.image, words, 3, common)
    model_b, events_b = started_model(butter6.image, words, 3, common + [(1, 301)])
    y_a, _ = step_run(model_a, 2000, events_a)
    y_b, _ = step_run(model_b, 2000, events_b)
    for s in (0, 2):
        assert np.array_equal(y_a[s::3], y_b[s::3])
    assert not np.array_equal(y_a[301::3], y_b[301::3])
    assert np.array_equal(y_a[1:301:3], y_b[1:301:3])


def test_stop_clears_the_slot(butter6):
    words = [of.program_tone(*spec) for spec in TONES[:2]]
    model_a, events_a = started_model(butter6.image, words, 2, [(0, 48), (1, 49)])
    events_a[401] = {"osc": (0, 1)}
    model_b, events_b = started_model(butter6.image, words, 2, [(0, 48)])
    events_b[401] = {"osc": (0, 1)}
    y_a, views_a = step_run(model_a, 2000, events_a)
    y_b, _ = step_run(model_b, 2000, events_b)
    assert np.array_equal(y_a[401::2], y_b[401::2])
    assert np.array_equal(y_a[0::2], y_b[0::2])
    assert views_a[401].base == 0 and views_a[401].restart


@pytest.mark.parametrize("slots", [1, 2, 3])
def test_slot_count_change(slots):
    model = osc.OscModel()
    for _ in range(37):
        model.step()
    t_w = model.t
    model.write_slots(slots)
    _, views = step_run(model, 40)
    for v in views:
        if v.t < t_w + 16:
            assert v.slot == 0 and v.round == v.t
        else:
            assert v.slot == v.t % slots and v.round == v.t // slots
    restarted = sorted(v.t for v in views if v.restart)
    assert restarted == list(range(t_w + 16, t_w + 16 + slots))


def test_slot_count_change_meets_a_load():
    model = osc.OscModel()
    for _ in range(20):
        model.step()
    model.write_slots(3)
    for _ in range(5):
        model.step()
    v = 1 << 40
    model.load(v)
    _, views = step_run(model, 12)
    assert all(w.slot == (w.t - v) % 3 for w in views)
    assert [w.t - v for w in views if w.restart] == [3, 4, 5]
    with pytest.raises(ValueError):
        model.write_slots(0)


@pytest.mark.parametrize("delay", [d for d in range(1, 31) if d != 9])
def test_two_slot_writes_meet_a_load(delay):
    """N = 2 written at t_w and N = 3 at t_w + 9, with the load cycle at t_w + delay."""
    model = osc.OscModel()
    for _ in range(20):
        model.step()
    v = 1 << 40
    for n in range(delay):
        if n == 0:
            model.write_slots(2)
        if n == 9:
            model.write_slots(3)
        model.step()
        view = model.last
        slots = 1 if n < 16 else 2 if n < 25 else 3
        assert view.slot == view.t % slots, n
    model.load(v)
    views = []
    for n in range(40):
        if delay < 9 and n == 9 - delay:
            model.write_slots(3)
        model.step()
        views.append(model.last)
    for w in views:
        slots = 3 if delay > 9 or w.t >= v + 9 - delay + 16 else 2
        assert w.slot == (w.t - v) % slots, (delay, w.t - v)


def test_running_slot_refuses_slot_count_write(butter6):
    words = [of.program_tone(*TONES[0])]
    model, events = started_model(butter6.image, words, 1, [(0, 48)])
    step_run(model, 60, events)
    with pytest.raises(ValueError):
        model.write_slots(2)


def test_sync_load_restarts_running_slots(butter6):
    words = [of.program_tone(*spec) for spec in TONES]
    runs = []
    for history in ([(0, 48), (1, 49), (2, 50)], [(2, 53), (0, 51), (1, 115)]):
        model, events = started_model(butter6.image, words, 3, history)
        step_run(model, 700, events)
        if history[0][0] == 2:
            inject_upset(model, 0)
            step_run(model, 30)
            assert model.overload_count == 1
        v = 1 << 36
        model.load(v)
        y, views = step_run(model, 3000)
        restarted = {w.slot: w.t - v for w in views if w.restart}
        assert restarted == {0: 3, 1: 4, 2: 5}
        for w in views:
            if w.restart:
                assert w.base == ic2_of(words[w.slot])
        runs.append(y[3:])
    assert np.array_equal(runs[0], runs[1])


def test_slot_sets_refused_by_their_input_sum():
    """SG > THR in the slot sets ends preparation with cause 6 in every set."""
    path = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "loop_banks_random.txt"
    line = next(line for line in path.read_text().splitlines()
                if line.startswith("cheby2_0.465_0.015_8 "))
    image = {name: int(value, 16) for name, value in zip(loop.BANK_FIELDS, line.split()[1:])}
    words = [of.program_tone(0.465, 0.3, 0.5), of.program_tone(0.4652, 0.3, -1.0),
             of.program_tone(0.4648, 0.25, 2.0)]
    sets = osc.prepare(image, words)
    assert all(cset.error and cset.cause == loop.CAUSE_INPUT_SUM for cset in sets)
    for cset in sets:
        sg = max(int((np.abs(g[:, :osc.O1]).sum(axis=0)
                      + np.abs(cset.f[:osc.O1, osc.O1:]).sum(axis=1)).max())
                 for g in (cset.g, cset.g_stop))
        assert cset.thr == 1 << (loop.FRAC + cset.exponent) and sg > cset.thr

    # the butter banks of the OSC1 tests stay far below the rule
    butter = coef.design_bank("butter", 0.3, 0.02, 6)
    sets = osc.prepare(butter.image, words)
    assert not any(cset.error for cset in sets)
