#!/usr/bin/env python3
"""Stimulus and expected values of one loop unit test, from the loop model."""

import argparse
import math
import pathlib
import random
import sys
import zlib
from dataclasses import dataclass, field

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hkmodel import loop  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
PREP_GAP = 4200
QUIET = 12
X_ONE = 1 << 18
X_MAX = (1 << 19) - 1
X_MIN = -(1 << 19)

# Bank record of the text files and banks.hex: the single-band words, then KC2 and KC3.
# The band bit of resonator i + 1 is bit 24 of D_i.
BAND_BIT = 24
BANK_RECORD = [name for name in loop.BANK_FIELDS if name not in ("KC2", "KC3")] + ["KC2", "KC3"]


def read_banks(name):
    banks = []
    for line in (CASES / name).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        parts = line.split()
        image = {name: int(value, 16) for name, value in zip(BANK_RECORD, parts[1:])}
        banks.append((parts[0], image))
    return banks


def bank_center(name):
    try:
        return float(name.split("_")[1])
    except (IndexError, ValueError):
        return 0.25


@dataclass
class Segment:
    t0: int
    cycles: int
    reset: bool = False
    swaps: dict = field(default_factory=dict)
    dithers: dict = field(default_factory=dict)
    preps: dict = field(default_factory=dict)
    level: object = None
    frequency: object = None
    noise: float = 0.0
    on_flag: object = None
    waveform: object = None


def bank_order(image):
    return 2 * ((image.get("CFG", 0) & 3) + 1)


