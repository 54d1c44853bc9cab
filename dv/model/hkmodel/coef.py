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

# Band-edge corner: both ends of the carrier range at every order
EDGE_CENTERS = (0.02, 0.48)
EDGE_BANDWIDTHS = (0.01, 0.02)
ORDERS = (2, 4, 6, 8)

# Digit positions of a three-digit word, weight 2^(1-p)
POSITION_MIN = -8
POSITION_MAX = 31
WORD_MAX = 1.75 * 2.0 ** (1 - POSITION_MIN)

# Derived constant range and the threshold rule, in loop units
CONST_LIMIT = 32.0 - 2.0 ** -10
STATE_BOUND = loop.STATE_BOUND / 2.0 ** loop.FRAC
BASE_BOUND = loop.BASE_BOUND / 2.0 ** loop.FRAC
INPUT_BOUND = loop.INPUT_MARGIN / 2.0 ** loop.FRAC
ROUNDING_BOUND = loop.ROUNDING_MARGIN / 2.0 ** loop.FRAC
EXPONENTS = range(5, -9, -1)
SCALE_MAX = 31
FIRST_SCALE_MAX = 15
SCALE_STEP_DOWN = 15
SCALE_SPAN = 8
WIDE_SCALE_SPAN = 16
CANDIDATES = 8
LOW_BLOW = 1e6
BLOW = 1e12


# Three-digit word values

def _word_table():
    values = [0.0]
    digits = [()]

    # Words with a negative position come last, so that a value that also
    # exists with positions 0 to 31 keeps that encoding.
    for extended in (False, True):
        for count in (1, 2, 3):
            for positions in itertools.combinations(range(POSITION_MIN, POSITION_MAX + 1), count):
                if (positions[0] < 0) != extended:
                    continue
                for signs in itertools.product((1, -1), repeat=count):
                    values.append(sum(s * 2.0 ** (1 - p) for s, p in zip(signs, positions)))
                    digits.append(tuple(zip(signs, positions)))
    order = np.argsort(values, kind="stable")
    return np.asarray(values)[order], [digits[i] for i in order]


def encode_word(digits):
    """24-bit register word of (sign, position) digits, position in 6-bit two's complement."""
    word = 0
    for slot, (sign, position) in enumerate(digits):
        word |= (0x80 | (0x40 if sign < 0 else 0) | (position & 0x3F)) << (8 * slot)
    return word


def encode_cfg(order, sigma):
    """CFG word: order code, low four bits of each scale, and the fifth bits in 27:24."""
    cfg = order // 2 - 1
    for i, value in enumerate(sigma):
        cfg |= (value & 0xF) << (8 + 4 * i)
        cfg |= (value >> 4 & 1) << (24 + i)
    return cfg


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
    return [(values[j], encode_word(digits[j])) for j in sorted({below, above})]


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
    band: list = None
    centers: tuple = None
    bandwidths: tuple = None
    design_bandwidths: tuple = None

    @property
    def dual(self):
        return self.band is not None and any(self.band)

    @property
    def tone_centers(self):
        return self.centers if self.centers else (self.center,)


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
    prep_cause: int = 0
    narrowing: int = 0

    @property
    def fits(self):
        """Prepared without an error of causes 1 to 5.

        The scale search ignores the support rule (cause 6), so a bank that
        the rule refuses keeps the scales it had before the rule existed and
        is refused, instead of moving to other scales.
        """
        return self.prep_cause in (0, loop.CAUSE_INPUT_SUM)

    @property
    def headroom(self):
        """Threshold over the largest scaled state maximum, in octaves."""
        if not self.fits or not self.state_max:
            return None
        worst = max(math.log2(value) - s for value, s in zip(self.state_max, self.sigma))
        return math.log2(self.thr / 2.0 ** loop.FRAC) - worst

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


def state_peaks(design, amplitude=0.5, samples=1 << 14):
    """Observed state maxima of the unscaled float loop, per resonator.

    A dual-band design gets one tone per center, each at half the amplitude.
    We halve the tone until the states stay below 1e6. Near the ends of the
    carrier range the last resonators of a bounded loop exceed that at every
    level, so if no level passes we measure at the full tone with a bound of
    1e12 instead.
    """
    from . import floatloop

    m = design.order // 2
    runs = [(amplitude / 2 ** trial, LOW_BLOW) for trial in range(6)] + [(amplitude, BLOW)]
    centers = design.tone_centers
    for level, blow in runs:
        x = sum(level / len(centers) * np.cos(2 * np.pi * center * np.arange(samples))
                for center in centers)
        run = floatloop.run_real(design.k, design.alpha, design.beta, [0] * m, x, blow=blow)
        if not run.blown:
            break
    return [max(run.state_max[2 * i], run.state_max[2 * i + 1], 2.0 ** -20) for i in range(m)]


