import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import coef  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

# Order 4 at OSR 128 around the example tone of 0.1 of the slot rate
CENTER = 0.1
BANDWIDTH = 1 / 256
ORDER = 4
AMPLITUDE_TOLERANCE = 0.01
SLOT_SAMPLES = 10 ** 7
STRIDE = 1000
POINTS = 7


@pytest.fixture(scope="module")
def bank():
    return coef.design_bank("butter", CENTER, BANDWIDTH, ORDER)


def sweep_freqs(center, bandwidth, points):
    return list(np.linspace(center - 0.45 * bandwidth, center + 0.45 * bandwidth, points))


def held_amplitudes(image, freqs, amplitude, slots):
    """Programmed and final amplitude of each tone after SLOT_SAMPLES of its slot.

    At N = 3 the tones share a run, one per slot, so the float loop covers
    three frequencies in one pass.
    """
    results = []
    for first in range(0, len(freqs), slots):
        group = freqs[first:first + slots]
        words = [of.program_tone(f, amplitude) for f in group]
        starts = [(s, 48 + s) for s in range(len(group))]
        run = of.run(image, words, slots, 48 + slots * SLOT_SAMPLES, starts=starts,
                     stride=STRIDE)
        for s, (freq, regs) in enumerate(zip(group, words)):
            expected = of.slot_tone(regs).amplitude
            final = of.envelope_end(run.envelope, s)
            results.append((freq, of.slot_values(regs)[0], expected, final, run.overloads))
    return results


@pytest.mark.parametrize("slots", [1, 3])
@pytest.mark.parametrize("amplitude", [0.25, 0.5])
def test_tone_holds_amplitude_across_band(bank, amplitude, slots):
    """Tones across the band keep their amplitude within 1 % for 1e7 slot samples."""
    errors = []
    for freq, k0, expected, final, overloads in held_amplitudes(
            bank.image, sweep_freqs(CENTER, BANDWIDTH, POINTS), amplitude, slots):
        change = final / expected - 1
        if overloads or abs(change) > AMPLITUDE_TOLERANCE:
            errors.append(f"f {freq:.5f} (k0 {k0:+.2e}): {expected:.4f} to {final:.4f}, "
                          f"{overloads} overloads")
    assert not errors, "; ".join(errors)
