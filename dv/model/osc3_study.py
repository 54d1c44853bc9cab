#!/usr/bin/env python3
"""Slot sets, tone figures and word maxima of the one-lane machine of OSC1."""

import argparse
import contextlib
import io
import multiprocessing
import pathlib
import random
import re
import sys
import time

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(CASES))

from hkmodel import loop, osc, osc3  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402
import osc1_measure as measure  # noqa: E402
import osc1_scenarios as scenarios  # noqa: E402
import osc1_meet_scenarios as meet  # noqa: E402
from loop3_study import rst_table, section  # noqa: E402

ONE = 1 << loop.FRAC
OSC_ONE = 1 << osc3.OSC_FRAC
CAUSES = {0: "supported", 1: "wide word", 2: "position", 3: "scale step", 4: "constant range",
          5: "no exponent", 6: "SG > THR"}
TONE_PLANS = ("osc1_tone_measure_n1", "osc1_tone_measure_n2", "osc1_tone_measure_n3",
              "osc1_multitone")
REFUSED = "cheby2_0.465_0.015_8"
MACHINES = {"release 1.0": osc, "new": osc3}

# Largest slot words the registers take: K1 just below 4, initial conditions
# at the ends of their range and K0 at both ends of its range. K0 = 4.78 is
# about the largest that the order-4 bank prepares with at this K1.
LARGEST_K0 = int(4.78 * 2 ** osc.K0_FRAC)
EDGE_WORDS = {
    "K1 and IC at their largest": osc.SlotRegs(k0=0, k1=0x3FFFFFFF, ic1=0x7FFFF, ic2=0x80000),
    "K1 largest, K0 = +4.78": osc.SlotRegs(k0=LARGEST_K0, k1=0x3FFFFFFF, ic1=0x7FFFF, ic2=0x80000),
    "K1 largest, K0 = +8": osc.SlotRegs(k0=0x7FFFFFFF, k1=0x3FFFFFFF, ic1=0x7FFFF, ic2=0x7FFFF),
    "K1 largest, K0 = -8": osc.SlotRegs(k0=0x80000000, k1=0x3FFFFFFF, ic1=0x80000, ic2=0x80000),
}

# Runs past the stable amplitude, as the overload scenarios make them
OVERLOAD_RUNS = [
    ("osc1_overload", "o6", 1, [(f, 1.2, p) for f, _, p in scenarios.TONES], 24000),
    ("osc1_overload_swap", "o6", 2, [(f, 1.3, p) for f, _, p in scenarios.TONES], 24000),
    ("osc1_start_restart", "o6", 3, [(f, 1.3, p) for f, _, p in scenarios.TONES], 24000),
    ("osc1_overload_tone", "o6", 3, None, 24000),
    ("K1 and IC at their largest", "o6", 1, "edge", 6000),
    ("K1 largest, K0 = +4.78", "o4", 1, "edge", 6000),
]


# Banks and slot words of the OSC1 tests

def bank_images():
    return {"o4": scenarios.bank_image("o4"), "o6": scenarios.bank_image("o6"),
            REFUSED: scenarios.case_bank("loop_banks_random.txt", REFUSED)}


def bank_name(image, banks):
    for name, known in banks.items():
        if all(image.get(f, 0) == known.get(f, 0) for f in loop.BANK_FIELDS):
            return name
    return "other"


def word_key(words):
    regs = (list(words) + [osc.SlotRegs()] * osc.SLOTS)[:osc.SLOTS]
    return tuple((r.k0, r.k1, r.ic1, r.ic2) for r in regs)


def word_names():
    names = {}
    for name in ("TONES", "OTHER_TONES", "REFUSED_TONES"):
        names[word_key(scenarios.tone_words(getattr(scenarios, name)))] = name
    names[word_key(scenarios.tone_words([(f, 1.3, p) for f, _, p in scenarios.TONES]))] = \
        "TONES at 1.3"
    names[word_key(scenarios.tone_words([(f, 1.2, p) for f, _, p in scenarios.TONES]))] = \
        "TONES at 1.2"
    for name in ("K0_TONES", "K0_OTHER_TONES"):
        words = [of.program_tone(f, a, p, k0=k0) for f, a, p, k0 in getattr(scenarios, name)]
        names[word_key(words)] = name
    return names


