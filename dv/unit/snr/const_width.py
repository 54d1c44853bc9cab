#!/usr/bin/env python3
"""SNR of the block machine with wider fraction words and other constant roundings."""

import argparse
import ctypes
import hashlib
import pathlib
import subprocess
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "snr"))

import snr_points  # noqa: E402
import snr_run  # noqa: E402
from hkmodel import floatloop, loop  # noqa: E402

BUILD = ROOT / "build" / "loop"
CASE = "cheby2_4"
LEVELS = (-10.0, -20.0)
SPECIFIED = (18, 18)
WIDTHS = ((18, 18), (24, 18), (20, 20), (22, 22), (24, 24), (26, 26), (28, 28), (30, 30))
SPREAD_WIDTHS = ((18, 18), (22, 22), (24, 24), (26, 26), (28, 28), (30, 30))
SPREAD_GROUPS = 32
ENSEMBLE_PHASES = 64
SCHEME_FRACS = (18, 24)
EXACT_FRAC = 40
SUM_FRAC = 100
CHECK_SAMPLES = 8192

# The block machine of the specification with the constant and state fraction
# bits as parameters, and the same schedule in double precision
C_SOURCE = r"""
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

static int64_t rsh(int64_t a, int k)
{
    if (k <= 0)
        return a * ((int64_t)1 << -k);
    return (a + ((int64_t)1 << (k - 1))) >> k;
}

static int64_t product(int64_t c, int64_t s, int cf, int kw)
{
    uint64_t bits = (uint64_t)c & (((uint64_t)1 << kw) - 1);
    int64_t acc = 0;
    for (int d = 0; d < kw / 2; d++) {
        int low = d > 0 ? (int)((bits >> (2 * d - 1)) & 1) : 0;
        int digit = -2 * (int)((bits >> (2 * d + 1)) & 1) + (int)((bits >> (2 * d)) & 1) + low;
        if (digit)
            acc += digit * rsh(s, cf - 2 * d);
    }
    return acc;
}

int hk_block_fixed(int states, const int64_t *f, const int64_t *r, const int64_t *g,
                   const int64_t *h, int cf, int sf, int kw, int64_t thr, int64_t base_limit,
                   const int64_t *x, int n, int8_t *y, double *peak)
{
    int blocks = n / 4;
    char *pending = calloc(blocks + 4, 1);
    int64_t s_old[8] = {0}, s_new[8] = {0};
    int64_t h_state[15], g_state[64];
    long rho = 0;
    int restarts = 0;
    int64_t largest = 0;
    int x_shift = cf + 18 - sf;

    for (int t = 0; t < 15; t++)
        h_state[t] = rsh(h[t], cf - sf);
    for (int t = 0; t < 64; t++)
        g_state[t] = rsh(g[t], cf - sf);

    for (int nb = 0; nb < blocks; nb++) {
        long t0 = 4L * nb;
        int flag = 0;
        if (pending[nb])
            rho = t0;

        /* chain state of an even block */
        if (nb % 2 == 0) {
            long m = nb - 2;
            if (rho == t0) {
                memset(s_new, 0, sizeof s_new);
            } else {
                for (int i = 0; i < states; i++) {
                    int64_t acc = 0;
                    if (m >= 0 && 4 * m >= rho)
                        for (int l = 0; l < states; l++)
                            acc += product(f[i * 8 + l], s_old[l], cf, kw);
                    for (int half = 0; half < 2; half++) {
                        int64_t xs = 0;
                        for (int j = 4 * half; j < 4 * half + 4; j++)
                            if (4 * m + j >= rho && 4 * m + j >= 0)
                                xs += g[j * 8 + i] * x[4 * m + j];
                        acc += rsh(xs, x_shift);
                    }
                    for (int j = 0; j < 8; j++)
                        if (4 * m + j >= rho && 4 * m + j >= 0)
                            acc -= g_state[j * 8 + i] * y[4 * m + j];
                    s_new[i] = acc;
                }
            }
            for (int i = 0; i < states; i++) {
                int64_t size = s_new[i] < 0 ? -s_new[i] : s_new[i];
                if (size > largest)
                    largest = size;
                if (size > thr)
                    flag = 1;
            }
        }

        /* bases and decisions */
        long m = nb % 2 == 0 ? nb - 2 : nb - 3;
        int span = nb % 2 == 0 ? 8 : 12;
        for (int k = 0; k < 4; k++) {
            int row = nb % 2 == 0 ? k : k + 4;
            int64_t base = rsh(x[t0 + k], 18 - sf);
            if (m >= 0 && 4 * m >= rho)
                for (int l = 0; l < states; l++)
                    base += product(r[row * 8 + l], s_old[l], cf, kw);
            for (int part = 0; part < span / 4; part++) {
                int64_t xs = 0;
                for (int j = 4 * part; j < 4 * part + 4; j++)
                    if (4 * m + j >= rho && 4 * m + j >= 0)
                        xs += h[k + span - 1 - j] * x[4 * m + j];
                base += rsh(xs, x_shift);
            }
            for (int j = 0; j < span; j++)
                if (4 * m + j >= rho && 4 * m + j >= 0)
                    base -= h_state[k + span - 1 - j] * y[4 * m + j];
            int64_t xs = 0;
            for (int i = 0; i < k; i++)
                if (t0 + i >= rho)
                    xs += h[k - 1 - i] * x[t0 + i];
            base += rsh(xs, x_shift);
            if (base >= base_limit || base < -base_limit)
                flag = 1;
            int64_t v = base;
            for (int i = 0; i < k; i++)
                if (t0 + i >= rho)
                    v -= h_state[k - 1 - i] * y[t0 + i];
            y[t0 + k] = v >= 0 ? 1 : -1;
        }

        if (nb % 2 == 1)
            memcpy(s_old, s_new, sizeof s_old);
        if (flag) {
            restarts++;
            if (nb + 2 < blocks)
                pending[nb + 2] = 1;
        }
    }
    *peak = (double)largest;
    free(pending);
    return restarts;
}

int hk_block_float(int states, const double *f, const double *r, const double *g,
                   const double *h, double thr, const double *x, int n, int8_t *y)
{
    int blocks = n / 4;
    char *pending = calloc(blocks + 4, 1);
    double *u = calloc(n, sizeof(double));
    double s_old[8] = {0}, s_new[8] = {0};
    long rho = 0;
    int restarts = 0;

    for (int nb = 0; nb < blocks; nb++) {
        long t0 = 4L * nb;
        int flag = 0;
        if (pending[nb])
            rho = t0;
        if (nb % 2 == 0) {
            long m = nb - 2;
            for (int i = 0; i < states; i++) {
                double acc = 0.0;
                if (rho != t0) {
                    if (m >= 0 && 4 * m >= rho)
                        for (int l = 0; l < states; l++)
                            acc += f[i * 8 + l] * s_old[l];
                    for (int j = 0; j < 8; j++)
                        if (4 * m + j >= rho && 4 * m + j >= 0)
                            acc += g[j * 8 + i] * u[4 * m + j];
                }
                s_new[i] = acc;
                if (fabs(acc) > thr)
                    flag = 1;
            }
        }
        long m = nb % 2 == 0 ? nb - 2 : nb - 3;
        long first = 4 * m > rho ? 4 * m : rho;
        if (first < 0)
            first = 0;
        for (int k = 0; k < 4; k++) {
            long t = t0 + k;
            int row = nb % 2 == 0 ? k : k + 4;
            double v = x[t];
            if (m >= 0 && 4 * m >= rho)
                for (int l = 0; l < states; l++)
                    v += r[row * 8 + l] * s_old[l];
            for (long source = first; source < t; source++)
                v += h[t - 1 - source] * u[source];
            y[t] = v >= 0.0 ? 1 : -1;
            u[t] = x[t] - y[t];
        }
        if (nb % 2 == 1)
            memcpy(s_old, s_new, sizeof s_old);
        if (flag) {
            restarts++;
            if (nb + 2 < blocks)
                pending[nb + 2] = 1;
        }
    }
    free(pending);
    free(u);
    return restarts;
}
"""