class Case:
    def __init__(self, seed, resonators=loop.MAX_RES):
        self.rng = random.Random(seed)
        self.seed_word = self.rng.randrange(1, 1 << 31)
        self.resonators = resonators
        self.banks = []
        self.pools = {}
        for pool, name in (("points", "loop_banks_points.txt"), ("random", "loop_banks_random.txt"),
                           ("error", "loop_banks_error.txt")):
            first = len(self.banks)
            self.banks.extend(read_banks(name))
            self.pools[pool] = list(range(first, len(self.banks)))
        # A reduced loop draws from the banks it can run whole. The orders above
        # are used on purpose only, by plans that name them.
        self.pools["higher"] = [i for i in self.pools["random"]
                                if bank_order(self.banks[i][1]) > 2 * resonators]
        for pool in ("points", "random"):
            self.pools[pool] = [i for i in self.pools[pool]
                                if bank_order(self.banks[i][1]) <= 2 * resonators]
        if not self.pools["points"]:
            # No test point is of order 2, so the random banks stand in
            self.pools["points"] = list(self.pools["random"])
        # Dual-band banks of the bank files, if there are any
        first = len(self.banks)
        for path in sorted(CASES.glob("loop_banks_dual*.txt")):
            self.banks.extend(read_banks(path.name))
        self.pools["dual"] = [i for i in range(first, len(self.banks))
                              if bank_order(self.banks[i][1]) <= 2 * resonators]
        self.segments = []
        self.phase = self.rng.uniform(0, 2 * math.pi)

    def pick(self, pool):
        return self.rng.choice(self.pools[pool])

    def add(self, seg, load=False):
        seg.reset = not load
        self.segments.append(seg)
        return seg

    # Stimulus

    def x_block(self, index, segment, n):
        first = segment.t0 // 4
        if n < first + 7:
            return [0, 0, 0, 0]
        if segment.waveform:
            return segment.waveform(n)
        out = []
        amplitude = segment.level(index, n) if segment.level else 0.3
        freq = segment.frequency(index, n) if segment.frequency else 0.25
        for k in range(4):
            t = 4 * (n - first) + k
            value = amplitude * math.cos(2 * math.pi * freq * t + self.phase)
            if segment.noise:
                value += self.rng.uniform(-segment.noise, segment.noise)
            out.append(max(X_MIN, min(X_MAX, int(round(value * X_ONE)))))
        return out

    # Model run

    def run(self):
        self.views = {}
        self.flags = []
        for index, segment in enumerate(self.segments):
            if segment.reset:
                model = loop.LoopModel(seed=1, resonators=self.resonators)
            else:
                # Settings are those at the lane port in the last cycle, so a
                # dither command of the blocks still in the pipeline is undone.
                model.dither_enable, model.dither_level, model.active = lane_port_setting
                model.seed = self.seed_word
                model.load(segment.t0)
            first = segment.t0 // 4
            last = first + segment.cycles - 1 + 2
            for n in range(first, last + 1):
                cycle = n - 2 - first
                if cycle in segment.preps:
                    bank_index = segment.preps[cycle]
                    set_index = 1 - model.active
                    cset = model.prepare(self.banks[bank_index][1], set_index)
                    segment.preps[cycle] = (bank_index, set_index, cset.error)
                x4 = self.x_block(index, segment, n)
                y4 = model.run_block(x4, swap_lane=segment.swaps.get(n),
                                     dither=segment.dithers.get(n))
                view = model.last
                if view.state is not None and any(view.state[2 * self.resonators:]):
                    raise ValueError(f"block {n}: state above resonator {self.resonators} in use")
                view.x = x4
                view.y = y4
                self.views[(index, n)] = view
                if n == last - 2:
                    lane_port_setting = (model.dither_enable, model.dither_level, model.active)
                if view.state_flag or view.base_flag:
                    self.flags.append((index, n))
                    if segment.on_flag:
                        segment.on_flag(self, index, segment, n)

    # Files

    def write(self, out):
        stim = []
        expect = []
        for index, segment in enumerate(self.segments):
            first = segment.t0 // 4
            ends = index + 1 < len(self.segments)
            loads_next = ends and not self.segments[index + 1].reset
            for c in range(segment.cycles):
                b = first + c
                stim.append(self._stim_word(index, segment, b, c, loads_next))
                expect.append(self._expect_word(index, segment, b, c, ends))
        (out / "stim.hex").write_text("\n".join(f"{w:026x}" for w in stim) + "\n")
        (out / "expect.hex").write_text("\n".join(f"{w:0128x}" for w in expect) + "\n")
        bank_words = []
        for _, image in self.banks:
            bank_words.extend(image.get(name, 0) for name in BANK_RECORD)
            bank_words.append(int(loop.prepare(image, self.resonators).error))
        (out / "banks.hex").write_text("\n".join(f"{w:08x}" for w in bank_words) + "\n")
        params = [len(stim), self.seed_word, len(self.banks), len(self.flags)]
        (out / "params.hex").write_text("\n".join(f"{w:016x}" for w in params) + "\n")

    def _stim_word(self, index, segment, b, c, loads_next):
        # x 79:0, phase 80, restart 81, swap 84:82, dither 92:85, prep 102:93, reset 103
        word = 0
        x4 = self.views[(index, b + 7)].x if (index, b + 7) in self.views else \
            self.x_block(index, segment, b + 7)
        for k in range(4):
            word |= (x4[k] & 0xFFFFF) << (20 * k)
        word |= (b & 1) << 80
        if loads_next and c == segment.cycles - 1:
            word |= 1 << 81
        if segment.reset and c == 0 and index > 0:
            word |= 1 << 103
        if b + 7 in segment.swaps:
            word |= 1 << 82 | segment.swaps[b + 7] << 83
        if b + 4 in segment.dithers:
            lane, enable, level = segment.dithers[b + 4]
            word |= 1 << 85 | lane << 86 | int(enable) << 88 | level << 89
        if c in segment.preps:
            bank_index, set_index, _ = segment.preps[c]
            word |= 1 << 93 | set_index << 94 | bank_index << 95
        return word

    def _expect_word(self, index, segment, b, c, loads_next):
        # decisions 4:0, overload 6:5, don't care 7, valid 9:8, bases 131:16,
        # state 343:136, dither 423:344, dither valid 424, block 511:448
        word = 0
        dec = self.views.get((index, b + 1))
        if dec is not None and dec.valid:
            for k in range(4):
                word |= (1 if dec.y[k] > 0 else 0) << k
            word |= 1 << 4
        prev = self.views.get((index, b + 1))
        if prev is not None and (prev.state_flag or prev.base_flag):
            word |= 1 << 5
        cur = self.views.get((index, b + 2))
        if cur is not None and (cur.state_flag or cur.base_flag):
            word |= 1 << 6
        if c < 2 or (loads_next and c >= segment.cycles - 2):
            word |= 1 << 7
        if cur is not None and cur.valid:
            if cur.state is not None:
                word |= 1 << 8
                for l in range(8):
                    word |= (cur.state[l] & ((1 << loop.S_W) - 1)) << (136 + loop.S_W * l)
            word |= 1 << 9
            for k in range(4):
                word |= (cur.base[k] & ((1 << loop.B_W) - 1)) << (16 + loop.B_W * k)
        dith = self.views.get((index, b + 3))
        if dith is not None:
            word |= 1 << 424
            for k in range(4):
                word |= (dith.dither[k] & ((1 << 20) - 1)) << (344 + 20 * k)
        word |= ((b + 1) & ((1 << 64) - 1)) << 448
        return word


