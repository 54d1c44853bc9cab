#!/usr/bin/env python3
"""Stimulus and expected decisions of one slot-loop unit test, from the OSC1 model."""

import argparse
import math
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hkmodel import loop, osc  # noqa: E402
from hkmodel import oscfloat  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
BANK_FILES = ("loop_banks_points.txt", "loop_banks_random.txt")
D_LOOP = 7
D_DITHER = 4
OSC_SPACING = 64
LEVEL_MAX = 11


def read_banks():
    banks = {}
    for name in BANK_FILES:
        for line in (CASES / name).read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            parts = line.split()
            banks[parts[0]] = {field: int(value, 16)
                               for field, value in zip(loop.BANK_FIELDS, parts[1:])}
    return banks


class Runner:
    """Steps the model sample by sample and keeps what the testbench needs per sample."""

    def __init__(self, seed, sets):
        self.model = osc.OscModel(seed=seed)
        self.model.sets = sets
        self.records = {}
        self.segments = [[0, None, None]]
        self.events = {}
        self.last_osc = -OSC_SPACING

    # Scheduling, all times at or after the model's next sample

    def on_slot(self, t, slot):
        """First sample at or after t that belongs to slot, with N and t_sync as they are now."""
        while self.model.slot_of(t) != slot:
            t += 1
        return t

    def oscillator(self, t, slot, start):
        t = max(t, self.last_osc + OSC_SPACING)
        t = self.on_slot(t, slot)
        self.events.setdefault(t, {})["osc"] = (1 if start else 0, slot)
        self.last_osc = t
        return t

    def swap(self, t):
        self.events.setdefault(t, {})["swap"] = True

    def dither(self, t, enable, level):
        self.events.setdefault(t, {})["dither"] = (1 if enable else 0, level)

    # Running

    def run_to(self, end):
        model = self.model
        while model.t <= end:
            t = model.t
            kwargs = self.events.pop(t, {})
            clear = bool(model.slot_changes) and model.slot_changes[0][0] == t
            y = model.step(**kwargs)
            view = model.last
            osc_event = kwargs.get("osc")
            self.records[t] = {
                "y": y,
                "valid": view.valid,
                "slot": view.slot,
                "odd": view.round & 1,
                "running": sum(1 << s for s in range(osc.SLOTS) if model.running[s]),
                "load_valid": osc_event is not None,
                "load_run": osc_event[0] if osc_event else 0,
                "clear": clear,
                "swap": bool(kwargs.get("swap")),
                "dither": kwargs.get("dither"),
            }

    def write_slots(self, n):
        self.model.write_slots(n)

    def close(self):
        # N at the last sample and the slot-count changes still waiting, for
        # the samples that follow it into the pipeline and are flushed
        self.segments[-1][1] = self.model.t - 1
        self.segments[-1][2] = (self.model.slots, list(self.model.slot_changes))

    def load(self, v):
        """A load after the last sample stepped, which becomes the last on the lane port."""
        self.close()
        self.events = {}
        self.model.load(v)
        self.segments.append([v, None, None])
        self.last_osc = v - OSC_SPACING

    def finish(self):
        self.close()


