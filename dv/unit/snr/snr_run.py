#!/usr/bin/env python3
"""Inputs and bitstream checks of the loop SNR, noise shape, spur and recovery tests."""

import argparse
import json
import math
import pathlib
import sys
from types import SimpleNamespace

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import snr_points  # noqa: E402
from hkmodel import floatloop, loop  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases" / "snr_points.txt"
DUAL_CASES = ROOT / "dv" / "tests" / "cases" / "snr_dual.txt"
TESTS = ("points", "points_long", "shape", "quarter", "recovery", "dual_points", "dual_shape",
         "dual_recovery")

SAMPLES = 1 << 16
RECOVERY_SAMPLES = 1 << 15
POINT_SAMPLES = 1 << 16
POINT_PHASES = snr_points.PHASES
LONG_SAMPLES = 1 << 18
LONG_PHASES = 8
X_ONE = 1 << 18
X_MAX = (1 << 19) - 1
X_MIN = -(1 << 19)
# The generator takes DITHER_SEED only at a sync load, so after reset it runs
# from the register's reset value, and we drive the same value into the port.
DITHER_SEED = 1
DITHER_LEVEL = 7
DITHER_ORIGIN = 16
DITHER_BLOCK = 7          # dither tap in testbench cycle 3, at depth 4
RUN_BASE = 16
RUN_WORDS = 32

SNR_LIMIT_DB = 1.0
SHAPE_LIMIT_DB = 2.0
SHAPE_WIDTHS = (1, 2, 4)
SPUR_MARGIN_DB = 10.0
SPUR_BINS = 1
LOCAL_SPAN = 1 / 64
RECOVERY_LIMIT = 64
CITATION = "Time-interleaved variable bandpass sigma-delta modulators, Table 8"


# Case file

UNMEASURABLE = {
    "unstable": f"the float loop diverges at every amplitude, as {CITATION} reports",
    "overloads": ("the float loop is stable without a threshold, but the threshold rule gives "
                  "the bank a threshold below its state maxima and every amplitude overloads, "
                  f"while {CITATION} gives SNRs at this order"),
}


def read_cases():
    cases = []
    for line in CASES.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split()
        name, family, center, bandwidth, order, peak = parts[:6]
        image = {field: int(value, 16) for field, value in zip(loop.BANK_FIELDS, parts[6:])}
        measurable = peak not in UNMEASURABLE
        cases.append(SimpleNamespace(
            kind=name, family=family, center=float(center), bandwidth=float(bandwidth),
            order=int(order), peak_db=float(peak) if measurable else None,
            reason=None if measurable else UNMEASURABLE[peak], image=image,
            label=f"{family}_{order}"))
    return cases


def points():
    return [case for case in read_cases() if case.kind == "point"]


def dual_cases():
    """Dual-band points. A record without KC2 and KC3 would read them as zero."""
    cases = []
    for line in DUAL_CASES.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split()
        _, family, center_a, center_b, bandwidth, order, peak_a, peak_b = parts[:8]
        image = {field: int(value, 16) for field, value in zip(loop.RECORD_FIELDS, parts[8:])}
        centers = (float(center_a), float(center_b))
        peaks = [None if peak == "unstable" else float(peak) for peak in (peak_a, peak_b)]
        cases.append(SimpleNamespace(
            kind="dual", family=family, centers=centers, bandwidth=float(bandwidth),
            order=int(order), peaks=peaks, image=image,
            label=f"dual_{family}_{centers[0]}_{centers[1]}_{order}"))
    return cases


def quarter_case():
    return next(case for case in read_cases() if case.kind == "quarter")


# Stimulus

def tone_x(amplitude, tone_bin, samples, phase=0.0):
    n = np.arange(samples)
    value = amplitude * np.cos(2 * np.pi * tone_bin * n / samples + phase)
    return np.clip(np.round(value * X_ONE), X_MIN, X_MAX).astype(np.int64)


def center_bin(center, samples):
    return int(round(center * samples)) | 1


def level_amplitude(level_db):
    return 10 ** (level_db / 20)