def block_constants(k, alpha, beta):
    """F, R_k, G_j and h of the unscaled chain, in floating point."""
    a_mat, b_vec, c_vec = state_space(k, alpha, beta)
    powers = [np.linalg.matrix_power(a_mat, t) for t in range(16)]
    f = powers[8]
    r = np.array([c_vec @ powers[t + 8] for t in range(8)])
    g = np.array([powers[7 - j] @ b_vec for j in range(8)])
    h = np.array([c_vec @ powers[t] @ b_vec for t in range(15)])
    return f, r, g, h


def threshold_exponent(sf, sg, sr, sh):
    """Largest exponent of the threshold rule, or None, from sums in loop units."""
    for e in EXPONENTS:
        if sf * 2.0 ** e + 3 * sg + ROUNDING_BOUND > STATE_BOUND:
            continue
        if sr * 2.0 ** e + 3 * sh + INPUT_BOUND + ROUNDING_BOUND > BASE_BOUND:
            continue
        return e
    return None


def wanted_scales(peak):
    """Smallest sigma_i that keep the observed state maxima below 1."""
    return [math.floor(math.log2(value)) + 1 if value >= 1.0 else 0 for value in peak]


def scale_candidates(design, peak, span=SCALE_SPAN):
    """Scale vectors ranked by threshold headroom over the scaled state maxima.

    The derived constants scale exactly with sigma (F by 2^(sigma_l - sigma_i),
    G by 2^-sigma_i, R by 2^sigma_l, h not at all), so we rank every vector in a
    window below the wanted scales from one set of float constants and quantize
    only the best few.
    """
    wanted = wanted_scales(peak)
    ranges = [range(max(0, min(w, SCALE_MAX) - span), min(SCALE_MAX, w + 1) + 1) for w in wanted]
    sigma = np.array(list(itertools.product(*ranges)), dtype=float)
    state_sigma = np.repeat(sigma, 2, axis=1)

    f, r, g, h = block_constants(design.k, design.alpha, design.beta)
    f_scaled = f[None] * 2.0 ** (state_sigma[:, None, :] - state_sigma[:, :, None])
    r_scaled = r[None] * 2.0 ** state_sigma[:, None, :]
    g_scaled = g[None] * 2.0 ** -state_sigma[:, None, :]
    largest = np.maximum.reduce([np.abs(f_scaled).max(axis=(1, 2)),
                                 np.abs(r_scaled).max(axis=(1, 2)),
                                 np.abs(g_scaled).max(axis=(1, 2)),
                                 np.full(len(sigma), np.abs(h).max())])
    sf = np.abs(f_scaled).sum(axis=2).max(axis=1)
    sr = np.abs(r_scaled).sum(axis=2).max(axis=1)
    sg = np.abs(g_scaled).sum(axis=1).max(axis=1)
    sh = float(np.abs(h).sum())
    feedforward = np.maximum(np.abs(design.alpha), np.abs(design.beta))[None] * 2.0 ** sigma
    step_down = np.max(sigma[:, :-1] - sigma[:, 1:], axis=1, initial=0)

    ranked = []
    for index, vector in enumerate(sigma):
        if largest[index] > CONST_LIMIT or feedforward[index].max() > WORD_MAX:
            continue
        if step_down[index] > SCALE_STEP_DOWN:
            continue
        e = threshold_exponent(sf[index], sg[index], sr[index], sh)
        if e is None:
            continue
        headroom = e - max(math.log2(value) - s for value, s in zip(peak, vector))
        distance = sum(abs(s - w) for s, w in zip(vector, wanted))
        ranked.append((-headroom, distance, [int(s) for s in vector]))
    ranked.sort()
    return [vector for _, _, vector in ranked]


def quantize(design, sigma=None, state_max=None):
    m = design.order // 2
    if sigma is None:
        return design_scaled(design)

    # Zeros, with one center per band
    band = design.band if design.band is not None else [0] * m
    center_words = []
    kc = []
    for index in range(2 if design.dual else 1):
        kc_ideal = float(np.mean([v for v, b in zip(design.k, band) if b == index]))
        kc0_value, kc0_word = nearest_word(kc_ideal)
        kc1_value, kc1_word = nearest_word(kc_ideal - kc0_value)
        center_words.append((kc0_word, kc1_word))
        kc.append(kc0_value + kc1_value)
    d_words = []
    k_real = []
    for value, b in zip(design.k, band):
        d_value, d_word = nearest_word(value - kc[b])
        d_words.append(d_word | b << loop.BAND_BIT)
        k_real.append(kc[b] + d_value)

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

    image = {"CFG": encode_cfg(design.order, sigma),
             "KC0": center_words[0][0], "KC1": center_words[0][1]}
    if design.dual:
        image["KC2"], image["KC3"] = center_words[1]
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
                    state_max=list(state_max or []), prep_cause=cset.cause)


