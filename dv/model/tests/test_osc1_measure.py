"""Checks of the OSC1 measurement analysis on synthetic signals and on the models."""

import math
import pathlib
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))

import osc1_measure as om  # noqa: E402
from hkmodel import obs  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402


@pytest.fixture(scope="module")
def image():
    return om.bank().image


# The estimators and their noise

def test_noise_limits_match_white_noise():
    """The spread of each estimate over many noise draws is the one the limits assume."""
    rng = np.random.default_rng(11)
    length, sigma, amplitude, freq, phase = 4096, 0.05, 0.3, 0.2137, 0.7
    density = 2 * sigma ** 2
    limits = om.noise_limits(density, amplitude, length)
    n = np.arange(length) - (length - 1) / 2
    errors = []
    for _ in range(300):
        z = amplitude * np.sin(2 * np.pi * freq * n + phase) + rng.normal(0, sigma, length)
        found = om.measure_real(z, freq)
        errors.append((found.freq - freq, found.amplitude / amplitude - 1,
                       om.wrap(found.phase - phase)))
    spread = np.std(np.array(errors), axis=0)
    expected = np.array([limits.freq, limits.amplitude, limits.phase]) / om.SIGMAS
    assert np.all(np.abs(spread / expected - 1) < 0.2), (spread, expected)


def test_clean_tone_is_measured_exactly():
    length = om.WINDOW
    expected = om.Expected(9831 / length, 0.25, 1.2)
    n = np.arange(length) - (length - 1) / 2
    found = om.measure_real(expected.amplitude * np.sin(2 * np.pi * expected.freq * n + 1.2),
                            expected.freq)
    assert abs(found.freq - expected.freq) * length < 1e-5
    assert found.amplitude == pytest.approx(0.25, rel=1e-7)
    assert abs(om.wrap(found.phase - 1.2)) < 1e-7


def test_amplifier_taps_match_the_testbench_formula():
    taps = om.amplifier_taps()
    assert len(taps) == 257
    assert taps.sum() == pytest.approx(1.0)
    assert np.allclose(taps, taps[::-1])
    assert om.amplifier_gain(0.0) == pytest.approx(1.0)

    # The passband ripple is below 0.01 dB where the images sit, and the gain is divided out
    assert all(abs(om.amplifier_gain(f) - 1) < 1e-3 for f in np.linspace(0, 0.005, 11))
    assert abs(om.amplifier_gain(0.05)) < 1e-4


def test_envelope_gives_the_tone_in_the_bitstream():
    count = 20000
    freq, amplitude, phase = 0.1013, 0.08, -2.2
    t = np.arange(count)
    z = amplitude * np.sin(2 * np.pi * freq * t + phase)
    carrier = 0.1
    found = om.measure_envelope(om.envelope(z, carrier), carrier, freq, om.AMP_HALF)
    middle = om.AMP_HALF + (count - 2 * om.AMP_HALF - 1) / 2
    assert abs(found.freq - freq) * count < 1e-4
    assert found.amplitude == pytest.approx(amplitude, rel=1e-5)
    assert abs(om.wrap(found.phase - (2 * np.pi * freq * middle + phase))) < 1e-5


@pytest.mark.parametrize("slots", [2, 3])
def test_images_of_a_slot_tone(slots):
    """A tone on every N-th sample has N images of amplitude A/N at the phases given."""
    plan = om.plan(f"osc1_tone_measure_n{slots}")
    count = plan.slots * 8192 + 4000
    stream = om.synthetic_bitstream(plan, plan.words, count)
    first = 2000
    z = stream[first:first + plan.slots * 8192]
    middle = first + (len(z) - 1) / 2
    for s, regs in enumerate(plan.words):
        alone = om.Plan("alone", slots, plan.tones, starts=plan.starts)
        alone_words = [regs if k == s else of.program_tone(0.3, 0.0) for k in range(slots)]
        z = om.synthetic_bitstream(alone, alone_words, count)[first:first + slots * 8192]
        for j, expected in om.slot_images(regs, plan.start_of(s), middle, slots):
            c = om.phasor(z, expected.freq)
            assert abs(c) == pytest.approx(expected.amplitude, rel=1e-6), (s, j)
            assert abs(om.wrap(np.angle(c) + np.pi / 2 - expected.phase)) < 1e-6, (s, j)


# Checks on the bit-exact model

@pytest.mark.parametrize("name", [f"osc1_tone_measure_n{n}" for n in (1, 2, 3)])
def test_tones_of_the_bit_exact_model(name, image, capsys):
    plan = om.plan(name)
    assert om.analyse(plan, om.model_bits(plan, image), image) == []
    out = capsys.readouterr().out
    assert out.count(" ok") == plan.slots * (1 + plan.slots)


