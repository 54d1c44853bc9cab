#!/usr/bin/env python3
"""In-band SNR of the twelve bank test points and the three dual-band points over an input sweep."""

import argparse
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from hkmodel import coef, floatloop  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
POINTS = [
    ("butter", 0.3, 0.02, "Butterworth"),
    ("cheby1", 0.4, 0.01, "Chebyshev 0.5 dB"),
    ("cheby2", 0.4, 0.01, "inverse Chebyshev 80 dB"),
    ("ellip", 0.1, 0.01, "elliptic 1 dB, 80 dB"),
]
ORDERS = (4, 6, 8)
AMPLITUDES_DB = np.arange(-40.0, 2.01, 2.0)
SAMPLES = 1 << 16
PHASES = 4
PREDICTION_LIMIT_DB = 2.0
DIVERGED = 1000.0

# Dual-band points: family, the two centers, the bandwidth of each band,
# order and name. Both tones run at one level per tone, which stops at 0 dBFS
# so that their sum stays within the input range of 2.
DUAL_POINTS = [
    ("butter", (0.15, 0.35), 0.01, 8, "Butterworth"),
    ("cheby1", (0.2, 0.23), 0.01, 8, "Chebyshev 0.5 dB"),
    ("butter", (0.05, 0.45), 0.01, 4, "Butterworth"),
]
DUAL_LEVELS_DB = np.arange(-40.0, 0.01, 2.0)


def tone(center, samples, phase=0.0):
    tone_bin = int(round(center * samples)) | 1
    n = np.arange(samples)
    return tone_bin, np.cos(2 * np.pi * tone_bin * n / samples + phase)


def tone_phases(count=PHASES):
    return [2 * np.pi * i / count for i in range(count)]


def sweep(realized, center, bandwidth, samples=SAMPLES):
    """Mean SNR over the tone phases at each level, which is stable only when every phase is."""
    rows = []
    for level_db in AMPLITUDES_DB:
        amplitude = 10 ** (level_db / 20)
        runs = []
        snrs = []
        for phase in tone_phases():
            tone_bin, carrier = tone(center, samples, phase)
            runs.append(floatloop.run_bank(realized.image, amplitude * carrier))
            snrs.append(floatloop.snr_db(runs[-1].y, center, bandwidth, tone_bin))
        stable = all(run.restarts == 0 and not run.blown for run in runs)
        rows.append((level_db, stable, float(np.mean(snrs)) if stable else None, runs[0]))
    return rows


def free_sweep(realized, center, bandwidth, samples=SAMPLES):
    """The float loop without a threshold at every level of the sweep, phase 0."""
    tone_bin, carrier = tone(center, samples)
    rows = []
    for level_db in AMPLITUDES_DB:
        run = floatloop.run_real(realized.k, realized.a, realized.b, realized.sigma,
                                 10 ** (level_db / 20) * carrier)
        snr = floatloop.snr_db(run.y, center, bandwidth, tone_bin)
        rows.append((level_db, run, snr))
    return rows


def unstable_cause(realized, center, bandwidth):
    """"unstable" when the loop fails without a threshold, "overloads" when only the threshold stops it."""
    rows = free_sweep(realized, center, bandwidth)

    # A quantizer input a thousand times the decision size means the noise
    # shaping is gone, even when the scaled states stay below the blow-up limit
    _, lowest, _ = rows[0]
    if lowest.blown or np.max(np.abs(lowest.v)) > DIVERGED:
        return "unstable", None
    level_db, _, snr = max(rows, key=lambda row: row[2])
    state_max = max(float(np.max(row[1].state_max)) for row in rows if row[0] <= 0)
    return "overloads", (level_db, snr, state_max)


def summarize(realized, rows, center, bandwidth):
    stable_top = None
    for level_db, stable, _, _ in rows:
        if not stable:
            break
        stable_top = level_db
    result = {"stable_top": stable_top, "peak_db": None, "peak_snr": None,
              "snr_10": None, "prediction": None, "cause": None}
    if stable_top is None:
        result["cause"], result["free"] = unstable_cause(realized, center, bandwidth)
        return result

    good = [row for row in rows if row[1] and row[0] <= stable_top]
    peak = max(good, key=lambda row: row[2])
    result["peak_db"], result["peak_snr"] = peak[0], peak[2]
    lower = [row for row in good if abs(row[0] - (peak[0] - 10)) < 1e-9]
    if lower:
        level_db, _, snr, run = lower[0]
        result["snr_10"] = snr
        tone_bin, _ = tone(center, len(run.y))
        _, measured = floatloop.band_power(run.y, center, bandwidth, tone_bin)
        predicted, kappa = floatloop.predicted_noise(realized, run, center, bandwidth)
        result["prediction"] = 10 * np.log10(predicted / measured)
        result["kappa"] = kappa
    return result


