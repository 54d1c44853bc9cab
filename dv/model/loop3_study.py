#!/usr/bin/env python3
"""Support of the test banks and bit-exact SNR of the three-block machine."""

import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import snr_points  # noqa: E402
from hkmodel import floatloop, floatloop3, loop, loop3  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
ONE = 1 << loop.FRAC
FAMILIES = ("points", "dual", "edge", "random")
UNSTABLE = "cheby2_0.4_0.01_6"
UNSTABLE_LEVELS = (-40, -30, -20, -10, 0)
CAUSES = {0: "supported", 1: "wide word", 2: "position", 3: "scale step", 4: "constant range",
          5: "no exponent", 6: "SG > THR"}


# Banks

def read_banks(name):
    return loop.read_bank_records(CASES / name)


def read_points():
    points = []
    for line in (CASES / "snr_points.txt").read_text().splitlines():
        parts = line.split()
        if not parts or parts[0] != "point":
            continue
        image = {f: int(v, 16) for f, v in zip(loop.RECORD_FIELDS, parts[6:])}
        peak = None if parts[5] == "unstable" else float(parts[5])
        points.append(dict(name=f"{parts[1]}_{parts[2]}_{parts[3]}_{parts[4]}",
                           centers=(float(parts[2]),), bw=float(parts[3]), image=image,
                           peaks=None if peak is None else (peak,)))
    for line in (CASES / "snr_dual.txt").read_text().splitlines():
        parts = line.split()
        if not parts or parts[0] != "dual":
            continue
        image = {f: int(v, 16) for f, v in zip(loop.RECORD_FIELDS, parts[8:])}
        points.append(dict(name=f"{parts[1]}_{parts[2]}_{parts[3]}_{parts[5]}",
                           centers=(float(parts[2]), float(parts[3])), bw=float(parts[4]),
                           image=image, peaks=(float(parts[6]), float(parts[7]))))
    return points


def cause_at(cset, state_bits, base_bits):
    """Cause of the new machine's rule at other state and base widths."""
    s = cset.sums
    exponent = loop3.threshold_exponent(s["SF"], s["SG"], s["SR"], s["SH"],
                                        1 << (state_bits - 1), 1 << (base_bits - 1))
    return loop.prep_cause(cset.wide_ok, cset.format_code, cset.in_range, exponent, s["SG"])


# Bit-exact runs

def stimulus(point, level, phase, samples):
    amplitude = 10 ** (level / 20)
    if len(point["centers"]) == 1:
        tone_bin, carrier = snr_points.tone(point["centers"][0], samples, phase)
        bins, x = [tone_bin], amplitude * carrier
    else:
        bins, carriers = snr_points.dual_tone(point["centers"], point["bw"], samples, phase)
        x = amplitude * sum(carriers)
    return bins, np.clip(np.round(x * ONE), -(1 << 19), (1 << 19) - 1).astype(np.int64)


