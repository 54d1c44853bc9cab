#!/usr/bin/env python3
"""Reference expansion engine and vector writer for the hk_lf_cset tests."""
import argparse
import random

K_W = 24
WIDE_W = 48
FRAC = 32
CONST_SHIFT = 14
STATES = 8
HTAPS = 15
THR_RESET = 1 << 23
E_MIN, E_MAX = -8, 5
POSITION_MIN = -8
SCALE_STEP_MAX = 15
BAND_BIT = 24

# PREP_CAUSE codes in the order of the error list
CAUSE_WIDE, CAUSE_POSITION, CAUSE_STEP, CAUSE_RANGE, CAUSE_NO_EXPONENT, CAUSE_INPUT_SUM = \
    range(1, 7)


def rsh(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << (-shift)


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def digits(word):
    """Nonzero digits of a three-digit word as (sign, position)."""
    result = []
    for index in range(3):
        field = (word >> (8 * index)) & 0xFF
        if field & 0x80:
            position = field & 0x3F
            if position & 0x20:
                position -= 64
            result.append((-1 if field & 0x40 else 1, position))
    return result


class Bank:
    """One bank. kc_b holds KC2 and KC3, and bit 24 of D_i is the band bit of resonator i+1."""

    def __init__(self, cfg, kc, d, a, b, kc_b=(0, 0)):
        self.cfg = cfg
        self.kc = list(kc)
        self.kc_b = list(kc_b)
        self.d = list(d)
        self.a = list(a)
        self.b = list(b)
        self.m = (cfg & 3) + 1
        self.sigma = [(cfg >> (8 + 4 * i) & 0xF) | (cfg >> (24 + i) & 1) << 4 for i in range(4)]
        self.band = [d_word >> BAND_BIT & 1 for d_word in self.d]

    def dual(self):
        """Whether a used resonator sits at the second center, which makes KC2 and KC3 used words."""
        return any(self.band[:self.m])

    def center(self, i):
        return self.kc_b if self.band[i] else self.kc

    def used_words(self):
        centers = self.kc + (self.kc_b if self.dual() else [])
        return centers + self.d[:self.m] + self.a[:self.m] + self.b[:self.m]

    def low_position(self):
        return any(pos < POSITION_MIN for word in self.used_words() for _, pos in digits(word))

    def steep_step(self):
        return any(self.sigma[i - 1] - self.sigma[i] > SCALE_STEP_MAX for i in range(1, self.m))

    def format_error(self):
        """Conditions after which the constants are not specified."""
        return self.low_position() or self.steep_step()


def step(bank, state):
    new = [0] * (2 * bank.m)
    for i in range(bank.m):
        p, q = state[2 * i], state[2 * i + 1]
        total = -q
        for word in bank.center(i) + [bank.d[i]]:
            for sign, pos in digits(word):
                total -= sign * rsh(p, pos - 1)
        if i > 0:
            total += rsh(state[2 * i - 2], bank.sigma[i] - bank.sigma[i - 1])
        new[2 * i] = total
        new[2 * i + 1] = p
    return new


def output(bank, state):
    total = 0
    for i in range(bank.m):
        for sign, pos in digits(bank.a[i]):
            total += sign * rsh(state[2 * i], pos - 1)
        for sign, pos in digits(bank.b[i]):
            total += sign * rsh(state[2 * i + 1], pos - 1)
    return total


def run(bank, start, steps):
    """States and outputs for t = 0 .. steps-1, and whether every state fits 48 bits."""
    states, outs = [], []
    state = list(start)
    ok = True
    for _ in range(steps):
        ok = ok and all(fits(v, WIDE_W) for v in state)
        states.append(state)
        outs.append(output(bank, state))
        state = step(bank, state)
    return states, outs, ok


def prepare(bank):
    n = 2 * bank.m
    f = [[0] * STATES for _ in range(STATES)]
    r = [[0] * STATES for _ in range(STATES)]
    g = [[0] * STATES for _ in range(STATES)]
    h = [0] * HTAPS
    out_of_range = False
    ok_runs = True

    def const(value):
        nonlocal out_of_range
        word = rsh(value, CONST_SHIFT)
        if not fits(word, K_W):
            out_of_range = True
        return word

    for l in range(n):
        start = [0] * n
        start[l] = 1 << FRAC
        states, outs, ok = run(bank, start, 16)
        ok_runs = ok_runs and ok
        for i in range(n):
            f[i][l] = const(states[8][i])
        for k in range(8):
            r[k][l] = const(outs[k + 8])

    start = [0] * n
    start[0] = 1 << (FRAC - bank.sigma[0])
    states, outs, ok = run(bank, start, 15)
    ok_runs = ok_runs and ok
    for j in range(8):
        for i in range(n):
            g[j][i] = const(states[7 - j][i])
    for t in range(HTAPS):
        h[t] = const(outs[t])

    sf = max(sum(abs(v) for v in row) for row in f)
    sg = max(sum(abs(g[j][i]) for j in range(8)) for i in range(STATES))
    sr = max(sum(abs(v) for v in row) for row in r)
    sh = sum(abs(v) for v in h)
    best = None
    for e in range(E_MIN, E_MAX + 1):
        if state_rule(sf, sg, e) and base_rule(sr, sh, e):
            best = e
    unspecified = bank.format_error() or not ok_runs

    # A format condition first, else the first run condition of the error list
    codes = [(bank.low_position(), 2), (bank.steep_step(), 3), (not ok_runs, 1),
             (out_of_range, 4), (best is None, 5),
             (best is not None and sg > 1 << (18 + best), 6)]
    cause = next((code for holds, code in codes if holds), 0)
    return {
        "f": f, "r": r, "g": g, "h": h,
        "thr": 1 << (18 + best) if best is not None else None,
        "exponent": best,
        "mask": (1 << n) - 1,
        "error": cause != 0,
        "cause": cause,
        "unspecified": unspecified,
        "sums": (sf, sg, sr, sh),
    }


# Threshold rule, both sides times 2^8 so that negative exponents stay integer

def state_rule(sf, sg, e):
    return (sf << (e + 8)) + ((3 * sg + (1 << 7)) << 8) <= 1 << 33


def base_rule(sr, sh, e):
    return (sr << (e + 8)) + ((3 * sh + (1 << 20) + (1 << 7)) << 8) <= 1 << 36


# Random banks

def random_digit(rng, lo, hi):
    if rng.random() < 0.25:
        # zero digit, with junk in the low bits that must be ignored
        return rng.randrange(0, 0x80) & rng.choice([0x00, 0x5F, 0x7F])
    return 0x80 | (0x40 if rng.random() < 0.5 else 0) | (rng.randint(lo, hi) & 0x3F)


def random_word(rng, lo, hi):
    return sum(random_digit(rng, lo, hi) << (8 * i) for i in range(3))


def random_bank(rng, code, wild=False, loud=False):
    base = rng.randint(0, 6)
    sigma = [min(15, max(0, base + (rng.randint(0, 15) if wild else rng.randint(-1, 2)) * i))
             for i in range(4)]
    cfg = code | sum(s << (8 + 4 * i) for i, s in enumerate(sigma))
    cfg |= rng.choice([0, 0xF0000000, 0x000000F0]) if wild else 0
    kc = [random_word(rng, 1, 4 if wild else 3), random_word(rng, 3, 12)]
    d = [random_word(rng, 5, 16) for _ in range(4)]
    low = -3 if loud else (1 if wild else 3)
    a = [random_word(rng, low, 14) for _ in range(4)]
    b = [random_word(rng, low, 14) for _ in range(4)]
    return Bank(cfg, kc, d, a, b)


def binding(res):
    """Which conditions fail one step above the chosen e: F, R, and m for the 2^20 margin."""
    sf, sg, sr, sh = res["sums"]
    e = res["thr"].bit_length() - 19
    if e == E_MAX:
        return ""
    tags = "" if state_rule(sf, sg, e + 1) else "F"
    if not base_rule(sr, sh, e + 1):
        bare = (sr << (e + 9)) + (3 * sh << 8) <= 1 << 36
        tags += "m" if bare else "R"
    return tags


def word_of(digit_list):
    return sum((0x80 | (0x40 if sign < 0 else 0) | (position & 0x3F)) << (8 * slot)
               for slot, (sign, position) in enumerate(digit_list))


def margin_bank():
    """Order 2 at a quarter of the rate with a_1 = 18.25 and b_1 = 0.

    F is the identity, so the state rule never binds. The base side at e = 5
    is 56 a_1 = 1022 without the 2^20 term and 1026 with it, so only that term
    keeps the threshold at e = 4. Random draws hit this window too rarely.
    """
    a = [word_of([(1, -3), (1, 0), (1, 3)]), 0, 0, 0]
    return Bank(0, [0, 0], [0] * 4, a, [0] * 4)


def pick_bank(rng, code, want):
    """Draw banks until one gives the wanted outcome: ok, rbind, margin, range, threshold or sum."""
    for attempt in range(200000):
        loud = want in ("rbind", "margin")
        bank = random_bank(rng, code, wild=(want in ("range", "threshold", "sum") and attempt % 2 == 1),
                           loud=loud)
        res = prepare(bank)
        if res["unspecified"]:
            continue
        if want == "ok" and not res["error"]:
            return bank, res
        if want == "rbind" and not res["error"] and binding(res) == "R":
            return bank, res
        if want == "margin" and not res["error"] and binding(res) == "m":
            return bank, res
        if want == "range" and res["cause"] == CAUSE_RANGE:
            return bank, res
        if want == "sum" and res["cause"] == CAUSE_INPUT_SUM:
            return bank, res
        if want == "threshold" and res["cause"] == CAUSE_NO_EXPONENT:
            constants_in_range = all(
                fits(v, K_W) for rows in (res["f"], res["r"], res["g"]) for row in rows for v in row
            ) and all(fits(v, K_W) for v in res["h"])
            if constants_in_range:
                return bank, res
    raise RuntimeError(f"no bank found for {want} at order code {code}")


def word_list(res):
    words = []
    for i in range(STATES):
        words += res["f"][i]
    for k in range(STATES):
        words += res["r"][k]
    for j in range(STATES):
        words += res["g"][j]
    words += res["h"]
    return [w & ((1 << K_W) - 1) for w in words]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="vectors.hex")
    parser.add_argument("--per-order", type=int, default=2)
    parser.add_argument("--refused", type=int, default=0,
                        help="banks refused by the input sum, each followed by a good one")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = []
    for code in range(4):
        for _ in range(args.per_order):
            cases.append(("ok",) + pick_bank(rng, code, "ok"))
    cases.append(("rbind",) + pick_bank(rng, rng.randint(1, 3), "rbind"))
    cases.append(("margin", margin_bank(), prepare(margin_bank())))
    cases.append(("range",) + pick_bank(rng, rng.randint(1, 3), "range"))
    cases.append(("threshold",) + pick_bank(rng, rng.randint(0, 3), "threshold"))
    cases.append(("ok",) + pick_bank(rng, 3, "ok"))
    for _ in range(args.refused):
        cases.append(("sum",) + pick_bank(rng, rng.randint(0, 3), "sum"))
        cases.append(("ok",) + pick_bank(rng, rng.randint(0, 3), "ok"))

    with open(args.out, "w") as out:
        out.write(f"{len(cases)}\n")
        for number, (kind, bank, res) in enumerate(cases):
            target = (number + args.seed) % 2
            fields = [bank.cfg] + bank.kc + bank.d + bank.a + bank.b
            out.write(f"{target:x} {int(res['error']):x} {(res['thr'] or 0):x} {res['mask']:x} "
                      f"{res['cause']:x}\n")
            out.write(" ".join(f"{v:x}" for v in fields) + "\n")
            out.write(" ".join(f"{v:x}" for v in word_list(res)) + "\n")
            print(f"case {number}: {kind} {binding(res) if res['thr'] else ''} order {2 * bank.m} set {target} "
                  f"error {int(res['error'])} cause {res['cause']} thr {res['thr']} sums {res['sums']}")


if __name__ == "__main__":
    main()
