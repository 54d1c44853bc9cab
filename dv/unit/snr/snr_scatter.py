#!/usr/bin/env python3
"""Spread of the measured SNR over the tone phase, float and bit-exact models."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import snr_run  # noqa: E402
from hkmodel import floatloop  # noqa: E402

PHASES = 4


def phase_x(level_db, tone_bin, samples, phase):
    value = snr_run.level_amplitude(level_db) * np.cos(
        2 * np.pi * tone_bin * np.arange(samples) / samples + phase)
    return np.clip(np.round(value * snr_run.X_ONE), snr_run.X_MIN, snr_run.X_MAX).astype(np.int64)


def compare_dump(folder, label, level_db):
    """Samples where the dumped RTL run differs from the bit-exact model."""
    plan = json.loads((folder / "plan.json").read_text())
    inputs = np.load(folder / "x.npz")
    for index, run in enumerate(plan["runs"]):
        if run["case"] == label and abs(run["level_db"] - level_db) < 1e-9:
            y, events = snr_run.read_dump(folder, index)
            case = snr_run.case_by_label(label)
            expected, _ = snr_run.model_bits(case.image, inputs[f"arr_{index}"], events["swap"])
            return int(np.sum(y != expected))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("points", nargs="+", help="label:level, for example ellip_8:-14")
    parser.add_argument("--dump", help="build folder of snr_points, to compare the RTL bits")
    args = parser.parse_args()

    samples = snr_run.SAMPLES
    print(f"{'point':10} {'level':>6} {'float mean':>10} {'exact mean':>10} {'float std':>9} "
          f"{'RTL vs exact':>12}   over {PHASES} tone phases, {samples} samples")
    for item in args.points:
        label, level = item.split(":")
        level_db = float(level)
        case = snr_run.case_by_label(label)
        tone_bin = snr_run.center_bin(case.center, samples)
        float_snr = []
        exact_snr = []
        for phase in np.arange(PHASES) * 2 * np.pi / PHASES:
            x = phase_x(level_db, tone_bin, samples, phase)
            y = snr_run.float_run(case.image, x).y
            float_snr.append(floatloop.snr_db(y, case.center, case.bandwidth, tone_bin))
            y, _ = snr_run.model_bits(case.image, x, 0)
            exact_snr.append(floatloop.snr_db(y, case.center, case.bandwidth, tone_bin))
        differ = compare_dump(pathlib.Path(args.dump), label, level_db) if args.dump else None
        print(f"{label:10} {level_db:6.0f} {np.mean(float_snr):10.1f} {np.mean(exact_snr):10.1f} "
              f"{np.std(float_snr):9.2f} {'-' if differ is None else differ:>12}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