def plan_points(samples=POINT_SAMPLES, phases=POINT_PHASES):
    runs = []
    for case in points():
        if case.peak_db is None:
            continue
        tone_bin = center_bin(case.center, samples)
        for offset in (0.0, -10.0):
            level = case.peak_db + offset
            for phase in snr_points.tone_phases(phases):
                runs.append(dict(case=case.label, level_db=level, tone_bin=tone_bin,
                                 dither=False, phase=phase,
                                 x=tone_x(level_amplitude(level), tone_bin, samples, phase)))
    return runs


def plan_points_long():
    return plan_points(LONG_SAMPLES, LONG_PHASES)


def plan_shape():
    runs = []
    for dither in (False, True):
        for case in points():
            if case.peak_db is None:
                continue
            tone_bin = center_bin(case.center, SAMPLES)
            level = case.peak_db - 10.0
            runs.append(dict(case=case.label, level_db=level, tone_bin=tone_bin, dither=dither,
                             x=tone_x(level_amplitude(level), tone_bin, SAMPLES)))
    return runs


def plan_quarter():
    # The tone sits a quarter bandwidth above the center so that the bin at
    # fs/4 stays clear of its main lobe and a lane spur can be seen.
    case = quarter_case()
    tone_bin = int(round((case.center + case.bandwidth / 4) * SAMPLES)) | 1
    runs = []
    for dither in (False, True):
        for offset in (0.0, -10.0):
            level = case.peak_db + offset
            runs.append(dict(case="quarter", level_db=level, tone_bin=tone_bin, dither=dither,
                             x=tone_x(level_amplitude(level), tone_bin, SAMPLES)))
    return runs


RECOVERY_CASE = "butter_4"
RECOVERY_OVERLOAD = 1.9
RECOVERY_SCHEDULE = ((1536, False), (256, True), (1536, False), (64, True), (1536, False),
                     (512, True), (2752, False))


def overload_bursts():
    bursts = []
    block = 0
    for blocks, overload in RECOVERY_SCHEDULE:
        if overload:
            bursts.append((block, block + blocks))
        block += blocks
    return bursts


def plan_recovery():
    case = next(c for c in points() if c.label == RECOVERY_CASE)
    tone_bin = center_bin(case.center, RECOVERY_SAMPLES)
    level = case.peak_db - 10.0
    stable = tone_x(level_amplitude(level), tone_bin, RECOVERY_SAMPLES)
    loud = tone_x(RECOVERY_OVERLOAD, tone_bin, RECOVERY_SAMPLES)
    x = np.empty(RECOVERY_SAMPLES, dtype=np.int64)
    start = 0
    for blocks, overload in RECOVERY_SCHEDULE:
        stop = start + 4 * blocks
        x[start:stop] = (loud if overload else stable)[start:stop]
        start = stop
    if start != RECOVERY_SAMPLES:
        raise ValueError("recovery schedule does not cover the run")
    return [dict(case=case.label, level_db=level, tone_bin=tone_bin, dither=False, x=x)]


# Dual-band points. Both tones run at one level, and each band is measured
# at its own peak-SNR level and 10 dB below.

def dual_x(case, level_db, samples, phase=0.0):
    bins = [snr_points.dual_bin(center, case.bandwidth, samples) for center in case.centers]
    n = np.arange(samples)
    value = level_amplitude(level_db) * sum(np.cos(2 * np.pi * b * n / samples + phase)
                                            for b in bins)
    return bins, np.clip(np.round(value * X_ONE), X_MIN, X_MAX).astype(np.int64)


def dual_levels(case):
    """Levels of the runs, and the bands measured at each."""
    levels = {}
    for band, peak in enumerate(case.peaks):
        if peak is None:
            continue
        for offset in (0.0, -10.0):
            levels.setdefault(peak + offset, []).append(band)
    return sorted(levels.items(), reverse=True)


def plan_dual_points(samples=POINT_SAMPLES, phases=POINT_PHASES):
    runs = []
    for case in dual_cases():
        for level, bands in dual_levels(case):
            for phase in snr_points.tone_phases(phases):
                bins, x = dual_x(case, level, samples, phase)
                runs.append(dict(case=case.label, level_db=level, tone_bins=bins, bands=bands,
                                 dither=False, phase=phase, x=x))
    return runs


