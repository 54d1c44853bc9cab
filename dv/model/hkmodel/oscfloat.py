"""Floating-point OSC1 loop and the linear model of its tones and noise."""

import ctypes
import hashlib
import math
import subprocess
from dataclasses import dataclass, field

import numpy as np

from . import coef, floatloop, loop, osc

MAX_SLOTS = 3
BASE_LIMIT = loop.BASE_LIMIT / 2.0 ** loop.FRAC
OSC_LIMIT = osc.OSC_LIMIT / 2.0 ** osc.OSC_FRAC

C_SOURCE = r"""
#include <math.h>
#include <string.h>

#define SLOTS 3
#define ENTRIES 10
#define O1 8
#define O2 9

/* One sample of a slot: loop filter p, q and oscillator o1, o2 */
static void advance(double *st, int m, const double *k, const double *gain,
                    double k0, double k1, double out)
{
    double next[ENTRIES] = {0};
    double u = st[O2] - out;
    for (int i = 0; i < m; i++) {
        double feed = i == 0 ? gain[0] * u : gain[i] * st[2 * i - 2];
        next[2 * i] = -k[i] * st[2 * i] - st[2 * i + 1] + feed;
        next[2 * i + 1] = st[2 * i];
    }
    next[O1] = st[O1] - k1 * st[O2] - k0 * out;
    next[O2] = st[O2] + next[O1];
    memcpy(st, next, sizeof next);
}

/* Amplitude of the tone that o1 and o2 carry, from the resonator invariant */
static double envelope_of(const double *st, double k)
{
    double w = acos(1.0 - k / 2.0);
    return hypot(st[O2], (st[O1] - k / 2.0 * st[O2]) / sin(w));
}

/* y, x and v may be NULL for long runs, which then keep only the envelope:
   the amplitude of each slot at every stride-th round, and at its last round.
   With rows given, a running slot's oscillator entries at even rounds come
   from the two-round block of rows 8 and 9 (F, G_0, G_1 of each slot, in
   that order, as real numbers), so the drift of rounded constants shows. */
int hk_osc_loop(int slots, int m, const double *k, const double *a, const double *b,
                const double *gain, const double *thr, double base_limit, double osc_limit,
                const double *k0, const double *k1, const double *ic1, const double *ic2,
                const unsigned char *event, unsigned char *request, long n,
                double *y, double *x, double *v,
                long stride, double *envelope, const double *rows)
{
    double st[SLOTS][ENTRIES] = {{0}};
    double chain[SLOTS][2] = {{0}}, past[SLOTS][2] = {{0}};
    long since[SLOTS] = {0};
    int running[SLOTS] = {0};
    int restarts = 0;

    for (long t = 0; t < n; t++) {
        int s = (int)(t % slots);
        long round = t / slots;
        int restart = 0;

        /* restarts of every slot since this slot's last sample */
        if (event[t] & 64)
            request[t] = 1;
        for (long back = 0; back < slots && back <= t; back++)
            if (request[t - back])
                restart = 1;

        /* start and stop of this slot */
        if (event[t] & (1 << s)) {
            running[s] = 1;
            restart = 1;
        }
        if (event[t] & (8 << s)) {
            running[s] = 0;
            restart = 1;
        }
        if (restart) {
            memset(st[s], 0, sizeof st[s]);
            if (running[s]) {
                st[s][O1] = ic1[s];
                st[s][O2] = ic2[s];
            }
            since[s] = round;
        }

        /* oscillator block from the rows of the set */
        if (rows && running[s] && round % 2 == 0) {
            const double *f = rows + 8 * s, *g0 = f + 4, *g1 = f + 6;
            if (round >= since[s] + 2) {
                st[s][O1] = f[0] * chain[s][0] + f[1] * chain[s][1] - g0[0] * past[s][0] - g1[0] * past[s][1];
                st[s][O2] = f[2] * chain[s][0] + f[3] * chain[s][1] - g0[1] * past[s][0] - g1[1] * past[s][1];
            }
            chain[s][0] = st[s][O1];
            chain[s][1] = st[s][O2];
        }
        if (envelope && (round % stride == 0 || t + slots >= n))
            envelope[(round / stride + (round % stride != 0)) * SLOTS + s] = envelope_of(st[s], k0[s] + k1[s]);

        /* decision */
        double acc = st[s][O2];
        for (int i = 0; i < m; i++)
            acc += a[i] * st[s][2 * i] + b[i] * st[s][2 * i + 1];
        double out = acc >= 0.0 ? 1.0 : -1.0;
        if (y) {
            y[t] = out;
            x[t] = st[s][O2];
            v[t] = acc;
        }
        if (rows)
            past[s][round % 2] = out;

        /* overload test on chain rounds and on every base value */
        int flag = !(fabs(acc) < base_limit);
        if (round % 2 == 0) {
            for (int i = 0; i < 2 * m; i++)
                if (fabs(st[s][i]) > thr[s])
                    flag = 1;
            if (running[s] && (fabs(st[s][O1]) > osc_limit || fabs(st[s][O2]) > osc_limit))
                flag = 1;
        }
        if (flag) {
            request[t + 2] = 1;
            restarts++;
        }

        /* a stopped slot has k0 = 0, so its oscillator entries stay zero */
        advance(st[s], m, k, gain, running[s] ? k0[s] : 0.0, k1[s], out);
        for (int i = 0; i < 2 * m; i++)
            if (!(fabs(st[s][i]) < 1e12))
                return -1;
    }
    return restarts;
}
"""

