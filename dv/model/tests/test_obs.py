"""Self-checks of the observation path model."""

import math
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import obs  # noqa: E402


def square_wave(freq, count, phase=0.0):
    n = np.arange(count)
    return np.where(np.cos(2 * math.pi * freq * n + phase) >= 0, 1, 0)


# LO table

def test_table_ends():
    assert obs.TAB[0] == 32767
    assert obs.TAB[255] == 101
    assert all(a >= b for a, b in zip(obs.TAB, obs.TAB[1:]))


def test_sine_is_cosine_a_quarter_turn_back():
    for p in range(1024):
        assert obs.lo(p)[1] == obs.lo((p - 256) % 1024)[0]


def test_lo_magnitude_is_one_within_rounding():
    for p in range(1024):
        c, s = obs.lo(p)
        assert abs(math.hypot(c, s) - 2 ** 15) < 1.5


# CIC and power arithmetic

def test_example_of_the_specification():
    assert obs.power([1] * obs.span(4, 1), 0, 4, 1) == 0x00003FFF27DA0000


@pytest.mark.parametrize("ratio_log2", range(obs.RATIO_MIN, obs.RATIO_MAX + 1))
def test_cic_matches_the_impulse_response(ratio_log2):
    rng = np.random.default_rng(ratio_log2)
    length = 2 if ratio_log2 >= 9 else 5
    y = rng.integers(0, 2, size=obs.span(ratio_log2, length))
    v_i, v_q = obs.mix(y, int(rng.integers(0, 1 << 32)))
    count = length + obs.WARMUP
    assert obs.cic(v_i, ratio_log2, count) == obs.cic_direct(v_i, ratio_log2, count)
    assert obs.cic(v_q, ratio_log2, count) == obs.cic_direct(v_q, ratio_log2, count)


def test_largest_cic_output_is_exact():
    # Decisions that follow the LO sign drive |vI| to its largest value on every sample
    ratio_log2, length = obs.RATIO_MAX, 2
    count = length + obs.WARMUP
    p = (np.arange(obs.span(ratio_log2, length)) * (5 << 22) >> 22) & 1023
    y = np.where(obs.COS[p] >= 0, 1, 0)
    v_i, _ = obs.mix(y, 5 << 22)
    c = obs.cic(v_i, ratio_log2, count)
    assert c == obs.cic_direct(v_i, ratio_log2, count)
    assert max(abs(value) for value in c) < 32767 << 50
    assert max(abs(value) for value in c) > 1 << 60


def test_normalized_samples_stay_inside_24_bits():
    for ratio_log2 in range(obs.RATIO_MIN, obs.RATIO_MAX + 1):
        largest = obs.normalize(32767 << (5 * ratio_log2), ratio_log2)
        smallest = obs.normalize(-32767 << (5 * ratio_log2), ratio_log2)
        assert largest == 8388352 and smallest == -8388352
        assert largest < 1 << (obs.U_BITS - 1)


def test_power_at_the_largest_settings_does_not_wrap():
    # All +1 at FTW 0 and r = 10 gives the largest term, on every decimated sample
    u_i, u_q = obs.decimated([1] * obs.span(obs.RATIO_MAX, 1), 0, obs.RATIO_MAX, 1)
    term = u_i[0] ** 2 + u_q[0] ** 2
    assert u_i[0] == 8388352
    assert term * obs.LENGTH_MAX < 1 << 63
    assert 32767 ** 2 * 2 * (1 << 16) * obs.LENGTH_MAX < 1 << 63


# Known tones

def test_square_wave_on_the_lo_gives_its_fundamental():
    # The fundamental of a +-1 square wave has amplitude 4/pi, so its power is 8/pi^2.
    # The LO amplitude and the CIC gain at zero offset are one within table rounding.
    ratio_log2, length = 6, 64
    freq = 100 / 1024
    y = square_wave(freq, obs.span(ratio_log2, length), 0.3)
    result = obs.power(y, 100 << 22, ratio_log2, length)
    measured = result / (length * 2 ** 45)
    assert measured == pytest.approx(8 / math.pi ** 2, rel=2e-3)


def quarter_rate(count):
    # +1 +1 -1 -1 holds only the tone at fs/4, with amplitude sqrt(2) and power 1
    return np.resize([1, 1, 0, 0], count)


def test_quarter_rate_tone_has_unit_power():
    ratio_log2, length = 5, 100
    result = obs.power(quarter_rate(obs.span(ratio_log2, length)), 256 << 22, ratio_log2, length)
    assert result / (length * 2 ** 45) == pytest.approx(1.0, rel=2e-4)