def plan_dual_shape():
    runs = []
    for dither in (False, True):
        for case in dual_cases():
            for band, peak in enumerate(case.peaks):
                if peak is None:
                    continue
                level = peak - 10.0
                same = [run for run in runs if run["case"] == case.label
                        and run["dither"] == dither and run["level_db"] == level]
                if same:
                    same[0]["bands"].append(band)
                    continue
                bins, x = dual_x(case, level, SAMPLES)
                runs.append(dict(case=case.label, level_db=level, tone_bins=bins, bands=[band],
                                 dither=dither, x=x))
    return runs


DUAL_RECOVERY_CASE = 0
DUAL_RECOVERY_OVERLOAD = RECOVERY_OVERLOAD / 2


def plan_dual_recovery():
    """The recovery schedule of the single-band test on the first dual-band point, both tones loud."""
    case = dual_cases()[DUAL_RECOVERY_CASE]
    level = min(peak for peak in case.peaks if peak is not None) - 10.0
    bins, stable = dual_x(case, level, RECOVERY_SAMPLES)
    _, loud = dual_x(case, 20 * np.log10(DUAL_RECOVERY_OVERLOAD), RECOVERY_SAMPLES)
    x = np.empty(RECOVERY_SAMPLES, dtype=np.int64)
    start = 0
    for blocks, overload in RECOVERY_SCHEDULE:
        stop = start + 4 * blocks
        x[start:stop] = (loud if overload else stable)[start:stop]
        start = stop
    return [dict(case=case.label, level_db=level, tone_bins=bins, dither=False, x=x)]


PLANS = {"points": plan_points, "points_long": plan_points_long, "shape": plan_shape,
         "quarter": plan_quarter, "recovery": plan_recovery, "dual_points": plan_dual_points,
         "dual_shape": plan_dual_shape, "dual_recovery": plan_dual_recovery}


def case_by_label(label):
    if label == "quarter":
        return quarter_case()
    if label.startswith("dual_"):
        return next(case for case in dual_cases() if case.label == label)
    return next(case for case in points() if case.label == label)


# Harness files

def x_words(x):
    """One hex word of four 20-bit lanes per block, lane 0 in the low bits."""
    lanes = (np.asarray(x, dtype=np.int64).reshape(-1, 4) & 0xFFFFF).astype(object)
    words = lanes[:, 0] | lanes[:, 1] << 20 | lanes[:, 2] << 40 | lanes[:, 3] << 60
    return [f"{word:020x}" for word in words]


def write_inputs(test, out):
    runs = PLANS[test]()
    words = [0] * (RUN_BASE + RUN_WORDS * len(runs))
    words[0] = len(runs)
    words[1] = DITHER_SEED
    blocks = 0
    with open(out / "x.hex", "w") as x_file:
        for index, run in enumerate(runs):
            base = RUN_BASE + RUN_WORDS * index
            words[base] = len(run["x"]) // 4
            words[base + 2] = int(run["dither"])
            words[base + 3] = DITHER_LEVEL
            image = case_by_label(run["case"]).image
            for offset, field in enumerate(loop.RECORD_FIELDS):
                words[base + 4 + offset] = image.get(field, 0)
            lines = x_words(run["x"])
            x_file.write("\n".join(lines) + "\n")
            blocks += len(lines)

    (out / "runs.hex").write_text("\n".join(f"{w:08x}" for w in words) + "\n")
    plan = [{key: value for key, value in run.items() if key != "x"} for run in runs]
    (out / "plan.json").write_text(json.dumps({"test": test, "runs": plan}, indent=1))
    script = f'exec "{sys.executable}" "{pathlib.Path(__file__).resolve()}" check --test {test} --dir .\n'
    (out / "check.sh").write_text(script)
    print(f"{test}: {len(runs)} runs, {blocks} blocks")


def read_dump(folder, index):
    digits = (folder / f"run{index}.y").read_text().split()
    values = np.array([int(digit, 16) for digit in digits], dtype=np.int8)
    bits = (values[:, None] >> np.arange(4)) & 1
    y = (2 * bits - 1).astype(np.int8).ravel()
    events = {"swap": None, "restart": [], "overload": []}
    for line in (folder / f"run{index}.events").read_text().splitlines():
        name, value = line.split()
        if name == "swap":
            events["swap"] = int(value)
        else:
            events[name].append(int(value))
    return y, events