# Test plans

def plan_zero(case):
    seg = case.add(Segment(0, 3000, noise=1.3, level=lambda s, n: 0.0))
    for n in range(40, seg.cycles - QUIET, 53):
        seg.dithers[n] = (case.rng.randrange(4), case.rng.random() < 0.7, case.rng.randrange(12))


def _swap_chain(case, seg, bank_order, lanes, start=10):
    cycle = start
    for bank_index, lane in zip(bank_order, lanes):
        seg.preps[cycle] = bank_index
        swap_block = seg.t0 // 4 + cycle + PREP_GAP + 7
        seg.swaps[swap_block] = lane
        cycle += PREP_GAP + 20
    return cycle


def _center_schedule(case, seg, bank_order):
    starts = sorted(seg.swaps)
    centers = [bank_center(case.banks[i][0]) for i in bank_order]

    def frequency(index, n):
        value = 0.25
        for block, center in zip(starts, centers):
            if n >= block:
                value = center
        return value
    return frequency


def plan_random_banks(case, count="2", pool=None):
    order = case.rng.sample(pool or case.pools["random"], int(count))
    lanes = [case.rng.randrange(4) for _ in order]
    seg = case.add(Segment(0, 0))
    end = _swap_chain(case, seg, order, lanes)
    seg.cycles = end + 1500
    for n in range(100, seg.cycles - QUIET, 211):
        seg.dithers[n] = (case.rng.randrange(4), case.rng.random() < 0.5, case.rng.randrange(7))
    seg.frequency = _center_schedule(case, seg, order)
    levels = [case.rng.uniform(0.05, 0.6) for _ in range(seg.cycles // 1000 + 2)]
    seg.level = lambda s, n: levels[min(n // 1000, len(levels) - 1)]


def plan_higher_banks(case, count="1"):
    """Banks above the order of a reduced loop, which runs their first resonators."""
    ready = [i for i in case.pools["higher"]
             if not loop.prepare(case.banks[i][1], case.resonators).error]
    plan_random_banks(case, count, ready)


def plan_edge_banks(case):
    edges = [i for i in case.pools["random"]
             if not 0.05 <= bank_center(case.banks[i][0]) <= 0.45]
    plan_random_banks(case, str(len(edges)), edges)


def _second_center(case, bands):
    """A random bank of order 4 or more with KC2 and KC3 taken from another bank's center.

    bands gives the band bits as a function of the resonator count, or None for a
    count it does not take. The bank is drawn again until the model prepares it
    without error.
    """
    for _ in range(1000):
        name, first = case.banks[case.pick("random")]
        second = case.banks[case.pick("random")][1]
        m = (first.get("CFG", 0) & 3) + 1
        chosen = bands(m) if m >= 2 else None
        if chosen is None:
            continue
        image = dict(first, KC2=second.get("KC0", 0), KC3=second.get("KC1", 0))
        for i, band in enumerate(chosen):
            image[f"D{i}"] = image.get(f"D{i}", 0) | band << BAND_BIT
        if not loop.prepare(image, case.resonators).error:
            case.banks.append((f"dual_{name}", image))
            return len(case.banks) - 1
    raise RuntimeError("no bank with a second center prepares")


def plan_dual_banks(case, count="2"):
    """Dual-band banks with both bands in use, and banks whose used band bits are all zero.

    The banks with the second center unused carry KC2 and KC3 and a band bit on an
    unused resonator, which must change nothing.
    """
    def mixed(m):
        while True:
            bands = [case.rng.randint(0, 1) for _ in range(m)]
            if 0 < sum(bands) < m:
                return bands

    order = [_second_center(case, mixed) for _ in range(int(count))]
    order.append(_second_center(case, lambda m: [0] * m + [1] * (4 - m) if m < 4 else None))
    ready = [i for i in case.pools["dual"] if not loop.prepare(case.banks[i][1], case.resonators).error]
    order += case.rng.sample(ready, min(int(count), len(ready)))
    case.rng.shuffle(order)
    plan_random_banks(case, str(len(order)), order)


def plan_swap_lanes(case, *lanes):
    lanes = [int(lane) for lane in lanes] or [0, 1, 2, 3]
    first, second = case.rng.sample(case.pools["points"], 2)
    order = [(first, second)[i % 2] for i in range(len(lanes))]
    seg = case.add(Segment(0, 0, level=lambda s, n: 0.4))
    end = _swap_chain(case, seg, order, lanes)
    seg.cycles = end + 600
    seg.frequency = _center_schedule(case, seg, order)


def plan_dither(case):
    bank_index = case.pick("points")
    seg = case.add(Segment(0, 0, level=lambda s, n: 0.3))
    end = _swap_chain(case, seg, [bank_index], [1])
    seg.cycles = end + 3000
    step = 0
    for n in range(30, seg.cycles - QUIET, 67):
        seg.dithers[n] = (step % 4, step % 5 != 4, (step * 5) % 12)
        step += 1
    seg.frequency = _center_schedule(case, seg, [bank_index])


def plan_overload(case):
    bank_index = case.pick("points")
    seg = case.add(Segment(0, 0))
    end = _swap_chain(case, seg, [bank_index], [0])
    seg.cycles = end + 5000
    seg.frequency = _center_schedule(case, seg, [bank_index])
    seg.level = lambda s, n: 0.3 if n < end else min(2.2, 0.3 + (n - end) / 2000)


def _rule_use(image, resonators):
    """Largest share of its bound that a bank's threshold rule uses, state or base."""
    cset = loop.prepare(image, resonators)
    if cset.error:
        return None
    scale = cset.thr / (1 << loop.FRAC)
    state = abs(cset.f).sum(axis=1).max() * scale + 3 * abs(cset.g).sum(axis=0).max()
    base = abs(cset.r).sum(axis=1).max() * scale + 3 * abs(cset.h).sum() + (1 << 20)
    return max(state / loop.STATE_BOUND, base / loop.BASE_BOUND)


def plan_full_scale(case):
    """Every x at +2 or -2 with dither at level 11, on the bank that uses most of its bound."""
    ready = [(_rule_use(case.banks[i][1], case.resonators), i)
             for i in case.pools["points"] + case.pools["random"]]
    share, bank_index = max(item for item in ready if item[0] is not None)
    center = bank_center(case.banks[bank_index][0])
    print(f"full_scale: {case.banks[bank_index][0]} uses {share:.1%} of its bound")
    seg = case.add(Segment(0, 0))
    end = _swap_chain(case, seg, [bank_index], [0])
    seg.cycles = end + 6000
    seg.dithers[end] = (0, True, 11)
    seg.level = lambda s, n: 0.3 if n < end else 8.0
    seg.frequency = lambda s, n: center if n < end + 3000 else 0.25 + 0.2 * math.sin(n / 300)


def plan_overload_swap(case, *lanes):
    """Bank swaps placed on overload restarts: lane 0 meets, lanes 1-3 follow."""
    lanes = [int(lane) for lane in lanes] or [0, 1, 2, 3]
    group = case.rng.randrange(len(case.pools["points"]) // 3)
    first, second = case.rng.sample(case.pools["points"][3 * group:3 * group + 3], 2)
    seg = case.add(Segment(0, 0))
    end = _swap_chain(case, seg, [first], [0])
    state = {"ready_cycle": end, "done": 0}
    seg.preps[end] = second
    seg.cycles = end + len(lanes) * (PREP_GAP + 200) + 600
    seg.frequency = lambda s, n: bank_center(case.banks[first][0])
    seg.level = lambda s, n: 0.3 if n < end + 100 else 1.8

    def on_flag(case, index, segment, n):
        cycle = n - 2 - segment.t0 // 4
        if state["done"] >= len(lanes) or cycle < state["ready_cycle"] + PREP_GAP:
            return
        if n + 2 in segment.swaps or cycle + 4 > segment.cycles - QUIET:
            return
        segment.swaps[n + 2] = lanes[state["done"]]
        state["done"] += 1
        state["ready_cycle"] = cycle + 20
        if state["done"] < len(lanes):
            segment.preps[cycle + 20] = second if state["done"] % 2 == 0 else first
    seg.on_flag = on_flag


def plan_recovery(case):
    """The input of snr_recovery from the swap on: a tone with overload bursts, without dither.

    The bank and x come from the SNR script, so both tests run the same
    schedule, here with the bound checkers.
    """
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "snr"))
    import snr_run

    run = snr_run.plan_recovery()[0]
    image = snr_run.case_by_label(run["case"]).image
    case.banks.append((run["case"], image))
    x = [int(value) for value in run["x"]]
    seg = case.add(Segment(0, 0))
    _swap_chain(case, seg, [len(case.banks) - 1], [0])
    swap_block = next(iter(seg.swaps))
    blocks = len(x) // 4
    seg.cycles = swap_block + blocks + 10 - seg.t0 // 4

    def waveform(n):
        block = n - swap_block
        return x[4 * block:4 * block + 4] if 0 <= block < blocks else [0, 0, 0, 0]
    seg.waveform = waveform


def plan_load(case):
    bank_index = case.pick("random")
    center = bank_center(case.banks[bank_index][0])
    settings = dict(level=lambda s, n: 0.4, frequency=lambda s, n: center)
    seg = case.add(Segment(0, 0, **settings))
    end = _swap_chain(case, seg, [bank_index], [2])
    seg.dithers[end] = (1, True, 4)
    seg.cycles = end + 800
    case.add(Segment(16 * case.rng.randrange(1, 1 << 36), 900, **settings), load=True)
    case.add(Segment(16 * case.rng.randrange(0, 1 << 20), 900, **settings), load=True)


def plan_load_edge(case):
    """Dither commands in the last cycles before a load: the late one is undone."""
    seg = case.add(Segment(0, 600, level=lambda s, n: 0.3))
    last = seg.cycles - 1
    seg.dithers[last - 20] = (0, True, 3)
    seg.dithers[last] = (2, True, 9)
    seg.dithers[last + 2] = (1, False, 0)
    case.add(Segment(16 * case.rng.randrange(1, 1 << 30), 600, level=lambda s, n: 0.3), load=True)
    seg = case.add(Segment(16 * case.rng.randrange(1, 1 << 30), 600, level=lambda s, n: 0.3),
                   load=True)
    first = seg.t0 // 4
    seg.dithers[first + 300] = (0, False, 0)
    seg.dithers[first + 599 + 3] = (3, True, 5)
    case.add(Segment(0, 600, level=lambda s, n: 0.3), load=True)


def plan_load_swap_edge(case):
    """Swaps still in the pipeline at a load are undone, so the zero set stays active."""
    settings = dict(level=lambda s, n: 0.3, frequency=lambda s, n: 0.3)
    seg = case.add(Segment(0, 10 + PREP_GAP + 40, **settings))
    seg.preps[10] = case.pick("points")
    seg.swaps[seg.cycles] = 1
    seg = case.add(Segment(16 * case.rng.randrange(1, 1 << 30), 10 + PREP_GAP + 40, **settings),
                   load=True)
    seg.preps[10] = case.pick("points")
    seg.swaps[seg.t0 // 4 + seg.cycles + 3] = 2
    case.add(Segment(16 * case.rng.randrange(1, 1 << 30), 600, **settings), load=True)


def plan_prep(case):
    seg = case.add(Segment(0, 0, noise=1.0, level=lambda s, n: 0.0))
    cycle = 10
    for i in case.pools["error"]:
        seg.preps[cycle] = i
        cycle += PREP_GAP
    seg.cycles = cycle + 200


PLANS = {
    "zero": plan_zero,
    "random_banks": plan_random_banks,
    "edge_banks": plan_edge_banks,
    "dual_banks": plan_dual_banks,
    "higher_banks": plan_higher_banks,
    "swap_lanes": plan_swap_lanes,
    "dither": plan_dither,
    "overload": plan_overload,
    "overload_swap": plan_overload_swap,
    "recovery": plan_recovery,
    "full_scale": plan_full_scale,
    "load": plan_load,
    "load_edge": plan_load_edge,
    "load_swap_edge": plan_load_swap_edge,
    "prep": plan_prep,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True,
                        help="plans run one after another with a reset between them, each "
                             "with its arguments after colons, for example zero,swap_lanes:0:1")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--res", type=int, default=loop.MAX_RES,
                        help="resonator count of the loop under test")
    args = parser.parse_args()

    case = Case(args.seed * 7919 + zlib.crc32(args.test.encode()), args.res)
    for spec in args.test.split(","):
        name, *plan_args = spec.split(":")
        PLANS[name](case, *plan_args)
    case.run()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    case.write(out)
    restarts = sum(len(v.restarts) for v in case.views.values())
    print(f"{args.test} seed {args.seed}: {sum(s.cycles for s in case.segments)} cycles, "
          f"{len(case.flags)} overload flags, {restarts} restarts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