_LIB = None


def library():
    global _LIB
    if _LIB is None:
        BUILD.mkdir(parents=True, exist_ok=True)
        tag = hashlib.sha1(C_SOURCE.encode()).hexdigest()[:10]
        source = BUILD / f"blockwidth_{tag}.c"
        shared = BUILD / f"blockwidth_{tag}.so"
        if not shared.exists():
            source.write_text(C_SOURCE)
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", str(shared), str(source),
                            "-lm"], check=True)
        lib = ctypes.CDLL(str(shared))
        words = ctypes.POINTER(ctypes.c_int64)
        reals = ctypes.POINTER(ctypes.c_double)
        bits = ctypes.POINTER(ctypes.c_int8)
        lib.hk_block_fixed.argtypes = [ctypes.c_int, words, words, words, words, ctypes.c_int,
                                       ctypes.c_int, ctypes.c_int, ctypes.c_int64, ctypes.c_int64,
                                       words, ctypes.c_int, bits, reals]
        lib.hk_block_fixed.restype = ctypes.c_int
        lib.hk_block_float.argtypes = [ctypes.c_int, reals, reals, reals, reals, ctypes.c_double,
                                       reals, ctypes.c_int, bits]
        lib.hk_block_float.restype = ctypes.c_int
        _LIB = lib
    return _LIB