def capture():
    """Every (bank, slot words) that the OSC1 generators prepare, with the tests that use it."""
    found = {}
    banks = bank_images()
    current = [None]
    original = scenarios.program_bank

    def program_bank(sc, bank, image, words):
        key = (bank_name(image, banks), word_key(words))
        found.setdefault(key, {"words": list(words), "tests": []})
        if current[0] not in found[key]["tests"]:
            found[key]["tests"].append(current[0])
        return original(sc, bank, image, words)

    scenarios.program_bank = program_bank
    text = (ROOT / "dv" / "tb" / "tests_osc1.mk").read_text()
    try:
        for module, macro in ((scenarios, "OSC1_TEST"), (meet, "OSC1_MEET_TEST")):
            for name, seed in re.findall(rf"call {macro},(\w+),(\d+)", text):
                current[0] = name
                with contextlib.redirect_stdout(io.StringIO()):
                    getattr(module, name)(random.Random(int(seed)))
    finally:
        scenarios.program_bank = original

    measured = [(name, measure.plan(name).words) for name in measure.PLANS
                if name != "osc1_overload_tone"]
    measured.append(("osc1_overload_tone", measure.overload_words()))
    measured.append(("osc1_overload_tone", measure.plan("osc1_overload_tone").words))
    for name, words in measured:
        key = ("o6", word_key(words))
        found.setdefault(key, {"words": list(words), "tests": []})
        if name not in found[key]["tests"]:
            found[key]["tests"].append(name)
    return found


def set_figures(bank, words, machine):
    sets = machine.prepare(bank, words)
    figures = []
    for cset in sets:
        if machine is osc3:
            sums, maxima = cset.sums, cset.maxima
        else:
            sums, maxima = release_figures(cset)
        figures.append(dict(sums=sums, maxima=maxima, exponent=cset.exponent, thr=cset.thr,
                            cause=cset.cause))
    return figures


def release_figures(cset):
    loop_f = np.abs(cset.f[:osc.O1])
    sums = {"SF": int(loop_f[:, :osc.O1].sum(axis=1).max()),
            "SG": max(int((np.abs(g[:, :osc.O1]).sum(axis=0) + loop_f[:, osc.O1:].sum(axis=1)).max())
                      for g in (cset.g, cset.g_stop)),
            "SR": int(np.abs(cset.r[:, :osc.O1]).sum(axis=1).max()),
            "SH": max(int(np.abs(h).sum()) for h in (cset.h, cset.h_stop))
            + int(np.abs(cset.r[:, osc.O1:]).sum(axis=1).max())}
    maxima = {"F": int(loop_f.max()), "R": int(np.abs(cset.r).max()),
              "G": int(max(np.abs(g[:, :osc.O1]).max() for g in (cset.g, cset.g_stop))),
              "h": int(max(np.abs(h).max() for h in (cset.h, cset.h_stop))),
              "L": int(np.abs(cset.l[:osc.O1]).max()), "Z": int(np.abs(cset.z).max())}
    return sums, maxima


# Model runs

def tone_task(task):
    name, machine = task
    plan = measure.plan(name)
    image = measure.bank().image
    start = time.time()
    bits, model = MACHINES[machine].run(image, plan.words, plan.slots, plan.count,
                                        starts=plan.starts, swap_at=measure.SWAP)
    seconds = time.time() - start
    bits = bits.astype(float)
    reference = measure.float_run(plan, image)
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        if plan.snr:
            rows = []
            failures = measure.check_multitone(bits, plan, image, reference)
        else:
            rows = [(row.label, row.errors, row.limits, row.length, row.ok)
                    for row in measure.check_tones(bits, plan, image, reference)]
            failures = [row[0] for row in rows if not row[4]]
    return dict(name=name, machine=machine, rows=rows, text=text.getvalue(), failures=failures,
                overloads=model.overload_count, samples=plan.count, seconds=seconds,
                maxima=getattr(model, "maxima", None))


def overload_task(task):
    name, bank, slots, tones, count = task
    image = bank_images()[bank]
    if tones == "edge":
        words = [EDGE_WORDS[name]]
    elif tones is None:
        words = measure.overload_words()
    else:
        words = scenarios.tone_words(tones)
    starts = measure.spaced_starts(slots, measure.START)
    result = dict(name=name, bank=bank, slots=slots, samples=count)
    for machine, module in MACHINES.items():
        try:
            _, model = module.run(image, words, slots, count, starts=starts, swap_at=measure.SWAP)
            result[machine] = model.overload_count
            if module is osc3:
                result["maxima"] = model.maxima
        except OverflowError as error:
            result[machine] = f"wrap: {error}"
        except ValueError:
            result[machine] = "refused"
    return result


