import pathlib
import random
import sys
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import coef, floatloop, loop  # noqa: E402

ONE = 1 << loop.FRAC
X_MIN, X_MAX = -(1 << 19), (1 << 19) - 1


@pytest.fixture(scope="module")
def ellip6():
    return coef.design_bank("ellip", 0.1, 0.01, 6)


def tone(amplitude, freq, count, phase=0.3):
    x = amplitude * np.cos(2 * np.pi * freq * np.arange(count) + phase)
    return np.clip(np.round(x * ONE), X_MIN, X_MAX).astype(int)


def run_model(image, x, swap_block=4, swap_lane=0, dither=None, seed=1):
    model = loop.LoopModel(seed=seed)
    model.prepare(image)
    y = []
    bases = []
    for n in range(len(x) // 4):
        y += model.run_block(x[4 * n:4 * n + 4], swap_lane=swap_lane if n == swap_block else None,
                             dither=dither if n == swap_block + 1 else None)
        bases += model.last.base if model.last.valid else [None] * 4
    return np.array(y), bases, model


# Arithmetic helpers

def test_rsh():
    assert loop.rsh(5, 1) == 3
    assert loop.rsh(-5, 1) == -2
    assert loop.rsh(-6, 2) == -1
    assert loop.rsh(7, 0) == 7
    assert loop.rsh(3, -2) == 12


def test_radix4_digits_rebuild_constant():
    rng = random.Random(5)
    for _ in range(500):
        c = rng.randrange(-(1 << 23), 1 << 23)
        digits = loop.radix4_digits(c)
        assert all(-2 <= d <= 2 for d in digits)
        assert sum(d * 4 ** i for i, d in enumerate(digits)) == c


def test_word_digits():
    word = loop.encode_word([(1, 0), (-1, 3), (1, 31)])
    assert loop.word_value(word) == pytest.approx(2.0 - 0.25 + 2.0 ** -30)
    assert loop.decode_word(0) == []


# Expansion engine

def test_reset_set():
    cset = loop.ConstSet()
    assert cset.thr == 1 << 23 and cset.mask == 0
    assert not cset.f.any() and not cset.h.any()


def test_engine_matches_matrix_powers(ellip6):
    k, a, b, sigma = loop.bank_values(loop.decode_bank(ellip6.image))
    a_mat, b_vec, _ = coef.state_space(k, [0] * 3, [0] * 3, sigma)
    c_vec = np.concatenate([[x, y] for x, y in zip(a, b)])
    cset = loop.prepare(ellip6.image)
    assert not cset.error
    power = np.linalg.matrix_power
    tolerance = 4.0 / ONE
    assert np.allclose(cset.f[:6, :6] / ONE, power(a_mat, 8), atol=tolerance)
    for j in range(8):
        assert np.allclose(cset.g[j, :6] / ONE, power(a_mat, 7 - j) @ b_vec, atol=tolerance)
    for kk in range(8):
        assert np.allclose(cset.r[kk, :6] / ONE, c_vec @ power(a_mat, kk + 8), atol=tolerance)
    h = [c_vec @ power(a_mat, t) @ b_vec for t in range(15)]
    assert np.allclose(cset.h / ONE, h, atol=tolerance)
    assert not cset.f[6:].any() and not cset.r[:, 6:].any()
    assert cset.mask == 0x3F


def test_threshold_rule(ellip6):
    cset = loop.prepare(ellip6.image)
    e = cset.exponent
    sf = np.abs(cset.f).sum(axis=1).max()
    sg = np.abs(cset.g).sum(axis=0).max()
    sr = np.abs(cset.r).sum(axis=1).max()
    sh = np.abs(cset.h).sum()

    def ok(x):
        return (sf * 2.0 ** x + 3 * sg + 2 ** 7 <= 2 ** 25
                and sr * 2.0 ** x + 3 * sh + 2 ** 20 + 2 ** 7 <= 2 ** 28)
    assert ok(e) and (e == 5 or not ok(e + 1))
    assert cset.thr == 1 << (18 + e)


def test_negative_positions():
    # a_1 = -146 from the bank format example
    word = loop.encode_word([(-1, -6), (-1, -3), (-1, 0)])
    assert word == 0xC0FDFA
    assert loop.decode_word(word) == [(-1, -6), (-1, -3), (-1, 0)]
    assert loop.word_value(word) == -146.0
    assert loop.word_value(loop.encode_word([(1, -8), (1, -7), (1, -6)])) == 896.0


def test_five_bit_scales():
    sigma = [17, 3, 20, 31]
    cfg = 3
    for i, value in enumerate(sigma):
        cfg |= (value & 0xF) << (8 + 4 * i) | (value >> 4) << (24 + i)
    assert loop.decode_bank({"CFG": cfg}).sigma == sigma


def order4_image(ellip6):
    image = dict(ellip6.image)
    image["CFG"] = (image["CFG"] & ~3) | 1
    return image


def test_format_errors(ellip6):
    image = order4_image(ellip6)
    assert not loop.prepare(image).error

    # a digit below position -8 fails only in a word the bank uses
    low = loop.encode_word([(1, -9)])
    assert loop.prepare(dict(image, A1=low)).cause == loop.CAUSE_POSITION
    assert not loop.prepare(dict(image, A2=low, D2=low)).error

    # the engine shifts p_(i-1) left by 15 places at most
    def with_scales(first, second):
        cfg = image["CFG"] & ~0x0F00FF00
        for i, value in enumerate((first, second)):
            cfg |= (value & 0xF) << (8 + 4 * i) | (value >> 4) << (24 + i)
        return dict(image, CFG=cfg)
    assert not loop.format_error(loop.decode_bank(with_scales(31, 16)))
    assert loop.format_error(loop.decode_bank(with_scales(31, 15)))
    # The shift of 16 also takes the impulse run of p_0 past 48 bits, and the
    # format condition is reported ahead of that run condition
    assert loop.prepare(with_scales(31, 15)).cause == loop.CAUSE_SCALE_STEP
    assert not loop.format_error(loop.decode_bank(with_scales(0, 31)))


def test_wide_range_error(ellip6):
    # K_c of 512 makes the impulse runs grow far past the 48-bit word
    image = dict(order4_image(ellip6), KC0=loop.encode_word([(1, -8)]), KC1=0)
    assert loop.prepare(image).cause == loop.CAUSE_WIDE


def read_banks(name):
    cases = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
    return loop.read_bank_records(cases / name)


def test_error_banks():
    causes = {"grow": loop.CAUSE_WIDE, "wide": loop.CAUSE_NO_EXPONENT}
    for name, image in read_banks("loop_banks_error.txt").items():
        assert loop.prepare(image).cause == causes[name], name


def input_sum(cset):
    return int(np.abs(cset.g).sum(axis=0).max())


def test_support_rule():
    """SG > THR refuses a bank with cause 6, and THR is written as computed."""
    points = read_banks("loop_banks_points.txt")
    refused = loop.prepare(points["cheby2_0.4_0.01_6"])
    assert refused.error and refused.cause == loop.CAUSE_INPUT_SUM
    assert refused.thr == 1 << (loop.FRAC + refused.exponent)
    assert input_sum(refused) > refused.thr
    for name, image in points.items():
        if name != "cheby2_0.4_0.01_6":
            cset = loop.prepare(image)
            assert cset.cause == 0 and input_sum(cset) <= cset.thr, name

    # band edges: four stable banks are refused, the unstable order 6 fails on range first
    edges = read_banks("loop_banks_edge.txt")
    for center in ("0.02", "0.48"):
        for order in (4, 8):
            assert loop.prepare(edges[f"cheby2_{center}_0.01_{order}"]).cause == loop.CAUSE_INPUT_SUM
        assert loop.prepare(edges[f"cheby2_{center}_0.01_6"]).cause == loop.CAUSE_RANGE
        supported = loop.prepare(edges[f"ellip_{center}_0.02_8"])
        assert supported.cause == 0 and supported.exponent == 2


# Block machine

def test_zero_set_is_plain_quantizer():
    rng = random.Random(2)
    model = loop.LoopModel(seed=0x1234567)
    for n in range(200):
        x4 = [rng.randrange(X_MIN, X_MAX + 1) for _ in range(4)]
        dither = (n % 4, True, n % 12) if n % 7 == 0 else None
        y4 = model.run_block(x4, dither=dither)
        if not model.last.valid:
            continue
        for k in range(4):
            v = x4[k] + model.last.dither[k]
            assert y4[k] == (1 if v >= 0 else -1)


def test_dither_sequence():
    seed = 0x5A5A5A5
    source = loop.DitherSource(seed, origin=16)
    assert source.value(15) == 0
    bits = [(seed >> i) & 1 for i in range(31)]
    for n in range(31, 31 + 8 * 40):
        bits.append(bits[n - 31] ^ bits[n - 28])
    for t in range(16, 56):
        r = sum(bits[8 * (t - 16) + i] << i for i in range(8))
        assert source.value(t) == (r - 256 if r & 0x80 else r)


def test_block_machine_tracks_float_loop(ellip6):
    """Quantizer inputs of the bit-exact model stay close to the float loop."""
    x = tone(0.2, 0.1013, 4 * 120)
    y, bases, model = run_model(ellip6.image, x)
    h = model.sets[model.active].h
    float_run = floatloop.run_bank(ellip6.image, x[16:] / ONE)
    for t in range(16, 16 + 120):
        if y[t] != float_run.y[t - 16]:
            break
        n, k = divmod(t, 4)
        v = bases[t]
        for i in range(k):
            if 4 * n + i >= 16:
                v -= h[k - 1 - i] * y[4 * n + i]
        assert abs(v / ONE - float_run.v[t - 16]) < 1e-3, t
    assert t > 60


@pytest.mark.parametrize("lane", [0, 1, 2, 3])
def test_restart_forgets_history(ellip6, lane):
    """After a swap restart the decisions no longer depend on earlier input."""
    count = 4 * 200
    start = 4 * 50 + lane
    x1 = tone(0.3, 0.1013, count)
    x2 = x1.copy()
    x2[:start] = tone(0.7, 0.2, count)[:start]
    y1, b1, _ = run_model(ellip6.image, x1, swap_block=50, swap_lane=lane)
    y2, b2, _ = run_model(ellip6.image, x2, swap_block=50, swap_lane=lane)
    assert (y1[start:] == y2[start:]).all()
    assert b1[start:] == b2[start:]
    assert (y1[:start] != y2[:start]).any()


def test_load_forgets_history(ellip6):
    runs = []
    for amplitude in (0.2, 0.6):
        model = loop.LoopModel(seed=9)
        model.prepare(ellip6.image)
        x = tone(amplitude, 0.1013, 4 * 100)
        for n in range(100):
            model.run_block(x[4 * n:4 * n + 4], swap_lane=1 if n == 8 else None)
        model.load(1 << 40)
        x = tone(0.3, 0.1013, 4 * 100)
        y = []
        for n in range(100):
            y4 = model.run_block(x[4 * n:4 * n + 4] if n >= 7 else [0] * 4)
            y += y4 if model.last.valid else [0] * 4
        runs.append(y)
    assert runs[0] == runs[1]


def test_overload_restarts():
    realized = coef.design_bank("butter", 0.3, 0.02, 6)
    x = tone(1.9, 0.3, 4 * 1500)
    y, _, model = run_model(realized.image, x, swap_block=4)
    assert model.overload_count > 0


def test_snr_bit_exact_vs_float(ellip6):
    """Small signal: the bit-exact loop and the float loop agree within 1 dB."""
    count = 1 << 15
    tone_bin = int(round(0.1 * count)) | 1
    x = tone(0.1, tone_bin / count, count + 16, phase=0.0)
    y, _, _ = run_model(ellip6.image, x)
    float_run = floatloop.run_bank(ellip6.image, x[16:] / ONE)
    exact = floatloop.snr_db(y[16:].astype(float), 0.1, 0.01, tone_bin)
    real = floatloop.snr_db(float_run.y, 0.1, 0.01, tone_bin)
    assert abs(exact - real) < 1.0, (exact, real)


def test_prediction_counts_dither(ellip6):
    """Dither enters at the quantizer input, so it adds kappa^2 E[d^2] to the white source."""
    count = 1 << 14
    x = tone(0.1, 0.1013, count) / ONE
    dither = np.random.default_rng(3).uniform(-1 / 16, 1 / 16, count)
    k, a, b, sigma = loop.bank_values(loop.decode_bank(ellip6.image))
    bank = SimpleNamespace(k=k, a=a, b=b, sigma=sigma)
    run = floatloop.run_bank(ellip6.image, x, dither=dither)
    plain, kappa = floatloop.predicted_noise(bank, run, 0.1, 0.01)
    zero, _ = floatloop.predicted_noise(bank, run, 0.1, 0.01, dither=np.zeros(count))
    with_dither, _ = floatloop.predicted_noise(bank, run, 0.1, 0.01, dither=dither)
    source = 1.0 - kappa * np.mean(np.abs(run.v))
    assert zero == pytest.approx(plain)
    assert with_dither / plain == pytest.approx(1 + kappa ** 2 * np.mean(dither ** 2) / source)


# Dual-band banks

ONE_WORD = loop.encode_word([(1, 1)])
BAND = 1 << loop.BAND_BIT


def order2_bank(**words):
    image = {"CFG": 0, "KC0": ONE_WORD, "A0": ONE_WORD}
    image.update(words)
    return image


def test_band_bit_selects_second_center():
    # K = 1 puts the zeros at a third of the rate, so A^3 = I and F = A^8 = A^2.
    # With the band bit set, K = KC2 + KC3 = 0 and A^8 = I.
    single = loop.prepare(order2_bank())
    assert single.f[:2, :2].tolist() == [[0, ONE], [-ONE, -ONE]]
    dual = loop.prepare(order2_bank(D0=BAND))
    assert dual.f[:2, :2].tolist() == [[ONE, 0], [0, ONE]]
    assert dual.cause == 0

    # KC2 + KC3 = 1 in other digits gives the single-center constants
    half = loop.encode_word([(1, 2)])
    same = loop.prepare(order2_bank(D0=BAND, KC2=half, KC3=half))
    for name in ("f", "r", "g", "h"):
        assert (getattr(same, name) == getattr(single, name)).all(), name


def test_bank_without_band_bits_ignores_second_center(ellip6):
    plain = loop.prepare(ellip6.image)
    noise = loop.encode_word([(1, -9), (-1, 3), (1, 17)])

    # D3 is not used at order 6, so its band bit does not count either
    image = dict(ellip6.image, KC2=noise, KC3=ONE_WORD, D3=BAND)
    other = loop.prepare(image)
    for name in ("f", "r", "g", "h", "thr", "cause", "exponent"):
        assert np.array_equal(getattr(other, name), getattr(plain, name)), name
    assert not loop.decode_bank(image).dual


def test_second_center_is_checked_when_used():
    low = loop.encode_word([(1, -9)])
    assert loop.prepare(order2_bank(KC3=low)).cause == 0
    assert loop.prepare(order2_bank(D0=BAND, KC3=low)).cause == loop.CAUSE_POSITION


def test_dual_bank_values_and_register_names():
    quarter = loop.encode_word([(1, 3)])
    image = {"BANK0_CFG": 1, "BANK0_KC0": ONE_WORD, "BANK0_KC2": quarter,
             "BANK0_D0": quarter, "BANK0_D1": BAND | quarter}
    bank = loop.decode_bank(image)
    assert bank.band == [0, 1, 0, 0] and bank.d[1] == quarter
    k, _, _, _ = loop.bank_values(bank)
    assert k == [1.25, 0.5]
    assert loop.decode_bank({"CFG": 1}).kc_b == [0, 0]


def test_dual_bank_files():
    banks = read_banks("loop_banks_dual.txt")
    single = loop.prepare(read_banks("loop_banks_points.txt")["ellip_0.1_0.01_6"])
    for name in ("second_only_ellip_0.1_0.01_6", "stale_ellip_0.1_0.01_6"):
        cset = loop.prepare(banks[name])
        for table in ("f", "r", "g", "h", "thr"):
            assert np.array_equal(getattr(cset, table), getattr(single, table)), (name, table)
    for name in ("butter_0.15_0.35_0.01_8", "cheby1_0.2_0.23_0.01_8", "butter_0.05_0.45_0.01_4"):
        assert loop.decode_bank(banks[name]).dual
        assert loop.prepare(banks[name]).cause == 0, name
    error = read_banks("loop_banks_dual_error.txt")["kc3_position"]
    assert loop.prepare(error).cause == loop.CAUSE_POSITION
