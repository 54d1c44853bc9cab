"""Floating-point single-path loop, in-band SNR and the linear noise prediction."""

import ctypes
import hashlib
import pathlib
import subprocess
from dataclasses import dataclass

import numpy as np

from . import coef, loop

ROOT = pathlib.Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "loop"

C_SOURCE = r"""
#include <math.h>

int hk_float_loop(int m, const double *k, const double *a, const double *b,
                  const double *gain, double thr, double blow,
                  const double *x, const double *d, int n,
                  int period, int delay, int pushed, long origin,
                  double *y, double *v, double *smax, double *wmax)
{
    double p[4] = {0}, q[4] = {0}, np_[4], gb[16][8], w[8];
    int restarts = 0;
    long restart_at = -1, since = 0;

    /* A^j b for the pushed decisions, from the same recursion */
    for (int i = 0; i < 2 * m; i++)
        gb[0][i] = 0.0;
    gb[0][0] = gain[0];
    for (int j = 1; j < pushed; j++)
        for (int i = 0; i < m; i++) {
            double in = i == 0 ? 0.0 : gain[i] * gb[j - 1][2 * i - 2];
            gb[j][2 * i] = -k[i] * gb[j - 1][2 * i] - gb[j - 1][2 * i + 1] + in;
            gb[j][2 * i + 1] = gb[j - 1][2 * i];
        }
    for (int i = 0; i < 2 * m; i++)
        smax[i] = wmax[i] = 0.0;

    for (long t = 0; t < n; t++) {
        if (t == restart_at) {
            for (int i = 0; i < m; i++)
                p[i] = q[i] = 0.0;
            restart_at = -1;
            since = t;
        }
        if (t >= origin && (t - origin) % period == 0 && restart_at < 0) {
            for (int i = 0; i < m; i++) {
                w[2 * i] = p[i];
                w[2 * i + 1] = q[i];
            }
            for (int j = 0; j < pushed; j++)
                if (t - 1 - j >= since)
                    for (int i = 0; i < 2 * m; i++)
                        w[i] += gb[j][i] * y[t - 1 - j];
            for (int i = 0; i < 2 * m; i++) {
                if (fabs(w[i]) > wmax[i])
                    wmax[i] = fabs(w[i]);
                if (fabs(w[i]) > thr && restart_at < 0) {
                    restart_at = t + delay;
                    restarts++;
                }
            }
        }

        double acc = x[t] + d[t];
        for (int i = 0; i < m; i++)
            acc += a[i] * p[i] + b[i] * q[i];
        double out = acc >= 0.0 ? 1.0 : -1.0;
        y[t] = out;
        v[t] = acc;

        double u = x[t] - out;
        for (int i = 0; i < m; i++) {
            double in = i == 0 ? gain[0] * u : gain[i] * p[i - 1];
            np_[i] = -k[i] * p[i] - q[i] + in;
        }
        for (int i = 0; i < m; i++) {
            q[i] = p[i];
            p[i] = np_[i];
            if (fabs(p[i]) > smax[2 * i])
                smax[2 * i] = fabs(p[i]);
            if (fabs(q[i]) > smax[2 * i + 1])
                smax[2 * i + 1] = fabs(q[i]);
            if (!(fabs(p[i]) < blow))
                return -1;
        }
    }
    return restarts;
}
"""

_LIB = None


def library():
    global _LIB
    if _LIB is None:
        BUILD.mkdir(parents=True, exist_ok=True)
        tag = hashlib.sha1(C_SOURCE.encode()).hexdigest()[:10]
        source = BUILD / f"floatloop_{tag}.c"
        shared = BUILD / f"floatloop_{tag}.so"
        if not shared.exists():
            source.write_text(C_SOURCE)
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", str(shared),
                            str(source), "-lm"], check=True)
        lib = ctypes.CDLL(str(shared))
        pointer = ctypes.POINTER(ctypes.c_double)
        lib.hk_float_loop.argtypes = [ctypes.c_int, pointer, pointer, pointer, pointer,
                                      ctypes.c_double, ctypes.c_double, pointer, pointer,
                                      ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                      ctypes.c_long, pointer, pointer, pointer, pointer]
        lib.hk_float_loop.restype = ctypes.c_int
        _LIB = lib
    return _LIB


