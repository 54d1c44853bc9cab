#!/usr/bin/env python3
"""Tone, multitone and observation measurements of the OSC1 bitstream."""

import argparse
import json
import math
import pathlib
import sys
import tempfile
from dataclasses import dataclass, field

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))

from hkmodel import coef, floatloop, loop, obs, osc  # noqa: E402
from hkmodel import osc1top as ot  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402

# Bank and tones, at the slot rate
FAMILY, CENTER, BANDWIDTH, ORDER = "butter", 0.3, 0.02, 6
WINDOW = 1 << 15
SETTLE = 256
START = 48
SWAP = 20

# Tones sit on even bins of WINDOW, 80 bins apart, so every window of WINDOW
# or WINDOW / 2 holds whole cycles and the Hann window of one tone has its
# zeros on the others. At order 6 the amplitudes stay at or below the stable
# 0.25 of the specification.
TONES = [(9830, 0.25, math.pi / 2), (9750, 0.2, 0.4), (9910, 0.15, -2.0)]

# Tolerances
SIGMAS = 5.0
PREDICTION_DB = 2.0
NEAR_BINS = 4
SEARCH_BINS = 1.0
SNR_LIMIT_DB = 1.0
NOISE_LIMIT_DB = 2.0
# The testbench takes at most 2^18 cycles, so the DUT gives five windows of
# 2^14 per slot. One window scatters by up to 0.7 dB, and the float reference
# is the mean over many more windows of the same run.
MULTITONE_WINDOW = 1 << 14
MULTITONE_WINDOWS = 5
REFERENCE_WINDOWS = 40

# Amplifier of the testbench (class amplifier of hk_tb_pkg)
AMP_TAPS = 257
AMP_CUTOFF = 0.02
AMP_HALF = AMP_TAPS // 2

# Observation path: LO words on the table grid, at the tone and in the shaped noise
GRID = 1 << 22
OBS_TONE_STEP = 307
OBS_NOISE_STEP = 369
OBS_RATIO_LOG2 = 5
OBS_LENGTH = 1020
OBS_GAP = 8
OBS_AMPLITUDE = 0.25
TABLE_DB = 0.001
DENSITY_POINTS = 1 << 18

# Overload and recovery. With k0 = 0 the models hold slot 0's tone up to an
# amplitude of about 1.15, far above the stable 0.25 of the specification, so
# we program five times that figure, where slot 0 overloads every four rounds.
STABLE_AMPLITUDE = 0.25
OVERLOAD_AMPLITUDE = 5 * STABLE_AMPLITUDE
RECOVERY_LIMIT = 64


# Plans

@dataclass
class Plan:
    name: str
    slots: int
    tones: list
    window: int = WINDOW
    windows: int = 1
    images: bool = True
    snr: bool = False
    obs: bool = False
    overload: bool = False
    starts: list = field(default_factory=list)

    @property
    def words(self):
        return [of.program_tone(tone_bin / WINDOW, amplitude, phase)
                for tone_bin, amplitude, phase in self.tones]

    def start_of(self, slot):
        return dict(self.starts)[slot]

    def first_sample(self, slot):
        """First analysed sample of a slot, SETTLE rounds after its start."""
        return self.start_of(slot) + self.slots * SETTLE

    @property
    def span_first(self):
        """First sample of the output-rate window, once every slot has settled."""
        return max(self.first_sample(s) for s in range(self.slots))

    @property
    def count(self):
        """Samples from reset that cover every window and the amplifier's margin."""
        count = self.span_first + self.slots * self.window * self.windows + AMP_HALF + 1
        if self.obs:
            count = max(count, self.first_sample(0) + OBS_GAP + max(
                obs.span(setup.ratio_log2, setup.length) for setup in OBS_SETUPS))
        return count


def plan(name, starts=None):
    if name.startswith("osc1_tone_measure_n"):
        slots = int(name[len("osc1_tone_measure_n"):])
        result = Plan(name, slots, TONES[:slots])
    elif name == "osc1_multitone":
        result = Plan(name, 3, TONES, window=MULTITONE_WINDOW, windows=MULTITONE_WINDOWS,
                      images=False, snr=True)
    elif name == "osc1_obs_tone":
        tone_bin = OBS_TONE_STEP * WINDOW // 1024
        result = Plan(name, 1, [(tone_bin, OBS_AMPLITUDE, 0.0)], images=False, obs=True)
    elif name == "osc1_overload_tone":
        result = Plan(name, 3, TONES, overload=True)
    else:
        raise ValueError(f"no plan named {name}")
    result.starts = list(starts) if starts else spaced_starts(result.slots, START)
    return result


def spaced_starts(slots, after):
    """A start per slot on its own sample, SPACING apart as oscillator commands must be."""
    starts = []
    time = after
    for s in range(slots):
        time += (s - time % slots) % slots
        starts.append((s, time))
        time += sq.SPACING
    return starts


PLANS = ("osc1_tone_measure_n1", "osc1_tone_measure_n2", "osc1_tone_measure_n3", "osc1_multitone",
         "osc1_obs_tone", "osc1_overload_tone")


