import math
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import coef, osc  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

TONES = [(0.3, 0.5, math.pi / 2), (0.3004, 0.3, 0.4), (0.3008, 0.25, -2.0)]
COUNT = 1 << 15
FREQ_BINS = 0.01
AMPLITUDE_DB = 0.1
PHASE_RAD = 0.01


@pytest.fixture(scope="module")
def butter6():
    return coef.design_bank("butter", 0.3, 0.02, 6)


@pytest.mark.parametrize("slots", [1, 2, 3])
def test_bit_exact_tone_per_slot(butter6, slots):
    """Every slot's tone in the bit-exact bitstream against the linear model."""
    words = [of.program_tone(*spec) for spec in TONES[:slots]]
    starts = [(s, 48 + s) for s in range(slots)]
    bits, model = osc.run(butter6.image, words, slots, 48 + slots * COUNT, starts=starts,
                          swap_at=20)
    assert model.overload_count == 0
    errors = []
    for s, regs in enumerate(words):
        expected = of.slot_tone(regs)
        measured = of.measure_tone(bits[48 + s::slots][:COUNT].astype(float), expected.freq)
        freq_error = abs(measured.freq - expected.freq) * COUNT
        amplitude_error = 20 * math.log10(measured.amplitude / expected.amplitude)
        phase_error = (measured.phase - expected.phase + math.pi) % (2 * math.pi) - math.pi
        if (freq_error >= FREQ_BINS or abs(amplitude_error) >= AMPLITUDE_DB
                or abs(phase_error) >= PHASE_RAD):
            errors.append(f"slot {s}: {freq_error:.4f} bins, {amplitude_error:+.3f} dB, "
                          f"{phase_error:+.4f} rad")
    assert not errors, "; ".join(errors)