# Dual-band points

def dual_bin(center, bandwidth, samples):
    return int(round((center + bandwidth / 4) * samples)) | 1


def dual_tone(centers, bandwidth, samples, phase=0.0):
    """Tone bins and the two unit tones, each on the odd bin a quarter bandwidth above its center.

    With both tones next to their centers, centers that add up to half the rate
    (0.05 and 0.45) would give mirror tones whose sum is zero on every odd sample.
    """
    bins = [dual_bin(center, bandwidth, samples) for center in centers]
    n = np.arange(samples)
    return bins, [np.cos(2 * np.pi * b * n / samples + phase) for b in bins]


def dual_sweep(realized, centers, bandwidth, samples=SAMPLES, levels_db=DUAL_LEVELS_DB):
    """Per level: stable over every phase, and each band's mean SNR over the phases."""
    rows = []
    for level_db in levels_db:
        amplitude = 10 ** (level_db / 20)
        runs = []
        snrs = []
        for phase in tone_phases():
            bins, carriers = dual_tone(centers, bandwidth, samples, phase)
            runs.append(floatloop.run_bank(realized.image, amplitude * sum(carriers)))
            snrs.append([floatloop.snr_db(runs[-1].y, c, bandwidth, b)
                         for c, b in zip(centers, bins)])
        stable = all(run.restarts == 0 and not run.blown for run in runs)
        means = list(np.mean(snrs, axis=0)) if stable else None
        rows.append((level_db, stable, means, runs[0]))
    return rows


def dual_free(realized, centers, bandwidth, samples=SAMPLES, levels_db=DUAL_LEVELS_DB):
    """Each band's best SNR of the float loop without a threshold, phase 0, and the largest |v|."""
    bins, carriers = dual_tone(centers, bandwidth, samples)
    best = [(None, -np.inf)] * len(centers)
    v_max = 0.0
    for level_db in levels_db:
        run = floatloop.run_real(realized.k, realized.a, realized.b, realized.sigma,
                                 10 ** (level_db / 20) * sum(carriers))
        v_max = max(v_max, float(np.max(np.abs(run.v))))
        for index, (c, b) in enumerate(zip(centers, bins)):
            snr = floatloop.snr_db(run.y, c, bandwidth, b)
            if not run.blown and snr > best[index][1]:
                best[index] = (level_db, snr)
    return best, v_max


def dual_summarize(realized, rows, centers, bandwidth):
    """Stable range, and for each band its peak-SNR level, SNR 10 dB below and prediction error."""
    stable_top = None
    for level_db, stable, _, _ in rows:
        if not stable:
            break
        stable_top = level_db
    result = {"stable_top": stable_top, "bands": [], "free": None}
    if stable_top is None:
        result["free"] = dual_free(realized, centers, bandwidth)
        return result
    good = [row for row in rows if row[1] and row[0] <= stable_top]
    for index, center in enumerate(centers):
        peak = max(good, key=lambda row: row[2][index])
        band = {"center": center, "peak_db": peak[0], "peak_snr": peak[2][index],
                "snr_10": None, "prediction": None}
        lower = [row for row in good if abs(row[0] - (peak[0] - 10)) < 1e-9]
        if lower:
            level_db, _, snrs, run = lower[0]
            band["snr_10"] = snrs[index]
            bins, _ = dual_tone(centers, bandwidth, len(run.y))
            _, measured = floatloop.band_power(run.y, center, bandwidth, bins[index])
            predicted, kappa = floatloop.predicted_noise(realized, run, center, bandwidth)
            band["prediction"] = 10 * np.log10(predicted / measured)
            band["kappa"] = kappa
        result["bands"].append(band)
    return result