def bank():
    return coef.design_bank(FAMILY, CENTER, BANDWIDTH, ORDER)


def realized_of(image):
    return loop.bank_values(loop.decode_bank(image))


def slot_samples(values, plan_, slot, window=0):
    first = plan_.first_sample(slot) + plan_.slots * plan_.window * window
    return np.asarray(values[first:first + plan_.slots * plan_.window:plan_.slots], dtype=float)


# Expected tones

@dataclass
class Expected:
    freq: float         # cycles per sample of the sequence it is measured in
    amplitude: float
    phase: float        # at the middle of the analysis window


def wrap(angle):
    return (angle + math.pi) % (2 * math.pi) - math.pi


def slot_tone(regs, offset, length):
    """A sin(W n + phi) of a slot, with n counted from its start and offset rounds to the window."""
    tone = of.slot_tone(regs)
    middle = offset + (length - 1) / 2
    return Expected(tone.freq, tone.amplitude, tone.phase + 2 * math.pi * tone.freq * middle)


def slot_images(regs, start, middle, slots):
    """Images (W + 2 pi j) / N of a slot's tone in the bitstream, each of amplitude A / N.

    middle is a sample time, possibly between two samples. An image above
    half the output rate is seen folded, sin(2 pi (1 - F) u + pi - phi).
    """
    tone = of.slot_tone(regs)
    out = []
    for j in range(slots):
        freq = (tone.freq + j) / slots
        u = middle - start
        if freq <= 0.5:
            expected = Expected(freq, tone.amplitude / slots, 2 * math.pi * freq * u + tone.phase)
        else:
            folded = 1.0 - freq
            expected = Expected(folded, tone.amplitude / slots,
                                2 * math.pi * folded * u + math.pi - tone.phase)
        out.append((j, expected))
    return out


# Hann-window tone measurement

def phasor(z, freq):
    """2 sum(w z exp(-j 2 pi f n)) / sum(w), with n counted from the middle of z."""
    n = np.arange(len(z)) - (len(z) - 1) / 2
    w = np.hanning(len(z))
    return 2 * np.sum(w * z * np.exp(-2j * np.pi * freq * n)) / np.sum(w)


def fit(z, freq, span):
    """Frequency with the largest phasor within span of freq, and the phasor there."""
    from scipy.optimize import minimize_scalar

    found = minimize_scalar(lambda f: -abs(phasor(z, f)), bounds=(freq - span, freq + span),
                            method="bounded", options={"xatol": 1e-7 / len(z)})
    return float(found.x), phasor(z, found.x)


def measure_real(z, guess):
    """Frequency, amplitude and middle phase of A sin(2 pi f n + phase) in a real sequence."""
    freq, c = fit(np.asarray(z, dtype=float), guess, SEARCH_BINS / len(z))
    return Expected(freq, abs(c), float(np.angle(c)) + math.pi / 2)


def window_factors(length):
    """Noise gains of the Hann phasor: amplitude and slope (frequency) estimates."""
    w = np.hanning(length)
    n = np.arange(length) - (length - 1) / 2
    amplitude = np.sum(w ** 2) / np.sum(w) ** 2
    slope = np.sum(n ** 2 * w ** 2) / np.sum(n ** 2 * w) ** 2
    return float(amplitude), float(slope)


@dataclass
class Limits:
    freq: float
    amplitude: float    # relative
    phase: float


def noise_limits(density, amplitude, length):
    """SIGMAS standard deviations of the three estimates for a one-sided noise density.

    The phasor's in-phase and quadrature noise each have the variance
    density * sum(w^2) / sum(w)^2. The fitted frequency is the weighted slope
    of the phase, sum(n w dphi) / sum(n^2 w), so its variance in rad^2 per
    sample^2 is density * sum(n^2 w^2) / (A^2 sum(n^2 w)^2).
    """
    gain, slope = window_factors(length)
    sigma = math.sqrt(density * gain)
    return Limits(freq=SIGMAS * math.sqrt(density * slope) / amplitude / (2 * math.pi),
                  amplitude=SIGMAS * sigma / amplitude, phase=SIGMAS * sigma / amplitude)


def density_bound(image, regs, v, freq, length):
    """One-sided noise density near a slot's tone from the linear prediction, raised by 2 dB.

    We take the larger of the mean over the band and the largest value
    within NEAR_BINS of the tone, because the Hann main lobe sees the
    second and its sidelobes the first at a far lower weight.
    """
    realized = realized_of(image)
    k0, k1, _, _ = of.slot_values(regs)
    mean = of.predicted_noise(realized, k0, k1, v, CENTER, BANDWIDTH, freq,
                              (floatloop.SIGNAL_BINS + 0.5) / length) / BANDWIDTH
    kappa, error_power = of.quantizer_noise(v)
    offsets = np.concatenate([-np.arange(1, NEAR_BINS + 1), np.arange(1, NEAR_BINS + 1)])
    near = 2 * error_power * np.abs(of.ntf_prime(freq + offsets / length, realized, k0, k1,
                                                 kappa)) ** 2
    return max(mean, float(np.max(near))) * 10 ** (PREDICTION_DB / 10)


