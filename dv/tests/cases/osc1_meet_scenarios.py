#!/usr/bin/env python3
"""OSC1 top-level tests of oscillator commands on restart samples."""

import argparse
import pathlib
import random
import sys

import osc1_scenarios as base

from hkmodel import osc1top as ot  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402

SLOTS = 3


def restarts_after(sc, earliest, slot=None, horizon=3000):
    """Overload restart samples of the scenario so far, from earliest on."""
    cycles = sc.cycles
    sc.cycles = sc.next_apb + horizon
    model = ot.Osc1Top(sc).run()
    sc.cycles = cycles
    found = sorted(t for t in model.overload_restarts if t >= earliest)
    if slot is not None:
        found = [t for t in found if ot.slot_of(t, 0, SLOTS) == slot]
    if not found:
        raise RuntimeError("no overload restart after sample %d" % earliest)
    return found[0]


def osc1_start_restart(rng):
    """Starts on overload restart samples, alone and together with a bank swap.

    Three slots run past the stable amplitude, so the loop restarts every few
    samples. With N = 3 an overload in a sample of slot 2 restarts on a sample
    of slot 1, and slot 2 overloads most. Slot 1 is stopped and then started
    on a restart sample, started again there while it runs, and last a start
    of the stopped slot 1 and a swap to a bank of stable tones share one
    restart sample, where the swap decides the bank and the start the running
    state.
    """
    sc = base.overload_run(rng, SLOTS, 1.3)
    sc.placed = []

    # stop slot 1, then start it on a restart sample
    stop = base.slot_time(sc, 1, 300)
    sc.osc(0, 1, stop)
    base.wait_for(sc, stop)
    sc.read(ot.OSC_STATUS)
    start = restarts_after(sc, sc.now() + 300, 1)
    sc.osc(1, 1, start)
    sc.placed.append(start)
    base.wait_for(sc, start)
    sc.read(ot.OSC_STATUS)
    sc.read(base.CNT_OVERLOAD)

    # start the running slot again on a restart sample
    start = restarts_after(sc, sc.now() + 300, 1)
    sc.osc(1, 1, start)
    sc.placed.append(start)
    base.wait_for(sc, start)
    sc.read(ot.OSC_STATUS)

    # stop it, prepare stable tones, then a swap and a start on one restart
    stop = base.slot_time(sc, 1, 300)
    sc.osc(0, 1, stop)
    base.wait_for(sc, stop)
    sc.read(ot.OSC_STATUS)
    base.program_bank(sc, 0, base.bank_image("o4"), base.tone_words(base.TONES))
    base.prepare(sc)
    both = restarts_after(sc, sc.now() + 300, 1)
    sc.push(sq.SWAP, both)
    sc.osc(1, 1, both)
    sc.placed.append(both)
    base.wait_for(sc, both)
    sc.read(ot.OSC_STATUS)
    sc.read(rg.STATUS)
    for n in range(3):
        sc.wait(600)
        sc.read(base.CNT_OVERLOAD)
    base.status_reads(sc)
    sc.cycles = sc.next_apb + 50
    return sc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    scenario = globals()[args.test](random.Random(args.seed))
    out = pathlib.Path(args.out)
    model = ot.Osc1Top(scenario).run()
    model.write_files(out / "stim.txt", out / "apb.txt")
    model.write_bits(out / "bits.txt")
    for line in model.log:
        print(line)
    failed = base.check_accesses(scenario)
    print("overload restarts:", len(model.overloads))
    for time in scenario.placed:
        if time not in model.overload_restarts:
            print("command at %d is not on an overload restart" % time)
            failed = True
    if not model.overloads:
        print("no overload restart in a scenario made for them")
        failed = True
    print("wrote", args.test)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
