#!/usr/bin/env python3
"""Engine test vectors for bank files and for the extended bank format."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))

import eng_ref  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"


def read_banks(path):
    banks = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        name, *words = line.split()
        values = [int(word, 16) for word in words]
        # A record without KC2 and KC3 is a single-band bank
        kc_b = (values[15:17] + [0, 0])[:2]
        banks.append((name, eng_ref.Bank(values[0], values[1:3], values[3:7], values[7:11],
                                         values[11:15], kc_b)))
    return banks


def fields(bank, dual=False):
    return [bank.cfg] + bank.kc + bank.d + bank.a + bank.b + (bank.kc_b if dual else [])


def digit(sign, position):
    return 0x80 | (0x40 if sign < 0 else 0) | (position & 0x3F)


def cfg_word(code, sigma):
    cfg = code
    for i, value in enumerate(sigma):
        cfg |= (value & 0xF) << (8 + 4 * i) | (value >> 4 & 1) << (24 + i)
    return cfg


def with_fields(bank, **changes):
    values = dict(cfg=bank.cfg, kc=bank.kc, d=bank.d, a=bank.a, b=bank.b, kc_b=bank.kc_b)
    values.update(changes)
    return eng_ref.Bank(values["cfg"], values["kc"], values["d"], values["a"], values["b"],
                        values["kc_b"])


def with_bands(bank, bands):
    """The bank with band bit i of D_i set from bands[i]."""
    band = 1 << eng_ref.BAND_BIT
    d = [word & ~band | (band if on else 0) for word, on in zip(bank.d, bands)]
    return with_fields(bank, d=d)


# Format cases

def format_cases(base):
    """Banks around the limits of the bank format."""
    code = base.cfg & 3
    m = code + 1
    cases = []

    # Lowest legal position, then the first reserved one in a used and an unused word
    a = list(base.a)
    a[0] = a[0] & 0xFFFF00 | digit(-1, -8)
    cases.append(("position -8", with_fields(base, a=a)))
    a[0] = a[0] & 0xFFFF00 | digit(-1, -9)
    cases.append(("position -9", with_fields(base, a=a)))
    b = list(base.b)
    b[m - 1] = b[m - 1] & 0x00FFFF | digit(1, -32) << 16
    cases.append(("position -32", with_fields(base, b=b)))
    d = list(base.d)
    d[3] = digit(1, -20)
    cases.append(("unused word", with_fields(base, cfg=base.cfg & ~3, d=d)))

    # Scale steps down, within the 48-bit runs, at the limit and past it
    if m > 1:
        cases.append(("step down 6", with_fields(base, cfg=cfg_word(code, [10, 4, 8, 12]))))
        cases.append(("step down 15", with_fields(base, cfg=cfg_word(code, [19, 4, 8, 12]))))
        cases.append(("step down 16", with_fields(base, cfg=cfg_word(code, [20, 4, 8, 12]))))
        cases.append(("step down unused", with_fields(base, cfg=cfg_word(1, [3, 8, 31, 0]))))
    return cases


# Dual-band cases

def random_dual(rng, code):
    """A random bank whose used resonators sit at both centers."""
    m = code + 1
    bank = eng_ref.random_bank(rng, code)
    kc_b = [eng_ref.random_word(rng, 1, 3), eng_ref.random_word(rng, 3, 12)]
    while True:
        bands = [rng.randint(0, 1) for _ in range(4)]
        if 0 < sum(bands[:m]) < m:
            return with_bands(with_fields(bank, kc_b=kc_b), bands)


def pick_dual(rng, code):
    for _ in range(100000):
        bank = random_dual(rng, code)
        if not eng_ref.prepare(bank)["error"]:
            return bank
    raise RuntimeError(f"no dual-band bank prepares at order code {code}")


def same_result(first, second):
    keys = ("f", "r", "g", "h", "thr", "mask", "error", "cause")
    return all(first[key] == second[key] for key in keys)


def reserved(word, slot):
    """The word with a digit at position -9, below the format, in the given slot."""
    return word & ~(0xFF << (8 * slot)) | digit(1, -9) << (8 * slot)


def dual_cases(rng, per_order):
    """Dual-band banks, and single-band banks that must ignore KC2 and KC3."""
    cases = []
    for code in (1, 2, 3):
        for _ in range(per_order):
            cases.append((f"dual order {2 * code + 2}", pick_dual(rng, code)))

    # Used band bits all zero: exactly the single-band set, whatever KC2 and KC3 hold
    for code in (1, 2, 3):
        single = eng_ref.pick_bank(rng, code, "ok")[0]
        m = code + 1
        kc_b = [eng_ref.random_word(rng, 1, 3) | 0x80, eng_ref.random_word(rng, 3, 12) | 0x80]
        labelled = [("band bits zero", with_fields(single, kc_b=kc_b)),
                    ("band bits zero, KC2 reserved", with_fields(single, kc_b=[reserved(kc_b[0], 1),
                                                                               kc_b[1]])),
                    ("band bits zero, KC3 reserved", with_fields(single, kc_b=[kc_b[0],
                                                                               reserved(kc_b[1], 2)]))]
        every = with_fields(single, kc=[eng_ref.random_word(rng, 1, 3), eng_ref.random_word(rng, 3, 12)],
                            kc_b=single.kc)
        labelled.append(("every used resonator at KC2 + KC3", with_bands(every, [1] * m + [0] * (4 - m))))
        if m < 4:
            unused = with_bands(with_fields(single, kc_b=[kc_b[0], reserved(kc_b[1], 0)]),
                                [0] * m + [1] * (4 - m))
            labelled.append(("band bit on an unused resonator", unused))
        for label, bank in labelled:
            if not same_result(eng_ref.prepare(bank), eng_ref.prepare(single)):
                raise RuntimeError(f"{label} differs from its single-band bank")
            cases.append((label, bank))

        # A reserved digit in KC2 or KC3 under a used band-1 resonator
        bands = [0] * 4
        bands[rng.randrange(m)] = 1
        cases.append(("band 1 used, KC2 reserved",
                      with_bands(with_fields(single, kc_b=[reserved(kc_b[0], 2), kc_b[1]]), bands)))
        cases.append(("band 1 used, KC3 reserved",
                      with_bands(with_fields(single, kc_b=[kc_b[0], reserved(kc_b[1], 1)]), bands)))
    return cases


def random_extended(rng, code):
    """A bank with scales up to 31 and feedforward digits at negative positions."""
    base = rng.randint(0, 20)
    sigma = [min(31, base + rng.randint(0, 9) * i) for i in range(4)]
    kc = [eng_ref.random_word(rng, 1, 3), eng_ref.random_word(rng, 3, 12)]
    d = [eng_ref.random_word(rng, 5, 16) for _ in range(4)]

    def feedforward():
        return sum((digit(rng.choice((1, -1)), rng.randint(-8, 14)) if rng.random() < 0.8 else 0)
                   << (8 * slot) for slot in range(3))

    a = [feedforward() for _ in range(4)]
    b = [feedforward() for _ in range(4)]
    return eng_ref.Bank(cfg_word(code, sigma), kc, d, a, b)


def pick_extended(rng, code, want_error):
    for _ in range(100000):
        bank = random_extended(rng, code)
        result = eng_ref.prepare(bank)
        if result["error"] == want_error and result["thr"] is not None:
            return bank
    raise RuntimeError(f"no extended bank at order code {code}")


# Vector file

def write(out, cases, seed, dual=False):
    lines = [str(len(cases))]
    for number, (label, bank) in enumerate(cases):
        result = eng_ref.prepare(bank)
        target = (number + seed) % 2
        # The testbench compares the words of an error case only when this
        # field is nonzero, so a specified set without a threshold gets 1.
        thr = 0 if result["unspecified"] else result["thr"] or 1
        lines.append(f"{target:x} {int(result['error']):x} {thr:x} {result['mask']:x} "
                     f"{result['cause']:x}")
        lines.append(" ".join(f"{value:x}" for value in fields(bank, dual)))
        lines.append(" ".join(f"{value:x}" for value in eng_ref.word_list(result)))
        print(f"case {number}: {label} error {int(result['error'])} cause {result['cause']}"
              f" thr {result['thr']}"
              f"{' unspecified' if result['unspecified'] else ''}")
    out.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--banks", help="bank file in dv/tests/cases, every bank of it")
    parser.add_argument("--format", action="store_true", help="cases at the format limits")
    parser.add_argument("--random", type=int, default=0, help="random banks per order")
    parser.add_argument("--dual", type=int, default=0,
                        help="dual-band banks per order, with KC2 and KC3 in every record")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="vectors.hex")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = []
    banks = read_banks(CASES / args.banks) if args.banks else []
    cases += banks
    if args.format:
        ready = [bank for _, bank in read_banks(CASES / "loop_banks_edge.txt")
                 if (bank.cfg & 3) == 3 and not eng_ref.prepare(bank)["error"]]
        if not ready:
            raise RuntimeError("no order-8 edge bank prepares")
        cases += format_cases(ready[0])
    for code in range(4):
        for index in range(args.random):
            cases.append((f"extended order {2 * code + 2}",
                          pick_extended(rng, code, want_error=index % 3 == 2)))
    if args.dual:
        cases += dual_cases(rng, args.dual)
    if not cases:
        raise RuntimeError("no cases")
    write(pathlib.Path(args.out), cases, args.seed, dual=args.dual > 0)
    return 0


if __name__ == "__main__":
    sys.exit(main())