# Figures

def float_run(image, x, dither=None):
    return floatloop.run_bank(image, np.asarray(x) / X_ONE, dither=dither)


def dither_values(swap_block, samples):
    """Dither of the run in loop units, from the swap sample on."""
    source = loop.DitherSource(DITHER_SEED, DITHER_ORIGIN)
    first = 4 * swap_block
    values = [source.value(t) for t in range(first + samples)]
    return np.asarray(values[first:], dtype=float) * 2.0 ** (DITHER_LEVEL - loop.FRAC)


def linear_bank(image):
    k, a, b, sigma = loop.bank_values(loop.decode_bank(image))
    return SimpleNamespace(k=k, a=a, b=b, sigma=sigma)


def periodogram(y):
    n = len(y)
    window = np.hanning(n)
    return np.abs(np.fft.rfft(y * window)) ** 2 * 2.0 / (n * np.sum(window ** 2))


def spur_excess(power, spur_bin, floor_bins):
    """Power at spur_bin over the mean floor of floor_bins, in dB."""
    n_bins = len(power)
    lobe = [b for b in range(spur_bin - SPUR_BINS, spur_bin + SPUR_BINS + 1) if 0 <= b < n_bins]
    floor = np.mean(power[floor_bins])
    return 10 * np.log10(np.sum(power[lobe]) / (len(lobe) * floor))


def db(value):
    return 10 * np.log10(value)


# Check lines. run_tests.py matches a known failure to the fields of one check
# line and bounds its figure, so the field names and values must stay stable.

def check_record(case, level_db, dither, measure, figure, limit, **extra):
    """One check of a figure against the target |figure| <= limit."""
    fields = {"point": case.family, "order": case.order, "level": f"{level_db:g}",
              "dither": "on" if dither else "off", "measure": measure, **extra}
    name = " ".join([f"{case.label} at {level_db:g} dBFS dither {fields['dither']} {measure}",
                     *extra.values()])
    ok = bool(abs(figure) <= limit)
    return SimpleNamespace(fields=fields, name=name, figure=figure, limit=limit, ok=ok)


def check_line(record):
    fields = " ".join(f"{key}={value}" for key, value in record.fields.items())
    figure = record.figure if isinstance(record.figure, int) else f"{record.figure:.3f}"
    return (f"CHECK {fields} figure={figure} target={-record.limit:g}..{record.limit:g} "
            f"{'pass' if record.ok else 'fail'}")


def point_groups(runs, results):
    """Runs of one point and level, in plan order."""
    groups = {}
    for run, result in zip(runs, results):
        groups.setdefault((run["case"], run["level_db"]), []).append((run, result))
    return groups


def check_points(runs, results):
    records = []
    phases = len(next(iter(point_groups(runs, results).values())))
    print(f"{'point':10} {'level':>6} {'RTL SNR':>8} {'float':>8} {'diff':>6} {'std':>5} "
          f"{'min':>6} {'max':>6} {'restarts':>8}  means over {phases} tone phases of "
          f"{len(runs[0]['x'])} samples, target |mean diff| <= {SNR_LIMIT_DB} dB")
    for (label, level_db), group in point_groups(runs, results).items():
        case = case_by_label(label)
        rtl_snr, ref_snr = [], []
        rtl_restarts = ref_restarts = 0
        blown = False
        for run, (y, events) in group:
            ref = float_run(case.image, run["x"])
            rtl_snr.append(floatloop.snr_db(y, case.center, case.bandwidth, run["tone_bin"]))
            ref_snr.append(floatloop.snr_db(ref.y, case.center, case.bandwidth, run["tone_bin"]))
            rtl_restarts += len(events["restart"])
            ref_restarts += ref.restarts
            blown = blown or ref.blown
        diff = np.array(rtl_snr) - np.array(ref_snr)
        spread = np.std(diff, ddof=1) if len(diff) > 1 else 0.0

        # A float loop that diverges leaves no reference, so the check has no figure
        record = check_record(case, level_db, False, "snr", math.nan if blown else diff.mean(),
                              SNR_LIMIT_DB)
        records.append(record)
        print(f"{label:10} {level_db:6.0f} {np.mean(rtl_snr):8.1f} {np.mean(ref_snr):8.1f} "
              f"{diff.mean():+6.2f} {spread:5.2f} {diff.min():+6.2f} {diff.max():+6.2f} "
              f"{rtl_restarts:4d}/{ref_restarts:<3d}  {'ok' if record.ok else 'FAIL'}")
        if not record.ok:
            # A miss is only an RTL fault if the RTL leaves the bit-exact model
            differ = sum(int(np.sum(y != model_bits(case.image, run["x"], events["swap"])[0]))
                         for run, (y, events) in group)
            records.append(check_record(case, level_db, False, "bitexact", differ, 0))
            print(f"{'':10} {'':6} RTL samples unlike the bit-exact model in these "
                  f"{len(group)} runs: {differ}")
    for case in points():
        if case.peak_db is None:
            print(f"{case.label:10} unmeasurable: {case.reason}")
    return records


