#!/usr/bin/env python3
"""Cycle vectors for the hk_lf + hk_stab testbench, expected values from hkmodel.loop."""

import argparse
import math
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))

from hkmodel import loop  # noqa: E402

# Bank images (CFG KC0 KC1 D0-3 A0-3 B0-3) from the shared bank points
BANKS = {
    "o2": "00000300 00c98482 00d28eca 00dcd995 00000000 00000000 00000000 "
          "00c8c6c3 00000000 00000000 00000000 00c885c1 00000000 00000000 00000000",
    "o4": "00006201 00c98482 00d28eca 00dcd995 00dcd995 00000000 00000000 "
          "00cb86c3 008684c1 00000000 00000000 00c6c4c2 009f9c9a 00000000 00000000",
    "o6": "000d7302 0084c280 00cd8ac8 00d5d4cf 00d5d4cf 00d5d4cf 00000000 "
          "008784c1 008ec7c3 00c8c381 00000000 00cac8c1 008c8a86 00c7c581 00000000",
    "o8": "00c73103 00c98482 00d28eca 00dcd995 00dcd995 00dcd995 00dcd995 "
          "008886c3 008684c2 00c8c583 00c6c381 008ac5c2 00ccc987 008a8882 00009fd9",
}
CENTER = {"o2": 0.3, "o4": 0.3, "o6": 0.4, "o8": 0.3}

X_MAX = (1 << 19) - 1


def bank_image(name):
    words = [int(w, 16) for w in BANKS[name].split()]
    return dict(zip(loop.BANK_FIELDS, words))


class FixedDither:
    """Replaces the model's dither source with the values the testbench drives."""

    def __init__(self, table):
        self.table = table

    def value(self, t):
        return self.table.get(t, 0)