# Report

def units(value, scale=ONE):
    return f"{value / scale:.2f}"


def support_report(found):
    banks = bank_images()
    names = word_names()
    support, sums, maxima = [], [], []
    changes = []
    widths = {"constant bits": 0, "refused bits": 0, "block": 0, "G_osc": 0, "L_osc": 0}
    for (bank, key), entry in sorted(found.items(), key=lambda item: (item[0][0], item[1]["tests"])):
        words = entry["words"]
        label = names.get(key, "tones of " + entry["tests"][0])
        old = set_figures(banks[bank], words, osc)
        new = set_figures(banks[bank], words, osc3)
        tests = ", ".join(f"``{t}``" for t in entry["tests"])
        for s in range(osc.SLOTS):
            a, b = old[s], new[s]
            support.append([bank, label if s == 0 else "", s,
                            f"{a['exponent']} / {b['exponent']}",
                            f"{units(a['thr'])} / {units(b['thr'])}",
                            f"{CAUSES[a['cause']]} / {CAUSES[b['cause']]}"])
            sums.append([bank, label if s == 0 else "", s]
                        + [f"{units(a['sums'][k])} / {units(b['sums'][k])}"
                           for k in ("SF", "SG", "SR", "SH")])
            if a["cause"] != b["cause"] or a["exponent"] != b["exponent"]:
                changes.append(f"{bank}, {label}, slot {s}: exponent {a['exponent']} to "
                               f"{b['exponent']}, {CAUSES[a['cause']]} to {CAUSES[b['cause']]}")
            m = b["maxima"]
            bits = "constant bits" if b["cause"] == 0 else "refused bits"
            widths[bits] = max(widths[bits], m["bits"])
            for k in ("block", "G_osc", "L_osc"):
                widths[k] = max(widths[k], m[k])
        maxima.append([bank, label, tests]
                      + [f"{units(old[0]['maxima'][k])} / "
                         f"{units(max(f['maxima'][k] for f in new))}"
                         for k in ("F", "G", "R", "h", "L", "Z")])

    edge = []
    for label, regs in EDGE_WORDS.items():
        bank = "o4" if regs.k0 == LARGEST_K0 else "o6"
        cset = osc3.prepare(banks[bank], [regs])[0]
        m = cset.maxima
        edge.append([label, bank, f"{m['block'] / (1 << osc3.BLOCK_FRAC):.2f}",
                     units(m["G_osc"], OSC_ONE), units(m["L_osc"], OSC_ONE),
                     units(cset.sums["SG"]), CAUSES[cset.cause]])
    return support, sums, maxima, changes, widths, edge


