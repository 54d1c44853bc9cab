"""Coefficient design of a modulator bank."""

import itertools
import math
from dataclasses import dataclass, field

import numpy as np
from scipy import signal

from . import loop

FAMILIES = ("butter", "cheby1", "cheby2", "ellip")
DEFAULT_RIPPLE = {"cheby1": 0.5, "ellip": 1.0}
DEFAULT_STOP = {"cheby2": 80.0, "ellip": 80.0}
GRID = 4096
WORD_MAX = 3.5


# Three-digit word values

def _word_table():
    weights = [2.0 ** (1 - p) for p in range(32)]
    values = [0.0]
    digits = [()]
    for count in (1, 2, 3):
        for positions in itertools.combinations(range(32), count):
            for signs in itertools.product((1, -1), repeat=count):
                values.append(sum(s * weights[p] for s, p in zip(signs, positions)))
                digits.append(tuple(zip(signs, positions)))
    order = np.argsort(values, kind="stable")
    return np.asarray(values)[order], [digits[i] for i in order]


_TABLE = None


def word_table():
    global _TABLE
    if _TABLE is None:
        _TABLE = _word_table()
    return _TABLE


def word_neighbours(value):
    """The three-digit words just below and just above value."""
    values, digits = word_table()
    i = int(np.searchsorted(values, value))
    below = max(i - 1, 0)
    above = min(i, len(values) - 1)
    if values[above] == value:
        below = above
    return [(values[j], loop.encode_word(digits[j])) for j in sorted({below, above})]


def nearest_word(value):
    return min(word_neighbours(value), key=lambda item: abs(item[0] - value))


# Loop structure

def state_space(k, alpha, beta, sigma=None):
    """A, b, c of the scaled resonator chain (state order p1, q1, p2, q2, ...)."""
    m = len(k)
    sigma = [0] * m if sigma is None else sigma
    n = 2 * m
    a_mat = np.zeros((n, n))
    b_vec = np.zeros(n)
    c_vec = np.zeros(n)
    for i in range(m):
        a_mat[2 * i, 2 * i] = -k[i]
        a_mat[2 * i, 2 * i + 1] = -1.0
        a_mat[2 * i + 1, 2 * i] = 1.0
        if i > 0:
            a_mat[2 * i, 2 * i - 2] = 2.0 ** (sigma[i - 1] - sigma[i])
        c_vec[2 * i] = alpha[i]
        c_vec[2 * i + 1] = beta[i]
    b_vec[0] = 2.0 ** -sigma[0]
    return a_mat, b_vec, c_vec


def state_numerators(k, sigma=None):
    """Numerator polynomials of u -> s_l over the common denominator D(z)."""
    m = len(k)
    a_mat, b_vec, _ = state_space(k, [0] * m, [0] * m, sigma)
    rows = []
    for l in range(2 * m):
        c_row = np.zeros((1, 2 * m))
        c_row[0, l] = 1.0
        num, _ = signal.ss2tf(a_mat, b_vec[:, None], c_row, np.zeros((1, 1)))
        rows.append(num[0][1:])
    return np.array(rows)


def resonator_denominator(k):
    den = np.array([1.0])
    for value in k:
        den = np.convolve(den, [1.0, value, 1.0])
    return den


def feedforward(k, ntf_den):
    """alpha_i, beta_i that make 1 + L have the wanted denominator."""
    numerators = state_numerators(k)
    target = np.asarray(ntf_den) - resonator_denominator(k)
    coeffs = np.linalg.solve(numerators.T, target[1:])
    return coeffs[0::2], coeffs[1::2]


def ntf_response(k, c_vec, sigma, freqs, gain=1.0):
    """NTF = D / (D + gain N) on the unit circle at freqs (cycles per sample)."""
    z = np.exp(2j * np.pi * np.asarray(freqs))
    den = np.polyval(resonator_denominator(k), z)
    num = np.polyval(np.asarray(c_vec) @ state_numerators(k, sigma), z)
    return den / (den + gain * num)


def ntf_poles(k, c_vec, sigma):
    num = np.asarray(c_vec) @ state_numerators(k, sigma)
    den = resonator_denominator(k).copy()
    den[1:] += num
    return np.roots(den)


# Design

@dataclass
class Design:
    family: str
    center: float
    bandwidth: float
    order: int
    zeros: np.ndarray
    poles: np.ndarray
    k: list
    alpha: list
    beta: list


@dataclass
class Realized:
    design: Design
    sigma: list
    image: dict
    k: list
    a: list
    b: list
    zero_freqs: list
    design_zero_freqs: list
    ntf_deviation: float
    thr: int
    prep_error: bool
    state_max: list = field(default_factory=list)

    @property
    def zero_error(self):
        return max(abs(f - g) for f, g in zip(self.zero_freqs, self.design_zero_freqs))


