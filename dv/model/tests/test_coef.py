import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import coef, loop  # noqa: E402

# Realized zeros must lie within this distance of the SciPy design, in
# cycles per output sample.
ZERO_TOLERANCE = 0.0005


@pytest.mark.parametrize("order", [4, 6, 8])
@pytest.mark.parametrize("family,center", [("cheby2", 0.4), ("ellip", 0.1)])
def test_realized_zeros(family, center, order):
    realized = coef.design_bank(family, center, 0.01, order)
    assert len(realized.zero_freqs) == order // 2
    assert realized.zero_error <= ZERO_TOLERANCE


@pytest.mark.parametrize("family", coef.FAMILIES)
def test_design_matches_scipy_ntf(family):
    design = coef.band_design(family, 0.2, 0.02, 6)
    freqs = np.linspace(0.01, 0.49, 97)
    c_vec = np.concatenate([[a, b] for a, b in zip(design.alpha, design.beta)])
    ours = coef.ntf_response(design.k, c_vec, [0, 0, 0], freqs)
    z = np.exp(2j * np.pi * freqs)
    reference = np.prod([z - q for q in design.zeros], axis=0) / \
        np.prod([z - p for p in design.poles], axis=0)
    assert np.allclose(ours, reference, rtol=1e-6, atol=1e-9)


def test_scaling_keeps_response():
    design = coef.band_design("ellip", 0.1, 0.01, 6)
    freqs = np.linspace(0.01, 0.49, 61)
    sigma = [3, 5, 7]
    plain = np.concatenate([[a, b] for a, b in zip(design.alpha, design.beta)])
    scaled = np.concatenate([[a * 2.0 ** s, b * 2.0 ** s]
                             for a, b, s in zip(design.alpha, design.beta, sigma)])
    assert np.allclose(coef.ntf_response(design.k, plain, [0, 0, 0], freqs),
                       coef.ntf_response(design.k, scaled, sigma, freqs))


def test_word_encoding_round_trip():
    for value in (0.0, 1.0, -0.375, 1.59375, 3.5, -2.0001):
        realized, word = coef.nearest_word(value)
        assert loop.word_value(word) == pytest.approx(realized)
        assert len(loop.decode_word(word)) <= 3
        assert word >> 24 == 0


def test_bank_image_fields():
    realized = coef.design_bank("butter", 0.3, 0.02, 6)
    image = realized.image
    assert set(image) == set(loop.BANK_FIELDS)
    assert image["CFG"] & 3 == 2
    for i, s in enumerate(realized.sigma):
        assert (image["CFG"] >> (8 + 4 * i)) & 0xF == s
    assert image["D3"] == image["A3"] == image["B3"] == 0
    bank = loop.decode_bank(coef.register_image(image, 1))
    k, a, b, sigma = loop.bank_values(bank)
    assert k == pytest.approx(realized.k)
    assert a == pytest.approx(realized.a)
    assert b == pytest.approx(realized.b)
    assert not realized.prep_error
