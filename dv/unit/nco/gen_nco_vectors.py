#!/usr/bin/env python3
"""Cycle vectors for tb_hk_nco: stimulus and expected nco_x from nco_ref."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import nco_ref  # noqa: E402

MASK18 = 0x3FFFF
MASK20 = 0xFFFFF
MASK32 = 0xFFFFFFFF
D_CMD = 56
D_X = 28
LATENCY = 7


class Segment:
    """Cycles from reset or a load to the next load."""

    def __init__(self, first, start, phase0, word, gain):
        self.first = first
        self.start = start
        self.phase0 = phase0
        self.word = word
        self.gain = gain
        self.retunes = []
        self.gains = []

    def sample(self, cycle, lane):
        return self.start + 4 * (cycle - self.first) + D_CMD + lane

    def retune(self, cycle, lane, ftw, pword, preset):
        self.retunes.append((self.sample(cycle, lane), ftw, pword, preset))

    def set_gain(self, cycle, lane, value):
        self.gains.append((self.sample(cycle, lane), value))

    def settings_at(self, t):
        word, gain = self.word, self.gain
        for time, ftw, _, _ in sorted(self.retunes):
            if time <= t:
                word = ftw
        for time, value in sorted(self.gains):
            if time <= t:
                gain = value
        return word, gain


def random_iq(rng, shape):
    """Mostly moderate words, with runs at full scale to reach saturation."""
    values = rng.integers(-(1 << 17), 1 << 17, size=shape)
    moderate = rng.random(shape[0]) < 0.5
    values[moderate] >>= 3
    return values


def plan(case, rng, cycles):
    """Segments with their commands, and the restart cycles."""
    segments = [Segment(0, 0, 0, 0, 0)]
    restarts = []

    def new_segment(cycle):
        previous = segments[-1]
        port_sample = previous.start + 4 * (cycle - 1 - previous.first) + 3
        word, gain = previous.settings_at(port_sample)
        restarts.append(cycle - 1)
        segment = Segment(cycle, int(rng.integers(0, 1 << 24)) * 16, int(rng.integers(0, 1 << 32)), word, gain)
        segments.append(segment)
        return segment

    def random_ftw():
        return int(rng.integers(0, 1 << 32))

    segment = segments[0]
    if case == "retune":
        segment.set_gain(2, 0, 30000)
        cycle = 20
        for repeat in range(3):
            for preset in (0, 1):
                for lane in range(4):
                    segment.retune(cycle, lane, random_ftw(), int(rng.integers(0, 1 << 16)), preset)
                    cycle += 16 + int(rng.integers(0, 8))
    elif case == "gain":
        segment.retune(2, 1, random_ftw(), 0, 0)
        cycle = 20
        for repeat in range(3):
            for lane in range(4):
                segment.set_gain(cycle, lane, int(rng.integers(0, 1 << 16)))
                cycle += 16 + int(rng.integers(0, 8))
        # A retune and a gain in one block, on the same and on different lanes
        for lane in range(4):
            segment.set_gain(cycle, lane, int(rng.integers(0, 1 << 16)))
            segment.retune(cycle, 3 - lane, random_ftw(), int(rng.integers(0, 1 << 16)), lane % 2)
            cycle += 17
            segment.set_gain(cycle, lane, int(rng.integers(0, 1 << 16)))
            segment.retune(cycle, lane, random_ftw(), int(rng.integers(0, 1 << 16)), 1 - lane % 2)
            cycle += 17
    elif case == "undo":
        segment.set_gain(2, 0, 25000)
        segment.retune(3, 2, random_ftw(), 0, 0)
        cycle = 30
        for delay in list(range(15)) * 2:
            tap = cycle + int(rng.integers(0, 6))
            segment.retune(tap, int(rng.integers(0, 4)), random_ftw(), int(rng.integers(0, 1 << 16)),
                           int(rng.integers(0, 2)))
            segment.set_gain(tap + int(rng.integers(0, 2)), int(rng.integers(0, 4)), int(rng.integers(0, 1 << 16)))
            restart = tap + delay + 1
            segment = new_segment(restart)
            cycle = restart + 24
    else:
        next_retune = 5
        next_gain = 3
        cycle = 0
        next_restart = int(rng.integers(300, 600))
        while cycle < cycles - 40:
            if cycle == next_restart:
                segment = new_segment(cycle)
                next_restart = cycle + int(rng.integers(300, 600))
                next_retune = cycle + 18 + int(rng.integers(0, 20))
                next_gain = cycle + 18 + int(rng.integers(0, 20))
            if cycle == next_retune:
                segment.retune(cycle, int(rng.integers(0, 4)), random_ftw(), int(rng.integers(0, 1 << 16)),
                               int(rng.random() < 0.3))
                next_retune = cycle + 16 + int(rng.integers(0, 24))
            if cycle == next_gain:
                segment.set_gain(cycle, int(rng.integers(0, 4)), int(rng.integers(0, 1 << 16)))
                next_gain = cycle + 16 + int(rng.integers(0, 24))
            cycle += 1
    return segments, restarts


def build(case, seed, cycles):
    rng = np.random.default_rng(seed)
    segments, restarts = plan(case, rng, cycles)
    cycles = max(cycles, segments[-1].first + 60)
    lines = []
    for number, segment in enumerate(segments):
        last = segments[number + 1].first if number + 1 < len(segments) else cycles
        length = last - segment.first
        count = 4 * length + D_CMD
        model = nco_ref.Nco(word=segment.word, gain=segment.gain, phase=segment.phase0, start=segment.start)
        phases, gains = model.run(count, segment.retunes, segment.gains)
        i_words = random_iq(rng, (count,))
        q_words = random_iq(rng, (count,))
        retune_at = {time: (ftw, pword, preset) for time, ftw, pword, preset in segment.retunes}
        gain_at = dict(segment.gains)
        for offset in range(length):
            cycle = segment.first + offset
            t_out = segment.start + 4 * offset
            word = 0
            if cycle in restarts:
                word |= 1
            for lane in range(4):
                t = t_out + D_CMD + lane
                if t in retune_at:
                    ftw, pword, preset = retune_at[t]
                    word |= 1 << 1 | lane << 2 | ftw << 4 | pword << 36 | preset << 52
                if t in gain_at:
                    word |= 1 << 53 | lane << 54 | gain_at[t] << 56
            phase0 = segments[number + 1].phase0 if cycle in restarts else int(rng.integers(0, 1 << 32))
            word |= phase0 << 72
            for lane in range(4):
                index = t_out + D_CMD + lane - segment.start
                word |= (int(i_words[index]) & MASK18) << (104 + 18 * lane)
                word |= (int(q_words[index]) & MASK18) << (176 + 18 * lane)
                if offset >= LATENCY:
                    index = t_out + D_X + lane - segment.start
                    x = nco_ref.mix(int(i_words[index]), int(q_words[index]), int(phases[index]), int(gains[index]))
                    word |= (x & MASK20) << (248 + 20 * lane)
            lines.append(word)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="random", choices=["retune", "gain", "undo", "random"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=600)
    parser.add_argument("--out", default="vectors.hex")
    args = parser.parse_args()
    lines = build(args.case, args.seed, args.cycles)
    with open(args.out, "w") as handle:
        handle.write("%082x\n" % len(lines))
        for word in lines:
            handle.write("%082x\n" % word)


if __name__ == "__main__":
    main()