_LIB = None


def library():
    global _LIB
    if _LIB is None:
        floatloop.BUILD.mkdir(parents=True, exist_ok=True)
        tag = hashlib.sha1(C_SOURCE.encode()).hexdigest()[:10]
        source = floatloop.BUILD / f"oscfloat_{tag}.c"
        shared = floatloop.BUILD / f"oscfloat_{tag}.so"
        if not shared.exists():
            source.write_text(C_SOURCE)
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", str(shared),
                            str(source), "-lm"], check=True)
        lib = ctypes.CDLL(str(shared))
        double_p = ctypes.POINTER(ctypes.c_double)
        byte_p = ctypes.POINTER(ctypes.c_ubyte)
        lib.hk_osc_loop.argtypes = (
            [ctypes.c_int, ctypes.c_int] + [double_p] * 5 + [ctypes.c_double] * 2
            + [double_p] * 4 + [byte_p, byte_p, ctypes.c_long] + [double_p] * 3
            + [ctypes.c_long, double_p, double_p])
        lib.hk_osc_loop.restype = ctypes.c_int
        _LIB = lib
    return _LIB


# Tone of one oscillator

@dataclass
class Tone:
    freq: float
    amplitude: float
    phase: float


def loop_gain(freq):
    """Total loop gain k of a tone at freq cycles per slot sample."""
    return 2.0 * (1.0 - math.cos(2.0 * math.pi * freq))


def tone(k, ic1, ic2):
    """The tone x(n) = A sin(2 pi f n + phase) that k, o1(0) and o2(0) start.

    These are the resonator equations of *Signal generation using high-order
    delta-sigma modulation*, section 1.2.3, which section 3.2 carries over to
    the oscillator with k = k0 + k1. We take A and the phase from their sine
    and cosine parts rather than from the arctangent, so that the quadrant
    comes out right.
    """
    omega = math.acos(1.0 - k / 2.0)
    sine_part = ic2
    cosine_part = ((1.0 - k - math.cos(omega)) * ic2 + ic1) / math.sin(omega)
    return Tone(freq=omega / (2.0 * math.pi), amplitude=math.hypot(sine_part, cosine_part),
                phase=math.atan2(sine_part, cosine_part))


def initial_conditions(k, amplitude, phase):
    omega = math.acos(1.0 - k / 2.0)
    ic2 = amplitude * math.sin(phase)
    ic1 = amplitude * (math.sin(omega + phase) - (1.0 - k) * math.sin(phase))
    return ic1, ic2


def bitstream_tones(slot_tone, slots):
    """Frequencies in the bitstream (cycles per output sample) and amplitude."""
    freqs = [(slot_tone.freq + j) / slots for j in range(slots)]
    return [f if f <= 0.5 else 1.0 - f for f in freqs], slot_tone.amplitude / slots


# Noise of the linear model

def resonator_factor(freqs, k0, k1):
    """The factor that turns the modulator's NTF into the oscillator's NTF'.

    It is the ratio of section 3.2 of *Signal generation using high-order
    delta-sigma modulation*, a zero pair at the frequency of k1 and a pole
    pair at the tone.
    """
    zi = np.exp(-2j * np.pi * np.asarray(freqs, dtype=float))
    return (1 + (k1 - 2) * zi + zi ** 2) / (1 + (k0 + k1 - 2) * zi + zi ** 2)


def quantizer_noise(v):
    """Effective gain kappa of the one-bit quantizer and its white error power."""
    v = np.asarray(v, dtype=float)
    kappa = np.mean(np.abs(v)) / np.mean(v ** 2)
    return kappa, max(1.0 - kappa * np.mean(np.abs(v)), 0.0)


def ntf_prime(freqs, realized, k0, k1, kappa=1.0):
    k, a, b, sigma = realized
    c_vec = np.concatenate([[ai, bi] for ai, bi in zip(a, b)])
    return resonator_factor(freqs, k0, k1) * coef.ntf_response(k, c_vec, sigma, freqs, gain=kappa)