def _pointer(array, kind):
    return array.ctypes.data_as(ctypes.POINTER(kind))


# Exact constants

def exact_matrices(image):
    """A, b and c of a bank as integers with EXACT_FRAC fraction bits.

    Every entry is a sum of digits of at most 2^-30 or a power of two of the
    state scales, so the integers hold them exactly.
    """
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    m = len(k)
    n = 2 * m
    one = 1 << EXACT_FRAC

    def whole(value):
        scaled = value * one
        if scaled != int(scaled):
            raise ValueError(f"{value} needs more than {EXACT_FRAC} fraction bits")
        return int(scaled)

    a_mat = [[0] * n for _ in range(n)]
    for i in range(m):
        a_mat[2 * i][2 * i] = whole(-k[i])
        a_mat[2 * i][2 * i + 1] = -one
        a_mat[2 * i + 1][2 * i] = one
        if i > 0:
            a_mat[2 * i][2 * i - 2] = whole(2.0 ** (sigma[i - 1] - sigma[i]))
    b_vec = [0] * n
    b_vec[0] = whole(2.0 ** -sigma[0])
    c_vec = [whole(value) for pair in zip(a, b) for value in pair]
    return a_mat, b_vec, c_vec


def mat_vec(matrix, vector):
    return [sum(entry * value for entry, value in zip(row, vector)) for row in matrix]


def rounded(value, frac_in, frac_out):
    """rsh of an integer with frac_in fraction bits to frac_out bits."""
    return loop.rsh(value, frac_in - frac_out)


def powers(a_mat, count):
    """A^t for t below count, each with EXACT_FRAC * (t + 1) fraction bits."""
    n = len(a_mat)
    out = [[[(1 << EXACT_FRAC) if i == j else 0 for j in range(n)] for i in range(n)]]
    for _ in range(1, count):
        prev = out[-1]
        out.append([[sum(a_mat[i][l] * prev[l][j] for l in range(n)) for j in range(n)]
                    for i in range(n)])
    return out