def design_scaled(design):
    """Quantize with the wanted state scales, or with the best ranked ones.

    The wanted scales put every observed state maximum just below 1, capped at
    15 so that CFG bits 27:24 stay clear. We keep them when the bank prepares
    with the threshold above every scaled maximum, and otherwise take the first
    ranked candidate that prepares, from a window of eight below the wanted
    scales and then from one of sixteen.
    """
    peak = state_peaks(design)
    wanted = []
    for i, s in enumerate(wanted_scales(peak)):
        s = min(s, FIRST_SCALE_MAX)
        largest = max(abs(design.alpha[i]), abs(design.beta[i]))
        while s > 0 and largest * 2.0 ** s > WORD_MAX:
            s -= 1
        wanted.append(s)
    first = quantize(design, wanted, peak)
    if first.headroom is not None and first.headroom >= 0:
        return first

    # An unstable loop has huge maxima, and its usable scales lie further down
    for span in (SCALE_SPAN, WIDE_SCALE_SPAN):
        for sigma in scale_candidates(design, peak, span)[:CANDIDATES]:
            if sigma == wanted:
                continue
            realized = quantize(design, sigma, peak)
            if realized.fits:
                return realized
    return first


# Dual-band designs

# Order of each band-stop half: the first center takes two resonators at
# order 6, and the second center one
DUAL_SPLIT = {4: (2, 2), 6: (4, 2), 8: (4, 4)}
NARROW_STEP = 0.1
NARROW_STEPS = 5
UNSTABLE_V = 100.0
STABILITY_LEVELS_DB = np.arange(-40.0, -5.9, 2.0)
STABILITY_SAMPLES = 1 << 14


def dual_design(family, centers, bandwidths, order, ripple=None, stop=None, narrowing=0):
    """Product of two band-stop designs, one per center, each with NTF(inf) = 1.

    Narrowing step s designs each half with (1 - 0.1 s) times its bandwidth.
    The in-band windows stay at the given bandwidths.
    """
    scale = 1.0 - NARROW_STEP * narrowing
    halves = [band_design(family, center, bandwidth * scale, half_order, ripple, stop)
              for center, bandwidth, half_order in zip(centers, bandwidths, DUAL_SPLIT[order])]
    k = halves[0].k + halves[1].k
    band = [0] * len(halves[0].k) + [1] * len(halves[1].k)
    zeros = np.concatenate([half.zeros for half in halves])
    poles = np.concatenate([half.poles for half in halves])
    alpha, beta = feedforward(k, np.real(np.poly(poles)))
    return Design(family, centers[0], bandwidths[0], order, zeros, poles, k, list(alpha),
                  list(beta), band=band, centers=tuple(centers), bandwidths=tuple(bandwidths),
                  design_bandwidths=tuple(b * scale for b in bandwidths))


def diverges(realized, levels_db=STABILITY_LEVELS_DB, samples=STABILITY_SAMPLES):
    """True when the float loop without a threshold loses the quantizer at every level.

    Both tones sit at the level, and the loop counts as lost when its
    quantizer input passes 100 or a state blows up, as for the single-band
    test families.
    """
    from . import floatloop

    n = np.arange(samples)
    centers = realized.design.tone_centers
    for level_db in levels_db:
        amplitude = 10 ** (level_db / 20)
        x = sum(amplitude * np.cos(2 * np.pi * (int(round(c * samples)) | 1) * n / samples)
                for c in centers)
        run = floatloop.run_real(realized.k, realized.a, realized.b, realized.sigma, x)
        if not run.blown and np.max(np.abs(run.v)) <= UNSTABLE_V:
            return False
    return True


def design_dual_bank(family, centers, bandwidths, order, ripple=None, stop=None):
    """Quantized dual-band bank, narrowed step by step while its float loop diverges.

    If every step up to the last diverges, the last is returned with its
    narrowing, so that the point is still measured and reported.
    """
    for narrowing in range(NARROW_STEPS + 1):
        design = dual_design(family, centers, bandwidths, order, ripple, stop, narrowing)
        realized = design_scaled(design)
        realized.narrowing = narrowing
        if not diverges(realized):
            break
    return realized


def dual_name(family, centers, bandwidths, order):
    return f"{family}_{centers[0]}_{centers[1]}_{bandwidths[0]}_{order}"


def edge_set():
    """(family, center, bandwidth, order) of every band-edge bank."""
    return [(family, center, bandwidth, order) for center in EDGE_CENTERS
            for bandwidth in EDGE_BANDWIDTHS for family in FAMILIES for order in ORDERS]


def edge_name(family, center, bandwidth, order):
    return f"{family}_{center}_{bandwidth}_{order}"


def design_bank(family, center, bandwidth, order, ripple=None, stop=None):
    return design_scaled(band_design(family, center, bandwidth, order, ripple, stop))


def register_image(image, bank=1):
    """Bank image under its register names, for example BANK1_KC0."""
    return {f"BANK{bank}_{name}": value for name, value in image.items()}


def format_image(image, header):
    """Bank file text. KC2 and KC3 are written only for an image that has them."""
    lines = [f"# {header}"]
    for name in loop.BANK_FIELDS + [name for name in loop.KC_B_FIELDS if name in image]:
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