def run_task(task):
    point, level, phase, samples = task
    bins, x = stimulus(point, level, phase, samples)
    model = loop3.Loop3Model(seed=1)
    cset = model.prepare(point["image"], set_index=model.active)
    result = dict(name=point["name"], level=level, phase=phase, error=None, samples=samples)
    y = np.ones(samples)
    start = time.time()
    try:
        for n in range(samples // 4):
            y[4 * n:4 * n + 4] = model.run_block(x[4 * n:4 * n + 4])
    except OverflowError as error:
        result["error"] = str(error)
    result["seconds"] = time.time() - start
    result["stats"] = dict(model.stats)
    result["restarts"] = model.overload_count
    reference = floatloop3.run_bank(point["image"], x / ONE, cset=cset)
    result["float_restarts"] = reference.restarts
    result["snr"] = [floatloop.snr_db(y, c, point["bw"], b) for c, b in zip(point["centers"], bins)]
    result["float_snr"] = [floatloop.snr_db(reference.y, c, point["bw"], b)
                           for c, b in zip(point["centers"], bins)]
    return result


# Report

def rst_table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append("   * - " + str(row[0]))
        lines.extend("     - " + str(item) for item in row[1:])
    return "\n".join(lines) + "\n"


def section(title, *parts):
    return "\n".join([title, "-" * len(title), ""] + list(parts)) + "\n"


def units(value):
    return f"{value / ONE:.2f}"


def sums(cset):
    return [units(cset.sums[key]) for key in ("SF", "SG", "SR", "SH")]


def new_status(cset):
    if cset.exponent is None:
        return f"{cset.cause}"
    return f"{cset.cause} (e {cset.exponent})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "loop" / "loop3_study.rst"))
    parser.add_argument("--samples", type=int, default=1 << 16)
    parser.add_argument("--phases", type=int, default=4)
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--no-runs", action="store_true")
    args = parser.parse_args()
    begin = time.time()
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    text = ["Three-block machine in the model", "=" * 32, "",
            "Figures of ``make loop3-study`` (``dv/model/loop3_study.py``).", ""]

    # widths
    rows = [["resolved state W", loop.S_W, loop3.S_W],
            ["base word, quantizer sum, hypothesis word, in-block offset", loop.B_W, loop3.B_W],
            ["partial word of the first tree cycle", "-", loop3.P_W],
            ["derived constant", loop.K_W, loop3.K_W],
            ["state bound (LSB)", f"2^{loop.STATE_BOUND.bit_length() - 1}",
             f"2^{loop3.STATE_BOUND.bit_length() - 1}"],
            ["base bound (LSB)", f"2^{loop.BASE_BOUND.bit_length() - 1}",
             f"2^{loop3.BASE_BOUND.bit_length() - 1}"],
            ["base limit (LSB)", f"2^{loop.BASE_LIMIT.bit_length() - 1}",
             f"2^{loop3.BASE_LIMIT.bit_length() - 1}"]]
    text.append(section("Widths", rst_table(["word", "release 1.0 (bits)", "new (bits)"], rows)))

    # support of every bank
    banks = []
    for family in FAMILIES:
        for name, image in read_banks(f"loop_banks_{family}.txt").items():
            banks.append(dict(family=family, name=name, old=loop.prepare(image),
                              new=loop3.prepare3(image)))
    counts = []
    for family in FAMILIES:
        group = [b for b in banks if b["family"] == family]
        counts.append([family, len(group), sum(b["old"].cause == 0 for b in group),
                       sum(b["new"].cause == 0 for b in group)])
    changed = [b for b in banks if b["old"].cause != b["new"].cause]
    rows = [[b["family"], b["name"], f"{b['old'].cause} (e {b['old'].exponent})",
             new_status(b["new"]), b["new"].kbits] + sums(b["new"]) for b in changed]
    refused = [b for b in banks if b["new"].cause != 0]
    refused_rows = [[b["family"], b["name"], CAUSES[b["new"].cause],
                     "-" if b["new"].exponent is None else b["new"].exponent] + sums(b["new"])
                    for b in refused]
    every = [[b["family"], b["name"], b["new"].maxima["F"], b["new"].maxima["G"],
              b["new"].maxima["R"], b["new"].maxima["H"], b["new"].kbits] + sums(b["new"])
             + [f"{b['old'].cause} (e {b['old'].exponent})", new_status(b["new"])]
             for b in banks]
    text.append(section(
        "Support of the test banks",
        "Sums in loop units, constants in LSBs. A cause of 0 means supported, and e is the "
        "threshold exponent.", "",
        rst_table(["file", "banks", "release 1.0", "new machine"], counts),
        "Banks whose cause changes:", "",
        rst_table(["file", "bank", "release 1.0", "new", "constant bits", "SF", "SG", "SR",
                   "SH"], rows),
        "Banks the new machine refuses:", "",
        rst_table(["file", "bank", "cause", "e", "SF", "SG", "SR", "SH"], refused_rows)))

    # other widths
    supported = [b for b in banks if b["old"].cause == 0]
    rows = []
    for state_bits in (27, 28):
        row = [state_bits]
        for base_bits in (31, 32):
            lost = [b["name"] for b in supported if cause_at(b["new"], state_bits, base_bits)]
            row.append(f"{len(lost)}" + (f" ({', '.join(lost)})" if 0 < len(lost) <= 2 else ""))
        rows.append(row)
    text.append(section(
        "Other state and base widths",
        "Banks that release 1.0 supports and that the new rule refuses at other widths, "
        f"with {loop3.K_W}-bit constants.", "",
        rst_table(["state bits", "base 31 bits", "base 32 bits"], rows)))

    text.append(section(
        "Constants and sums of every bank",
        rst_table(["file", "bank", "max F", "max G", "max R", "max h", "constant bits", "SF",
                   "SG", "SR", "SH", "release 1.0", "new"], every)))

    summary = ["support " + ", ".join(f"{r[0]} {r[2]}/{r[3]} of {r[1]}" for r in counts),
               f"changed {len(changed)}: " + ", ".join(f"{b['name']} {b['old'].cause}->"
                                                        f"{b['new'].cause}" for b in changed)]

    if not args.no_runs:
        points = read_points()
        tasks = []
        for point in points:
            if point["peaks"] is None:
                continue
            point["levels"] = sorted({p for p in point["peaks"]} | {p - 10 for p in point["peaks"]})
            for level in point["levels"]:
                for index in range(args.phases):
                    tasks.append((point, level, 2 * np.pi * index / args.phases, args.samples))
        unstable = [p for p in points if p["name"] == UNSTABLE][0]
        unstable_samples = args.samples // 4
        for level in UNSTABLE_LEVELS:
            for index in range(2):
                tasks.append((unstable, level, np.pi * index, unstable_samples))
        with multiprocessing.Pool(min(args.processes, 4)) as pool:
            results = pool.map(run_task, tasks, chunksize=1)

        rows = []
        worst = 0.0
        for point in points:
            if point["peaks"] is None:
                continue
            for band, (center, peak) in enumerate(zip(point["centers"], point["peaks"])):
                cells = []
                for level in (peak, peak - 10):
                    group = [r for r in results if r["name"] == point["name"]
                             and r["level"] == level]
                    exact = np.mean([r["snr"][band] for r in group])
                    reference = np.mean([r["float_snr"][band] for r in group])
                    spread = np.std([r["snr"][band] - r["float_snr"][band] for r in group])
                    worst = max(worst, abs(exact - reference))
                    stats = {key: max(r["stats"][key] for r in group) for key in loop3.STAT_KEYS}
                    errors = [r["error"] for r in group if r["error"]]
                    cells.append((exact, reference, sum(r["restarts"] for r in group),
                                  sum(r["float_restarts"] for r in group), stats, errors,
                                  spread))
                pair = " / ".join
                rows.append([point["name"], center, pair(f"{p:g}" for p in (peak, peak - 10)),
                             pair(f"{c[0]:.1f}" for c in cells),
                             pair(f"{c[1]:.1f}" for c in cells),
                             pair(f"{c[0] - c[1]:+.2f}" for c in cells),
                             pair(f"{c[6]:.2f}" for c in cells),
                             pair(f"{c[2]}" for c in cells), pair(f"{c[3]}" for c in cells),
                             pair(units(c[4]["W"]) for c in cells),
                             pair(units(c[4]["B"]) for c in cells),
                             pair(units(c[4]["quantizer"]) for c in cells),
                             pair(f"{units(c[4]['partial_W'])}, {units(c[4]['partial_B'])}"
                                  for c in cells)
                             + "".join(f" ERROR {c[5][0]}" for c in cells if c[5])])
        text.append(section(
            "Bit-exact runs at the test points",
            f"Each level runs {args.phases} tone phases of {args.samples} samples. SNR is the "
            "mean over the phases, the reference is the floating-point loop with the "
            "three-block restart timing and the bank's threshold, and restarts are summed "
            "over the phases. Maxima are in loop units, and the partial words are those of "
            "W and B.", "",
            rst_table(["point", "band", "level (dBFS)", "bit-exact SNR (dB)", "float SNR (dB)",
                       "difference (dB)", "spread, std (dB)", "restarts bit-exact", "restarts float", "max W",
                       "max B", "max quantizer sum", "max partial words"], rows)))

        rows = []
        for level in UNSTABLE_LEVELS:
            group = [r for r in results if r["name"] == UNSTABLE and r["level"] == level]
            samples = sum(r["samples"] for r in group)
            stats = {key: max(r["stats"][key] for r in group) for key in loop3.STAT_KEYS}
            rows.append([level, len(group), samples,
                         f"{1000 * sum(r['restarts'] for r in group) / samples:.1f}",
                         f"{1000 * sum(r['float_restarts'] for r in group) / samples:.1f}",
                         units(stats["W"]), units(stats["B"]), units(stats["quantizer"])]
                        + ["ERROR" if any(r["error"] for r in group) else ""])
        cset = loop3.prepare3(unstable["image"])
        text.append(section(
            "Unstable inverse Chebyshev point",
            f"The point {UNSTABLE} has e = {cset.exponent} and THR = "
            f"{cset.thr / ONE:g} in the new machine. Restarts are per 1000 samples.", "",
            rst_table(["level (dBFS)", "runs", "samples", "restarts bit-exact",
                       "restarts float", "max W", "max B", "max quantizer sum", "wrap"], rows)))
        summary.append(f"{len(tasks)} runs, worst |bit-exact - float| {worst:.2f} dB, "
                       f"{np.mean([r['seconds'] for r in results]):.1f} s per run")
        summary.append("unstable point restarts per 1000 samples: " + ", ".join(
            f"{row[0]} dBFS {row[3]}" for row in rows))

    out.write_text("\n".join(text))
    summary.append(f"wrote {out} in {time.time() - begin:.0f} s")
    print("\n".join(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())