def constants(image, frac, scheme="direct"):
    """F, R, G and h with frac fraction bits, in the table layout of loop.prepare.

    direct: each constant rounded once from its exact value.
    consistent: F and G rounded, then R_k from c' A^k times the rounded F.
    chain: the engine recursion with its word rounded to frac bits at every step.
    """
    a_mat, b_vec, c_vec = exact_matrices(image)
    n = len(b_vec)
    e = EXACT_FRAC
    f = np.zeros((8, 8), dtype=object)
    r = np.zeros((8, 8), dtype=object)
    g = np.zeros((8, 8), dtype=object)
    h = np.zeros(loop.HTAPS, dtype=object)
    p = powers(a_mat, 16)

    def c_row(t):
        columns = [[p[t][i][l] for i in range(n)] for l in range(n)]
        return mat_vec(columns, c_vec)

    if scheme in ("direct", "consistent"):
        for i in range(n):
            for l in range(n):
                f[i][l] = rounded(p[8][i][l], 9 * e, frac)
        for j in range(8):
            column = mat_vec(p[7 - j], b_vec)
            for i in range(n):
                g[j][i] = rounded(column[i], (9 - j) * e, frac)
        for t in range(loop.HTAPS):
            column = mat_vec(p[t], b_vec)
            h[t] = rounded(sum(c * v for c, v in zip(c_vec, column)), (t + 3) * e, frac)
        for k in range(8):
            if scheme == "direct":
                row = c_row(k + 8)
                for l in range(n):
                    r[k][l] = rounded(row[l], (k + 10) * e, frac)
            else:
                row = c_row(k)
                for l in range(n):
                    value = sum(row[i] * int(f[i][l]) for i in range(n))
                    r[k][l] = rounded(value, (k + 2) * e + frac, frac)
    elif scheme == "chain":
        def step(vector):
            return [rounded(v, frac + e, frac) for v in mat_vec(a_mat, vector)]

        for l in range(n):
            vector = [(1 << frac) if i == l else 0 for i in range(n)]
            for t in range(16):
                if t == 8:
                    for i in range(n):
                        f[i][l] = vector[i]
                if t >= 8:
                    r[t - 8][l] = rounded(sum(c * v for c, v in zip(c_vec, vector)), frac + e, frac)
                vector = step(vector)
        vector = [rounded(v, e, frac) for v in b_vec]
        for t in range(loop.HTAPS):
            if t < 8:
                g[7 - t][:n] = vector
            h[t] = rounded(sum(c * v for c, v in zip(c_vec, vector)), frac + e, frac)
            vector = step(vector)
    else:
        raise ValueError(scheme)
    return f, r, g, h


def as_float(tables, frac):
    return tuple(np.array([float(v) for v in np.ravel(t)]).reshape(np.shape(t)) / 2.0 ** frac
                 for t in tables)


# Runs

class Point:
    def __init__(self, label):
        self.case = snr_run.case_by_label(label)
        self.k, self.a, self.b, self.sigma = loop.bank_values(loop.decode_bank(self.case.image))
        self.states = 2 * len(self.k)
        self.thr = loop.prepare(self.case.image).thr / 2.0 ** loop.FRAC
        self.tables = {}

    def fixed_constants(self, frac):
        """The engine's constants at the specified width, else each rounded once."""
        if frac not in self.tables:
            if frac == loop.FRAC:
                cset = loop.prepare(self.case.image)
                tables = (cset.f, cset.r, cset.g, cset.h)
            else:
                tables = constants(self.case.image, frac)
            self.tables[frac] = tuple(np.asarray(t).astype(np.int64) for t in tables)
        return self.tables[frac]

    def snr(self, y, tone_bin):
        return floatloop.snr_db(y, self.case.center, self.case.bandwidth, tone_bin)

    def float_loop(self, x_words):
        return floatloop.run_real(self.k, self.a, self.b, self.sigma,
                                  np.asarray(x_words) / 2.0 ** loop.FRAC, thr=self.thr)

    def block_fixed(self, x_words, const_frac, state_frac):
        """Decisions and restarts of the block machine with the given fraction bits.

        The constant word keeps its integer range of -32 to 32 and the overload
        threshold keeps its value in loop units, as the threshold rule gives for
        any width because its margins scale with the LSB.
        """
        f, r, g, h = (np.ascontiguousarray(t) for t in self.fixed_constants(const_frac))
        width = loop.K_W + const_frac - loop.FRAC
        width += width % 2
        x = np.ascontiguousarray(x_words, dtype=np.int64)
        y = np.zeros(len(x), dtype=np.int8)
        peak = ctypes.c_double()
        restarts = library().hk_block_fixed(
            self.states, *(_pointer(t, ctypes.c_int64) for t in (f, r, g, h)), const_frac,
            state_frac, width, int(self.thr * 2.0 ** state_frac),
            loop.BASE_LIMIT << (state_frac - loop.FRAC), _pointer(x, ctypes.c_int64), len(x),
            _pointer(y, ctypes.c_int8), ctypes.byref(peak))
        return y.astype(float), restarts

    def block_float(self, tables, x_words):
        f, r, g, h = (np.ascontiguousarray(t, dtype=float) for t in tables)
        x = np.ascontiguousarray(np.asarray(x_words) / 2.0 ** loop.FRAC)
        y = np.zeros(len(x), dtype=np.int8)
        restarts = library().hk_block_float(self.states, *(_pointer(t, ctypes.c_double)
                                                           for t in (f, r, g, h)),
                                            self.thr, _pointer(x, ctypes.c_double), len(x),
                                            _pointer(y, ctypes.c_int8))
        return y.astype(float), restarts


