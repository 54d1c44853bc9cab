#!/usr/bin/env python3
"""Slot set vectors for the one-lane hk_lf_cset test, expected values from hkmodel.osc."""

import argparse
import math
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hkmodel import loop, osc  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
K_MASK = (1 << loop.K_W) - 1
OSC_MASK = (1 << osc.OSC_W) - 1
IC_MASK = (1 << osc.IC_W) - 1
STOPPED = osc.SlotRegs()


def read_banks(name):
    return loop.read_bank_records(CASES / name, loop.BANK_FIELDS)


def wide_runs_fit(image, words):
    """True if the bank is in the format and every engine run stays inside 48 bits.

    Outside that range the specification leaves the constants open, so only
    the error flag of such a case is checked.
    """
    bank = loop.decode_bank(image)
    return not loop.format_error(bank) and all(osc.prepare_slot(bank, w).wide for w in words)


def set_words(cset):
    """Words of one slot set in the order of the testbench."""
    narrow, wide = [], []
    for i in range(8):
        narrow += [int(cset.f[i][l]) for l in range(osc.STATES)]
    for k in range(2):
        narrow += [int(cset.r[k][l]) for l in range(osc.STATES)]
    for g in (cset.g, cset.g_stop):
        for j in range(2):
            narrow += [int(g[j][i]) for i in range(8)]
    narrow += [int(v) for v in cset.h] + [int(v) for v in cset.h_stop]
    narrow += [int(cset.l[i]) for i in range(8)]
    narrow += [int(cset.z[1]), int(cset.z[2])]
    for i in range(2):
        wide += [int(cset.f[8 + i][8 + l]) for l in range(2)]
    for j in range(2):
        wide += [int(cset.g[j][8 + i]) for i in range(2)]
    wide += [int(cset.l[8]), int(cset.l[9])]
    return [v & K_MASK for v in narrow], [v & OSC_MASK for v in wide]


def tone(freq, amplitude, phase=math.pi / 2, k0=0.0):
    return of.program_tone(freq, amplitude, phase, k0)


def random_words(rng):
    """Slot words anywhere in their fields, with the extremes drawn often."""
    def pick(width, extremes):
        if rng.random() < 0.4:
            return rng.choice(extremes)
        return rng.getrandbits(width)
    return osc.SlotRegs(
        k0=pick(32, [0, 1, 0xFFFFFFFF, 0x00003480, 0xFFFFCB80]),
        k1=pick(30, [0, 1, 0x3FFFFFFF, 0x20000000, 0x2AAAAAAA, 0x15555555]),
        ic1=pick(20, [0, 0x7FFFF, 0x80000, 0xFFFFF]),
        ic2=pick(20, [0, 0x7FFFF, 0x80000, 0xFFFFF]))


def search(rng, banks, tries=4000):
    """A bank and slot words with a word out of range in one slot and an exponent in all."""
    labels = sorted(banks)
    for _ in range(tries):
        image = banks[rng.choice(labels)]
        words = [random_words(rng) for _ in range(3)]
        if not wide_runs_fit(image, words):
            continue
        own = [osc.prepare_slot(loop.decode_bank(image), w) for w in words]
        if any(c.error for c in own) and all(c.exponent is not None for c in own):
            return image, words
    raise RuntimeError("no range case found")


def tone_cases(rng):
    points = read_banks("loop_banks_points.txt")
    randoms = read_banks("loop_banks_random.txt")
    edges = read_banks("loop_banks_edge.txt")
    order2 = [label for label in sorted(randoms) if label.endswith("_2")]
    return [
        ("butter6 three tones", points["butter_0.3_0.02_6"],
         [tone(0.3, 0.5), tone(0.3004, 0.3, 0.4), tone(0.3008, 0.25, -2.0)]),
        ("ellip6 example tone", points["ellip_0.1_0.01_6"],
         [tone(0.1, 0.5), STOPPED, tone(0.1003, 0.25, 1.0, k0=2e-6)]),
        ("butter4", points["butter_0.3_0.02_4"],
         [tone(0.301, 0.5, 0.0), tone(0.299, 0.4), STOPPED]),
        ("cheby1 8", points["cheby1_0.4_0.01_8"],
         [STOPPED, tone(0.4, 0.2, k0=-3e-6), tone(0.4002, 0.2)]),
        ("ellip8", points["ellip_0.1_0.01_8"],
         [tone(0.1, 0.25), tone(0.1002, 0.25), tone(0.0998, 0.25)]),
        ("order 2", randoms[order2[0]], [tone(0.4, 0.5), STOPPED, STOPPED]),
        ("all stopped", points["cheby2_0.4_0.01_6"], [STOPPED, STOPPED, STOPPED]),
        ("cheby2 6 low tone", points["cheby2_0.4_0.01_6"],
         [tone(0.02, 0.5), tone(0.48, 0.5), tone(0.25, 0.3)]),
        ("butter8 at 0.02", edges["butter_0.02_0.02_8"],
         [tone(0.02, 0.25), tone(0.021, 0.25), STOPPED]),
        ("cheby2 8 at 0.48", edges["cheby2_0.48_0.01_8"],
         [tone(0.48, 0.25), STOPPED, tone(0.4795, 0.2, k0=1e-6)]),
    ]