def predicted_noise(realized, k0, k1, v, center, bandwidth, tone_freq, guard, points=4001):
    """In-band noise power of one slot's stream with the tone bins left out.

    The quantizer is linearized as in the TX4 prediction, with kappa and the
    error power taken from the slot's quantizer inputs v. The tone sits on
    the pole pair of NTF', whose integral does not converge, so the band
    within guard of the tone is left out and the rest is scaled up to the
    full bandwidth, as band_power treats the measured spectrum.
    """
    kappa, error_power = quantizer_noise(v)
    freqs = np.linspace(center - bandwidth / 2, center + bandwidth / 2, points)
    freqs = freqs[np.abs(freqs - tone_freq) > guard]
    density = np.abs(ntf_prime(freqs, realized, k0, k1, kappa)) ** 2
    return error_power * 2 * bandwidth * float(np.mean(density))


# Slot words of a tone

def program_tone(freq, amplitude, phase=math.pi / 2, k0=0.0):
    """Slot words for a tone at freq cycles per slot sample.

    k1 is k - k0 rounded to its 28 fraction bits, and k0 is zero unless
    given. The initial conditions are rounded to 18 fraction bits from the
    realized k.
    """
    k = loop_gain(freq)
    k0_word = int(round(k0 * 2.0 ** osc.K0_FRAC)) & 0xFFFFFFFF
    k0_real = loop.signed(k0_word, 32) / 2.0 ** osc.K0_FRAC
    k1_word = int(round((k - k0_real) * 2.0 ** osc.K1_FRAC))
    k_real = k1_word / 2.0 ** osc.K1_FRAC + k0_real
    ic1, ic2 = initial_conditions(k_real, amplitude, phase)
    return osc.SlotRegs(k0=k0_word, k1=k1_word,
                        ic1=int(round(ic1 * 2.0 ** loop.FRAC)) & 0xFFFFF,
                        ic2=int(round(ic2 * 2.0 ** loop.FRAC)) & 0xFFFFF)


# Float loop with oscillators

@dataclass
class Run:
    y: np.ndarray
    x: np.ndarray
    v: np.ndarray
    restarts: list = field(default_factory=list)
    overloads: int = 0
    blown: bool = False
    envelope: np.ndarray = None


def slot_values(regs):
    """k0, k1, IC1 and IC2 of a slot's words as real numbers."""
    regs = regs or osc.SlotRegs()
    return (loop.signed(regs.k0, osc.K0_W) / 2.0 ** osc.K0_FRAC,
            (regs.k1 & ((1 << osc.K1_W) - 1)) / 2.0 ** osc.K1_FRAC,
            loop.signed(regs.ic1, osc.IC_W) / 2.0 ** loop.FRAC,
            loop.signed(regs.ic2, osc.IC_W) / 2.0 ** loop.FRAC)


def slot_matrices(image, regs, running=True):
    """A, b, c and the initial state of the slot loop in real arithmetic, from the equations."""
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    m = len(k)
    k0, k1, ic1, ic2 = slot_values(regs)
    a_mat = np.zeros((10, 10))
    a_mat[:2 * m, :2 * m], _, c_loop = coef.state_space(k, a, b, sigma)
    a_mat[0, 9] = 2.0 ** -sigma[0]
    a_mat[8, 8], a_mat[8, 9] = 1.0, -k1
    a_mat[9, 8], a_mat[9, 9] = 1.0, 1.0 - k1
    b_vec = np.zeros(10)
    b_vec[0] = 2.0 ** -sigma[0]
    b_vec[8] = b_vec[9] = k0 if running else 0.0
    c_vec = np.zeros(10)
    c_vec[:2 * m] = c_loop
    c_vec[9] = 1.0
    initial = np.zeros(10)
    initial[8], initial[9] = ic1, ic2
    return a_mat, b_vec, c_vec, initial


def slot_tone(regs):
    k0, k1, ic1, ic2 = slot_values(regs)
    return tone(k0 + k1, ic1, ic2)


