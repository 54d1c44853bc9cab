#!/usr/bin/env python3
"""Cycle vectors for tb_hk_int: stimulus and expected int_i, int_q from int_ref."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import int_ref  # noqa: E402

FULL_POS = 32767
FULL_NEG = -32768
MASK16 = 0xFFFF
MASK18 = 0x3FFFF


def slot_values(case, count, rng):
    """Input words of one segment, slot by slot."""
    if case == "impulse":
        values = np.zeros((2, count), dtype=np.int64)
        for index in range(3, count - 10, 11):
            values[0, index] = FULL_POS if index % 2 else FULL_NEG
            values[1, index + 2] = int(rng.integers(-32768, 32768))
        return values
    if case == "fullscale":
        # Full-scale words with the signs of the taps of output phase 2, the
        # phase with the largest sum of tap magnitudes, so y reaches its bound
        impulse = np.zeros(8, dtype=np.int64)
        impulse[0] = 1
        response = int_ref.interpolate_float(impulse)
        values = np.zeros((2, count), dtype=np.int64)
        for index in range(count):
            positive = response[2 + 16 * ((-index) % 8)] >= 0
            values[0, index] = FULL_POS if positive else FULL_NEG
            values[1, index] = FULL_NEG if positive else FULL_POS
        return values
    return rng.integers(-32768, 32768, size=(2, count))


def build(case, seed, cycles, phase):
    rng = np.random.default_rng(seed)

    # Segments: (first cycle, t_out of that cycle). With phase n the first
    # release comes n cycles after reset.
    segments = [(0, (16 - 4 * phase) % 16)]
    if case == "restart":
        cycle = 0
        load = 0
        while True:
            cycle += int(rng.integers(90, 200))
            if cycle >= cycles - 40:
                break
            load += 1
            segments.append((cycle, int(rng.integers(0, 1 << 20)) * 16))

    lines = []
    for number, (first, start) in enumerate(segments):
        last = segments[number + 1][0] if number + 1 < len(segments) else cycles
        length = last - first
        slots = length // 4 + 2
        values = slot_values(case if case != "restart" else "random", slots, rng)
        y_i = int_ref.interpolate(values[0])
        y_q = int_ref.interpolate(values[1])
        origin = -(-(start + 128) // 16) * 16
        for offset in range(length):
            t_out = start + 4 * offset
            strobe = (t_out + 128) % 16 == 0
            slot = (t_out + 128 - origin) // 16
            ing_i = int(values[0, slot]) if strobe else 0
            ing_q = int(values[1, slot]) if strobe else 0
            restart = 1 if (number + 1 < len(segments) and offset == length - 1) else 0
            expect_i = []
            expect_q = []
            for lane in range(4):
                t = t_out + 56 + lane - origin
                expect_i.append(int(y_i[t]) if t >= 0 else 0)
                expect_q.append(int(y_q[t]) if t >= 0 else 0)
            word = int(strobe) | (restart << 1)
            word |= (ing_i & MASK16) << 2
            word |= (ing_q & MASK16) << 18
            for lane in range(4):
                word |= (expect_i[lane] & MASK18) << (34 + 18 * lane)
                word |= (expect_q[lane] & MASK18) << (106 + 18 * lane)
            lines.append(word)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="random", choices=["impulse", "random", "fullscale", "restart"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=2000)
    parser.add_argument("--phase", type=int, default=0, choices=range(4))
    parser.add_argument("--out", default="vectors.hex")
    args = parser.parse_args()
    lines = build(args.case, args.seed, args.cycles, args.phase)
    with open(args.out, "w") as handle:
        handle.write("%048x\n" % len(lines))
        for word in lines:
            handle.write("%048x\n" % word)


if __name__ == "__main__":
    main()