def test_tone_check_sees_a_wrong_tone(image):
    """The float loop run with slot 1 a degree late fails that slot and its images only."""
    plan = om.plan("osc1_tone_measure_n2")
    tones = list(plan.tones)
    tones[1] = (tones[1][0], tones[1][1], tones[1][2] + math.radians(1))
    wrong = om.Plan(plan.name, plan.slots, tones, starts=plan.starts)
    run = om.float_run(wrong, image)
    rows = om.check_tones(run.y, plan, image, om.float_run(plan, image))
    assert sorted(row.label for row in rows if not row.ok) == [
        "slot 1", "slot 1 image 0", "slot 1 image 1"]


def test_multitone_of_the_bit_exact_model(image, capsys):
    plan = om.plan("osc1_multitone")
    assert om.analyse(plan, om.model_bits(plan, image), image) == []
    assert capsys.readouterr().out.count(" ok") == 3


# Observation path

def test_obs_start_of_one_lane():
    """With one lane, a START in cycle a measures from sample t_out(a + 1) + 1."""
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, size=4000)
    unit = obs.ObsModel(lanes=1)
    setup = obs.Setup(om.OBS_TONE_STEP * om.GRID, 4, 15)
    a = 37
    for cycle in range(3000):
        start = [1, 0] if cycle == a else [0, 0]
        unit.step(cycle, int(bits[cycle + 1]), 0, start, [setup, setup])
    (_, _, result), = unit.finished
    assert om.obs_first_sample(a + 1) == a + 2
    assert result == obs.power(bits[om.obs_first_sample(a + 1):], setup.ftw, 4, 16)


def test_obs_of_the_bit_exact_model(image, capsys):
    plan = om.plan("osc1_obs_tone")
    bits = om.model_bits(plan, image)
    assert om.analyse(plan, bits, image) == []
    out = capsys.readouterr().out
    assert "tone reading" in out and "FAIL" not in out

    # A result one LSB off fails
    starts = om.model_obs_starts(plan)
    first = obs.power(bits[starts[0]:], om.OBS_SETUPS[0].ftw, om.OBS_RATIO_LOG2, om.OBS_LENGTH)
    second = obs.power(bits[starts[1]:], om.OBS_SETUPS[1].ftw, om.OBS_RATIO_LOG2, om.OBS_LENGTH)
    assert om.analyse(plan, bits, image, starts, [first, second]) == []
    assert om.analyse(plan, bits, image, starts, [first + 1, second]) == ["channel 0 POWER"]


# Files of the top-level tests

def test_top_level_files_and_the_dump_check(tmp_path, capsys):
    """The observation test's scenario and its check on a dump equal to the expected lanes."""
    assert om.make("osc1_obs_tone", 7, tmp_path) == 0
    record = om.json.loads((tmp_path / "plan.json").read_text())
    assert len(record["powers"]) == 2 and len(record["obs_starts"]) == 2
    assert (tmp_path / "check.sh").stat().st_mode & 0o100

    lines = (tmp_path / "stim.txt").read_text().splitlines()
    dump = [f"{c} {line.split()[2]} {line.split()[3]}" for c, line in enumerate(lines)]
    (tmp_path / "lanes.txt").write_text("\n".join(dump) + "\n")
    assert om.check("osc1_obs_tone", tmp_path) == 0

    # One sample flipped inside the tone channel's measurement changes its POWER
    s0 = record["obs_starts"][0] + record["first_cycle"] + 100
    level = int(lines[s0].split()[2])
    dump[s0] = f"{s0} {1 - level} {lines[s0].split()[3]}"
    (tmp_path / "lanes.txt").write_text("\n".join(dump) + "\n")
    capsys.readouterr()
    assert om.check("osc1_obs_tone", tmp_path) == 1
    assert "channel 0 POWER" in capsys.readouterr().out


def test_overload_and_the_tones_back(tmp_path, capsys):
    """Overload restarts that reload the slots, and the check of a dump after the swap."""
    assert om.make("osc1_overload_tone", 136, tmp_path) == 0
    out = capsys.readouterr().out
    assert "0 wrong  ok" in out and "FAIL" not in out
    record = om.json.loads((tmp_path / "plan.json").read_text())
    assert record["overloads"] > 0 and record["last_restart"] == record["swap"]
    assert all(t % 3 == s and 0 <= t - record["swap"] < 3 for s, t in record["starts"])

    lines = (tmp_path / "stim.txt").read_text().splitlines()
    dump = [f"{c} {line.split()[2]} {line.split()[3]}" for c, line in enumerate(lines)]
    (tmp_path / "lanes.txt").write_text("\n".join(dump) + "\n")
    assert om.check("osc1_overload_tone", tmp_path) == 0
    assert "recovery 0 samples" in capsys.readouterr().out

    # A sample wrong 100 samples after the swap leaves the bits apart for 101
    c = record["first_cycle"] + record["swap"] + 100
    dump[c] = f"{c} {1 - int(lines[c].split()[2])} {lines[c].split()[3]}"
    (tmp_path / "lanes.txt").write_text("\n".join(dump) + "\n")
    assert om.check("osc1_overload_tone", tmp_path) == 1
    out = capsys.readouterr().out
    assert "recovery 101 samples" in out and "failing: recovery" in out