def band_design(family, center, bandwidth, order, ripple=None, stop=None):
    half = order // 2
    edges = [2 * (center - bandwidth / 2), 2 * (center + bandwidth / 2)]
    ripple = DEFAULT_RIPPLE.get(family) if ripple is None else ripple
    stop = DEFAULT_STOP.get(family) if stop is None else stop
    if family == "butter":
        z, p, _ = signal.butter(half, edges, "bandstop", output="zpk")
    elif family == "cheby1":
        z, p, _ = signal.cheby1(half, ripple, edges, "bandstop", output="zpk")
    elif family == "cheby2":
        z, p, _ = signal.cheby2(half, stop, edges, "bandstop", output="zpk")
    elif family == "ellip":
        z, p, _ = signal.ellip(half, ripple, stop, edges, "bandstop", output="zpk")
    else:
        raise ValueError(f"unknown family {family}")

    upper = np.sort(np.angle(z[np.imag(z) >= 0]))[:half]
    k = [-2.0 * math.cos(w) for w in upper]
    den = np.real(np.poly(p))
    alpha, beta = feedforward(k, den)
    return Design(family, center, bandwidth, order, z, p, k, list(alpha), list(beta))


def state_scales(design, amplitude=0.5, samples=1 << 14):
    """Smallest sigma_i that keep the observed state maxima below 1."""
    from . import floatloop

    m = design.order // 2
    for trial in range(6):
        level = amplitude / 2 ** trial
        x = level * np.cos(2 * np.pi * design.center * np.arange(samples))
        run = floatloop.run_real(design.k, design.alpha, design.beta, [0] * m, x)
        if not run.blown:
            break
    peak = [max(run.state_max[2 * i], run.state_max[2 * i + 1]) for i in range(m)]
    sigma = []
    for i, value in enumerate(peak):
        s = 0
        while value * 2.0 ** -s >= 1.0 and s < 15:
            s += 1

        # The scaled a_i and b_i must stay inside the word range, so a large
        # feedforward coefficient caps the scale and the state runs above 1.
        largest = max(abs(design.alpha[i]), abs(design.beta[i]))
        while s > 0 and largest * 2.0 ** s > WORD_MAX:
            s -= 1
        sigma.append(s)
    return sigma, peak


def quantize(design, sigma=None, state_max=None):
    m = design.order // 2
    if sigma is None:
        sigma, state_max = state_scales(design)

    # Zeros
    kc_ideal = float(np.mean(design.k))
    kc0_value, kc0_word = nearest_word(kc_ideal)
    kc1_value, kc1_word = nearest_word(kc_ideal - kc0_value)
    kc = kc0_value + kc1_value
    d_words = []
    k_real = []
    for value in design.k:
        d_value, d_word = nearest_word(value - kc)
        d_words.append(d_word)
        k_real.append(kc + d_value)

    # Feedforward for the realized zeros, then rounding search
    den = np.real(np.poly(design.poles))
    alpha, beta = feedforward(k_real, den)
    wanted = []
    for i in range(m):
        wanted.append(alpha[i] * 2.0 ** sigma[i])
        wanted.append(beta[i] * 2.0 ** sigma[i])
    choices = [word_neighbours(value) for value in wanted]

    freqs = (np.arange(GRID) + 0.5) / (2 * GRID)
    target = np.abs(ntf_response(design.k, np.concatenate(
        [[a, b] for a, b in zip(design.alpha, design.beta)]), [0] * m, freqs))
    z = np.exp(2j * np.pi * freqs)
    d_poly = np.polyval(resonator_denominator(k_real), z)
    n_rows = np.array([np.polyval(row, z) for row in state_numerators(k_real, sigma)])

    combos = list(itertools.product(*choices))
    values = np.array([[value for value, _ in combo] for combo in combos])
    resp = np.abs(d_poly / (d_poly + values @ n_rows))
    deviations = np.max(np.abs(resp - target), axis=1)
    best = int(np.argmin(deviations))
    deviation, combo = float(deviations[best]), combos[best]

    cfg = (m - 1) | sum(s << (8 + 4 * i) for i, s in enumerate(sigma))
    image = {"CFG": cfg, "KC0": kc0_word, "KC1": kc1_word}
    for i in range(4):
        image[f"D{i}"] = d_words[i] if i < m else 0
        image[f"A{i}"] = combo[2 * i][1] if i < m else 0
        image[f"B{i}"] = combo[2 * i + 1][1] if i < m else 0

    cset = loop.prepare(image)
    zero_freqs = sorted(math.acos(max(-1.0, min(1.0, -v / 2))) / (2 * math.pi) for v in k_real)
    design_freqs = sorted(math.acos(-v / 2) / (2 * math.pi) for v in design.k)
    return Realized(design=design, sigma=sigma, image=image, k=k_real,
                    a=[combo[2 * i][0] for i in range(m)],
                    b=[combo[2 * i + 1][0] for i in range(m)],
                    zero_freqs=zero_freqs, design_zero_freqs=design_freqs,
                    ntf_deviation=deviation, thr=cset.thr, prep_error=cset.error,
                    state_max=list(state_max or []))


def design_bank(family, center, bandwidth, order, ripple=None, stop=None):
    return quantize(band_design(family, center, bandwidth, order, ripple, stop))


def register_image(image, bank=1):
    """Bank image under its register names, for example BANK1_KC0."""
    return {f"BANK{bank}_{name}": value for name, value in image.items()}


def format_image(image, header):
    lines = [f"# {header}"]
    for name in loop.BANK_FIELDS:
        lines.append(f"{name} {image.get(name, 0):08x}")
    return "\n".join(lines) + "\n"


def read_image(path):
    image = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, value = line.split()
                image[name] = int(value, 16)
    return image
