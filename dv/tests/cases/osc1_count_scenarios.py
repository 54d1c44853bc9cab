#!/usr/bin/env python3
"""Stimulus and expected values of the preparation status test of OSC1."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

import osc1_scenarios as o1  # noqa: E402
import tx4_count_scenarios as counts  # noqa: E402
from hkmodel import loop, osc  # noqa: E402
from hkmodel import osc1top as ot  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402


def command_plan(sc, rng, rounds):
    """Dither and mute changes and a stop and start of slot 2, spread over the next preparation.

    The pushes are made now, and the first command applies about when they
    end, so the rest apply during the preparation that follows.
    """
    pushes = 4 * rounds
    time = sc.now() + pushes * 5 * 8 + 100
    t_sync = sc.timeline.t_sync(sc.next_apb)
    muted = False
    for n in range(rounds):
        base = time + 1000 * n
        sc.push(sq.DITHER, base, int(n % 3 != 2) | rng.randint(0, 8) << 4)
        muted = not muted
        sc.push(sq.MUTE, base + 200 + rng.randint(0, 3), int(muted))
        stop = base + 400
        stop += (2 - ot.slot_of(stop, t_sync, 3)) % 3
        sc.osc(0, 2, stop)
        start = stop + 300
        sc.osc(1, 2, start)
    if muted:
        sc.push(sq.MUTE, time + 1000 * rounds, 0)


def osc1_prep_status(rng):
    """Preparations of the slot sets of a valid and a refused bank in turn, each read back to back.

    Three tones of bank 1 run throughout. Bank 0 holds the order-6 bank with
    other tones, or the same bank with a digit at position -12 in A0 (cause
    2), and is prepared four times each, with the reads at each of the four
    phases of the APB spacing. Dither, mute and oscillator commands apply
    during the last four preparations, and a swap to bank 0 ends the run.
    """
    sc, swap = o1.tone_scenario(rng, 3)
    o1.run_tones(sc, 3, swap + 300, 200)
    sc.prep_runs = []
    image = o1.bank_image("o6")
    words = o1.tone_words(o1.OTHER_TONES)
    refused = dict(image, A0=loop.encode_word([(1, -12)]))
    if osc.prepare(image, words)[0].cause != 0:
        raise ValueError("the order-6 bank with its tones does not prepare")
    if osc.prepare(refused, words)[0].cause != loop.CAUSE_POSITION:
        raise ValueError("the copy with a digit at -12 is not refused with cause 2")

    for index in range(8):
        phase = index // 2
        valid = index % 2 == 1
        o1.program_bank(sc, 0, image if valid else refused, words)
        if index >= 4:
            command_plan(sc, rng, 4)
        prep = counts.access(sc, rg.CTRL, 0x2)
        counts.status_run(sc, prep, phase, 0 if valid else loop.CAUSE_POSITION)
        sc.read(rg.IRQ_STATUS)
        sc.write(rg.IRQ_STATUS, 1 << rg.IRQ_BITS["prep_done"])
        sc.read(ot.OSC_STATUS)

    # the last set, valid, swapped in
    swap = o1.slot_time(sc, 0, 300)
    sc.push(sq.SWAP, swap)
    o1.wait_for(sc, swap)
    sc.read(rg.STATUS)
    sc.verify = counts.prep_checks
    return o1.finish(sc, 600)


if __name__ == "__main__":
    sys.exit(counts.main(globals(), lambda test: ot.Osc1Top))