def gain_error(image, v, freq):
    """Largest |STF - 1| at the tone in the linear model with the quantizer's gain, raised by 2 dB.

    The thesis takes STF = 1, which holds for a quantizer of unit gain. The
    one-bit quantizer has the effective gain kappa of the run (about 6 here),
    and then STF = 1 - (1 - kappa) NTF_kappa, which is 1 only on the NTF
    zeros. A tone 80 bins off the band center comes out about 0.06 dB low
    and 0.01 rad late for that reason. The oscillator adds nothing while k0
    is zero, because x does not depend on y then.
    """
    k, a, b, sigma = realized_of(image)
    kappa, _ = of.quantizer_noise(v)
    c_vec = np.concatenate([[ai, bi] for ai, bi in zip(a, b)])
    ntf = coef.ntf_response(k, c_vec, sigma, [freq], gain=kappa)[0]
    return float(abs((1 - kappa) * ntf)) * 10 ** (PREDICTION_DB / 20)


def widen(limits, gain):
    return Limits(limits.freq, limits.amplitude + gain, limits.phase + gain)


# Amplifier model: demodulation at a carrier and a Blackman windowed sinc

def amplifier_taps(length=AMP_TAPS, cutoff=AMP_CUTOFF):
    n = np.arange(length)
    u = n - (length - 1) / 2
    window = 0.42 - 0.5 * np.cos(2 * np.pi * n / (length - 1)) \
        + 0.08 * np.cos(4 * np.pi * n / (length - 1))
    arg = 2 * np.pi * cutoff * u
    sinc = np.where(u == 0, 1.0, np.sin(arg) / np.where(u == 0, 1.0, arg))
    taps = sinc * window
    return taps / taps.sum()


def envelope(levels, carrier, taps=None):
    """Complex envelope of a +-1 block, as amplifier.envelope of the testbench computes it."""
    taps = amplifier_taps() if taps is None else taps
    s = np.arange(len(levels))
    demod = np.asarray(levels, dtype=float) * np.exp(-2j * np.pi * carrier * s)
    return np.convolve(demod, taps, mode="same")


def amplifier_gain(offset, taps=None):
    taps = amplifier_taps() if taps is None else taps
    k = np.arange(len(taps)) - (len(taps) - 1) / 2
    return float(np.sum(taps * np.cos(2 * np.pi * offset * k)))


def measure_envelope(env, carrier, guess, skip):
    """Tone at guess cycles per sample from an envelope, skip samples after its start.

    The envelope holds (A/2) H(F - fc) exp(j (2 pi (F - fc) s + Theta - pi/2))
    with s counted from the start of the block it was made of, so the phase
    of the tone in the bitstream at the middle is the phasor's plus
    2 pi fc s_middle plus pi/2.
    """
    core = env[skip:len(env) - skip]
    offset, c = fit(core, guess - carrier, SEARCH_BINS / len(core))
    c /= amplifier_gain(offset)
    middle = skip + (len(core) - 1) / 2
    return Expected(offset + carrier, abs(c),
                    wrap(float(np.angle(c)) + math.pi / 2 + 2 * math.pi * carrier * middle))


# Results

@dataclass
class Row:
    label: str
    measured: Expected
    expected: Expected
    limits: Limits
    length: int

    @property
    def errors(self):
        return (self.measured.freq - self.expected.freq,
                self.measured.amplitude / self.expected.amplitude - 1,
                wrap(self.measured.phase - self.expected.phase))

    @property
    def ok(self):
        freq, amplitude, phase = self.errors
        return (abs(freq) <= self.limits.freq and abs(amplitude) <= self.limits.amplitude
                and abs(phase) <= self.limits.phase)

    def line(self):
        freq, amplitude, phase = self.errors
        db = 20 * math.log10(1 + amplitude)
        limit_db = 20 * math.log10(1 + self.limits.amplitude)
        return (f"{self.label:16} f {self.measured.freq:.8f} ({freq * self.length:+.5f} bins, "
                f"limit {self.limits.freq * self.length:.5f})  A {self.measured.amplitude:.6f} "
                f"({db:+.5f} dB, limit {limit_db:.5f})  phase {phase:+.6f} rad "
                f"(limit {self.limits.phase:.6f})  {'ok' if self.ok else 'FAIL'}")


def add_bias(limits, bias_row):
    freq, amplitude, phase = bias_row.errors
    return Limits(limits.freq + abs(freq), limits.amplitude + abs(amplitude),
                  limits.phase + abs(phase))