def tones(point, level_db, phases, samples):
    tone_bin = snr_run.center_bin(point.case.center, samples)
    amplitude = snr_run.level_amplitude(level_db)
    return tone_bin, [snr_run.tone_x(amplitude, tone_bin, samples, phase) for phase in phases]


def compare(point, level_db, phases, samples, widths):
    """Float SNRs and restarts, and per width the SNR differences, identical runs and restarts."""
    tone_bin, inputs = tones(point, level_db, phases, samples)
    reference = []
    float_restarts = 0
    rows = {width: ([], 0, 0) for width in widths}
    for x in inputs:
        float_run = point.float_loop(x)
        reference.append(point.snr(float_run.y, tone_bin))
        float_restarts += float_run.restarts
        for width in widths:
            y, restarts = point.block_fixed(x, *width)
            diffs, same, count = rows[width]
            diffs.append(point.snr(y, tone_bin) - reference[-1])
            rows[width] = (diffs, same + int(np.array_equal(y, float_run.y)), count + restarts)
    rows = {width: (np.array(d), s, c) for width, (d, s, c) in rows.items()}
    return np.array(reference), float_restarts, rows


def name(width):
    return f"{width[0]}/{width[1]}"


# Tables

def table_widths(args):
    point = Point(CASE)
    print(f"Table 1. {CASE}, mean SNR difference to the float loop over the test's phases, "
          f"constant/state fraction bits. Cells: mean (runs with every decision equal, "
          f"restarts)")
    for title, phases, samples in (("4 x 65536", snr_points.tone_phases(), snr_run.POINT_SAMPLES),
                                   ("8 x 262144", snr_points.tone_phases(snr_run.LONG_PHASES),
                                    snr_run.LONG_SAMPLES)):
        for level in LEVELS:
            reference, _, rows = compare(point, level, phases, samples, WIDTHS)
            cells = " ".join(f"{name(w):>5} {d.mean():+6.2f} ({s},{c})"
                             for w, (d, s, c) in rows.items())
            print(f"  {title:10} {level:4.0f} dBFS float {reference.mean():5.2f}  {cells}",
                  flush=True)