def extrapolate(slots, t_sync, t):
    """A sample past the last one on the lane port, as the slot counter of hk_osc numbers it."""
    n, changes = slots
    clear = False
    for t_change, n_change in changes:
        if t >= t_change:
            n = n_change
            clear = t == t_change
    u = (t - t_sync) % (1 << 64)
    return {"y": 1, "valid": False, "slot": u % n, "odd": (u // n) & 1,
            "running": 0, "load_valid": False, "load_run": 0, "clear": clear, "swap": False,
            "dither": None}


def cycles(runner):
    """One line per cycle: the loop inputs of the cycle and the decision expected on qz_dec."""
    lines = []
    records = runner.records
    for index, (start, end, slots) in enumerate(runner.segments):
        last_segment = index == len(runner.segments) - 1
        for t_out in range(start, end + 1):
            ahead = t_out + D_LOOP
            rec = records.get(ahead) if ahead <= end else None
            if rec is None:
                rec = extrapolate(slots, start, ahead)
                rec["running"] = records[end]["running"]
            dith = records.get(t_out + D_DITHER) if t_out + D_DITHER <= end else None
            dith_cmd = dith["dither"] if dith else None
            port = records.get(t_out + 1) if t_out + 1 <= end else None
            check = port is not None and port["valid"]
            restart = (t_out == end) and not last_segment
            lines.append(" ".join(str(int(v)) for v in (
                restart, rec["swap"], dith_cmd is not None,
                dith_cmd[0] if dith_cmd else 0, dith_cmd[1] if dith_cmd else 0,
                rec["slot"], rec["odd"], rec["running"], rec["load_valid"], rec["load_run"],
                rec["clear"], check, 1 if (check and port["y"] > 0) else 0)))
    return lines


def set_words(cset):
    """Words of one slot set in the order the testbench reads them."""
    k_mask = (1 << loop.K_W) - 1
    o_mask = (1 << osc.OSC_W) - 1
    words = []
    words += [int(cset.f[i][l]) & k_mask for i in range(8) for l in range(10)]
    words += [int(cset.f[8 + i][8 + l]) & o_mask for i in range(2) for l in range(2)]
    words += [int(cset.r[k][l]) & k_mask for k in range(2) for l in range(10)]
    for g in (cset.g, cset.g_stop):
        words += [int(g[j][i]) & k_mask for j in range(2) for i in range(8)]
    words += [int(cset.g[j][8 + i]) & o_mask for j in range(2) for i in range(2)]
    for h in (cset.h, cset.h_stop):
        words += [int(h[t]) & k_mask for t in range(3)]
    words += [int(cset.l[i]) & k_mask for i in range(8)]
    words += [int(cset.l[8 + i]) & o_mask for i in range(2)]
    words += [int(cset.z[1]) & k_mask, int(cset.z[2]) & k_mask]
    words += [cset.ic1 & 0xFFFFF, cset.ic2 & 0xFFFFF]
    words += [cset.thr]
    return words


def write_sets(path, sets, seed):
    with open(path, "w") as handle:
        handle.write(f"{seed}\n")
        for b in range(2):
            handle.write(f"{sets[b][0].mask:x}\n")
            for s in range(osc.SLOTS):
                handle.write(" ".join(f"{w:x}" for w in set_words(sets[b][s])) + "\n")


# Scenarios

def tone(freq, amplitude, phase=math.pi / 2):
    return oscfloat.program_tone(freq, amplitude, phase)


PREPARED = {}


# Resonator count of the loop under test
RESONATORS = loop.MAX_RES


def prepared(banks, name, words):
    sets = osc.prepare(banks[name], words, RESONATORS)
    if sets[0].error:
        raise ValueError(f"bank {name} does not prepare")
    PREPARED[id(sets)] = (banks[name], words)
    return sets


def write_prep(path, sets):
    """Bank image and slot words of bank set 1, for a run through the real constant sets."""
    if id(sets[1]) not in PREPARED or any(cset.error for cset in sets[0]) or \
            any(int(cset.thr) != loop.RESET_THR or cset.mask for cset in sets[0]):
        raise ValueError("a preparation run needs the zero set in bank set 0")
    image, words = PREPARED[id(sets[1])]
    fields = [image.get(name, 0) for name in loop.BANK_FIELDS]
    slot_words = []
    for s in range(osc.SLOTS):
        regs = words[s] if s < len(words) else osc.SlotRegs()
        slot_words += [regs.k0, regs.k1, regs.ic1, regs.ic2]
    with open(path, "w") as handle:
        handle.write(" ".join(f"{w:x}" for w in fields + slot_words) + "\n")


def scenario(name, seed):
    rng = random.Random(seed)
    banks = read_banks()
    zero = osc.zero_sets()
    if name == "n1":
        sets = [zero, prepared(banks, "butter_0.3_0.02_4", [tone(0.3, 0.5)])]
        run = Runner(1, sets)
        run.swap(20)
        run.oscillator(200, 0, True)
        run.dither(900, True, 4)
        run.oscillator(1700, 0, False)
        run.oscillator(2100, 0, True)
        run.run_to(3000)
    elif name in ("n2", "n3"):
        n = 2 if name == "n2" else 3
        words = [tone(0.3, 0.5), tone(0.302, 0.3, 0.4), tone(0.298, 0.25, -2.0)]
        sets = [zero, prepared(banks, "butter_0.3_0.02_4", words)]
        run = Runner(1, sets)
        run.write_slots(n)
        run.run_to(16)
        run.swap(20)
        t = 100
        for s in range(n):
            t = run.oscillator(t, s, True)
        run.dither(1500, True, 3)
        t = run.oscillator(2500, n - 1, False)
        run.oscillator(t + 200, n - 1, True)
        run.oscillator(3400, 0, False)
        run.run_to(4200)
    elif name == "overload":
        # Initial conditions far above the stable amplitude drive the loop into
        # repeated overload restarts, each reloading them
        words = [tone(0.3, 1.3), tone(0.3, 0.4), tone(0.301, 1.9)]
        sets = [zero, prepared(banks, "butter_0.3_0.02_6", words)]
        run = Runner(1, sets)
        run.swap(20)
        run.oscillator(100, 0, True)
        run.oscillator(1200, 0, False)
        run.run_to(1300)
        run.write_slots(3)
        run.run_to(1400)
        t = 1400
        for s in range(3):
            t = run.oscillator(t, s, True)
        run.run_to(3000)
    elif name == "swap":
        words_a = [tone(0.3, 0.5), tone(0.302, 0.3), tone(0.298, 0.25)]
        words_b = [tone(0.301, 0.4, 0.3), tone(0.299, 0.45, 1.0), tone(0.3, 0.2, -1.0)]
        sets = [prepared(banks, "butter_0.3_0.02_4", words_a),
                prepared(banks, "butter_0.3_0.02_6", words_b)]
        run = Runner(1, sets)
        run.write_slots(3)
        run.run_to(16)
        t = 40
        for s in range(3):
            t = run.oscillator(t, s, True)
        for t in range(400, 3600, 301):
            run.swap(t)
        run.run_to(3600)
    elif name == "load":
        words = [tone(0.3, 0.5), tone(0.302, 0.3, 0.4), tone(0.298, 0.25, -2.0)]
        sets = [zero, prepared(banks, "butter_0.3_0.02_4", words)]
        run = Runner(1, sets)
        run.swap(20)
        run.oscillator(60, 0, True)
        run.run_to(700)
        run.load(4096)
        run.run_to(4096 + 500)
        run.oscillator(4096 + 520, 0, False)
        run.run_to(4096 + 600)
        run.write_slots(2)
        run.run_to(4096 + 603)
        run.load(8192)
        t = run.oscillator(8192 + 40, 1, True)
        run.oscillator(t + 70, 0, True)
        run.run_to(8192 + 900)
        run.swap(8192 + 905)
        run.run_to(8192 + 1300)
        run.load(12288)
        run.run_to(12288 + 800)
    elif name == "idle":
        sets = [prepared(banks, "cheby1_0.4_0.01_6", [tone(0.4, 0.3)] * 3), zero]
        run = Runner(1, sets)
        run.dither(30, True, 2)
        run.run_to(1500)
        run.write_slots(3)
        run.run_to(2500)
        run.write_slots(2)
        run.run_to(3500)
    elif name == "mixed":
        # Overload restarts of a loud slot meet swaps, starts, stops and a load
        words_a = [tone(0.3, 1.3), tone(0.302, 0.3), tone(0.298, 0.25)]
        words_b = [tone(0.301, 0.4), tone(0.299, 1.4, 1.0), tone(0.3, 0.2, -1.0)]
        sets = [prepared(banks, "butter_0.3_0.02_6", words_a),
                prepared(banks, "butter_0.3_0.02_4", words_b)]
        run = Runner(1, sets)
        run.write_slots(3)
        run.run_to(16)
        t = 30
        for s in range(3):
            t = run.oscillator(t, s, True)
        for t in range(300, 2000, 97):
            run.swap(t)
        run.dither(700, True, 5)
        t = run.oscillator(900, 1, False)
        run.oscillator(t + 130, 1, True)
        run.run_to(1500)
        run.load(1 << 20)
        run.swap((1 << 20) + 40)
        run.oscillator((1 << 20) + 200, 2, False)
        run.run_to((1 << 20) + 1200)
    elif name == "random":
        run = random_run(rng, banks, zero, seed)
    elif name == "random_slots":
        run = random_run(rng, banks, zero, seed, first_slots=rng.randint(2, osc.SLOTS))
    else:
        raise ValueError(f"unknown test {name}")
    run.finish()
    return run


def random_run(rng, banks, zero, seed, first_slots=None):
    names = ["butter_0.3_0.02_4", "butter_0.3_0.02_6", "cheby1_0.4_0.01_4", "ellip_0.1_0.01_4",
             "butter_0.23_0.02_6", "ellip_0.308_0.01_4"]

    def pick():
        name = rng.choice(names)
        center = float(name.split("_")[1])
        # Some slots are loud enough to overload, and some carry a small k0
        words = []
        for _ in range(osc.SLOTS):
            amplitude = rng.uniform(1.2, 1.9) if rng.random() < 0.15 else rng.uniform(0.05, 0.5)
            k0 = rng.choice([0.0, 0.0, 1e-6, -2e-6])
            words.append(oscfloat.program_tone(center + rng.uniform(-0.003, 0.003), amplitude,
                                               rng.uniform(-math.pi, math.pi), k0))
        return prepared(banks, name, words)

    # The reset seed is fixed in hardware, so the drawn seed takes over at the first load
    run = Runner(1, [pick(), pick()])
    run.model.seed = seed
    if first_slots:
        run.write_slots(first_slots)
        run.run_to(16)
    t = 0
    v = 0
    running = [False] * osc.SLOTS
    for _ in range(14):
        action = rng.choice(["osc", "osc", "swap", "dither", "slots", "load"])
        t += rng.randint(70, 400)
        if action == "osc":
            slot = rng.randrange(run.model.slots)
            start = rng.random() < 0.7 or running[slot]
            start = start if not running[slot] else rng.random() < 0.4
            t = run.oscillator(t, slot, start)
            running[slot] = start
        elif action == "swap":
            run.swap(t)
        elif action == "dither":
            run.dither(t, rng.random() < 0.8, rng.randint(0, LEVEL_MAX))
        elif action == "slots" and not any(running):
            run.run_to(t - 1)
            run.write_slots(rng.randint(1, osc.SLOTS))
            run.run_to(t + 20)
            t += 20
        elif action == "load":
            run.run_to(t)
            v = ((v + t) // 16 + rng.randint(10, 1000)) * 16
            run.load(v)
            t = v
    run.run_to(t + 600)
    return run


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--prep", action="store_true",
                        help="also write the bank image and slot words of bank set 1")
    parser.add_argument("--res", type=int, default=loop.MAX_RES,
                        help="resonator count of the loop under test")
    args = parser.parse_args()
    global RESONATORS
    RESONATORS = args.res
    run = scenario(args.test, args.seed)
    out = pathlib.Path(args.out)
    write_sets(out / "sets.txt", run.model.sets, run.model.seed)
    if args.prep:
        write_prep(out / "prep.txt", run.model.sets)
    lines = cycles(run)
    header = f"{len(lines)} {run.model.overload_count}\n"
    (out / "stim.txt").write_text(header + "\n".join(lines) + "\n")
    checked = sum(1 for line in lines if line.split()[11] == "1")
    print(f"{args.test}: {len(lines)} cycles, {checked} decisions checked, "
          f"{run.model.overload_count} overload restarts")


if __name__ == "__main__":
    main()