def synthetic_bitstream(plan_, words, count):
    """The expected slot tones alone, each on its own samples, with no noise."""
    out = np.zeros(count)
    for s, regs in enumerate(words):
        tone = of.slot_tone(regs)
        start = plan_.start_of(s)
        n = np.arange((count - start + plan_.slots - 1) // plan_.slots)
        out[start::plan_.slots] = tone.amplitude * np.sin(2 * np.pi * tone.freq * n + tone.phase)
    return out


def image_carrier(j, slots, length):
    """Carrier of image j on the bin grid of the window, at the image of the band center."""
    freq = (CENTER + j) / slots
    freq = 1.0 - freq if freq > 0.5 else freq
    return round(freq * length) / length


def check_tones(bits, plan_, image, float_run):
    """Every slot's tone in its own samples and every image in the amplifier's envelope."""
    words = plan_.words
    rows = []
    densities = []
    gains = []
    for s, regs in enumerate(words):
        z = slot_samples(bits, plan_, s)
        offset = (plan_.first_sample(s) - plan_.start_of(s)) // plan_.slots
        expected = slot_tone(regs, offset, WINDOW)
        v = slot_samples(float_run.v, plan_, s)
        densities.append(density_bound(image, regs, v, expected.freq, WINDOW))
        gains.append(gain_error(image, v, expected.freq))
        limits = widen(noise_limits(densities[-1], expected.amplitude, WINDOW), gains[-1])
        clean = expected.amplitude * np.sin(2 * np.pi * expected.freq
                                            * (np.arange(WINDOW) - (WINDOW - 1) / 2)
                                            + expected.phase)
        bias = Row("", measure_real(clean, expected.freq), expected, limits, WINDOW)
        rows.append(Row(f"slot {s}", measure_real(z, expected.freq), expected,
                        add_bias(limits, bias), WINDOW))

    if plan_.images:
        # The bitstream carries each slot's noise on 1/N of its samples, so the
        # density at an image is the mean of the slots' densities
        length = plan_.slots * WINDOW
        first = plan_.span_first - AMP_HALF
        block = np.asarray(bits[first:first + length + 2 * AMP_HALF], dtype=float)
        clean_block = synthetic_bitstream(plan_, words, first + len(block))[first:]
        density = float(np.mean(densities))
        middle = plan_.span_first + (length - 1) / 2
        for j in range(plan_.slots):
            carrier = image_carrier(j, plan_.slots, length)
            env = envelope(block, carrier)
            clean_env = envelope(clean_block, carrier)
            for s, regs in enumerate(words):
                _, expected = slot_images(regs, plan_.start_of(s), middle, plan_.slots)[j]
                limits = widen(noise_limits(density, expected.amplitude, length), gains[s])
                bias = Row("", measure_envelope(clean_env, carrier, expected.freq, AMP_HALF),
                           expected, limits, length)
                measured = measure_envelope(env, carrier, expected.freq, AMP_HALF)
                rows.append(Row(f"slot {s} image {j}", measured, expected,
                                add_bias(limits, bias), length))
    return rows


def report_tones(rows, plan_):
    print(f"{plan_.name}: N = {plan_.slots}, windows of {WINDOW} slot samples "
          f"({plan_.slots * WINDOW} output samples for the images), limits {SIGMAS:.0f} sigma of "
          f"the predicted noise and the linear STF error, both raised by {PREDICTION_DB:.0f} dB, "
          f"plus the method's own error")
    for row in rows:
        print("  " + row.line())
    failures = [row.label for row in rows if not row.ok]
    return failures


# Multitone SNR and noise

def check_multitone(bits, plan_, image, float_run):
    realized = realized_of(image)
    window = plan_.window
    failures = []
    print(f"{plan_.name}: N = {plan_.slots}, Hann SNR in {CENTER} +- {BANDWIDTH / 2} of the slot "
          f"rate, means over {plan_.windows} windows of {window} slot samples (float over "
          f"{REFERENCE_WINDOWS}), targets |SNR - float| <= {SNR_LIMIT_DB} dB and "
          f"|noise - prediction| <= {NOISE_LIMIT_DB} dB")
    for s, regs in enumerate(plan_.words):
        k0, k1, _, _ = of.slot_values(regs)
        tone_bin = plan_.tones[s][0] * window // WINDOW
        freq = of.slot_tone(regs).freq
        guard = (floatloop.SIGNAL_BINS + 0.5) / window
        snr, noise = [], []
        for w in range(plan_.windows):
            y = slot_samples(bits, plan_, s, w)
            snr.append(floatloop.snr_db(y, CENTER, BANDWIDTH, tone_bin))
            noise.append(floatloop.band_power(y, CENTER, BANDWIDTH, tone_bin)[1])
        snr_float, predicted = [], []
        for w in range(REFERENCE_WINDOWS):
            y = slot_samples(float_run.y, plan_, s, w)
            snr_float.append(floatloop.snr_db(y, CENTER, BANDWIDTH, tone_bin))
            predicted.append(of.predicted_noise(realized, k0, k1,
                                                slot_samples(float_run.v, plan_, s, w),
                                                CENTER, BANDWIDTH, freq, guard))
        snr_diff = float(np.mean(snr) - np.mean(snr_float))
        noise_diff = 10 * math.log10(np.mean(noise) / np.mean(predicted))
        spread = float(np.std(snr, ddof=1)) if plan_.windows > 1 else 0.0
        ok = abs(snr_diff) <= SNR_LIMIT_DB and abs(noise_diff) <= NOISE_LIMIT_DB
        print(f"  slot {s} tone {freq:.6f}: SNR {np.mean(snr):6.2f} dB (std of one window "
              f"{spread:.2f}), float {np.mean(snr_float):6.2f} dB, difference {snr_diff:+.2f} dB, "
              f"noise {10 * math.log10(np.mean(noise)):7.2f} dB, prediction "
              f"{10 * math.log10(np.mean(predicted)):7.2f} dB, difference {noise_diff:+.2f} dB  "
              f"{'ok' if ok else 'FAIL'}")
        if not ok:
            failures.append(f"slot {s}")
    return failures


# Observation path

@dataclass
class ObsSetup:
    ftw: int
    ratio_log2: int = OBS_RATIO_LOG2
    length: int = OBS_LENGTH


OBS_SETUPS = (ObsSetup(OBS_TONE_STEP * GRID), ObsSetup(OBS_NOISE_STEP * GRID))


def obs_first_sample(t_out_after_start):
    """s0 of a START whose access phase begins in cycle a, from t_out(a + 1), with one lane."""
    return t_out_after_start + 1


def predicted_reading(image, regs, v, ftw, ratio_log2):
    """POWER / (L 2^45) of the noise alone, from the predicted density and the CIC response."""
    realized = realized_of(image)
    k0, k1, _, _ = of.slot_values(regs)
    kappa, error_power = of.quantizer_noise(v)
    freqs = (np.arange(DENSITY_POINTS) + 0.5) * 0.5 / DENSITY_POINTS
    density = 2 * error_power * np.abs(of.ntf_prime(freqs, realized, k0, k1, kappa)) ** 2
    weight = obs.cic_response(freqs - ftw / 2.0 ** 32, 1 << ratio_log2)
    keep = np.isfinite(density)
    return float(np.sum(density[keep] * weight[keep]) * 0.5 / DENSITY_POINTS)


def check_obs(bits, plan_, image, float_run, starts, powers=None):
    """POWER of both channels against obs.py on the same bits, the tone's reading and the FFT.

    starts holds s0 of each channel and powers the results that the POWER
    reads of the scenario expect, if there are any to compare.
    """
    failures = []
    regs = plan_.words[0]
    tone = of.slot_tone(regs)
    results = []
    for channel, (setup, s0) in enumerate(zip(OBS_SETUPS, starts)):
        span = obs.span(setup.ratio_log2, setup.length)
        decisions = np.asarray(bits[s0:s0 + span])
        if len(decisions) < span:
            print(f"  channel {channel}: {len(decisions)} decisions, the measurement needs {span}")
            return [f"channel {channel} short"]
        expected = obs.power(decisions, setup.ftw, setup.ratio_log2, setup.length)
        read = None if powers is None else powers[channel]
        band, spread = obs.fft_reference(decisions, setup.ftw, setup.ratio_log2, setup.length)
        results.append((expected, band, spread))
        reading = expected / (setup.length * 2.0 ** 45)
        same = read is None or read == expected
        print(f"  channel {channel}: LO {setup.ftw / 2.0 ** 32:.6f}, r {setup.ratio_log2}, "
              f"L {setup.length}, s0 {s0}, POWER from obs.py {expected}"
              + ("" if read is None else f", expected in the reads {read}")
              + f", reading {reading:.6g}  {'ok' if same else 'FAIL'}")
        if not same:
            failures.append(f"channel {channel} POWER")

    # The tone reads A^2/2 on the LO at its frequency, plus the noise that the CIC passes
    setup = OBS_SETUPS[0]
    target = tone.amplitude ** 2 / 2
    noise = predicted_reading(image, regs, float_run.v[plan_.start_of(0):],
                              setup.ftw, setup.ratio_log2) * 10 ** (PREDICTION_DB / 10)
    share = noise / target
    rounding = obs.rounding_bound(results[0][0], setup.length)
    limit = 10 * math.log10(1 + share + SIGMAS * math.sqrt(2 * share / setup.length)
                            + rounding) + TABLE_DB
    reading = results[0][0] / (setup.length * 2.0 ** 45)
    error = 10 * math.log10(reading / target)
    ok = abs(error) <= limit
    print(f"  tone reading {reading:.6f}, A^2/2 = {target:.6f}, difference {error:+.4f} dB, "
          f"limit {limit:.4f} dB  {'ok' if ok else 'FAIL'}")
    if not ok:
        failures.append("tone reading")

    # In-band over out-of-band ratio against the FFT of the same decisions
    (p0, band0, spread0), (p1, band1, spread1) = results
    lengths = [setup.length for setup in OBS_SETUPS]
    tolerance = obs.ratio_tolerance_db(
        (spread0, spread1),
        (obs.rounding_bound(p0, lengths[0]), obs.rounding_bound(p1, lengths[1])), lengths)
    from_registers = 10 * math.log10(p0 / p1)
    from_fft = 10 * math.log10(band0 / band1)
    ok = abs(from_registers - from_fft) <= tolerance
    print(f"  ratio of the channels {from_registers:.3f} dB, FFT {from_fft:.3f} dB, difference "
          f"{from_registers - from_fft:+.3f} dB, tolerance {tolerance:.3f} dB  "
          f"{'ok' if ok else 'FAIL'}")
    if not ok:
        failures.append("ratio")
    return failures


# Model runs

def float_run(plan_, image):
    count = plan_.count
    if plan_.snr:
        count = plan_.span_first + plan_.slots * plan_.window * REFERENCE_WINDOWS
    run = of.run(image, plan_.words, plan_.slots, count, starts=plan_.starts,
                 restart_all=[SWAP])
    if run.overloads or run.blown:
        raise RuntimeError(f"{plan_.name}: the float loop overloads at these tones")
    return run


def model_bits(plan_, image):
    """Bit-exact decisions as +-1, with the bank swapped in at SWAP and N set after reset."""
    bits, model = osc.run(image, plan_.words, plan_.slots, plan_.count, starts=plan_.starts,
                          swap_at=SWAP)
    if model.overload_count:
        raise RuntimeError(f"{plan_.name}: the bit-exact loop overloads at these tones")
    return bits.astype(float)


def model_obs_starts(plan_):
    """s0 of both channels, started OBS_GAP samples apart as two APB writes are."""
    first = plan_.first_sample(0)
    return [first, first + OBS_GAP]


def analyse(plan_, bits, image, obs_starts=None, powers=None):
    """Failures of one plan's checks on a bitstream, and the figures printed on the way."""
    run = float_run(plan_, image)
    if plan_.snr:
        return check_multitone(bits, plan_, image, run)
    if plan_.obs:
        print(f"{plan_.name}: one tone at {of.slot_tone(plan_.words[0]).freq:.8f}, "
              f"amplitude {OBS_AMPLITUDE}")
        return check_obs(bits, plan_, image, run, obs_starts or model_obs_starts(plan_), powers)
    return report_tones(check_tones(bits, plan_, image, run), plan_)


# Top-level tests

class ObsTop(ot.Osc1Top):
    """The OSC1 top-level model with the bitstream of every sample."""

    def bits(self):
        """Decision of every sample from reset, before the mute, as +-1."""
        times = [t for t in self.t_out if t is not None]
        out = np.zeros(max(times) + 1)
        for cycle, t in enumerate(self.t_out):
            if t is not None and self.y[cycle] is not None:
                out[t] = self.y[cycle]
        return out


def scenario(plan_, rng):
    """Bring-up, the starts of the plan and, for the observation test, two measurements."""
    import osc1_scenarios as scenarios

    sc = scenarios.Osc1Scenario(0)
    swap = scenarios.bring_up(sc, rng, 1, bank().image, plan_.words, plan_.slots)
    times = scenarios.start_all(sc, plan_.slots, swap + 300)
    plan_.starts = list(enumerate(times))
    extra = {"unmuted_from": swap + 1}

    if plan_.obs:
        # OBS_DONE stays off the irq pin, so the register model needs no hk_obs events
        sc.write(rg.IRQ_ENABLE, 0x3FF)
        scenarios.wait_for(sc, plan_.first_sample(0))
        for channel, setup in enumerate(OBS_SETUPS):
            sc.write(obs.BASE + obs.STRIDE * channel + obs.FTW, setup.ftw)
            sc.write(obs.BASE + obs.STRIDE * channel + obs.SETUP,
                     setup.ratio_log2 | (setup.length - 1) << 16)
        writes = [sc.write(obs.BASE + obs.STRIDE * channel + obs.CTRL, 1) for channel in (0, 1)]
        extra["obs_starts"] = [obs_first_sample(sc.timeline.time_of(access.cycle + 2))
                               for access in writes]
        sc.next_apb = writes[1].cycle + 1 + obs.end_offset(OBS_RATIO_LOG2, OBS_LENGTH, 1) + 20
        for channel in (0, 1):
            for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
                sc.read(obs.BASE + obs.STRIDE * channel + offset)
    else:
        scenarios.wait_for(sc, plan_.count)
        scenarios.status_reads(sc)
    sc.read(ot.OSC_STATUS)
    sc.cycles = sc.next_apb + 50
    return sc, extra


def obs_results(sc):
    """POWER of each channel from the expected POWER_LO and POWER_HI reads."""
    halves = {}
    for access in sc.accesses:
        if not access.write and obs.owns(access.addr):
            channel, offset = obs.decode(access.addr)
            halves[(channel, offset)] = access.rdata
    return [halves[(channel, obs.POWER_HI)] << 32 | halves[(channel, obs.POWER_LO)]
            for channel in (0, 1)]


# Overload, recovery and the tones back

def overload_words():
    """The slot words of TONES with slot 0 beyond the stable amplitude."""
    tones = [(TONES[0][0], OVERLOAD_AMPLITUDE, TONES[0][2])] + TONES[1:]
    return [of.program_tone(tone_bin / WINDOW, amplitude, phase)
            for tone_bin, amplitude, phase in tones]


def overload_scenario(plan_, rng):
    """Every slot started with slot 0 overloading, then TONES swapped in on an overload restart."""
    import osc1_scenarios as scenarios

    sc = scenarios.Osc1Scenario(0)
    swap = scenarios.bring_up(sc, rng, 1, bank().image, overload_words(), plan_.slots)
    times = scenarios.start_all(sc, plan_.slots, swap + 300)
    extra = {"unmuted_from": swap + 1, "overload_starts": times}
    scenarios.wait_for(sc, times[-1])
    sc.read(scenarios.CNT_OVERLOAD)
    sc.read(ot.OSC_STATUS)

    # Stable tones in bank 0
    scenarios.program_bank(sc, 0, bank().image, plan_.words)
    scenarios.prepare(sc)
    sc.read(rg.STATUS)
    sc.read(scenarios.CNT_OVERLOAD)

    # Swap on the sample of an overload restart, which the swap wins
    sc.cycles = sc.next_apb + 2000
    restarts = ot.Osc1Top(sc).run().overload_restarts
    swap = min(t for t in restarts if t >= sc.now() + 300)
    sc.push(sq.SWAP, swap)
    plan_.starts = [(s, swap + (s - ot.slot_of(swap, 0, plan_.slots)) % plan_.slots)
                    for s in range(plan_.slots)]
    extra["swap"] = swap
    scenarios.wait_for(sc, swap)
    sc.read(rg.STATUS)
    sc.read(scenarios.CNT_OVERLOAD)

    scenarios.wait_for(sc, plan_.count)
    scenarios.status_reads(sc)
    sc.read(ot.OSC_STATUS)
    sc.cycles = sc.next_apb + 50
    return sc, extra


def reloaded_states(regs, running, y):
    """Oscillator entries of the first chain state after a restart on an odd round.

    They are one step of the resonator from (IC1, IC2), L - G_1 y with
    56 fraction bits, and a stopped slot holds zero.
    """
    if not running:
        return [0, 0]
    ic1 = loop.signed(regs.ic1, osc.IC_W)
    ic2 = loop.signed(regs.ic2, osc.IC_W)
    k0 = loop.signed(regs.k0, osc.K0_W)
    o1 = (ic1 << 38) - ((regs.k1 * ic2) << 10) - (k0 << 28) * y
    return [o1, (ic2 << 38) + o1]


def check_overloads(model, plan_, swap):
    """Overload restarts before the swap, and every slot reloading its initial conditions.

    A restart at rho acts on each slot at its first sample at or after rho,
    with x = IC2 there, loop-filter states zero and (o1, o2) = (IC1, IC2)
    in the chain state of an even round.
    """
    failures = []
    restarts = sorted(set(model.overload_restarts))
    print(f"{plan_.name}: slot 0 at amplitude {OVERLOAD_AMPLITUDE} "
          f"({OVERLOAD_AMPLITUDE / STABLE_AMPLITUDE:.0f} times the stable {STABLE_AMPLITUDE}), "
          f"{len(model.overloads)} overloads flagged, swap to TONES at {swap}")
    if not restarts:
        return ["no overload"]
    print(f"  {len(restarts)} overload restarts from sample {restarts[0]} to {restarts[-1]}")
    if restarts[-1] != swap:
        failures.append("overload restart after the swap" if restarts[-1] > swap
                        else "swap not on the last overload restart")

    cycle_of = {t: c for c, t in enumerate(model.t_out) if t is not None}
    slots = plan_.slots
    checked = 0
    wrong = []
    for rho in restarts:
        for s in range(slots):
            t = rho + (s - ot.slot_of(rho, 0, slots)) % slots
            words = (plan_.words if t >= swap else overload_words())[s]
            view = model.views[cycle_of[t]]
            running = model.running_of[cycle_of[t]] >> s & 1
            ic1 = loop.signed(words.ic1, osc.IC_W)
            ic2 = loop.signed(words.ic2, osc.IC_W)
            good = view.restart and view.base == running * ic2 + view.dither
            if view.round % 2 == 0:
                good = good and not any(view.state[:osc.O1]) and view.state[osc.O1:] == [
                    running * ic1 << 38, running * ic2 << 38]
            else:
                following = model.views[cycle_of[t + slots]]
                if not following.restart:
                    y = 1 if view.base >= 0 else -1
                    good = good and following.state[osc.O1:] == reloaded_states(words, running, y)
            checked += 1
            if not good:
                wrong.append((rho, s))
    print(f"  initial conditions at {checked} slot restarts, {len(wrong)} wrong"
          + (f", the first at restart {wrong[0][0]} of slot {wrong[0][1]}" if wrong else "")
          + f"  {'ok' if not wrong else 'FAIL'}")
    if wrong:
        failures.append("initial conditions")
    return failures


def check_recovery(folder, record, bits, end):
    """Samples after the last overload restart until the DUT's bits equal the model's for good."""
    first = record["first_cycle"]
    lines = (folder / "stim.txt").read_text().splitlines()[first:first + end]
    expected = np.array([1.0 if line.split()[2] == "1" else -1.0 for line in lines])
    begin = record["last_restart"]
    unmuted = record["unmuted_from"]
    wrong = np.flatnonzero(bits[begin:end] != expected[begin:end]) + begin
    before = int(np.count_nonzero(bits[unmuted:begin] != expected[unmuted:begin]))
    recovery = int(wrong[-1]) + 1 - begin if len(wrong) else 0
    ok = recovery <= RECOVERY_LIMIT
    print(f"  recovery {recovery} samples after the last overload restart at {begin} (limit "
          f"{RECOVERY_LIMIT}), {len(wrong)} samples from there to {end} and {before} before it "
          f"differ from the model" + (f", the first at {wrong[0]}" if len(wrong) else "")
          + f"  {'ok' if ok else 'FAIL'}")
    return [] if ok else ["recovery"]


def make(test, seed, folder):
    """Stimulus, expected values and the plan of a top-level test, with the model's figures."""
    import random

    plan_ = plan(test)
    build = overload_scenario if plan_.overload else scenario
    sc, extra = build(plan_, random.Random(seed))
    model = ObsTop(sc).run()
    extra["first_cycle"] = model.cycle_of(0)
    model.write_files(folder / "stim.txt", folder / "apb.txt")
    for line in model.log:
        print(line)
    refused = [access for access in sc.accesses if access.error and not access.aborted]
    if refused or (model.overloads and not plan_.overload):
        print(f"{test}: {len(refused)} refused accesses and {len(model.overloads)} overloads "
              f"in the model, the scenario expects none")
        return 1
    if plan_.overload:
        failures = check_overloads(model, plan_, extra["swap"])
        if failures:
            print(f"{test}: the model misses: " + ", ".join(failures))
            return 1
        extra["last_restart"] = max(model.overload_restarts)
        extra["overloads"] = len(model.overloads)
    if plan_.obs:
        extra["powers"] = obs_results(sc)
    record = {"name": test, "seed": seed, "starts": plan_.starts, "count": plan_.count}
    record.update(extra)
    (folder / "plan.json").write_text(json.dumps(record, indent=1) + "\n")
    check = folder / "check.sh"
    check.write_text(f"#!/bin/sh\nexec {sys.executable} {pathlib.Path(__file__).resolve()} "
                     f"check {test} --dir .\n")
    check.chmod(0o755)

    print(f"{test}: figures of the model's bitstream, which the testbench compares bit for bit")
    failures = analyse(plan_, model.bits(), bank().image, extra.get("obs_starts"),
                       extra.get("powers"))
    if failures:
        print(f"{test}: the model misses: " + ", ".join(failures))
        return 1
    print(f"wrote {test}")
    return 0


def read_dump(folder, record):
    """Bits of the DUT by sample from the testbench dump (cycle, lane, marker per line)."""
    cycles = {}
    for line in (folder / "lanes.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"lanes.txt line does not parse: {line!r}")
        cycles[int(fields[0])] = int(fields[1])
    first = record["first_cycle"]
    last = max(cycles)
    return np.array([1.0 if cycles[c] else -1.0 for c in range(first, last + 1)])


def check(test, folder):
    """Figures of the DUT's bitstream from the testbench dump."""
    record = json.loads((folder / "plan.json").read_text())
    plan_ = plan(test, [tuple(pair) for pair in record["starts"]])
    bits = read_dump(folder, record)
    first = min(record.get("obs_starts") or [plan_.span_first])
    if first < record["unmuted_from"] or min(t for _, t in plan_.starts) < record["unmuted_from"]:
        print(f"{test}: the analysed samples are not all unmuted")
        return 1
    needed = plan_.count
    if plan_.obs:
        needed = max(s0 + obs.span(setup.ratio_log2, setup.length)
                     for s0, setup in zip(record["obs_starts"], OBS_SETUPS))
    if len(bits) < needed:
        print(f"{test}: the dump holds {len(bits)} samples, the analysis needs {needed}")
        return 1
    print(f"{test}: figures of the DUT's bitstream")
    failures = analyse(plan_, bits, bank().image, record.get("obs_starts"), record.get("powers"))
    if plan_.overload:
        failures += check_recovery(folder, record, bits, needed)
    if failures:
        print(f"{test}: failing: " + ", ".join(failures))
        return 1
    print(f"{test}: every figure within its limit")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("model", "make", "check"))
    parser.add_argument("test", choices=PLANS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", default=".")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    if args.action == "make":
        return make(args.test, args.seed, folder)
    if args.action == "check":
        return check(args.test, folder)

    image = bank().image
    plan_ = plan(args.test)
    if plan_.overload:
        # The swap belongs to the scenario, so this model run is the top-level one
        with tempfile.TemporaryDirectory() as temporary:
            return make(args.test, args.seed, pathlib.Path(temporary))
    failures = analyse(plan_, model_bits(plan_, image), image)
    if failures:
        print(f"{args.test}: failing: " + ", ".join(failures))
        return 1
    print(f"{args.test}: every figure within its limit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