class Case:
    def __init__(self, args):
        self.rng = random.Random(args.seed)
        self.args = args
        self.model = loop.LoopModel(seed=1)
        self.model.dither_enable = True
        self.model.dither_level = 0
        self.dither = {}
        self.model.dither_source = FixedDither(self.dither)
        self.x = {}
        self.swap = {}
        self.active_after = {}
        self.lines = []
        self.t_out = 0
        self.t0 = 0
        self.last_swap = -1000
        self.overloads = 0
        self.swaps = 0
        self.overload_blocks = []
        self.stats = {"overload with swap at lane 0": 0, "overload and swap in one block": 0,
                      "load with swap one stage before the port": 0,
                      "load with swap at the port": 0, "loads": 0}
        self.restart_counts = {}
        self.base_peak = 0

    # Constant sets
    def prepare_set(self, index, name):
        image = bank_image(name)
        cset = loop.prepare(image)
        self.model.sets[index] = loop._Prepared(cset)
        words = [index] + [image[field] for field in loop.BANK_FIELDS]
        self.lines.append("P " + " ".join(str(w) for w in words))

    def write_set(self, index, name):
        if name == "h-only":
            # Hand-made set without states. With taps of alternating sign and
            # x at half the sample rate every x term of a base adds up, which
            # takes the base past the overload limit with no state to flag first.
            cset = loop.ConstSet()
            cset.h[:] = [self.args.h_word * (-1) ** t for t in range(len(cset.h))]
        elif name:
            cset = loop.prepare(bank_image(name))
            assert not cset.error, name
        else:
            cset = loop.ConstSet()
        self.model.sets[index] = loop._Prepared(cset)
        words = [index, int(cset.thr), int(cset.mask)]
        words += [int(v) for v in cset.f.ravel()]
        words += [int(v) for v in cset.r.ravel()]
        words += [int(v) for v in cset.g.ravel()]
        words += [int(v) for v in cset.h]
        self.lines.append("K " + " ".join(str(w) for w in words))

    # Stimulus
    def x_block(self, n):
        args = self.args
        out = []
        for k in range(4):
            t = 4 * n + k
            v = args.amp * math.cos(2 * math.pi * args.freq * t + 0.3)
            if self.burst_on(n):
                v += self.rng.uniform(-args.burst, args.burst)
            out.append(max(-X_MAX, min(X_MAX, int(round(v * (1 << 18))))))
        return out

    def burst_on(self, n):
        period = self.args.burst_period
        return period > 0 and (n % period) < self.args.burst_len

    def run_model(self, n):
        if n not in self.x:
            self.x[n] = [0, 0, 0, 0]
        y4 = self.model.run_block(self.x[n], swap_lane=self.swap.get(n))
        self.active_after[n] = self.model.active
        kinds = [kind for _, kind in self.model.last.restarts]
        # An overload flagged on block n restarts lane 0 of block n + 2, which has the same parity
        for lane, kind in self.model.last.restarts:
            if kind in ("overload", "swap"):
                key = f"{kind} restart at lane {lane} of an {'odd' if n % 2 else 'even'} block"
                self.restart_counts[key] = self.restart_counts.get(key, 0) + 1
        if "overload" in kinds and "swap" in kinds:
            lanes = [lane for lane, kind in self.model.last.restarts if kind == "swap"]
            self.stats["overload with swap at lane 0" if lanes[0] == 0 else "overload and swap in one block"] += 1
        return y4, self.model.last

    def cycle(self, restart, swap_lane):
        p = self.t_out // 4
        # D = 7 input
        n7 = p + 7
        if restart:
            x7, swap_lane = [0, 0, 0, 0], None
        else:
            x7 = self.x_block(n7)
        self.x[n7] = x7
        if swap_lane is not None:
            self.swap[n7] = swap_lane
        # D = 3 dither, zero below the origin
        n3 = p + 3
        d4 = []
        for k in range(4):
            t = 4 * n3 + k
            d = 0
            if t >= self.t0 + 16 and self.args.dither:
                d = self.rng.randint(-128, 127) << self.args.dither
            self.dither[t] = d
            d4.append(d)
        # D = 2 expected
        y4, view = self.run_model(p + 2)
        if view.valid:
            base = list(view.base)
            self.base_peak = max([self.base_peak] + [abs(b) for b in base])
            offs = list(view.offsets)
        else:
            base = [0] * 4
            offs = [0] * 14
        state_valid = (p + 2) % 2 == 0
        if view.state is not None:
            state = list(view.state)
        else:
            state = [0] * 8
        if view.state_flag or view.base_flag:
            self.overloads += 1
            self.overload_blocks.append(p + 4)
        ybits = [1 if v > 0 else 0 for v in y4]
        words = [p & 1, int(restart)] + x7 + [int(swap_lane is not None), swap_lane or 0] + d4
        words += base + offs + [int(state_valid)] + state + ybits
        self.lines.append("C " + " ".join(str(w) for w in words))
        self.t_out += 4

    def start(self, t0):
        self.t0 = t0
        self.t_out = t0
        self.x = {}
        self.swap = {}
        self.dither.clear()
        # Blocks at D = 0 and D = 1 in the first cycle are never compared
        self.run_model(t0 // 4)
        self.run_model(t0 // 4 + 1)

    def load(self, v):
        p = self.t_out // 4 - 1
        if p + 1 in self.swap:
            self.stats["load with swap one stage before the port"] += 1
        if p in self.swap:
            self.stats["load with swap at the port"] += 1
        # The model ran up to D = 2 of the last cycle, but the set that
        # persists is the one after the block that was at D = 0
        self.model.active = self.active_after[self.t_out // 4 - 1]
        self.model.load(v)
        self.stats["loads"] += 1
        self.model.dither_source = FixedDither(self.dither)
        self.start(v)


def build(args, swap_at=None):
    swap_at = swap_at or {}
    case = Case(args)
    rng = case.rng
    case.start(0)
    case.write_set(0, "")
    if args.prep:
        case.prepare_set(1, args.prep)
    elif args.bank1:
        case.write_set(1, args.bank1)
    loads = set(args.load)
    lane_cycle = 0
    late_load = 0
    for cycle in range(args.cycles):
        swap_lane = None
        n7 = case.t_out // 4 + 7
        # Swaps at least 16 blocks apart, optionally cycling through the lanes
        if (args.swap_every and cycle >= max(4, args.swap_start) and n7 - case.last_swap >= args.swap_every
                and case.swaps < args.swap_limit):
            if args.swap_lanes == "cycle":
                swap_lane = lane_cycle % 4
                lane_cycle += 1
            else:
                swap_lane = rng.randrange(4)
            case.last_swap = n7
            case.swaps += 1
            # Now and then load while the swap is one stage before or at the lane port
            if args.swap_then_load and case.swaps % args.swap_then_load == 0:
                loads.add(cycle + 6 + late_load % 2)
                late_load += 1
        if n7 in swap_at:
            swap_lane = swap_at[n7]
            case.swaps += 1
        restart = cycle in loads
        if restart and swap_lane is not None:
            swap_lane = None
        case.cycle(restart, swap_lane)
        if restart:
            v = (rng.randrange(1 << 20)) * 16
            case.load(v)
            case.last_swap = -1000
        # Rewrite the inactive set once every swap has left the pipeline
        if args.bank0 and cycle == args.bank0_cycle:
            case.write_set(1 - case.model.active, args.bank0)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=2000)
    parser.add_argument("--bank1", default="o2", help="bank name, or h-only")
    parser.add_argument("--h-word", type=int, default=1 << 21, help="h tap magnitude of the h-only set")
    parser.add_argument("--bank0", default="")
    parser.add_argument("--prep", default="")
    parser.add_argument("--swap-start", type=int, default=0)
    parser.add_argument("--bank0-cycle", type=int, default=-1)
    parser.add_argument("--amp", type=float, default=0.4)
    parser.add_argument("--freq", type=float, default=0.3)
    parser.add_argument("--burst", type=float, default=0.0)
    parser.add_argument("--burst-period", type=int, default=0)
    parser.add_argument("--burst-len", type=int, default=0)
    parser.add_argument("--dither", type=int, default=6)
    parser.add_argument("--swap-every", type=int, default=0)
    parser.add_argument("--swap-lanes", default="random")
    parser.add_argument("--swap-limit", type=int, default=1 << 30)
    parser.add_argument("--load", type=int, action="append", default=[])
    parser.add_argument("--swap-then-load", type=int, default=0)
    parser.add_argument("--overload-swaps", type=int, default=0)
    args = parser.parse_args()
    case = build(args)
    # Place swaps on overload restarts one at a time. A swap changes nothing
    # before its own sample, so the coincidences placed earlier still hold.
    swap_at = {}
    lane = 0
    for _ in range(args.overload_swaps):
        last = max(swap_at, default=0)
        later = [n for n in case.overload_blocks if n >= last + 17 and n >= 40]
        if not later:
            break
        swap_at[later[0]] = lane % 4
        lane += 1
        case = build(args, swap_at)
    pathlib.Path(args.out).write_text("\n".join(case.lines) + "\nE\n")
    print(f"cycles {args.cycles} overload cycles {case.overloads} swaps {case.swaps}"
          f" largest base magnitude {case.base_peak}")
    for name, count in case.stats.items():
        print(f"{name}: {count}")
    for name in sorted(case.restart_counts):
        print(f"{name}: {case.restart_counts[name]}")


if __name__ == "__main__":
    main()
