import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import coef, osc  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

SAMPLES = 6000


@pytest.fixture(scope="module")
def butter6():
    return coef.design_bank("butter", 0.3, 0.02, 6)


def slot_run(image, words, slots, starts, stops):
    bits, model = osc.run(image, words, slots, SAMPLES, starts=starts, stops=stops, swap_at=20)
    return bits, model


@pytest.mark.parametrize("k0_word", [0x04000000, 0xFC000000, 0x00000400])
@pytest.mark.parametrize("stopped_at", [None, 451])
def test_stopped_slot_is_the_idle_modulator(butter6, k0_word, stopped_at):
    """A stopped slot gives the bits of the same slot with K0 = 0, bit for bit.

    Slot 1 either never starts or runs a tone and stops at sample 451. Its
    bank words hold a large K0 (0.25 or -0.25) or a small one, and the
    reference holds K0 = 0 with the other words unchanged, so every
    difference comes from k0 terms that the stopped slot still carries.
    """
    tone = of.program_tone(0.3004, 0.3, 0.4)
    loaded = osc.SlotRegs(k0=k0_word, k1=tone.k1, ic1=tone.ic1, ic2=tone.ic2)
    clean = osc.SlotRegs(k0=0, k1=tone.k1, ic1=tone.ic1, ic2=tone.ic2)
    other = of.program_tone(0.3, 0.5)
    starts = [(0, 48)] + ([(1, 49)] if stopped_at else [])
    stops = [(1, stopped_at)] if stopped_at else []
    bits, _ = slot_run(butter6.image, [other, loaded], 2, starts, stops)
    reference, _ = slot_run(butter6.image, [other, clean], 2, starts, stops)
    first = stopped_at or 21
    differ = [t for t in range(first, SAMPLES, 2) if bits[t] != reference[t]]
    assert not differ, f"{len(differ)} samples of slot 1 differ, first at {differ[0]}"

    # While slot 1 runs with k0 = 0.25 it overloads and restarts slot 0 too
    if stopped_at is None:
        assert np.array_equal(bits[0::2], reference[0::2])