def table_spread(args):
    point = Point(CASE)
    groups = args.groups
    print(f"Table 2. {CASE}, {groups} sets of four phases (offset + i 90 degrees), 65536 samples. "
          f"Per width: average of the set means, their standard deviation, sets with "
          f"|mean| > {snr_run.SNR_LIMIT_DB} dB, runs with every decision equal")
    for level in LEVELS:
        phases = [(index + 0.5) / groups * np.pi / 2 + i * np.pi / 2
                  for index in range(groups) for i in range(4)]
        reference, _, rows = compare(point, level, phases, snr_run.POINT_SAMPLES, SPREAD_WIDTHS)
        print(f"  {level:4.0f} dBFS, float loop per run {reference.mean():5.2f} dB, "
              f"standard deviation {reference.std(ddof=1):4.2f} dB")
        for width in SPREAD_WIDTHS:
            diffs, same, restarts = rows[width]
            means = diffs.reshape(groups, 4).mean(axis=1)
            misses = int(np.sum(np.abs(means) > snr_run.SNR_LIMIT_DB))
            print(f"    {name(width):>5}  {means.mean():+6.2f} {means.std(ddof=1):5.2f} "
                  f"{misses:3d} of {groups}  {same:3d} of {len(diffs)}  restarts {restarts}",
                  flush=True)


def table_points(args):
    print("Table 3. Every other level of the test points, mean SNR difference over the test's "
          "phases per width, restarts in parentheses")
    widths = tuple(w for w in WIDTHS if w[0] == w[1])
    for title, phases, samples in (("4 x 65536", snr_points.tone_phases(), snr_run.POINT_SAMPLES),
                                   ("8 x 262144", snr_points.tone_phases(snr_run.LONG_PHASES),
                                    snr_run.LONG_SAMPLES)):
        worst = {width: (0.0, "") for width in widths}
        for case in snr_run.points():
            if case.peak_db is None:
                continue
            point = Point(case.label)
            for level in (case.peak_db, case.peak_db - 10):
                if case.label == CASE:
                    continue
                _, _, rows = compare(point, level, phases, samples, widths)
                cells = " ".join(f"{name(w):>5} {d.mean():+6.2f} ({c})"
                                 for w, (d, s, c) in rows.items())
                print(f"  {title:10} {case.label:9} {level:4.0f}  {cells}", flush=True)
                for width, (diffs, _, _) in rows.items():
                    if abs(diffs.mean()) > abs(worst[width][0]):
                        worst[width] = (diffs.mean(), f"{case.label} at {level:.0f} dBFS")
        print(f"  {title:10} worst: " + "; ".join(f"{name(w)} {v:+.2f} ({where})"
                                                   for w, (v, where) in worst.items()))


def table_schemes(args):
    point = Point(CASE)
    print(f"Table 4. {CASE}, block machine in double precision with the constants of each "
          f"rounding, over the test's four phases. Cells: mean SNR difference to the float loop "
          f"(runs with every decision equal)")
    tables = {"exact": as_float(constants(point.case.image, SUM_FRAC), SUM_FRAC)}
    for frac in SCHEME_FRACS:
        for scheme in ("direct", "consistent", "chain"):
            tables[f"{scheme} {frac}"] = as_float(constants(point.case.image, frac, scheme), frac)
    exact_f = tables["exact"][0][:point.states, :point.states]
    exact_poles = np.linalg.eigvals(exact_f)
    for label, consts in tables.items():
        poles = np.linalg.eigvals(consts[0][:point.states, :point.states])
        shift = max(np.min(np.abs(exact_poles - pole)) for pole in poles)
        error = max(float(np.max(np.abs(a - b))) for a, b in zip(consts, tables["exact"]))
        print(f"  {label:13} largest constant error {error:.2e}, eigenvalues of F moved by "
              f"{shift:.2e}")
    for level in LEVELS:
        tone_bin, inputs = tones(point, level, snr_points.tone_phases(), snr_run.POINT_SAMPLES)
        references = [point.float_loop(x) for x in inputs]
        cells = []
        for label, consts in tables.items():
            runs = [point.block_float(consts, x) for x in inputs]
            diffs = [point.snr(y, tone_bin) - point.snr(ref.y, tone_bin)
                     for (y, _), ref in zip(runs, references)]
            same = sum(int(np.array_equal(y, ref.y)) for (y, _), ref in zip(runs, references))
            cells.append(f"{label} {np.mean(diffs):+5.2f} ({same})")
        print(f"  {level:4.0f} dBFS  " + ", ".join(cells), flush=True)


