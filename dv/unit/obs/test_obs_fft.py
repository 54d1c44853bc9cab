"""Register ratio against the CIC-weighted periodogram, order-8 loop, several lengths."""

import math
import pathlib
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hkmodel import floatloop, loop, obs  # noqa: E402

BANK = "cheby1_0.4_0.01_8"
TONE_STEP = 410             # tone and channel 0 on the LO grid, 0.4004 of the output rate
NOISE_STEP = 307            # channel 1 in the shaped noise
RATIO_LOG2 = 7
AMPLITUDE = 10 ** (-10 / 20)
SETTLE = 50000
PHASES = 8


def bank_values():
    fields = "CFG KC0 KC1 D0 D1 D2 D3 A0 A1 A2 A3 B0 B1 B2 B3".split()
    path = ROOT / "dv" / "tests" / "cases" / "loop_banks_points.txt"
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == BANK:
            image = dict(zip(fields, (int(word, 16) for word in words[1:])))
            return loop.bank_values(loop.decode_bank(image))
    raise LookupError("bank %s not in %s" % (BANK, path.name))


def channel(decisions, step, length):
    ftw = step << 22
    result = obs.power(decisions, ftw, RATIO_LOG2, length)
    band, spread = obs.fft_reference(decisions, ftw, RATIO_LOG2, length)
    return obs.register_power(result, length), band, spread, obs.rounding_bound(result, length)


@pytest.mark.parametrize("length", [16, 64, 512])
def test_ratio_agrees_with_the_fft(length):
    k, a, b, sigma = bank_values()
    rng = np.random.default_rng(length)
    count = obs.span(RATIO_LOG2, length)
    misses = []
    for trial in range(PHASES):
        # Channel 1 starts by its own write, so its samples begin 8 to 71 samples later
        gap = 8 + int(rng.integers(0, 64))
        n = np.arange(SETTLE + count + gap)
        phase = 2 * math.pi * trial / PHASES
        x = AMPLITUDE * np.cos(2 * math.pi * (TONE_STEP << 22) / 2.0 ** 32 * n + phase)
        run = floatloop.run_real(k, a, b, sigma, x)
        assert not run.blown and run.restarts == 0, "loop overloaded"
        y = run.y

        reg0, band0, spread0, rounding0 = channel(y[SETTLE:SETTLE + count], TONE_STEP, length)
        start = SETTLE + gap
        reg1, band1, spread1, rounding1 = channel(y[start:start + count], NOISE_STEP, length)
        tolerance = obs.ratio_tolerance_db((spread0, spread1), (rounding0, rounding1),
                                           (length, length))
        from_registers = 10 * math.log10(reg0 / reg1)
        difference = from_registers - 10 * math.log10(band0 / band1)
        print("L %d phase %d: registers %.3f dB, difference %.3f dB, tolerance %.3f dB, "
              "spreads %.4f %.4f" % (length, trial, from_registers, difference, tolerance,
                                     spread0, spread1))
        if abs(difference) > tolerance:
            misses.append("phase %d: %.3f dB against %.3f dB" % (trial, difference, tolerance))
    assert not misses, "L %d: %s" % (length, ", ".join(misses))