def run(image, words, slots, count, starts=(), stops=(), restart_all=(), stride=0, rows=None):
    """Float OSC1 loop from t_sync = 0 for count samples.

    words holds the slot words of slots 0 to 2 (None for an unused slot),
    starts and stops are (slot, T) pairs and restart_all lists samples at
    which every slot restarts, as at a bank swap. The loop filter uses the
    bank as quantized, and the overload rule is that of the hardware with the
    threshold of each slot's set.

    With stride set, the run keeps no samples, only the envelope of each
    slot (rounds 0, stride, 2 stride and so on, then the last round). rows
    takes the oscillator block of each slot's set (see block_rows).
    """
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    m = len(k)
    words = (list(words) + [None] * MAX_SLOTS)[:MAX_SLOTS]
    thr = [cset.thr / 2.0 ** loop.FRAC for cset in osc.prepare(image, words)]
    gain = [2.0 ** -sigma[0]] + [2.0 ** (sigma[i - 1] - sigma[i]) for i in range(1, m)]
    values = [slot_values(regs) for regs in words]

    event = np.zeros(count, dtype=np.uint8)
    for s, t in starts:
        if (t - s) % slots:
            raise ValueError(f"start at {t} is not on slot {s}")
        event[t] |= 1 << s
    for s, t in stops:
        event[t] |= 8 << s
    for t in restart_all:
        event[t] |= 64
    request = np.zeros(count + 3, dtype=np.uint8)

    arrays = [np.ascontiguousarray(list(v) + [0.0] * (4 - len(v)), dtype=float)
              for v in (k, a, b, gain)]
    arrays.append(np.ascontiguousarray(thr, dtype=float))
    slot_arrays = [np.ascontiguousarray([row[i] for row in values], dtype=float)
                   for i in range(4)]
    double_p = ctypes.POINTER(ctypes.c_double)
    byte_p = ctypes.POINTER(ctypes.c_ubyte)
    if stride:
        outputs = [None] * 3
        envelope = np.full(((count // slots) // stride + 2, MAX_SLOTS), np.nan)
        envelope_p = envelope.ctypes.data_as(double_p)
    else:
        outputs = [np.zeros(count) for _ in range(3)]
        envelope, envelope_p = None, None
    rows_p = None
    if rows is not None:
        rows = np.ascontiguousarray(rows, dtype=float).reshape(MAX_SLOTS * 8)
        rows_p = rows.ctypes.data_as(double_p)
    result = library().hk_osc_loop(
        slots, m, *(array.ctypes.data_as(double_p) for array in arrays), BASE_LIMIT, OSC_LIMIT,
        *(array.ctypes.data_as(double_p) for array in slot_arrays),
        event.ctypes.data_as(byte_p), request.ctypes.data_as(byte_p), count,
        *(None if array is None else array.ctypes.data_as(double_p) for array in outputs),
        max(stride, 1), envelope_p, rows_p)
    y, x, v = outputs
    restarts = [int(t) for t in np.flatnonzero(request[:count])]
    return Run(y=y, x=x, v=v, restarts=restarts, overloads=max(result, 0), blown=result < 0,
               envelope=envelope)


def block_rows(cset):
    """Rows 8 and 9 of F, G_0 and G_1 of a slot set in the oscillator columns, as real numbers."""
    scale = 2.0 ** osc.OSC_FRAC
    f = cset.f[osc.O1:, osc.O1:] / scale
    return np.concatenate([f.reshape(4), cset.g[0][osc.O1:] / scale, cset.g[1][osc.O1:] / scale])


def envelope_drift(envelope, slot, stride, slots, span):
    """Relative amplitude change of a slot's envelope, scaled to span samples.

    A straight line through the envelope after its first tenth gives the
    drift per round, which we extrapolate. The tone's own noise averages out
    over the many points of the line.
    """
    values = envelope[:, slot]
    values = values[~np.isnan(values)]
    rounds = np.arange(len(values), dtype=float) * stride
    keep = rounds >= rounds[-1] / 10
    slope, offset = np.polyfit(rounds[keep], values[keep], 1)
    return slope * (span / slots) / (offset + slope * rounds[keep][0])


def envelope_end(envelope, slot, points=20):
    """Mean amplitude of a slot over the last points of its envelope."""
    values = envelope[:, slot]
    return float(np.mean(values[~np.isnan(values)][-points:]))


# Tone measurement

def demodulate(y, freq):
    """Amplitude and phase of A sin(2 pi freq n + phase) in y, Hann-weighted."""
    n = np.arange(len(y))
    window = np.hanning(len(y))
    c = 2 * np.sum(window * y * np.exp(-2j * np.pi * freq * n)) / np.sum(window)
    return abs(c), float(np.angle(c * 1j))


def measure_tone(y, freq_guess, span=None):
    """Frequency, amplitude and phase of the strongest tone near freq_guess."""
    from scipy.optimize import minimize_scalar

    span = 2.0 / len(y) if span is None else span
    found = minimize_scalar(lambda f: -demodulate(y, f)[0],
                            bounds=(freq_guess - span, freq_guess + span),
                            method="bounded", options={"xatol": 1e-4 / len(y)})
    amplitude, phase = demodulate(y, found.x)
    return Tone(freq=float(found.x), amplitude=amplitude, phase=phase)
