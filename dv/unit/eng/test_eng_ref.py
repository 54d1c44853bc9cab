"""Checks of the reference expansion engine against the plain definitions."""
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import eng_ref  # noqa: E402

ONE = 1 << 18


def test_rsh():
    assert eng_ref.rsh(3, 1) == 2
    assert eng_ref.rsh(-3, 1) == -1
    assert eng_ref.rsh(-5, 2) == -1
    assert eng_ref.rsh(5, 0) == 5
    assert eng_ref.rsh(5, -1) == 10


def test_digits():
    # +2^(1-0), -2^(1-3), one zero field with junk bits
    word = 0x80 | (0xC3 << 8) | (0x5F << 16)
    assert eng_ref.digits(word) == [(1, 0), (-1, 3)]


def test_plain_rotation():
    # K = 0 turns each resonator into a quarter turn, so A^8 is the identity
    bank = eng_ref.Bank(0, [0, 0], [0] * 4, [0x81, 0, 0, 0], [0, 0, 0, 0])
    res = eng_ref.prepare(bank)
    assert not res["error"]
    assert res["f"][0][:2] == [ONE, 0] and res["f"][1][:2] == [0, ONE]
    assert res["g"][7][:2] == [ONE, 0]
    assert res["h"][:5] == [ONE, 0, -ONE, 0, ONE]
    assert res["mask"] == 0x03


def value(word):
    return sum(sign * 2.0 ** (1 - pos) for sign, pos in eng_ref.digits(word))


def float_model(bank):
    """A, b and c of the scaled single-path loop in floating point."""
    m = bank.m
    kc = value(bank.kc[0]) + value(bank.kc[1])
    a = np.zeros((2 * m, 2 * m))
    for i in range(m):
        a[2 * i, 2 * i] = -(kc + value(bank.d[i]))
        a[2 * i, 2 * i + 1] = -1.0
        a[2 * i + 1, 2 * i] = 1.0
        if i > 0:
            a[2 * i, 2 * i - 2] = 2.0 ** (bank.sigma[i - 1] - bank.sigma[i])
    b = np.zeros(2 * m)
    b[0] = 2.0 ** -bank.sigma[0]
    c = np.zeros(2 * m)
    for i in range(m):
        c[2 * i] = value(bank.a[i])
        c[2 * i + 1] = value(bank.b[i])
    return a, b, c


def test_against_matrix_powers():
    rng = random.Random(7)
    checked = 0
    while checked < 12:
        bank = eng_ref.random_bank(rng, checked % 4)
        res = eng_ref.prepare(bank)
        if res["error"]:
            continue
        a, b, c = float_model(bank)
        n = 2 * bank.m
        power = np.linalg.matrix_power
        f = power(a, 8) * ONE
        g = np.array([power(a, 7 - j) @ b for j in range(8)]) * ONE
        r = np.array([c @ power(a, k + 8) for k in range(8)]) * ONE
        h = np.array([c @ power(a, t) @ b for t in range(15)]) * ONE
        # digit terms round at 2^-32, far below one constant LSB
        assert np.allclose(np.array(res["f"])[:n, :n], f, atol=2)
        assert np.allclose(np.array(res["g"])[:, :n], g, atol=2)
        assert np.allclose(np.array(res["r"])[:, :n], r, atol=2)
        assert np.allclose(np.array(res["h"]), h, atol=2)
        checked += 1


def test_negative_positions_and_wide_scales():
    # -2^7, -2^4, -2^1 at positions -6, -3 and 0
    assert eng_ref.digits(0xC0FDFA) == [(-1, -6), (-1, -3), (-1, 0)]
    assert value(0xC0FDFA) == -146.0
    cfg = 3 | 0x2F1 << 8 | 0b1001 << 24
    assert eng_ref.Bank(cfg, [0, 0], [0] * 4, [0] * 4, [0] * 4).sigma == [17, 15, 2, 16]


def test_format_errors_mark_constants_unspecified():
    base = eng_ref.Bank(1 | 0x21 << 8, [0xC280, 0], [0] * 4, [0x81, 0x82, 0, 0], [0, 0, 0, 0])
    assert not eng_ref.prepare(base)["unspecified"]
    low = eng_ref.Bank(base.cfg, base.kc, base.d, [0x81, 0xB7, 0, 0], base.b)
    assert eng_ref.prepare(low)["error"] and eng_ref.prepare(low)["unspecified"]
    unused = eng_ref.Bank(base.cfg, base.kc, [0, 0, 0xB7, 0xB7], base.a, [0, 0, 0xB7, 0])
    assert not eng_ref.prepare(unused)["unspecified"]
    steep = eng_ref.Bank(1 | 0x0F << 8 | 1 << 24, base.kc, base.d, base.a, base.b)
    assert steep.sigma[:2] == [31, 0] and eng_ref.prepare(steep)["unspecified"]


