import math
import pathlib
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import coef, loop, osc  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

EIGEN_TOLERANCE = 2.0 ** -40
DRIFT_LIMIT = 0.01
DRIFT_SPAN = 10 ** 8
RUN_SAMPLES = 2 * 10 ** 7
STRIDE = 1000


@pytest.fixture(scope="module")
def butter6():
    return coef.design_bank("butter", 0.3, 0.02, 6)


def fixed_words(k1, k0, amplitude=0.5, phase=math.pi / 2):
    """Slot words for a given k1 and k0, each rounded to its word."""
    k1_word = int(round(k1 * 2.0 ** osc.K1_FRAC))
    k0_word = int(round(k0 * 2.0 ** osc.K0_FRAC)) & 0xFFFFFFFF
    k = k1_word / 2.0 ** osc.K1_FRAC + loop.signed(k0_word, 32) / 2.0 ** osc.K0_FRAC
    ic1, ic2 = of.initial_conditions(k, amplitude, phase)
    return osc.SlotRegs(k0=k0_word, k1=k1_word, ic1=int(round(ic1 * 2.0 ** 18)) & 0xFFFFF,
                        ic2=int(round(ic2 * 2.0 ** 18)) & 0xFFFFF)


# The example tone, tones in the Butterworth band with and without k0, the
# setting of Table 3.7 of *Signal generation using high-order delta-sigma
# modulation* (k1 = 2^-12 - 2^-15, k0 = 1e-5) and a high k1
CASES = {
    "example": of.program_tone(0.1, 0.5),
    "band_low": of.program_tone(0.3, 0.5),
    "band_mid": of.program_tone(0.3004, 0.3, 0.4),
    "band_high": of.program_tone(0.3008, 0.25, -2.0),
    "band_k0": of.program_tone(0.3004, 0.3, 0.4, k0=1e-5),
    "table_3_7": fixed_words(2.0 ** -12 - 2.0 ** -15, 1e-5),
    "k1_3_5": fixed_words(3.5, 1e-4),
}


def closed_loop(cset, regs):
    """The two-round oscillator block with y replaced by o2, in exact fractions.

    With the unity STF the decision of a round is the oscillator output plus
    shaped noise, so the linear closed loop takes y(r) = o2(r) and
    y(r+1) = o1(r) + (1 - k) o2(r).
    """
    scale = Fraction(1, 1 << osc.OSC_FRAC)
    k0 = Fraction(loop.signed(regs.k0, osc.K0_W), 1 << osc.K0_FRAC)
    k1 = Fraction(regs.k1, 1 << osc.K1_FRAC)
    next_y = [Fraction(1), 1 - k0 - k1]
    matrix = [[0, 0], [0, 0]]
    for i in range(2):
        row = osc.O1 + i
        g0 = int(cset.g[0][row]) * scale
        g1 = int(cset.g[1][row]) * scale
        for j in range(2):
            matrix[i][j] = (int(cset.f[row][osc.O1 + j]) * scale
                            - g0 * (1 if j == 1 else 0) - g1 * next_y[j])
    return matrix


def eigen_moduli(matrix):
    det = matrix[0][0] * matrix[1][1] - matrix[0][1] * matrix[1][0]
    trace = matrix[0][0] + matrix[1][1]
    if trace * trace < 4 * det:
        return [math.sqrt(det)] * 2, det
    values = np.linalg.eigvals(np.array(matrix, dtype=float))
    return list(np.abs(values)), det


@pytest.mark.parametrize("name", CASES)
def test_closed_loop_eigenvalues(butter6, name):
    """Every slot set's oscillator block keeps the tone: |eigenvalue| = 1 within 2^-40."""
    regs = CASES[name]
    sets = osc.prepare(butter6.image, [regs, regs, regs])
    assert not sets[0].error
    for s, cset in enumerate(sets):
        moduli, det = eigen_moduli(closed_loop(cset, regs))
        excess = float(det - 1) / 2
        assert all(abs(m - 1) <= EIGEN_TOLERANCE for m in moduli), \
            f"slot {s}: |eigenvalue| - 1 = {excess:+.3e}"


def test_rounded_block_drift(butter6):
    """Amplitude drift of the rounded oscillator block over 1e8 samples at N = 1.

    The bit-exact model runs too slowly for 1e8 samples, so the float loop
    computes the oscillator entries at every chain round from the slot's
    rows 8 and 9 of F, G_0 and G_1. We run 2e7 samples and extrapolate a
    straight-line fit of the envelope to 1e8 samples, the span of the
    stability runs of *Signal generation using high-order delta-sigma
    modulation*, section 3.3.2, and allow 1 % over it. The same run with the
    exact oscillator equations is the reference, so the drift that a nonzero
    k0 causes by itself cancels.
    """
    errors = []
    for name in ("band_low", "band_k0"):
        regs = CASES[name]
        cset = osc.prepare(butter6.image, [regs])[0]
        rows = np.zeros((3, 8))
        rows[0] = of.block_rows(cset)
        start = [(0, 48)]
        rounded = of.run(butter6.image, [regs], 1, RUN_SAMPLES, starts=start, stride=STRIDE,
                         rows=rows)
        exact = of.run(butter6.image, [regs], 1, RUN_SAMPLES, starts=start, stride=STRIDE)
        assert rounded.overloads == 0 and exact.overloads == 0, name
        drift = (of.envelope_drift(rounded.envelope, 0, STRIDE, 1, DRIFT_SPAN)
                 - of.envelope_drift(exact.envelope, 0, STRIDE, 1, DRIFT_SPAN))
        if abs(drift) > DRIFT_LIMIT:
            errors.append(f"{name}: {100 * drift:+.2f} % per 1e8 samples")
    assert not errors, "; ".join(errors)


@pytest.mark.parametrize("name", ["band_low", "band_k0"])
def test_bit_exact_oscillator_follows_resonator(butter6, name):
    """The chain states of the bit-exact model keep o1 and o2 of the exact resonator.

    The reference runs o1(n+1) = o1(n) - k1 o2(n) - k0 y(n), o2(n+1) = o2(n) +
    o1(n+1) in floating point on the model's own decisions, so only the
    rounding inside the products of the machine can separate the two.
    """
    regs = CASES[name]
    start, count = 48, 20000
    model = osc.OscModel()
    image = dict(butter6.image)
    image.update({"K0_0": regs.k0, "K1_0": regs.k1, "IC1_0": regs.ic1, "IC2_0": regs.ic2})
    assert not model.prepare(image)[0].error
    k0, k1, ic1, ic2 = of.slot_values(regs)
    o1 = o2 = 0.0
    worst = 0.0
    for t in range(count):
        y = model.step(swap=t == 20, osc=(1, 0) if t == start else None)
        view = model.last
        if t == start:
            o1, o2 = ic1, ic2
        if t >= start and view.state is not None:
            scale = 2.0 ** osc.OSC_FRAC
            worst = max(worst, abs(view.state[osc.O1] / scale - o1),
                        abs(view.state[osc.O2] / scale - o2))
        o1 = o1 - k1 * o2 - k0 * y
        o2 = o2 + o1
    assert model.overload_count == 0
    assert worst < 1e-10, worst
