#!/usr/bin/env python3
"""Cycle vectors for tb_hk_fe: hk_int and hk_nco together, commands as hk_seq sends them."""
import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "int"))

import int_ref  # noqa: E402
import nco_ref  # noqa: E402

MASK16 = 0xFFFF
MASK20 = 0xFFFFF
LEAD = 128
SPACING = 64


def settings_at(segment, t):
    word, gain = segment["word"], segment["gain"]
    for time, ftw, _, _ in segment["retunes"]:
        if time <= t:
            word = ftw
    for time, value in segment["gains"]:
        if time <= t:
            gain = value
    return word, gain


def plan(rng, cycles):
    segments = []
    first, start, phase0, word, gain = 0, 0, 0, 0, 0
    while first < cycles:
        last = min(cycles, first + int(rng.integers(200, 400)))
        segment = {"first": first, "last": last, "start": start, "phase0": phase0,
                   "word": word, "gain": gain, "retunes": [], "gains": []}
        end = start + 4 * (last - first) + 56

        # Commands need the minimum lead and keep the spacing of their type
        time = start + LEAD + int(rng.integers(0, 40))
        while time < end:
            segment["retunes"].append((time, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 16)),
                                       int(rng.random() < 0.3)))
            time += SPACING + int(rng.integers(0, 200))
        time = start + LEAD + int(rng.integers(0, 40))
        first_gain = True
        while time < end:
            value = int(rng.integers(16384, 1 << 16)) if first_gain else int(rng.integers(0, 1 << 16))
            segment["gains"].append((time, value))
            first_gain = False
            time += SPACING + int(rng.integers(0, 200))
        segments.append(segment)

        port = start + 4 * (last - 1 - first) + 3
        word, gain = settings_at(segment, port)
        first, start, phase0 = last, int(rng.integers(0, 1 << 24)) * 16, int(rng.integers(0, 1 << 32))
    return segments


def build(seed, cycles):
    rng = np.random.default_rng(seed)
    segments = plan(rng, cycles)
    lines = []
    for number, segment in enumerate(segments):
        length = segment["last"] - segment["first"]
        start = segment["start"]
        origin = -(-(start + LEAD) // 16) * 16
        slots = length // 4 + 2
        values = rng.integers(-32768, 32768, size=(2, slots))
        y_i = int_ref.interpolate(values[0])
        y_q = int_ref.interpolate(values[1])
        count = 4 * length + 64
        model = nco_ref.Nco(word=segment["word"], gain=segment["gain"], phase=segment["phase0"], start=start)
        phases, gains = model.run(count, segment["retunes"], segment["gains"])
        retune_at = {time: (ftw, pword, preset) for time, ftw, pword, preset in segment["retunes"]}
        gain_at = dict(segment["gains"])
        last_segment = number + 1 == len(segments)

        def iq(t):
            index = t - origin
            if index < 0:
                return 0, 0
            return int(y_i[index]), int(y_q[index])

        for offset in range(length):
            t_out = start + 4 * offset
            word = 0
            if (t_out + LEAD) % 16 == 0:
                slot = (t_out + LEAD - origin) // 16
                word |= 1 | (int(values[0, slot]) & MASK16) << 2 | (int(values[1, slot]) & MASK16) << 18
            restart = not last_segment and offset == length - 1
            if restart:
                word |= 1 << 1
            for lane in range(4):
                t = t_out + 56 + lane
                if t in retune_at:
                    ftw, pword, preset = retune_at[t]
                    word |= 1 << 34 | lane << 35 | ftw << 37 | pword << 69 | preset << 85
                if t in gain_at:
                    word |= 1 << 86 | lane << 87 | gain_at[t] << 89
            phase0 = segments[number + 1]["phase0"] if restart else int(rng.integers(0, 1 << 32))
            word |= phase0 << 105
            if offset >= 7:
                for lane in range(4):
                    t = t_out + 28 + lane
                    i_word, q_word = iq(t)
                    x = nco_ref.mix(i_word, q_word, int(phases[t - start]), int(gains[t - start]))
                    word |= (x & MASK20) << (137 + 20 * lane)
            lines.append(word)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=3000)
    parser.add_argument("--out", default="vectors.hex")
    args = parser.parse_args()
    lines = build(args.seed, args.cycles)
    with open(args.out, "w") as handle:
        handle.write("%056x\n" % len(lines))
        for word in lines:
            handle.write("%056x\n" % word)


if __name__ == "__main__":
    main()
