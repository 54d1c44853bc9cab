"""Floating-point single-path loop with the overload check of the three-block machine."""

import ctypes
import hashlib

import numpy as np

from . import floatloop, loop, loop3

C_SOURCE = r"""
#include <math.h>

int hk_float_loop3(int m, const double *k, const double *a, const double *b,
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
        floatloop.BUILD.mkdir(parents=True, exist_ok=True)
        tag = hashlib.sha1(C_SOURCE.encode()).hexdigest()[:10]
        source = floatloop.BUILD / f"floatloop3_{tag}.c"
        shared = floatloop.BUILD / f"floatloop3_{tag}.so"
        if not shared.exists():
            source.write_text(C_SOURCE)
            import subprocess
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", str(shared),
                            str(source), "-lm"], check=True)
        lib = ctypes.CDLL(str(shared))
        dp = ctypes.POINTER(ctypes.c_double)
        lib.hk_float_loop3.argtypes = [ctypes.c_int, dp, dp, dp, dp, ctypes.c_double,
                                       ctypes.c_double, dp, dp, ctypes.c_int, ctypes.c_int,
                                       ctypes.c_int, ctypes.c_int, ctypes.c_long, dp, dp, dp, dp]
        lib.hk_float_loop3.restype = ctypes.c_int
        _LIB = lib
    return _LIB


def run_real(k, a, b, sigma, x, thr=np.inf, dither=None, blow=1e6,
             period=12, delay=12, pushed=8, origin=0):
    m = len(k)
    x = np.ascontiguousarray(x, dtype=float)
    n = len(x)
    d = np.zeros(n) if dither is None else np.ascontiguousarray(dither, dtype=float)
    gain = np.array([2.0 ** -sigma[0]] + [2.0 ** (sigma[i - 1] - sigma[i]) for i in range(1, m)])
    arrays = [np.ascontiguousarray(v, dtype=float) for v in (k, a, b)]
    y, v, smax, wmax = np.zeros(n), np.zeros(n), np.zeros(2 * m), np.zeros(2 * m)
    ptr = floatloop._ptr
    result = library().hk_float_loop3(m, *(ptr(v_) for v_ in arrays), ptr(gain), float(thr),
                                      float(blow), ptr(x), ptr(d), n, period, delay, pushed,
                                      origin, ptr(y), ptr(v), ptr(smax), ptr(wmax))
    run = floatloop.Run(y=y, v=v, state_max=smax, restarts=max(result, 0), blown=result < 0)
    run.w_max = wmax
    return run


def run_bank(image, x, dither=None, cset=None, origin=0):
    bank = loop.decode_bank(image)
    k, a, b, sigma = loop.bank_values(bank)
    cset = loop3.prepare3(image) if cset is None else cset
    return run_real(k, a, b, sigma, x, thr=cset.thr / 2.0 ** loop.FRAC, dither=dither,
                    origin=origin)
