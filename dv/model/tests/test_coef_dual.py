"""Dual-band banks: design, quantization and preparation."""
import pathlib
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "eng"))

from hkmodel import coef, loop  # noqa: E402
import eng_ref  # noqa: E402

ZERO_TOLERANCE = 0.0005
POINTS = [("butter", (0.15, 0.35), 8), ("cheby1", (0.2, 0.23), 8), ("butter", (0.05, 0.45), 4)]


@pytest.fixture(scope="module", params=POINTS, ids=lambda p: f"{p[0]}_{p[1][0]}_{p[2]}")
def point(request):
    family, centers, order = request.param
    return coef.design_dual_bank(family, centers, (0.01, 0.01), order), centers


def test_halves_multiply():
    design = coef.dual_design("cheby1", (0.2, 0.23), (0.01, 0.01), 6)
    assert design.band == [0, 0, 1]
    freqs = np.linspace(0.01, 0.49, 97)
    z = np.exp(2j * np.pi * freqs)
    product = np.ones_like(z)
    for center, order in ((0.2, 4), (0.23, 2)):
        half = coef.band_design("cheby1", center, 0.01, order)
        product *= np.prod([z - q for q in half.zeros], axis=0) / \
            np.prod([z - p for p in half.poles], axis=0)
    c_vec = np.concatenate([[a, b] for a, b in zip(design.alpha, design.beta)])
    ours = coef.ntf_response(design.k, c_vec, [0, 0, 0], freqs)
    assert np.allclose(ours, product, rtol=1e-6, atol=1e-9)


def test_narrowing_lowers_out_of_band_gain():
    freqs = np.linspace(0.0, 0.5, 2001)
    peaks = []
    for step in (0, 2, 4):
        design = coef.dual_design("cheby1", (0.2, 0.23), (0.01, 0.01), 8, narrowing=step)
        c_vec = np.concatenate([[a, b] for a, b in zip(design.alpha, design.beta)])
        peaks.append(np.abs(coef.ntf_response(design.k, c_vec, [0] * 4, freqs)).max())
        assert design.bandwidths == (0.01, 0.01)
        assert design.design_bandwidths[0] == pytest.approx(0.01 * (1 - 0.1 * step))
    assert peaks[0] > peaks[1] > peaks[2] > 1.0


def test_dual_bank_image(point):
    realized, centers = point
    image = realized.image
    m = realized.design.order // 2
    assert set(image) == set(loop.RECORD_FIELDS)
    bank = loop.decode_bank(image)
    assert bank.band[:m] == realized.design.band
    assert bank.dual and not realized.prep_error and realized.narrowing == 0
    k, a, b, _ = loop.bank_values(bank)
    assert k == pytest.approx(realized.k)
    assert a == pytest.approx(realized.a) and b == pytest.approx(realized.b)


def test_dual_zeros(point):
    realized, centers = point
    assert realized.zero_error <= ZERO_TOLERANCE
    for freq, band in zip(sorted(realized.zero_freqs), sorted(realized.design.band)):
        assert abs(freq - centers[band]) <= 0.005


def test_dual_engine_matches_matrix_powers(point):
    realized, _ = point
    m = realized.design.order // 2
    a_mat, b_vec, _ = coef.state_space(realized.k, [0] * m, [0] * m, realized.sigma)
    c_vec = np.concatenate([[x, y] for x, y in zip(realized.a, realized.b)])
    cset = loop.prepare(realized.image)
    one = 1 << loop.FRAC
    tolerance = 8.0 / one
    n = 2 * m
    assert np.allclose(cset.f[:n, :n] / one, np.linalg.matrix_power(a_mat, 8), atol=tolerance)
    h = [c_vec @ np.linalg.matrix_power(a_mat, t) @ b_vec for t in range(15)]
    assert np.allclose(cset.h / one, h, atol=tolerance)


def test_bank_file_round_trip(point, tmp_path):
    realized, _ = point
    path = tmp_path / "bank.txt"
    path.write_text(coef.format_image(realized.image, "dual"))
    assert coef.read_image(path) == realized.image
    single = coef.design_bank("butter", 0.3, 0.02, 6).image
    assert "KC2" not in coef.format_image(single, "single")


def read_records(name):
    return loop.read_bank_records(ROOT / "dv" / "tests" / "cases" / name)


def test_dual_bank_files_match_engine_reference():
    """The model and the engine reference of the engine tests agree on every dual bank file."""
    banks = {**read_records("loop_banks_dual.txt"), **read_records("loop_banks_dual_error.txt")}
    for name, image in banks.items():
        bank = eng_ref.Bank(image["CFG"], [image["KC0"], image["KC1"]],
                            [image[f"D{i}"] for i in range(4)], [image[f"A{i}"] for i in range(4)],
                            [image[f"B{i}"] for i in range(4)], kc_b=[image["KC2"], image["KC3"]])
        res = eng_ref.prepare(bank)
        cset = loop.prepare(image)
        assert cset.cause == res["cause"], name
        if res["unspecified"]:
            continue
        words = [w & 0xFFFFFF for w in eng_ref.word_list(res)]
        model = [int(v) & 0xFFFFFF for table in (cset.f, cset.r, cset.g) for v in table.ravel()]
        model += [int(v) & 0xFFFFFF for v in cset.h]
        assert words == model, name
        assert res["thr"] is None or res["thr"] == cset.thr, name