def extreme_cases(rng):
    points = read_banks("loop_banks_points.txt")
    randoms = read_banks("loop_banks_random.txt")
    out = [("extremes", points["butter_0.3_0.02_6"],
            [osc.SlotRegs(k0=0, k1=0x3FFFFFFF, ic1=0x7FFFF, ic2=0x80000),
             osc.SlotRegs(k0=0x00003480, k1=1, ic1=0x80000, ic2=0x7FFFF),
             osc.SlotRegs(k0=0xFFFFCB80, k1=0x2AAAAAAA, ic1=0xFFFFF, ic2=0x00001)]),
           ("k1 top digits", points["ellip_0.1_0.01_8"],
            [osc.SlotRegs(k1=0x30000000, ic1=0x40000, ic2=0xC0000),
             osc.SlotRegs(k1=0x15555555, ic1=0x7FFFF, ic2=0x7FFFF),
             osc.SlotRegs(k1=0x3FFFFFFF, k0=0xFFFFFFFF, ic1=0x80000, ic2=0x80000)])]
    pool = dict(points)
    pool.update(randoms)
    while len(out) < 10:
        image = pool[rng.choice(sorted(pool))]
        words = [random_words(rng) for _ in range(3)]
        if wide_runs_fit(image, words):
            out.append(("random words", image, words))
    return out


def error_cases(rng):
    """Range errors in one slot, banks with no qualifying exponent, and banks outside the format.

    With the state bound 2^25 we found no slot words that leave a bank without
    an exponent while every word stays in range, so the banks without one get
    a centre coefficient too large for the 24-bit words (a digit of KC0 moved up).
    """
    points = read_banks("loop_banks_points.txt")
    good = [tone(0.3, 0.5), tone(0.3004, 0.3, 0.4), tone(0.3008, 0.25, -2.0)]
    odd = [tone(0.4, 0.5), STOPPED, osc.SlotRegs(k0=0x7FFFFFFF, k1=0x3FFFFFFF)]

    def moved_kc0(label, position):
        image = dict(points[label])
        image["KC0"] = (image["KC0"] & ~0xFF) | 0x80 | (position & 0x3F)
        return image

    low_digit = dict(points["butter_0.3_0.02_6"])
    low_digit["A1"] = (low_digit["A1"] & ~0xFF) | 0x80 | (-9 & 0x3F)
    return [
        ("range error",) + search(rng, points),
        ("butter6 after an error", points["butter_0.3_0.02_6"], good),
        ("no exponent", moved_kc0("cheby2_0.4_0.01_8", -3), odd),
        ("range error",) + search(rng, points),
        ("no exponent", moved_kc0("ellip_0.1_0.01_6", -4), good),
        ("state past 48 bits", moved_kc0("butter_0.3_0.02_6", -5), good),
        ("digit below -8", low_digit, good),
        ("butter6 after an error", points["butter_0.3_0.02_6"], good),
    ]


def refused_cases(rng):
    """Slot sets refused by their input sum, with the error cases and good banks between."""
    randoms = read_banks("loop_banks_random.txt")
    refused = randoms["cheby2_0.465_0.015_8"]
    near = [tone(0.465, 0.3, 0.5), tone(0.4652, 0.3, -1.0), tone(0.4648, 0.25, 2.0)]
    errors = error_cases(rng)
    return [
        ("refused by the input sum", refused, near),
        errors[1],
        ("refused with one slot stopped", refused, [STOPPED, near[1], STOPPED]),
        ("refused with every slot stopped", refused, [STOPPED, STOPPED, STOPPED]),
    ] + errors


GROUPS = {"tones": tone_cases, "extremes": extreme_cases, "errors": error_cases,
          "refused": refused_cases}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--group", choices=sorted(GROUPS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset", type=int, default=0,
                        help="reset in mid-preparation of every third case, this many cycles in")
    parser.add_argument("--out", default="vectors.hex")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    chosen = GROUPS[args.group](rng)
    with open(args.out, "w") as out:
        out.write(f"{len(chosen)}\n")
        for number, (label, image, words) in enumerate(chosen):
            bank = loop.decode_bank(image)
            sets = osc.prepare(osc.with_slot_words(image, words), words)
            own = [osc.prepare_slot(bank, w) for w in words]
            target = (number + args.seed) % 2

            # A bank outside the format ends with PREP_ERROR as at four lanes, and
            # its constants are not specified
            specified = wide_runs_fit(image, words)
            error = int(sets[0].error or not specified)
            cause = sets[0].cause
            if bool(cause) != bool(error):
                raise ValueError(f"case {number}: cause {cause} with error {error}")
            reset_at = args.reset if args.reset and number % 3 == 1 else 0
            fields = [image.get(name, 0) for name in loop.BANK_FIELDS]
            out.write(f"{target:x} {error:x} {sets[0].mask:x} {int(specified):x} {reset_at:x} "
                      f"{cause:x}\n")
            out.write(" ".join(f"{v:x}" for v in fields) + "\n")
            out.write(" ".join(f"{w.k0:x} {w.k1:x} {w.ic1:x} {w.ic2:x}" for w in words) + "\n")
            for cset, alone in zip(sets, own):
                narrow, wide = set_words(cset)
                # THR is written as computed after a refusal by the input sum
                computed = not alone.error or alone.cause == loop.CAUSE_INPUT_SUM
                thr = alone.thr if computed and specified else 0
                ic = [cset.ic1 & IC_MASK, cset.ic2 & IC_MASK]
                out.write(f"{thr:x}\n")
                out.write(" ".join(f"{v:x}" for v in narrow) + "\n")
                out.write(" ".join(f"{v:x}" for v in wide + ic) + "\n")
            print(f"case {number}: {label}, set {target}, error {error}, cause {cause}, "
                  f"specified {int(specified)}, "
                  f"reset at {reset_at}, thr {[c.thr for c in own]}, "
                  f"exponent {[c.exponent for c in own]}")


if __name__ == "__main__":
    main()