def check_shape(runs, results):
    records = []
    widths = " ".join(f"{w}B".rjust(12) for w in SHAPE_WIDTHS)
    print(f"{'point':10} {'dither':>6} {'level':>6} {widths}  {'kappa':>5} {'e in':>5} "
          f"{'lines':>5} {'SNR':>5}")
    print(f"RTL noise minus prediction (float model in parentheses), target |diff| <= "
          f"{SHAPE_LIMIT_DB} dB. From the float run: quantizer gain kappa, in-band density of "
          f"e = y - kappa v over its mean (dB), the share of e in carrier harmonics (%), and the RTL SNR")
    for run, (y, events) in zip(runs, results):
        case = case_by_label(run["case"])
        dither = dither_values(events["swap"], len(y)) if run["dither"] else None
        ref = float_run(case.image, run["x"], dither)
        bank = linear_bank(case.image)
        cells = []
        ok = True
        for width in SHAPE_WIDTHS:
            band = width * case.bandwidth
            predicted, _ = floatloop.predicted_noise(bank, ref, case.center, band, dither)
            _, measured = floatloop.band_power(y, case.center, band, run["tone_bin"])
            _, ref_noise = floatloop.band_power(ref.y, case.center, band, run["tone_bin"])
            diff = db(measured) - db(predicted)
            record = check_record(case, run["level_db"], run["dither"], "noise", diff,
                                  SHAPE_LIMIT_DB, width=f"{width}B")
            records.append(record)
            ok = ok and record.ok
            cells.append(f"{diff:+5.1f} ({db(ref_noise) - db(predicted):+5.1f})")
        state = "on" if run["dither"] else "off"
        kappa, density, lines = error_whiteness(ref, case, run["tone_bin"])
        snr = floatloop.snr_db(y, case.center, case.bandwidth, run["tone_bin"])
        print(f"{run['case']:10} {state:>6} {run['level_db']:6.0f} {' '.join(cells)}  "
              f"{kappa:5.1f} {density:+5.1f} {lines:5.1f} {snr:5.1f}  {'ok' if ok else 'FAIL'}")
    return records


