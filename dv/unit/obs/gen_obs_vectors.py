#!/usr/bin/env python3
"""Cycle vectors and expected outputs of the hk_obs unit tests."""

import argparse
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from hkmodel import obs  # noqa: E402

GRID = 1 << 22
U_MAX = 32767 << 8


class Plan:
    """Inputs of every cycle, filled in while the model runs."""

    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.model = obs.ObsModel(lanes)
        self.setups = [obs.Setup(), obs.Setup()]
        self.starts = {}            # cycle -> set of channels
        self.restarts = set()
        self.resets = set()
        self.setup_changes = {}     # cycle -> (channel, Setup)
        self.mode = "random"
        self.rows = []
        self.cycle = 0
        self.sample = 0             # sample index of qz_dec in this cycle
        self.events = {}
        self.written_busy = [False, False]
        self.given = None

    def note(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    # decisions

    def decisions(self):
        word = 0
        for k in range(self.lanes):
            n = self.sample + k
            if self.mode == "ones":
                bit = 1
            elif self.mode == "quarter":
                bit = int(n % 4 < 2)
            elif self.mode == "track":
                bit = self.track_bit(n)
            elif self.mode == "given":
                bit = int(self.given[n])
            elif self.mode == "biased":
                bit = int(self.rng.random() < 0.8)
            else:
                bit = self.rng.getrandbits(1)
            word |= bit << k
        return word

    def track_bit(self, n):
        # Follow the sign of channel 0's LO, which gives the largest CIC values
        run = self.model.channels[0].run
        if run is None:
            return 1
        offset = n - self.run_origin
        p = (offset * run.ftw & 0xFFFFFFFF) >> 22
        return int(obs.COS[p] >= 0)

    # one cycle

    def step(self):
        c = self.cycle
        rst = c in self.resets
        start = [int(c in self.starts and ch in self.starts[c]) for ch in range(2)]
        restart = int(c in self.restarts)
        if c in self.setup_changes:
            channel, setup = self.setup_changes[c]
            self.setups[channel] = setup
            if not rst and self.model.channels[channel].busy:
                self.note("setup change while busy")
                self.written_busy[channel] = True
        decisions = self.decisions()
        self.tally(rst, start, restart)
        if rst:
            self.model.reset()
            seen = [(0, 0, 0, 0, 0), (0, 0, 0, 0, 0)]
            start = [0, 0]
            restart = 0
        else:
            if start[0]:
                # s0 is lane 0 of the next cycle's decision word
                self.run_origin = self.sample + self.lanes
            seen = self.model.step(c, decisions, restart, start,
                                   [self.setups[0], self.setups[1]])
        self.rows.append((int(not rst), restart, start[0] | start[1] << 1, decisions,
                          self.setups[0], self.setups[1], seen))
        self.cycle += 1
        self.sample += self.lanes

    def tally(self, rst, start, restart):
        c = self.cycle
        if rst:
            if c - 1 not in self.resets and any(ch.busy for ch in self.model.channels):
                self.note("reset while busy")
            return
        if c - 1 in self.resets and start[0]:
            self.note("start in the first cycle after reset")
        for index, channel in enumerate(self.model.channels):
            end = channel.busy and channel.run.end_cycle == c
            if start[index] and channel.busy:
                self.note("start while busy")
            if start[index] and end:
                self.note("start in the end cycle")
            if start[index] and restart:
                self.note("start and load together")
            if start[index] and restart and channel.busy:
                self.note("start and load on a busy channel")
            if start[index] and self.written_busy[index]:
                self.note("start on a setup written while busy")
            if start[index]:
                self.written_busy[index] = False
            if restart and channel.busy and not start[index]:
                self.note("load aborts")
            if restart and end:
                self.note("load in the end cycle")

    def end_of(self, channel):
        run = self.model.channels[channel].run
        return None if run is None else run.end_cycle

    def write(self, path):
        with open(path, "w") as out:
            out.write("%d\n" % len(self.rows))
            for rst_n, restart, start, dec, s0, s1, seen in self.rows:
                busy = seen[0][0] | seen[1][0] << 1
                done = seen[0][1] | seen[1][1] << 1
                aborted = seen[0][2] | seen[1][2] << 1
                end = seen[0][3] | seen[1][3] << 1
                out.write("%x %x %x %x %08x %08x %x %x %04x %04x %x %x %x %x %016x %016x\n" % (
                    rst_n, restart, start, dec, s0.ftw, s1.ftw, s0.ratio_log2, s1.ratio_log2,
                    s0.length, s1.length, busy, done, aborted, end, seen[0][4], seen[1][4]))


def random_setup(rng, longest=3000, ratio_log2=None):
    if ratio_log2 is None:
        ratio_log2 = rng.randint(obs.RATIO_MIN, obs.RATIO_MAX)
    cycles = rng.choice([10, 40, 200, rng.randint(10, longest)])
    length = max(1, cycles * 4 // (1 << ratio_log2) - obs.WARMUP)
    if rng.random() < 0.25:
        length = 1
    if rng.random() < 0.5:
        ftw = rng.randrange(1024) * GRID
    else:
        ftw = rng.getrandbits(32)
    return obs.Setup(ftw, ratio_log2, min(length, obs.LENGTH_MAX) - 1)


class Driver:
    """Per-channel policy: change the setup while idle, start, sometimes start again."""

    def __init__(self, plan, channel, ratios, restart_chance=0.15, end_chance=0.1, longest=3000):
        self.plan = plan
        self.channel = channel
        self.rng = plan.rng
        self.ratios = ratios
        self.restart_chance = restart_chance
        self.end_chance = end_chance
        self.longest = longest
        self.next_start = plan.cycle + self.rng.randint(1, 30)
        self.extra = None

    def before(self):
        plan = self.plan
        c = plan.cycle
        busy = plan.model.channels[self.channel].busy

        # plan one extra start per measurement: around its end, around its last
        # decimated sample, in its middle, or none
        if busy and self.extra is None:
            run = plan.model.channels[self.channel].run
            end = run.end_cycle
            interval = (1 << run.ratio_log2) // plan.lanes
            roll = self.rng.random()
            if roll < self.end_chance:
                self.extra = end + self.rng.choice([-1, 0, 0, 1])
            elif roll < 2 * self.end_chance:
                self.extra = max(c, run.last_cycle - self.rng.randint(-2, interval + 2))
            elif roll < 2 * self.end_chance + self.restart_chance:
                self.extra = self.rng.randint(c, max(c, end - 1))
            else:
                self.extra = -1
        if not busy and self.extra is not None and 0 <= self.extra < c:
            self.extra = None

        # hk_reg passes one write per cycle, so the channels never start together
        if c in (self.next_start, self.extra):
            other = 1 - self.channel
            if c in plan.starts and other in plan.starts[c]:
                self.next_start += c == self.next_start
                self.extra = self.extra + 1 if c == self.extra else self.extra
                return
            plan.starts.setdefault(c, set()).add(self.channel)
            self.next_start = -1
            self.extra = None
            return

        # a new setup while idle, then a start a few cycles later
        if not busy and self.next_start < c:
            ratio = self.ratios.pop(0) if self.ratios else None
            plan.setup_changes[c] = (self.channel, random_setup(self.rng, self.longest, ratio))
            self.next_start = c + 1 + self.rng.choice([0, 0, 1, 3, 17])


def run(plan, drivers, cycles, restart_rate=0.0, reset_every=None, modes=None):
    rng = plan.rng
    last_restart = -100
    while plan.cycle < cycles:
        c = plan.cycle
        # hk_time cannot restart in the first cycle after reset, and the unit
        # registers the restart a cycle early, so no load is placed there. The
        # check follows the draws to leave the random sequence as it was.
        after_reset = c - 1 in plan.resets
        if modes and rng.random() < 0.002:
            plan.mode = rng.choice(modes)
        if restart_rate and c - last_restart > 8 and rng.random() < restart_rate \
                and not after_reset:
            plan.restarts.add(c)
            last_restart = c
        if reset_every and c > 20 and rng.random() < 1.0 / reset_every \
                and c not in plan.resets:
            length = rng.randint(1, 4)
            for k in range(length):
                plan.resets.add(c + k)
            # the first cycle after reset carries a start of channel 0
            for driver in drivers:
                driver.next_start = c + length + driver.channel
                driver.extra = None
        for driver in drivers:
            if c not in plan.resets:
                driver.before()

        # loads aimed at a start or at the end cycle of a measurement
        if restart_rate and c - last_restart > 8 and c not in plan.resets:
            ending = any(ch.busy and ch.run.end_cycle == c for ch in plan.model.channels)
            tail = 0.0
            for ch in plan.model.channels:
                window = (1 << ch.run.ratio_log2) // plan.lanes + 1 if ch.busy else 0
                if ch.busy and 0 <= ch.run.last_cycle - c < window:
                    tail = 0.2 / window
            if ((c in plan.starts or ending) and rng.random() < 0.15 or rng.random() < tail) \
                    and not after_reset:
                plan.restarts.add(c)
                last_restart = c
        plan.step()


REQUIRED = {
    "restart": ["start while busy", "start in the end cycle", "start and load together",
                "load aborts", "load in the end cycle"],
    "reset": ["reset while busy", "start in the first cycle after reset", "load aborts"],
    "random": ["start while busy", "load aborts", "reset while busy"],
    "load_start": ["start and load on a busy channel", "load aborts", "load in the end cycle"],
    "last_sample": ["start in the end cycle", "load in the end cycle", "load aborts"],
    "setup": ["setup change while busy", "start on a setup written while busy",
              "start while busy"],
    "ratio_drop": ["start at R = 16 after the end", "start at R = 16 while busy",
                   "start while busy"],
}


def case_ratios(rng, cycles, lanes):
    plan = Plan(rng, lanes)
    ratios = list(range(obs.RATIO_MIN, obs.RATIO_MAX + 1))
    drivers = [Driver(plan, 0, ratios * 2, 0.0, 0.0, 1500),
               Driver(plan, 1, list(reversed(ratios)) * 2, 0.0, 0.0, 1500)]
    run(plan, drivers, cycles, modes=["random", "ones", "quarter", "biased", "track"])
    return plan


def case_restart(rng, cycles, lanes):
    plan = Plan(rng, lanes)
    drivers = [Driver(plan, 0, [], 0.3, 0.3, 600), Driver(plan, 1, [], 0.3, 0.3, 600)]
    run(plan, drivers, cycles, restart_rate=0.0005, modes=["random", "biased"])
    return plan


def case_reset(rng, cycles, lanes):
    plan = Plan(rng, lanes)
    drivers = [Driver(plan, 0, [], 0.1, 0.1, 800), Driver(plan, 1, [], 0.1, 0.1, 800)]
    run(plan, drivers, cycles, restart_rate=0.001, reset_every=900, modes=["random", "ones"])
    return plan


def case_random(rng, cycles, lanes):
    plan = Plan(rng, lanes)
    drivers = [Driver(plan, 0, [], 0.1, 0.1), Driver(plan, 1, [], 0.1, 0.1)]
    run(plan, drivers, cycles, restart_rate=0.001, reset_every=6000,
        modes=["random", "ones", "quarter", "biased", "track"])
    return plan


def case_long(rng, cycles, lanes):
    # The longest measurement on both channels, the largest terms first on channel 0
    plan = Plan(rng, lanes)
    length = obs.LENGTH_MAX
    plan.setup_changes[1] = (0, obs.Setup(0, obs.RATIO_MIN, length - 1))
    plan.setup_changes[2] = (1, obs.Setup(256 * GRID, obs.RATIO_MIN, length - 1))
    plan.starts[5] = {0}
    plan.starts[6] = {1}
    plan.mode = "ones"
    cycles = 6 + obs.end_offset(obs.RATIO_MIN, length, lanes) + 10
    while plan.cycle < cycles:
        if plan.cycle == cycles // 2:
            plan.mode = "quarter"
        plan.step()
    return plan


def long_setup(rng, shortest=200, longest=800):
    ratio_log2 = rng.randint(obs.RATIO_MIN, obs.RATIO_MAX)
    cycles = rng.randint(shortest, longest)
    length = max(1, (cycles * 4 >> ratio_log2) - obs.WARMUP)
    return obs.Setup(rng.randrange(1024) * GRID, ratio_log2, length - 1)


def run_until_idle(plan, cycles):
    while plan.cycle < cycles and (
            any(channel.busy for channel in plan.model.channels)
            or any(c >= plan.cycle for c in plan.starts)):
        plan.step()


def case_load_start(rng, cycles, lanes):
    # A start in the cycle in which time_restart is high, on a channel that is busy.
    # The load aborts the other channel if it is busy, and the started one runs to its end.
    plan = Plan(rng, lanes)
    turn = 0
    while plan.cycle < cycles:
        channel = turn % 2
        other = 1 - channel
        c = plan.cycle
        setup = long_setup(rng)
        plan.setup_changes[c + 1] = (channel, setup)
        plan.setup_changes[c + 2] = (other, long_setup(rng))
        first = c + 3
        plan.starts[first] = {channel}
        if turn % 3 != 2:
            plan.starts[first + 1] = {other}
        end = first + obs.end_offset(setup.ratio_log2, setup.length + 1, lanes)
        choice = turn % 4
        if choice == 0:
            load = first + 101
        elif choice == 1:
            load = end
        elif choice == 2:
            load = first + 2
        else:
            load = rng.randint(first + 2, end)
        plan.starts.setdefault(load, set()).add(channel)
        plan.restarts.add(load)
        plan.setup_changes[load - 1] = (channel, long_setup(rng, 40, 300))
        run_until_idle(plan, cycles)
        plan.mode = rng.choice(["random", "biased", "quarter"])
        turn += 1
    return plan


def case_setup(rng, cycles, lanes):
    # The setup changes while a channel is busy: the running measurement keeps the setup
    # of its start, and the next start, sometimes one while busy, takes the new one.
    plan = Plan(rng, lanes)
    plan.setups = [long_setup(rng, 40, 400), long_setup(rng, 40, 400)]
    turn = 0
    while plan.cycle < cycles:
        channel = turn % 2
        first = plan.cycle + 2
        plan.starts[first] = {channel}
        setup = plan.setups[channel]
        end = first + obs.end_offset(setup.ratio_log2, setup.length + 1, lanes)
        plan.setup_changes[first + 1] = (channel, long_setup(rng, 40, 400))
        change = rng.randint(first + 2, end)
        plan.setup_changes[change] = (channel, long_setup(rng, 40, 400))
        if turn % 3 == 1 and change < end:
            plan.starts[rng.randint(change + 1, end)] = {channel}
        run_until_idle(plan, cycles)
        plan.mode = rng.choice(["random", "biased", "ones", "track"])
        turn += 1
    return plan


def case_last_sample(rng, cycles, lanes):
    # Every offset of a start, a load, the other channel's start or the other channel's
    # end cycle from a few cycles before the last decimated sample to past the end
    plan = Plan(rng, lanes)
    kinds = ["start", "load", "other start", "other end"]
    combos = [(ratio_log2, length, kind, offset)
              for ratio_log2 in (4, 6) for length in (1, 2) for kind in kinds
              for offset in range(-(1 << ratio_log2) // lanes - 4, obs.LAT + 6)]
    for ratio_log2, length, kind, offset in combos:
        setup = obs.Setup(rng.randrange(1024) * GRID, ratio_log2, length - 1)
        plan.setups[0] = setup
        first = plan.cycle + 100
        last = first + obs.span(ratio_log2, length) // lanes
        target = last + offset
        plan.starts[first] = {0}
        if kind == "start":
            plan.starts[target] = {0}
        elif kind == "load":
            plan.restarts.add(target)
        else:
            other = obs.Setup(rng.randrange(1024) * GRID, 4, 0)
            plan.setups[1] = other
            begin = target if kind == "other start" else target - obs.end_offset(4, 1, lanes)
            plan.starts.setdefault(begin, set()).add(1)
        run_until_idle(plan, 1 << 30)
        plan.mode = rng.choice(["random", "biased", "track"])
    return plan


def window_u(c, ratio_log2):
    """u of c as the 24-bit window of ratio_log2 reads it, wrapped"""
    u = obs.normalize(c, ratio_log2) & 0xFFFFFF
    return u - (1 << 24) if u >> 23 else u


def drop_target(plan, start, count, earliest, avoid, tries=64):
    """An LO word and a sample k < count of an R = 32 measurement started in cycle
    start whose c(k), read through the R = 16 window, is past the bound in Q and
    not in I, with the cycle of a START at R = 16 that reaches it in flight"""
    lanes = plan.lanes
    s0 = (start + 1) * lanes
    bits = plan.given[s0:s0 + (count << 5)]

    # hk_obs_cic decimates a sample 8 + 5 log2(LANES) cycles after its last block
    # is in the decision register and normalizes it 7 cycles later. A START in the
    # cycle of the decimation changes the ratio two cycles later, in between.
    delay = 8 + 5 * (lanes.bit_length() - 1)
    best = None
    for step in plan.rng.sample(range(1024), tries):
        v_i, v_q = obs.mix(bits, step * GRID)
        c_i = obs.cic(v_i, 5, count)
        c_q = obs.cic(v_q, 5, count)
        for k in range(count):
            cycle = start + ((k + 1) << 5) // lanes + delay
            if cycle < earliest or cycle in avoid:
                continue
            if abs(window_u(c_q[k], 4)) > U_MAX and abs(window_u(c_i[k], 4)) <= U_MAX:
                if best is None or k < best[0]:
                    best = (k, step * GRID, cycle)
                break
    if best is None:
        raise RuntimeError("no LO word gives a sample past the bound from cycle %d" % start)
    return best


def case_ratio_drop(rng, cycles, lanes):
    # Both channels measure at R = 32, and a START at R = 16 of the same channel
    # comes while a sample decimated at R = 32 is still ahead of its normalization.
    # In the first pair the measurement has ended and the CIC has run on since, in
    # the second pair the START abandons the running measurement.
    plan = Plan(rng, lanes)
    plan.given = np.unpackbits(np.frombuffer(rng.randbytes(cycles * lanes // 8), np.uint8))
    plan.mode = "given"
    drop_setup = obs.Setup(0x81000000, 4, 16)
    for length, run_on in ((16, 4000), (2000, 0)):
        begin = plan.cycle + 10
        drops = {}
        for channel in range(2):
            start = begin + channel
            count = length + obs.WARMUP
            earliest = start
            if run_on:
                earliest = start + obs.end_offset(5, length, lanes) + 1
                count += run_on
            k, ftw, drop = drop_target(plan, start, count, earliest, drops)
            plan.setup_changes[start - 4] = (channel, obs.Setup(ftw, 5, length - 1))
            plan.setup_changes[start + 2] = (channel, drop_setup)
            plan.starts[start] = {channel}
            drops[drop] = channel
            print("channel %d: R = 32 from cycle %d with LO word %08x, START at R = 16 in "
                  "cycle %d reaches sample %d" % (channel, start, ftw, drop, k))
        for drop, channel in drops.items():
            plan.starts.setdefault(drop, set()).add(channel)
        while plan.cycle <= max(drops):
            if plan.cycle in drops:
                busy = plan.model.channels[drops[plan.cycle]].busy
                plan.note("start at R = 16 " + ("while busy" if busy else "after the end"))
            plan.step()
        run_until_idle(plan, cycles)
    return plan


CASES = {"ratios": case_ratios, "restart": case_restart, "reset": case_reset,
         "random": case_random, "long": case_long, "load_start": case_load_start,
         "setup": case_setup, "last_sample": case_last_sample, "ratio_drop": case_ratio_drop}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--lanes", type=int, default=4)
    parser.add_argument("--out", default="vectors.txt")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    plan = CASES[args.case](rng, args.cycles, args.lanes)
    plan.write(args.out)
    finished = plan.model.finished
    print("%s: %d cycles, %d measurements completed" % (args.case, plan.cycle, len(finished)))
    for name, count in sorted(plan.events.items()):
        print("  %s: %d" % (name, count))

    # a case that misses what it is for fails here rather than passing thinly
    missing = [name for name in REQUIRED.get(args.case, []) if name not in plan.events]
    if args.case == "ratios":
        done = {(channel, run.ratio_log2) for channel, run, _ in finished}
        missing += ["channel %d ratio %d" % (ch, r) for ch in range(2)
                    for r in range(obs.RATIO_MIN, obs.RATIO_MAX + 1) if (ch, r) not in done]
    if args.case == "ratio_drop":
        done = {(channel, run.ratio_log2) for channel, run, _ in finished}
        missing += ["channel %d ratio %d" % (ch, r) for ch in range(2) for r in (4, 5)
                    if (ch, r) not in done]
    if args.case == "long" and len(finished) != 2:
        missing.append("two completed measurements")
    if missing:
        print("case %s misses: %s" % (args.case, ", ".join(missing)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