def _ptr(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_double))


@dataclass
class Run:
    y: np.ndarray
    v: np.ndarray
    state_max: np.ndarray
    restarts: int
    blown: bool
    w_max: np.ndarray = None


def run_real(k, a, b, sigma, x, thr=np.inf, dither=None, blow=1e6,
             period=8, delay=8, pushed=0, origin=0):
    """The state is checked every period samples from origin, with the decisions
    of the last pushed samples added back, and restarts delay samples later."""
    m = len(k)
    x = np.ascontiguousarray(x, dtype=float)
    n = len(x)
    d = np.zeros(n) if dither is None else np.ascontiguousarray(dither, dtype=float)
    gain = np.array([2.0 ** -sigma[0]] + [2.0 ** (sigma[i - 1] - sigma[i]) for i in range(1, m)])
    arrays = [np.ascontiguousarray(v, dtype=float) for v in (k, a, b)]
    y = np.zeros(n)
    v = np.zeros(n)
    smax = np.zeros(2 * m)
    wmax = np.zeros(2 * m)
    result = library().hk_float_loop(m, *(_ptr(v_) for v_ in arrays), _ptr(gain),
                                     float(thr), float(blow), _ptr(x), _ptr(d), n,
                                     period, delay, pushed, origin,
                                     _ptr(y), _ptr(v), _ptr(smax), _ptr(wmax))
    return Run(y=y, v=v, state_max=smax, restarts=max(result, 0), blown=result < 0,
               w_max=wmax)


def run_bank(image, x, dither=None):
    """Float loop with the quantized coefficients and the threshold of a bank."""
    bank = loop.decode_bank(image)
    k, a, b, sigma = loop.bank_values(bank)
    cset = loop.prepare(image)
    return run_real(k, a, b, sigma, x, thr=cset.thr / 2.0 ** loop.FRAC, dither=dither)


# Spectrum

SIGNAL_BINS = 3


def band_power(y, center, bandwidth, tone_bin):
    """Signal and in-band noise power from a Hann-windowed FFT."""
    n = len(y)
    window = np.hanning(n)
    spectrum = np.abs(np.fft.rfft(y * window)) ** 2
    scale = 2.0 / (n * np.sum(window ** 2))
    low = int(np.ceil((center - bandwidth / 2) * n))
    high = int(np.floor((center + bandwidth / 2) * n))
    band = np.arange(low, high + 1)
    is_signal = np.abs(band - tone_bin) <= SIGNAL_BINS
    signal_power = scale * spectrum[band[is_signal]].sum()
    noise_bins = band[~is_signal]
    noise_power = scale * spectrum[noise_bins].sum() * len(band) / len(noise_bins)
    return signal_power, noise_power


def snr_db(y, center, bandwidth, tone_bin):
    signal_power, noise_power = band_power(y, center, bandwidth, tone_bin)
    return 10 * np.log10(signal_power / noise_power)


def predicted_noise(realized, run, center, bandwidth, dither=None, points=2001):
    """In-band noise of the linear model with the quantizer's effective gain.

    We model the one-bit quantizer as y = kappa v + e with kappa the
    least-squares gain E|v| / E[v^2] of the run and e white with the power
    left over, 1 - kappa E|v|. Dither enters at v, so it adds kappa^2 E[d^2]
    to the white source. The noise then sees D / (D + kappa N).
    """
    v = run.v
    kappa = np.mean(np.abs(v)) / np.mean(v ** 2)
    source_power = max(1.0 - kappa * np.mean(np.abs(v)), 0.0)
    if dither is not None:
        source_power += kappa ** 2 * np.mean(np.asarray(dither, dtype=float) ** 2)
    freqs = np.linspace(center - bandwidth / 2, center + bandwidth / 2, points)
    c_vec = np.concatenate([[a, b] for a, b in zip(realized.a, realized.b)])
    ntf = coef.ntf_response(realized.k, c_vec, realized.sigma, freqs, gain=kappa)
    return source_power * 2 * np.trapezoid(np.abs(ntf) ** 2, freqs), kappa
