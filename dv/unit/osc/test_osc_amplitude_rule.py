import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import coef  # noqa: E402
from test_osc_tone_sweep import AMPLITUDE_TOLERANCE, held_amplitudes, sweep_freqs  # noqa: E402

CENTER = 0.1
BANDWIDTH = 1 / 256
POINTS = 5


# Safe amplitudes at OSR 128: 0.5 at order 4 and 0.25 at order 6 (*Signal
# generation using high-order delta-sigma modulation*, section 3.3.3)
@pytest.mark.parametrize("order,amplitude", [(4, 0.5), (6, 0.25)])
def test_safe_amplitude_by_order(order, amplitude):
    bank = coef.design_bank("butter", CENTER, BANDWIDTH, order)
    errors = []
    for freq, k0, expected, final, overloads in held_amplitudes(
            bank.image, sweep_freqs(CENTER, BANDWIDTH, POINTS), amplitude, 1):
        if overloads or abs(final / expected - 1) > AMPLITUDE_TOLERANCE:
            errors.append(f"f {freq:.5f} (k0 {k0:+.2e}): {expected:.4f} to {final:.4f}, "
                          f"{overloads} overloads")
    assert not errors, "; ".join(errors)