def tone_report(results):
    tones, multitone, notes = [], [], []
    for result in results:
        if result["rows"]:
            for label, (freq, amplitude, phase), limits, length, ok in result["rows"]:
                tones.append([result["name"].replace("osc1_tone_measure_", ""), result["machine"],
                              label,
                              f"{freq * length:+.4f} ({limits.freq * length:.4f})",
                              f"{20 * np.log10(1 + amplitude):+.4f} "
                              f"({20 * np.log10(1 + limits.amplitude):.4f})",
                              f"{phase:+.5f} ({limits.phase:.5f})", "yes" if ok else "no"])
        else:
            for line in result["text"].splitlines():
                found = re.search(r"slot (\d) tone ([\d.]+): SNR\s+([-\d.]+) dB .*float\s+([-\d.]+) dB, "
                                  r"difference ([-+\d.]+) dB, noise\s+([-\d.]+) dB, prediction\s+"
                                  r"([-\d.]+) dB, difference ([-+\d.]+) dB\s+(\w+)", line)
                if found:
                    g = found.groups()
                    multitone.append([result["machine"], g[0], g[1], g[2], g[3], g[4], g[7],
                                      "yes" if g[8] == "ok" else "no"])
        notes.append(f"{result['name']} ({result['machine']}): {result['samples']} samples, "
                     f"{result['overloads']} overloads, {result['seconds']:.0f} s")
    return tones, multitone, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/loop/osc3_study.rst")
    parser.add_argument("--processes", type=int, default=4)
    args = parser.parse_args()
    began = time.time()

    tasks = [(name, machine) for name in TONE_PLANS for machine in MACHINES]
    with multiprocessing.Pool(args.processes) as pool:
        tone_jobs = pool.map_async(tone_task, tasks)
        overload_jobs = pool.map_async(overload_task, OVERLOAD_RUNS)
        found = capture()
        support, sums, maxima, changes, widths, edge = support_report(found)
        tone_results = tone_jobs.get()
        overload_results = overload_jobs.get()

    tones, multitone, notes = tone_report(tone_results)
    largest = dict.fromkeys(osc3.MAXIMA, 0)
    runs = []
    for result in [r for r in tone_results if r["maxima"]] + \
            [r for r in overload_results if "maxima" in r]:
        for key in largest:
            largest[key] = max(largest[key], result["maxima"][key])
    for result in overload_results:
        runs.append([result["name"], result["bank"], result["slots"], result["samples"],
                     result["release 1.0"], result["new"]])
    osc_scale = OSC_ONE
    maxima_rows = [
        ["resolved state, loop-filter entries", units(largest["state"]), "128 (26 bits)"],
        ["resolved state, oscillator entries", units(largest["osc"], osc_scale),
         f"{1 << (osc3.OSC_W - 1 - osc3.OSC_FRAC)} ({osc3.OSC_W} bits)"],
        ["base word", units(largest["base"]), "1024 (29 bits)"],
        ["quantizer sum", units(largest["sum"]), "1024 (29 bits)"],
        ["partial word, loop-filter entries", units(largest["partial"]), "2^17 (36 bits)"],
        ["partial word, oscillator entries", units(largest["osc_partial"], osc_scale),
         "2^13 (70 bits)"],
        ["partial word, base", units(largest["base_partial"]), "2^17 (36 bits)"],
    ]

    failures = [f"{r['name']} ({r['machine']}): " + ", ".join(r["failures"])
                for r in tone_results if r["failures"]]
    text = [
        "One-lane machine of OSC1 in the model\n"
        "======================================\n",
        section(
            "Slot sets of the OSC1 test banks",
            "Each cell gives release 1.0 / new machine. Sums and thresholds are in loop units.\n",
            rst_table(["bank", "slot words", "slot", "exponent", "THR", "cause"], support),
            rst_table(["bank", "slot words", "slot", "SF", "SG", "SR", "SH"], sums),
            "Largest constants of the loop-filter rows (release 1.0 slot 0 / new, largest "
            "over the slots), in loop units:\n",
            rst_table(["bank", "slot words", "tests", "F", "G", "R", "h", "L", "Z"], maxima),
            "Changes of exponent or support:\n",
            "\n".join(f"* {c}" for c in changes) + "\n" if changes else "none\n",
            f"Widest loop-filter constant of a supported set: {widths['constant bits']} bits, "
            f"of a refused set {widths['refused bits']} bits (limit 24). Largest "
            f"oscillator block entry {widths['block'] / (1 << osc3.BLOCK_FRAC):.3f} (limit 32), "
            f"oscillator G row {units(widths['G_osc'], OSC_ONE)} and L row "
            f"{units(widths['L_osc'], OSC_ONE)} (limit 128).\n",
            "Slot words at the ends of their fields:\n",
            rst_table(["slot words", "bank", "block", "G rows 8, 9", "L rows 8, 9", "SG", "cause"],
                      edge)),
        section(
            "Tone measurements of osc1_measure.py",
            "Errors with the limit in parentheses: frequency in bins of the window, amplitude "
            "in dB, phase in rad.\n",
            rst_table(["plan", "machine", "tone", "frequency", "amplitude", "phase", "met"], tones),
            rst_table(["machine", "slot", "tone", "SNR (dB)", "float SNR (dB)",
                       "difference (dB)", "noise - prediction (dB)", "met"], multitone),
            "\n".join(f"* {n}" for n in notes) + "\n",
            "Failing: " + ("; ".join(failures) if failures else "none") + "\n"),
        section(
            "Largest words",
            "Over the tone runs and the overload runs of the new machine, in loop units:\n",
            rst_table(["word", "largest", "range"], maxima_rows),
            "Overload restarts in the overload runs (release 1.0 / new):\n",
            rst_table(["run", "bank", "N", "samples", "release 1.0", "new"], runs)),
        f"Run time {time.time() - began:.0f} s.\n",
    ]
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(text))
    for result in tone_results:
        print(result["text"].rstrip())
    print(f"wrote {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