def random_extended_bank(rng, code):
    """Random bank with negative feedforward positions and scales above 15."""
    sigma = [rng.randint(0, 20)]
    for _ in range(3):
        sigma.append(min(31, max(0, sigma[-1] + rng.randint(-3, 4))))
    cfg = code
    for i, s in enumerate(sigma):
        cfg |= (s & 0xF) << (8 + 4 * i) | (s >> 4) << (24 + i)
    kc = [eng_ref.random_word(rng, 1, 3), eng_ref.random_word(rng, 3, 12)]
    d = [eng_ref.random_word(rng, 5, 16) for _ in range(4)]
    a = [eng_ref.random_word(rng, -8 + sigma[i] // 4, 14) for i in range(4)]
    b = [eng_ref.random_word(rng, -8 + sigma[i] // 4, 14) for i in range(4)]
    return eng_ref.Bank(cfg, kc, d, a, b)


def test_matches_the_model_engine():
    """Two engines written from the specification agree on every field."""
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
    from hkmodel import loop

    rng = random.Random(11)
    outcomes = set()
    for number in range(60):
        bank = random_extended_bank(rng, number % 4) if number % 2 else \
            eng_ref.random_bank(rng, number % 4, wild=number % 3 == 0)
        res = eng_ref.prepare(bank)
        image = dict(zip(["CFG", "KC0", "KC1"] + [f"{n}{i}" for n in "DAB" for i in range(4)],
                         [bank.cfg] + bank.kc + bank.d + bank.a + bank.b))
        cset = loop.prepare(image)
        assert cset.error == res["error"], number
        assert cset.cause == res["cause"], number
        outcomes.add(res["error"])
        if res["unspecified"]:
            continue
        if res["thr"] is not None:
            assert cset.thr == res["thr"], number
        words = [w & 0xFFFFFF for w in eng_ref.word_list(res)]
        model = [int(v) & 0xFFFFFF for table in (cset.f, cset.r, cset.g) for v in table.ravel()]
        model += [int(v) & 0xFFFFFF for v in cset.h]
        assert words == model, number
    assert outcomes == {False, True}


def test_dual_band_centers():
    # Resonator 1 at KC0 + KC1 = 0 turns a quarter per step, so its block of A^8 is
    # the identity. Resonator 2 at KC2 + KC3 = 1 (one digit at position 1) has the
    # block [[-1, -1], [1, 0]] of period 3, so its block of A^8 is A^2 = [[0, 1], [-1, -1]].
    band = 1 << eng_ref.BAND_BIT
    bank = eng_ref.Bank(1, [0, 0], [0, band, 0, 0], [0x81, 0x81, 0, 0], [0] * 4, kc_b=[0x81, 0])
    assert bank.band == [0, 1, 0, 0] and bank.dual()
    res = eng_ref.prepare(bank)
    assert not res["error"]
    f = [row[:4] for row in res["f"][:4]]
    assert f[0][:2] == [ONE, 0] and f[1][:2] == [0, ONE]
    assert f[2][2:] == [0, ONE] and f[3][2:] == [-ONE, -ONE]
    assert f[0][2:] == [0, 0] and f[1][2:] == [0, 0]

    # Without the band bit both resonators sit at KC0 + KC1 and KC2 is ignored
    single = eng_ref.Bank(1, [0, 0], [0] * 4, bank.a, bank.b, kc_b=[0x81, 0])
    block = [row[2:4] for row in eng_ref.prepare(single)["f"][2:4]]
    assert block == [[ONE, 0], [0, ONE]]

    # The band bit and the center words trade places without changing the set
    swapped = eng_ref.Bank(1, [0x81, 0], [band, 0, 0, 0], bank.a, bank.b, kc_b=[0, 0])
    assert eng_ref.prepare(swapped)["f"] == res["f"]


def test_second_center_used_words():
    band = 1 << eng_ref.BAND_BIT
    low = 0x80 | (-9 & 0x3F)
    # Order 4 with a reserved digit in KC3: cause 2 only when resonator 1 or 2 is at band 1
    used = eng_ref.Bank(1, [0, 0], [0, band, 0, 0], [0x81, 0x81, 0, 0], [0] * 4, kc_b=[0x81, low])
    assert eng_ref.prepare(used)["cause"] == eng_ref.CAUSE_POSITION
    for d in ([0] * 4, [0, 0, band, band]):
        ignored = eng_ref.Bank(1, [0, 0], d, used.a, used.b, kc_b=used.kc_b)
        assert not ignored.dual()
        assert eng_ref.prepare(ignored)["cause"] == 0


def test_dual_band_matches_the_model_engine():
    """The reference and the model agree on dual-band banks and on unused second centers."""
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
    from hkmodel import loop

    rng = random.Random(23)
    band = 1 << eng_ref.BAND_BIT
    duals = 0
    for number in range(40):
        single = eng_ref.random_bank(rng, 1 + number % 3)
        bits = [rng.randint(0, 1) for _ in range(4)]
        kc_b = [eng_ref.random_word(rng, 1, 3), eng_ref.random_word(rng, 3, 12)]
        if number % 5 == 4:
            # a digit below the format in KC3
            kc_b[1] = kc_b[1] & 0xFFFF00 | 0x80 | (-9 & 0x3F)
        d = [word | (band if bit else 0) for word, bit in zip(single.d, bits)]
        bank = eng_ref.Bank(single.cfg, single.kc, d, single.a, single.b, kc_b)
        duals += bank.dual()
        res = eng_ref.prepare(bank)
        names = ["CFG", "KC0", "KC1"] + [f"{n}{i}" for n in "DAB" for i in range(4)] + ["KC2", "KC3"]
        image = dict(zip(names, [bank.cfg] + bank.kc + bank.d + bank.a + bank.b + bank.kc_b))
        cset = loop.prepare(image)
        assert cset.error == res["error"], number
        assert cset.cause == res["cause"], number
        if res["unspecified"]:
            continue
        if res["thr"] is not None:
            assert cset.thr == res["thr"], number
        words = [w & 0xFFFFFF for w in eng_ref.word_list(res)]
        model = [int(v) & 0xFFFFFF for table in (cset.f, cset.r, cset.g) for v in table.ravel()]
        model += [int(v) & 0xFFFFFF for v in cset.h]
        assert words == model, number
    assert 10 < duals < 40