def error_whiteness(run, case, tone_bin, harmonics=11):
    """Gain kappa, in-band density of e over its mean in dB, and its share in carrier harmonics."""
    v = run.v
    kappa = np.mean(np.abs(v)) / np.mean(v ** 2)
    power = periodogram(run.y - kappa * v)
    n = len(v)
    low = int(math.ceil((case.center - case.bandwidth / 2) * n))
    high = int(math.floor((case.center + case.bandwidth / 2) * n))
    band = [b for b in range(low, high + 1) if abs(b - tone_bin) > 3]
    lines = set()
    for k in range(2, harmonics + 1):
        folded = k * tone_bin % n
        folded = min(folded, n - folded)
        lines.update(b for b in range(folded - 3, folded + 4) if 0 <= b <= n // 2)
    share = 100 * np.sum(power[sorted(lines)]) / np.sum(power)
    return kappa, db(np.mean(power[band]) / np.mean(power)), share


def spur_figures(y, case, tone_bin):
    """Spur at fs/4 over the in-band floor, and at 0 and fs/2 over the local floor."""
    n = len(y)
    power = periodogram(y)
    low = int(math.ceil((case.center - case.bandwidth / 2) * n))
    high = int(math.floor((case.center + case.bandwidth / 2) * n))
    quarter = n // 4
    clear = 3 + SPUR_BINS
    band = [b for b in range(low, high + 1) if abs(b - tone_bin) > 3 and abs(b - quarter) > clear]
    figures = [spur_excess(power, quarter, band)]
    span = int(LOCAL_SPAN * n)
    for spur_bin in (0, n // 2):
        local = [b for b in range(spur_bin - span, spur_bin + span + 1)
                 if 0 <= b <= n // 2 and abs(b - spur_bin) > clear]
        figures.append(spur_excess(power, spur_bin, local))
    return figures


def check_quarter(runs, results):
    failures = []
    notes = []
    case = quarter_case()
    print(f"{'dither':6} {'level':>6} {'RTL SNR':>8} {'float':>8} {'diff':>6} {'fs/4':>13} "
          f"{'0':>13} {'fs/2':>13}  targets |diff| <= {SNR_LIMIT_DB} dB, "
          f"fs/4 <= {SPUR_MARGIN_DB} dB over the in-band floor")
    for run, (y, events) in zip(runs, results):
        dither = dither_values(events["swap"], len(y)) if run["dither"] else None
        ref = float_run(case.image, run["x"], dither)
        rtl_snr = floatloop.snr_db(y, case.center, case.bandwidth, run["tone_bin"])
        ref_snr = floatloop.snr_db(ref.y, case.center, case.bandwidth, run["tone_bin"])
        diff = rtl_snr - ref_snr
        spurs = spur_figures(y, case, run["tone_bin"])
        ref_spurs = spur_figures(ref.y, case, run["tone_bin"])
        ok = abs(diff) <= SNR_LIMIT_DB and spurs[0] <= SPUR_MARGIN_DB
        if run["dither"]:
            expected, _ = model_bits(case.image, run["x"], events["swap"], dither=True)
            differ = int(np.sum(y != expected))
            ok = ok and differ == 0
            notes.append(f"dither on at {run['level_db']:.0f} dBFS: {differ} samples differ "
                         f"from the bit-exact model")
        figures = " ".join(f"{s:5.1f} ({r:5.1f})" for s, r in zip(spurs, ref_spurs))
        print(f"{'on' if run['dither'] else 'off':6} {run['level_db']:6.0f} {rtl_snr:8.1f} "
              f"{ref_snr:8.1f} {diff:+6.1f} {figures}  {'ok' if ok else 'FAIL'}")
        if not ok:
            failures.append(f"dither {'on' if run['dither'] else 'off'} at {run['level_db']:.0f} dBFS")
    print("spurs in dB over the floor, float model in parentheses")
    for note in notes:
        print(note)
    return failures


def model_bits(image, x, swap_block, dither=False):
    """Bit-exact model of the run, with the swap at lane 0 of the first block.

    Before the swap the zero set is active and x is zero, and the swap
    restarts the loop. Without dither we therefore only keep the parity of the
    RTL swap block. With dither the model runs from reset, because the dither
    sequence counts every sample from its origin.
    """
    model = loop.LoopModel(seed=DITHER_SEED)
    model.prepare(image)
    first = swap_block if dither else 8 + swap_block % 2
    for block in range(first):
        command = (0, True, DITHER_LEVEL) if dither and block == DITHER_BLOCK else None
        model.run_block([0, 0, 0, 0], dither=command)
    y = np.empty(len(x))
    flags = []
    for b in range(len(x) // 4):
        y[4 * b:4 * b + 4] = model.run_block(x[4 * b:4 * b + 4], swap_lane=0 if b == 0 else None)
        if model.last.state_flag or model.last.base_flag:
            flags.append(b)
    return y, flags


def check_recovery(runs, results):
    failures = []
    for run, (y, events) in zip(runs, results):
        case = case_by_label(run["case"])
        expected, flags = model_bits(case.image, run["x"], events["swap"])
        mismatch = np.flatnonzero(y != expected)
        rtl_flags = sorted(events["restart"])
        print(f"{run['case']}: {len(flags)} overload flags in the model, {len(rtl_flags)} restarts "
              f"and {len(events['overload'])} overload pulses in the RTL, "
              f"{len(mismatch)} of {len(y)} samples differ")
        if rtl_flags != flags:
            failures.append("RTL overload flags differ from the model")
            only_rtl = sorted(set(rtl_flags) - set(flags))[:8]
            only_model = sorted(set(flags) - set(rtl_flags))[:8]
            print(f"  flagged blocks only in the RTL {only_rtl}, only in the model {only_model}")
        first_flag = 4 * flags[0] if flags else len(y)
        early = mismatch[mismatch < first_flag]
        if len(early):
            failures.append(f"{len(early)} samples differ before the first overload")
            print(f"  first difference at sample {early[0]}, before any overload")

        # Recovery of each flag: samples from the flagged block's start to the
        # first sample after which every bit matches up to the next flag
        recovery = []
        for index, block in enumerate(flags):
            start = 4 * block
            stop = 4 * flags[index + 1] if index + 1 < len(flags) else len(y)
            inside = mismatch[(mismatch >= start) & (mismatch < stop)]
            recovery.append(int(inside[-1] + 1 - start) if len(inside) else 0)
        worst = max(recovery, default=0)
        for first, last in overload_bursts():
            group = [r for f, r in zip(flags, recovery) if first <= f < last + RECOVERY_LIMIT]
            print(f"  overload input on blocks {first} to {last - 1}: {len(group)} flags, "
                  f"samples to match again {max(group, default=0)} at most")
        print(f"  samples to match again after a flag: {worst} at most, target <= {RECOVERY_LIMIT}")
        if worst > RECOVERY_LIMIT:
            failures.append(f"recovery takes {worst} samples")
        if not flags:
            failures.append("the overload input raised no flag")
    return failures


def check_dual_points(runs, results):
    failures = []
    groups = point_groups(runs, results)
    phases = len(next(iter(groups.values())))
    print(f"{'point':34} {'band':>5} {'level':>6} {'RTL SNR':>8} {'float':>8} {'diff':>6} "
          f"{'std':>5} {'restarts':>8}  means over {phases} tone phases of "
          f"{len(runs[0]['x'])} samples, target |mean diff| <= {SNR_LIMIT_DB} dB")
    for (label, level_db), group in groups.items():
        case = case_by_label(label)
        refs = [float_run(case.image, run["x"]) for run, _ in group]
        rtl_restarts = sum(len(events["restart"]) for _, (_, events) in group)
        ref_restarts = sum(ref.restarts for ref in refs)
        blown = any(ref.blown for ref in refs)
        missed = False
        for band in group[0][0]["bands"]:
            center = case.centers[band]
            rtl_snr = [floatloop.snr_db(y, center, case.bandwidth, run["tone_bins"][band])
                       for run, (y, _) in group]
            ref_snr = [floatloop.snr_db(ref.y, center, case.bandwidth, run["tone_bins"][band])
                       for (run, _), ref in zip(group, refs)]
            diff = np.array(rtl_snr) - np.array(ref_snr)
            spread = np.std(diff, ddof=1) if len(diff) > 1 else 0.0
            ok = abs(diff.mean()) <= SNR_LIMIT_DB and not blown
            print(f"{label:34} {center:5} {level_db:6.0f} {np.mean(rtl_snr):8.1f} "
                  f"{np.mean(ref_snr):8.1f} {diff.mean():+6.2f} {spread:5.2f} "
                  f"{rtl_restarts:4d}/{ref_restarts:<3d}  {'ok' if ok else 'FAIL'}")
            if not ok:
                missed = True
                failures.append(f"{label} band {center} at {level_db:.0f} dBFS")
        if missed:
            differ = sum(int(np.sum(y != model_bits(case.image, run["x"], events["swap"])[0]))
                         for run, (y, events) in group)
            print(f"{'':34} RTL samples unlike the bit-exact model in these {len(group)} runs: "
                  f"{differ}")
    for case in dual_cases():
        for band, peak in enumerate(case.peaks):
            if peak is None:
                print(f"{case.label} band {case.centers[band]}: unstable in the float loop")
    return failures


def check_dual_shape(runs, results):
    failures = []
    notes = []
    print(f"{'point':34} {'band':>5} {'dither':>6} {'level':>6} {'RTL - pred':>10} "
          f"{'float - pred':>12} {'kappa':>5} {'SNR':>5}  in-band noise against the linear "
          f"prediction, target |diff| <= {SHAPE_LIMIT_DB} dB")
    for run, (y, events) in zip(runs, results):
        case = case_by_label(run["case"])
        dither = dither_values(events["swap"], len(y)) if run["dither"] else None
        ref = float_run(case.image, run["x"], dither)
        bank = linear_bank(case.image)
        state = "on" if run["dither"] else "off"
        for band in run["bands"]:
            center = case.centers[band]
            tone_bin = run["tone_bins"][band]
            predicted, kappa = floatloop.predicted_noise(bank, ref, center, case.bandwidth, dither)
            _, measured = floatloop.band_power(y, center, case.bandwidth, tone_bin)
            _, ref_noise = floatloop.band_power(ref.y, center, case.bandwidth, tone_bin)
            diff = db(measured) - db(predicted)
            ok = abs(diff) <= SHAPE_LIMIT_DB
            snr = floatloop.snr_db(y, center, case.bandwidth, tone_bin)
            print(f"{run['case']:34} {center:5} {state:>6} {run['level_db']:6.0f} {diff:+10.1f} "
                  f"{db(ref_noise) - db(predicted):+12.1f} {kappa:5.1f} {snr:5.1f}  "
                  f"{'ok' if ok else 'FAIL'}")
            if not ok:
                failures.append(f"{run['case']} band {center} dither {state}")
        if run["dither"]:
            expected, _ = model_bits(case.image, run["x"], events["swap"], dither=True)
            differ = int(np.sum(y != expected))
            notes.append(f"{run['case']} dither on at {run['level_db']:.0f} dBFS: {differ} samples "
                         f"differ from the bit-exact model")
            if differ:
                failures.append(f"{run['case']} dither on differs from the bit-exact model")
    for note in notes:
        print(note)
    return failures


CHECKS = {"quarter": check_quarter, "recovery": check_recovery, "dual_points": check_dual_points,
          "dual_shape": check_dual_shape, "dual_recovery": check_recovery}
# Tests whose checks print check lines
RECORDED = {"points": check_points, "points_long": check_points, "shape": check_shape}


def check(test, folder):
    # The inputs are made again from the plan, which is deterministic, so we
    # compare the plan file with them instead of storing every x
    plan = json.loads((folder / "plan.json").read_text())["runs"]
    runs = PLANS[test]()
    if [(r["case"], r["level_db"]) for r in runs] != [(r["case"], r["level_db"]) for r in plan]:
        print("plan.json does not match the plan of this script")
        return 1
    results = [read_dump(folder, index) for index in range(len(runs))]
    for run, (y, _) in zip(runs, results):
        if len(y) != len(run["x"]):
            print(f"dump of {run['case']} holds {len(y)} samples, expected {len(run['x'])}")
            return 1
    if test in RECORDED:
        records = RECORDED[test](runs, results)
        for record in records:
            print(check_line(record))
        failures = [record.name for record in records if not record.ok]
    else:
        failures = CHECKS[test](runs, results)
    if failures:
        print(f"snr {test}: {len(failures)} failing: " + "; ".join(failures))
    else:
        print(f"snr {test}: every target met")

    # Last line of a run whose every check ran
    if test in RECORDED:
        print(f"CHECKS COMPLETE test={test} checks={len(records)} failed={len(failures)}",
              flush=True)
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("make", "check"))
    parser.add_argument("--test", choices=TESTS, required=True)
    parser.add_argument("--dir", default=".")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    if args.action == "make":
        folder.mkdir(parents=True, exist_ok=True)
        write_inputs(args.test, folder)
        return 0
    return check(args.test, folder)


if __name__ == "__main__":
    sys.exit(main())