def table_ensemble(args):
    print(f"Table 5. Every test point at the specified widths over {args.phases} phases of "
          f"65536 samples: float SNR per run (mean, standard deviation), the average "
          f"difference of the fixed-point loop with its standard error, and the restarts of "
          f"the float and the fixed-point loop")
    for case in snr_run.points():
        if case.peak_db is None:
            continue
        point = Point(case.label)
        for level in (case.peak_db, case.peak_db - 10):
            phases = [2 * np.pi * (index + 0.37) / args.phases for index in range(args.phases)]
            reference, float_restarts, rows = compare(point, level, phases,
                                                      snr_run.POINT_SAMPLES, (SPECIFIED,))
            diffs, _, restarts = rows[SPECIFIED]
            error = diffs.std(ddof=1) / np.sqrt(len(diffs))
            print(f"  {case.label:9} {level:4.0f}  float {reference.mean():5.2f} "
                  f"{reference.std(ddof=1):5.2f}  difference {diffs.mean():+5.2f} "
                  f"{error:4.2f}  restarts {float_restarts} and {restarts}", flush=True)


def self_check():
    """The specified widths must be the bit-exact model, decision for decision."""
    point = Point(CASE)
    _, inputs = tones(point, LEVELS[0], [0.0], CHECK_SAMPLES)
    y, _ = point.block_fixed(inputs[0], *SPECIFIED)
    expected, _ = snr_run.model_bits(point.case.image, inputs[0], 0)
    differ = int(np.sum(y != expected))
    print(f"self-check: {CHECK_SAMPLES} samples of {CASE} at {SPECIFIED[0]}/{SPECIFIED[1]} bits, "
          f"{differ} decisions unlike the bit-exact model")
    return differ == 0


def threshold_exponent(tables, frac):
    """Exponent of the threshold rule with every bound and margin scaled to frac bits."""
    f, r, g, h = (np.abs(np.asarray(t, dtype=object)) for t in tables)
    shift = frac - loop.FRAC
    row_f, row_g = int(f.sum(axis=1).max()), int(g.sum(axis=0).max())
    row_r, sum_h = int(r.sum(axis=1).max()), int(h.sum())
    state_bound = loop.STATE_BOUND << shift
    base_bound = loop.BASE_BOUND << shift
    for e in range(5, -9, -1):
        if row_f * 2.0 ** e + 3 * row_g + loop.ROUNDING_MARGIN > state_bound:
            continue
        if (row_r * 2.0 ** e + 3 * sum_h + (loop.INPUT_MARGIN << shift) + loop.ROUNDING_MARGIN
                > base_bound):
            continue
        return e
    return None


def table_exponents(args):
    widest = WIDTHS[-1][0]
    print(f"Table 6. Threshold exponent of every SNR test bank from the engine at "
          f"{loop.FRAC} bits and from the constants at {widest} bits")
    for case in snr_run.read_cases():
        cset = loop.prepare(case.image)
        wide = threshold_exponent(constants(case.image, widest), widest)
        print(f"  {case.kind:7} {case.label:9} {cset.exponent} {wide}")


TABLES = {"widths": table_widths, "spread": table_spread, "points": table_points,
          "schemes": table_schemes, "ensemble": table_ensemble, "exponents": table_exponents}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tables", nargs="*", help=f"any of {', '.join(TABLES)}, all by default")
    parser.add_argument("--groups", type=int, default=SPREAD_GROUPS)
    parser.add_argument("--phases", type=int, default=ENSEMBLE_PHASES)
    args = parser.parse_args()

    unknown = [table for table in args.tables if table not in TABLES]
    if unknown:
        parser.error(f"unknown table {unknown[0]}")
    if not self_check():
        return 1
    for table in args.tables or TABLES:
        start = time.time()
        TABLES[table](args)
        print(f"  ({time.time() - start:.0f} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