def test_tone_on_a_cic_null_is_rejected():
    ratio_log2, length = 6, 64
    y = quarter_rate(obs.span(ratio_log2, length))
    on_null = obs.power(y, (256 + 1024 // 64) << 22, ratio_log2, length)
    on_tone = obs.power(y, 256 << 22, ratio_log2, length)
    assert on_null < on_tone * 1e-8


def test_channel_sees_power_around_its_own_frequency_only():
    ratio_log2, length = 7, 32
    y = quarter_rate(obs.span(ratio_log2, length))
    near = obs.power(y, 256 << 22, ratio_log2, length)
    far = obs.power(y, 450 << 22, ratio_log2, length)
    assert far < near * 1e-8


# Cycle model

def run_cycles(model, cycles, starts=(), restarts=(), setups=None, decisions=0xF):
    setups = setups or [obs.Setup(), obs.Setup()]
    seen = []
    for cycle in range(cycles):
        start = [int((cycle, 0) in starts), int((cycle, 1) in starts)]
        seen.append(model.step(cycle, decisions, int(cycle in restarts), start, setups))
    return seen


def test_example_timing():
    assert obs.end_offset(6, 16) == 368


@pytest.mark.parametrize("lanes", [1, 2, 4])
def test_busy_from_the_cycle_after_the_start_to_the_end(lanes):
    model = obs.ObsModel(lanes)
    setups = [obs.Setup(0, 4, 0), obs.Setup(0, 5, 2)]
    seen = run_cycles(model, 800, starts={(10, 0), (20, 1)}, setups=setups)
    end0 = 10 + obs.end_offset(4, 1, lanes)
    busy0 = [cycle for cycle, outputs in enumerate(seen) if outputs[0][0]]
    assert busy0 == list(range(11, end0 + 1))
    assert [cycle for cycle, outputs in enumerate(seen) if outputs[0][3]] == [end0]
    assert seen[end0 + 1][0][:3] == (0, 1, 0)
    assert seen[end0 + 1][0][4] == 0x00003FFF27DA0000
    assert seen[end0][0][4] == 0


def test_start_while_busy_abandons_the_running_measurement():
    model = obs.ObsModel()
    seen = run_cycles(model, 400, starts={(10, 0), (50, 0)})
    end = 50 + obs.end_offset(4, 1)
    assert [c for c, outputs in enumerate(seen) if outputs[0][3]] == [end]
    assert all(outputs[0][1] == 0 and outputs[0][2] == 0 for outputs in seen[:end + 1])


def test_restart_aborts_and_a_start_in_its_cycle_wins():
    model = obs.ObsModel()
    seen = run_cycles(model, 400, starts={(10, 0), (30, 0), (30, 1)}, restarts={20, 30})
    assert seen[21][0][:3] == (0, 0, 1)
    assert seen[21][1][:3] == (0, 0, 0)
    assert seen[31][0][:3] == (1, 0, 0)
    assert seen[31][1][:3] == (1, 0, 0)
    end = 30 + obs.end_offset(4, 1)
    assert seen[end + 1][0][:3] == (0, 1, 0)


def test_start_in_the_end_cycle_leaves_no_result():
    model = obs.ObsModel()
    end = 10 + obs.end_offset(4, 1)
    seen = run_cycles(model, end + 200, starts={(10, 0), (end, 0)})
    assert seen[end][0][3] == 0
    assert seen[end + 1][0][:3] == (1, 0, 0)
    assert model.finished[0][1].start_cycle == end


def test_start_with_a_load_on_a_busy_channel_leaves_aborted_clear():
    model = obs.ObsModel()
    end = 111 + obs.end_offset(6, 21)
    seen = run_cycles(model, end + 5, starts={(10, 0), (111, 0)}, restarts={111},
                      setups=[obs.Setup(0, 6, 20), obs.Setup()])
    assert all(outputs[0][0] for outputs in seen[11:112])
    assert all(outputs[0][:3] == (1, 0, 0) for outputs in seen[112:end + 1])
    assert seen[end + 1][0][:3] == (0, 1, 0)
    assert model.finished[0][1].start_cycle == 111


# Registers

class Write:
    def __init__(self, addr, data):
        self.write = True
        self.addr = addr
        self.data = data
        self.strobe = 0xF


def test_setup_written_while_busy_waits_for_the_next_start():
    regs = obs.ObsRegisters()
    setup = obs.BASE + obs.SETUP
    ftw = obs.BASE + obs.FTW
    assert not regs.access(Write(setup, 6 | 20 << 16), 0)
    regs.step(0, False)
    assert not regs.access(Write(obs.BASE + obs.CTRL, 1), 1)
    regs.step(1, False)
    assert regs.unit.channels[0].busy

    # accepted while busy, the running measurement keeps r 6 and L 21
    assert not regs.access(Write(setup, 4 | 2 << 16), 2)
    regs.step(2, False)
    assert not regs.access(Write(ftw, 5 << 22), 3)
    regs.step(3, False)
    assert regs.access(Write(setup, 11), 4)
    regs.step(4, False)
    run = regs.unit.channels[0].run
    assert (run.ftw, run.ratio_log2, run.length) == (0, 6, 21)
    assert (regs.setup[0], regs.ftw[0]) == (4 | 2 << 16, 5 << 22)

    # a START while busy restarts on the new setup
    assert not regs.access(Write(obs.BASE + obs.CTRL, 1), 5)
    regs.step(5, False)
    run = regs.unit.channels[0].run
    assert (run.start_cycle, run.ftw, run.ratio_log2, run.length) == (5, 5 << 22, 4, 3)


# Rough guide and the FFT tolerance

def test_all_ones_at_zero_reads_twice_the_stream_power():
    assert obs.power([1] * obs.span(4, 1), 0, 4, 1) / 2 ** 45 == pytest.approx(2.0, rel=1e-3)


@pytest.mark.parametrize("ratio_log2", range(obs.RATIO_MIN, obs.RATIO_MAX + 1))
def test_cic_noise_bandwidth(ratio_log2):
    ratio = 1 << ratio_log2
    taps = np.ones(1)
    for _ in range(obs.ORDER):
        taps = np.convolve(taps, np.ones(ratio))
    bandwidth = float(np.sum(taps ** 2) / np.sum(taps) ** 2 * ratio)
    assert round(bandwidth, 3) in (0.430, 0.431)


def test_tolerance_examples_of_the_specification():
    rounding = obs.rounding_bound(10 ** 8 * 64, 64)
    assert 2 * rounding == pytest.approx(0.00028, abs=5e-6)
    assert obs.warmup_weight(64) == pytest.approx(0.0735, abs=5e-5)
    tolerance = obs.ratio_tolerance_db((0, 0.005), (rounding, rounding), (64, 64))
    assert tolerance == pytest.approx(1.51, abs=5e-3)
    rounding = obs.rounding_bound(10 ** 8 * 4096, 4096)
    tolerance = obs.ratio_tolerance_db((0, 0.0005), (rounding, rounding), (4096, 4096))
    assert tolerance == pytest.approx(0.033, abs=5e-4)


def test_fft_comparison_is_not_defined_below_16():
    with pytest.raises(ValueError):
        obs.fft_reference([1] * obs.span(4, 15), 0, 4, 15)


@pytest.mark.parametrize("step", [300, 307])
def test_fft_reference_equals_the_time_mean(step):
    # Parseval: F is the mean of |g|^2 over the block, g written out as the sum it is.
    # With step 307 and N = 20 x 32 the LO does not close on the block.
    rng = np.random.default_rng(step)
    ratio_log2, length = 5, 16
    ftw = step << 22
    y = rng.integers(0, 2, size=obs.span(ratio_log2, length))
    band, spread = obs.fft_reference(y, ftw, ratio_log2, length)
    count = y.size
    taps = obs.cic_taps(ratio_log2) / 2.0 ** (obs.ORDER * ratio_log2)
    signs = 2.0 * y - 1
    g = np.array([sum(taps[i] * signs[(n - i) % count]
                      * np.exp(-2j * np.pi * (n - i) * ftw / 2.0 ** 32)
                      for i in range(taps.size)) for n in range(count)])
    assert band == pytest.approx(float(np.mean(np.abs(g) ** 2)), rel=1e-9)
    assert np.allclose(obs.filtered(y, ftw, ratio_log2, length), g, atol=1e-12)
    assert 0 <= spread < 1


def test_register_matches_its_own_decimation_phase():
    # P is |g|^2 at n = (k + 1) R - 1 for k = 4 .. L + 3, up to the rounding of u
    rng = np.random.default_rng(4)
    ratio_log2, length = 4, 40
    ratio = 1 << ratio_log2
    y = rng.integers(0, 2, size=obs.span(ratio_log2, length))
    result = obs.power(y, 100 << 22, ratio_log2, length)
    u_i, u_q = obs.decimated(y, 100 << 22, ratio_log2, length)
    v_i, v_q = obs.mix(y, 100 << 22)
    exact = [obs.cic_direct(v, ratio_log2, length + obs.WARMUP)[obs.WARMUP:] for v in (v_i, v_q)]
    scale = 2.0 ** (obs.ORDER * ratio_log2 + 15)
    mean = sum((a / scale) ** 2 + (b / scale) ** 2 for a, b in zip(*exact)) / length
    assert obs.register_power(result, length) == pytest.approx(mean, rel=3 * obs.rounding_bound(result, length))
    assert len(u_i) == length and ratio == 16
