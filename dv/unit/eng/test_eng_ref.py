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