def dual_points(report=print):
    """Design, sweep and summary of every dual-band point."""
    results = []
    for family, centers, bandwidth, order, name in DUAL_POINTS:
        realized = coef.design_dual_bank(family, centers, (bandwidth, bandwidth), order)
        rows = dual_sweep(realized, centers, bandwidth)
        res = dual_summarize(realized, rows, centers, bandwidth)
        res["realized"] = realized
        label = f"{name}, {centers[0]} and {centers[1]}, {bandwidth}"
        results.append((label, order, res))
        report(f"{family:7} {order} dual {centers} sigma {realized.sigma}"
               f" thr 2^{int(np.log2(realized.thr))} narrowing {realized.narrowing}"
               f" zero error {realized.zero_error:.2e}"
               f" NTF deviation {realized.ntf_deviation:.3f} stable to {res['stable_top']}")
        for band in res["bands"]:
            report(f"        band {band['center']}: peak {band['peak_snr']:.1f} dB at "
                   f"{band['peak_db']:.0f} dBFS, {cell(band['snr_10'], '{:.1f}')} dB 10 dB below, "
                   f"predicted - measured {cell(band['prediction'], '{:+.1f}')} dB")
        if res["free"]:
            best, v_max = res["free"]
            figures = ", ".join(f"band {c}: {snr:.1f} dB at {level:.0f} dBFS"
                                for c, (level, snr) in zip(centers, best) if level is not None)
            report(f"        restarts at every level. Without a threshold: {figures or 'diverges'},"
                   f" quantizer input up to {v_max:.3g}")
    return results


def dual_table(results):
    header = ["point", "order", "band", "stable to (dBFS)", "peak at (dBFS)", "peak SNR (dB)",
              "SNR 10 dB below (dB)", "predicted - measured (dB)", "within 2 dB"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    body = []
    for name, order, res in results:
        if res["stable_top"] is None:
            body.append([name, str(order), "both", "unstable"] + ["-"] * 5)
            continue
        for band in res["bands"]:
            within = "-" if band["prediction"] is None else (
                "yes" if abs(band["prediction"]) <= PREDICTION_LIMIT_DB else "no")
            body.append([name, str(order), f"{band['center']}", cell(res["stable_top"], "{:.0f}"),
                         cell(band["peak_db"], "{:.0f}"), cell(band["peak_snr"], "{:.1f}"),
                         cell(band["snr_10"], "{:.1f}"), cell(band["prediction"], "{:+.1f}"),
                         within])
    for row in [header] + body:
        lines.append("   * - " + row[0])
        lines.extend("     - " + item for item in row[1:])
    return "\n".join(lines) + "\n"


def cell(value, fmt):
    return "-" if value is None else fmt.format(value)


def table(results):
    header = ["point", "order", "stable to (dBFS)", "peak at (dBFS)", "peak SNR (dB)",
              "SNR 10 dB below (dB)", "predicted - measured (dB)", "within 2 dB"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    body = []
    for name, order, res in results:
        if res["stable_top"] is None:
            row = [name, str(order), res["cause"], "-", "-", "-", "-", "-"]
        else:
            within = "-" if res["prediction"] is None else (
                "yes" if abs(res["prediction"]) <= PREDICTION_LIMIT_DB else "no")
            row = [name, str(order), cell(res["stable_top"], "{:.0f}"),
                   cell(res["peak_db"], "{:.0f}"), cell(res["peak_snr"], "{:.1f}"),
                   cell(res["snr_10"], "{:.1f}"), cell(res["prediction"], "{:+.1f}"), within]
        body.append(row)
    for row in [header] + body:
        lines.append("   * - " + row[0])
        lines.extend("     - " + item for item in row[1:])
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "loop" / "snr_points.rst"))
    args = parser.parse_args()

    start = time.time()
    results = []
    for family, center, bandwidth, name in POINTS:
        for order in ORDERS:
            realized = coef.design_bank(family, center, bandwidth, order)
            rows = sweep(realized, center, bandwidth)
            res = summarize(realized, rows, center, bandwidth)
            res["realized"] = realized
            results.append((f"{name}, {center}, {bandwidth}", order, res))
            print(f"{family:7} {order} sigma {realized.sigma}"
                  f" thr 2^{int(np.log2(realized.thr))}"
                  f" zero error {realized.zero_error:.2e}"
                  f" NTF deviation {realized.ntf_deviation:.3f}"
                  f" stable to {res['stable_top']} peak {res['peak_snr']}", flush=True)
            if res.get("free"):
                level_db, snr, state_max = res["free"]
                print(f"        overloads at every level, but without a threshold the loop is "
                      f"stable with a peak SNR of {snr:.1f} dB at {level_db:.0f} dBFS and scaled "
                      f"states up to {state_max:.1f} from -40 to 0 dBFS, against THR "
                      f"{realized.thr / 2 ** 18:g}", flush=True)

    dual = dual_points(lambda line: print(line, flush=True))
    text = table(results) + "\n" + dual_table(dual)
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)
    print(text)
    print(f"run time {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
