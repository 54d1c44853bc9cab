#!/usr/bin/env python3
"""SNR of the block machine in floating point, with exact and with rounded derived constants."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "snr"))

import snr_run  # noqa: E402
from hkmodel import coef, floatloop, loop  # noqa: E402


def exact_constants(image):
    """F, R_k, G_j and h of the realized bank in double precision, zero-padded to 8 states."""
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    a_mat, b_vec, c_vec = coef.state_space(k, a, b, sigma)
    n = len(b_vec)
    powers = [np.linalg.matrix_power(a_mat, t) for t in range(16)]
    f = np.zeros((loop.STATES, loop.STATES))
    r = np.zeros((loop.STATES, loop.STATES))
    g = np.zeros((loop.STATES, loop.STATES))
    f[:n, :n] = powers[8]
    for index in range(8):
        r[index, :n] = c_vec @ powers[index + 8]
        g[index, :n] = powers[7 - index] @ b_vec
    h = np.array([c_vec @ powers[t] @ b_vec for t in range(loop.HTAPS)])
    return f, r, g, h


def rounded_constants(image):
    cset = loop.prepare(image)
    return tuple(np.asarray(table, dtype=float) / 2.0 ** loop.FRAC
                 for table in (cset.f, cset.r, cset.g, cset.h))


def block_run(constants, x):
    """Block machine of the specification without threshold, in exact arithmetic.

    The state is kept at every even block m and serves the eight samples of
    blocks m + 2 and m + 3, as in hardware, so only the constants differ from
    the single-path loop. Returns the decisions and the largest state entry.
    """
    f, r, g, h = constants
    n = len(x)
    y = np.zeros(n)
    u = np.zeros(n)
    state = np.zeros(loop.STATES)
    peak = 0.0
    for m in range(-2, n // 4, 2):
        first = 4 * m + 8
        source = max(4 * m, 0)
        for t in range(max(first, 0), min(first + 8, n)):
            v = x[t] + r[t - first] @ state + h[t - 1 - np.arange(source, t)] @ u[source:t]
            y[t] = 1.0 if v >= 0 else -1.0
            u[t] = x[t] - y[t]
        taps = [j for j in range(8) if 4 * m + j >= 0]
        state = f @ state + sum(g[j] * u[4 * m + j] for j in taps)
        peak = max(peak, float(np.abs(state).max()))
    return y, peak


def model_run(image, x):
    """Largest state entry and the overload flags of the bit-exact model."""
    model = loop.LoopModel(seed=snr_run.DITHER_SEED)
    model.prepare(image)
    for _ in range(8):
        model.run_block([0, 0, 0, 0])
    peak = 0
    flags = []
    for block in range(len(x) // 4):
        model.run_block(x[4 * block:4 * block + 4], swap_lane=0 if block == 0 else None)
        if model.last.state is not None:
            peak = max(peak, max(abs(value) for value in model.last.state))
        if model.last.state_flag or model.last.base_flag:
            flags.append(block)
    return peak / 2.0 ** loop.FRAC, flags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="cheby2_4")
    parser.add_argument("--level", type=float, default=-10.0)
    args = parser.parse_args()

    case = snr_run.case_by_label(args.case)
    exact = exact_constants(case.image)
    rounded = rounded_constants(case.image)
    error = max(float(np.abs(e - q).max()) for e, q in zip(exact, rounded))
    print(f"{args.case} at {args.level:.0f} dBFS, largest constant rounding error {error:.2e}")
    print(f"{'phase':>6} {'single-path':>12} {'exact':>8} {'rounded':>8}  SNR in dB, then the largest "
          f"scaled state of the single-path loop, the rounded block machine and the bit-exact model, "
          f"and the model's overload flags (blocks)")

    rows = []
    for run in snr_run.PLANS["points"]():
        if run["case"] != args.case or run["level_db"] != args.level:
            continue
        x = np.asarray(run["x"], dtype=float) / 2.0 ** loop.FRAC
        single = floatloop.run_real(*loop.bank_values(loop.decode_bank(case.image)), x)
        exact_y, _ = block_run(exact, x)
        rounded_y, rounded_peak = block_run(rounded, x)
        model_peak, flags = model_run(case.image, run["x"])
        snrs = [floatloop.snr_db(y, case.center, case.bandwidth, run["tone_bin"])
                for y in (single.y, exact_y, rounded_y)]
        rows.append(snrs)
        print(f"{np.degrees(run['phase']):6.0f} " + " ".join(f"{value:{w}.2f}" for value, w in
                                                            zip(snrs, (12, 8, 8)))
              + f"  {single.state_max.max():6.1f} {rounded_peak:6.1f} {model_peak:6.1f}  {flags}")
    if not rows:
        print("no run of that case and level in the points plan")
        return 1
    mean = np.mean(rows, axis=0)
    print(f"{'mean':>6} {mean[0]:12.2f} {mean[1]:8.2f} {mean[2]:8.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
