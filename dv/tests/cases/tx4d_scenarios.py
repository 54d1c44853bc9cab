#!/usr/bin/env python3
"""Stimulus and expected values of the hk_tx4d top-level tests."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from hkmodel import coef, top  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402

from tx4_scenarios import (after_sample, cycle_of, ftw, prepare, random_gaps,  # noqa: E402
                           slot_after, time_of, tone_samples)

IRQ_ALL = rg.IRQ_MASK_TX4D
CNT_CLAMP = rg.CNT_CLAMP
CNT_B = sorted(rg.COUNTERS_TX4D)
# centers of the dual-band banks, (band A, band B)
CENTERS = {4: (0.22, 0.31), 8: (0.15, 0.35)}
MOVED_B = {4: 0.36, 8: 0.30}
BANDWIDTH = 0.01
_banks = {}


# Banks

def dual_bank(order, centers):
    """Image of a dual-band bank of the coefficient design, band A on KC0/KC1."""
    key = (order, centers)
    if key not in _banks:
        realized = coef.design_dual_bank("butter", centers, (BANDWIDTH, BANDWIDTH), order)
        if realized.prep_cause:
            raise ValueError("dual bank %s prepares with cause %d" % (key, realized.prep_cause))
        _banks[key] = dict(realized.image)
    return _banks[key]


def program_bank(sc, bank, image, narrow=False):
    """Every word of a bank, D words as 24-bit words when narrow, KC2 and KC3 unless narrow."""
    base = rg.BANK_BASE[bank]
    for index, name in enumerate(rg.BANK_NAMES[:rg.BANK_WORDS]):
        value = image.get(name, 0)
        if narrow and name.startswith("D"):
            value &= 0xFFFFFF
        sc.write(base + 4 * index, value)
    if not narrow:
        sc.write(rg.BANK_KC_B_BASE[bank], image.get("KC2", 0))
        sc.write(rg.BANK_KC_B_BASE[bank] + 4, image.get("KC3", 0))


def bank_reads(sc, bank):
    for index in range(3, 7):
        sc.read(rg.BANK_BASE[bank] + 4 * index)
    sc.read(rg.BANK_KC_B_BASE[bank])
    sc.read(rg.BANK_KC_B_BASE[bank] + 4)


# Stimulus

def stream(sc, rng, cycle, slot, end_cycle, amplitude, band, lead=900):
    """Bursts on one port that keep its sample memory fed from slot on."""
    while cycle_of(slot) < end_cycle:
        length = rng.randint(40, 200)
        gaps = random_gaps(rng, length, 0.05, 3)
        sc.burst(cycle, slot, tone_samples(rng, length, amplitude), gaps, band=band)
        slot += 16 * length + 16 * rng.randint(0, 2)
        cycle = max(cycle + length + sum(gaps) + rng.randint(1, 20), cycle_of(slot - lead))
    return slot


def lead(pushes):
    """Lead of a plan of pushes, so that its last push is still in time."""
    return 4 * 5 * top.APB_GAP * pushes + 300


def push_all(sc, plan):
    """Pushes (time, kind, arg0, arg1, band) in time order, band A first at one time."""
    for time, kind, arg0, arg1, band in sorted(plan, key=lambda entry: (entry[0], entry[4])):
        sc.push(kind, time, arg0, arg1, band=band)


def bring_up(sc, rng, centers, gains, phases=(1 << 16, 1 << 16 | 0x8000)):
    """Interrupts, both carriers and gains and unmute, returns the first slot."""
    sc.write(rg.IRQ_ENABLE, IRQ_ALL & ~(1 << rg.IRQ_BITS["prep_done"]))
    sc.write(rg.DITHER_SEED, rng.randint(1, (1 << 31) - 1))
    start = slot_after(time_of(sc.next_apb), lead(5))
    plan = [(start + 64, sq.MUTE, 0, 0, 0)]
    for band in (0, 1):
        plan.append((start, sq.GAIN, gains[band], 0, band))
        plan.append((start, sq.RETUNE, ftw(centers[band]), phases[band], band))
    push_all(sc, plan)
    return start


def swap_round(sc, rng, lane, centers, gains):
    """Swap on a lane with both bands retuned on its sample, then a gain change of each band."""
    base = slot_after(time_of(sc.next_apb), lead(6))
    swap = base + lane
    plan = [(swap, sq.SWAP, 0, 0, 0),
            (base + 32 + rng.randint(0, 3), sq.DITHER, 1 | rng.randint(2, 6) << 4, 0, 0)]
    for band in (0, 1):
        hop = rng.randint(0, 1) << 16 | rng.randint(0, 0xFFFF)
        plan.append((swap, sq.RETUNE, ftw(centers[band]), hop, band))
        plan.append((base + 16 + rng.randint(0, 3), sq.GAIN, gains[band], 0, band))
    push_all(sc, plan)
    sc.read(rg.STATUS)
    after_sample(sc, base + 40)
    sc.read(rg.STATUS)
    return swap


def band_rounds(sc, rng, centers, rounds):
    """Retunes with and without phase-reset hops and gain changes of both bands on exact samples."""
    for r in range(rounds):
        base = slot_after(time_of(sc.next_apb), lead(4))
        plan = []
        for band in (0, 1):
            offset = rng.choice((-0.0006, -0.0003, 0.0003, 0.0006))
            hop = (r + band) % 2 << 16 | rng.randint(0, 0xFFFF)
            plan.append((base + rng.randint(0, 3), sq.RETUNE, ftw(centers[band] + offset), hop,
                         band))
            plan.append((base + 16 + rng.randint(0, 3), sq.GAIN, rng.randint(0x2800, 0x4800), 0,
                         band))
        push_all(sc, plan)


def reads(sc):
    for addr in (rg.STATUS, rg.STATUS_B, rg.IRQ_STATUS, 0x090, 0x09C, 0x0A0, 0x0A4, 0x0A8):
        sc.read(addr)
    for addr in CNT_B:
        sc.read(addr)


# Scenarios

def e2e(rng, order, lanes, amplitude=0.4):
    """Dual bank, then a bank that moves band B's zeros, then the first bank again."""
    centers = CENTERS[order]
    moved = (centers[0], MOVED_B[order])
    first = dual_bank(order, centers)
    second = dual_bank(order, moved)
    sc = top.Scenario(22000)
    gains = (0x4000, 0x3800)
    start = bring_up(sc, rng, centers, gains)

    # the first bank is prepared under traffic on the zero set
    program_bank(sc, 1, first)
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10
    band_rounds(sc, rng, centers, 4)
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)
    swap = swap_round(sc, rng, lanes[0], centers, gains)
    bank_reads(sc, 1)

    # band B moves with the second bank
    after_sample(sc, swap)
    program_bank(sc, 0, second)
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10
    band_rounds(sc, rng, centers, 6)
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)
    swap = swap_round(sc, rng, lanes[1], moved, (0x3C00, 0x4400))

    # back to the first bank, which bank 1 still holds
    after_sample(sc, swap)
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10
    band_rounds(sc, rng, moved, 6)
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)
    swap = swap_round(sc, rng, lanes[2], centers, gains)
    band_rounds(sc, rng, centers, 2)
    sc.wait(200)
    reads(sc)
    sc.cycles = sc.next_apb + 100
    stream(sc, rng, 10, start, sc.cycles, amplitude, 0)
    stream(sc, rng, 12, start + 16 * rng.randint(0, 8), sc.cycles, amplitude, 1)
    return sc


def tx4d_e2e_order4(rng):
    return e2e(rng, 4, (0, 3, 1))


def tx4d_e2e_order8(rng):
    return e2e(rng, 8, (2, 1, 3))


def tx4d_cmd_timing(rng):
    """Both queues on one sample on every lane, band B refusals and a sync load over both."""
    centers = CENTERS[4]
    sc = top.Scenario(11000)
    gains = (0x4000, 0x4000)
    start = bring_up(sc, rng, centers, gains)
    sc.write(rg.NCO_PHASE0_B, 0x9ABCDEF0)
    sc.write(rg.NCO_PHASE0, 0x13579BDF)

    # retunes of both bands on lane 3 of one sample, then both queues on every lane
    for lane in (3, 0, 1, 2, 3):
        base = slot_after(time_of(sc.next_apb), lead(5)) + lane
        plan = []
        for band in (0, 1):
            hop = (lane + band) % 2 << 16 | rng.randint(0, 0xFFFF)
            plan.append((base, sq.RETUNE, ftw(centers[band] + 0.0004 * lane), hop, band))
            plan.append((base + 64 * (lane % 2), sq.GAIN, 0x3000 + 0x400 * lane + 0x200 * band, 0,
                         band))
        if lane != 3:
            plan.append((base, sq.DITHER, 1 | lane << 4, 0, 0))
        push_all(sc, plan)

    # band B refuses every type but retune and gain, without a counter
    base = slot_after(time_of(sc.next_apb), lead(12))
    for kind in (sq.SWAP, sq.MUTE, sq.DITHER, 5, 6, 7):
        sc.push(kind, base, 0x10, band=1, note="error type")
    sc.read(0x480)

    # band B lead, order and spacing, counted in band B alone
    sc.push(sq.GAIN, base, 0x3800, band=1)
    sc.push(sq.GAIN, time_of(sc.next_apb + 20), 0x3800, band=1, note="error late")
    sc.push(sq.RETUNE, base - 16, ftw(centers[1]), band=1, note="error order")
    sc.push(sq.GAIN, base + 63, 0x3800, band=1, note="error spacing")
    sc.push(sq.GAIN, base - 16, 0x3000)
    sc.push(sq.GAIN, base + 64, 0x3A00, band=1)
    reads(sc)
    sc.write(rg.IRQ_STATUS, 1 << rg.IRQ_BITS["b_cmd_reject"])
    sc.read(rg.IRQ_STATUS)
    after_sample(sc, base + 64)

    # band B's queue full, band A is checked alone, then a sync load while
    # both queues hold commands and both memories hold samples
    fill = slot_after(time_of(sc.next_apb), lead(42))
    for n in range(32):
        kind = (sq.RETUNE, sq.GAIN)[n % 2]
        arg0 = ftw(centers[1] + 0.0002 * (n % 5)) if kind == sq.RETUNE else 0x3000 + 0x100 * n
        sc.push(kind, fill + 40 * n + n % 4, arg0, (n % 3 == 0) << 16 | 0x1111 * n, band=1)
    sc.push(sq.GAIN, fill + 40 * 40, 0x3000, band=1, note="error full")
    sc.read(rg.STATUS_B)
    middle = fill + 40 * 16
    sc.push(sq.MUTE, fill + 1, 1)
    sc.push(sq.MUTE, fill + 65, 0)
    sc.push(sq.RETUNE, middle + 3, ftw(centers[0] + 0.001), 1 << 16)
    sc.push(sq.GAIN, middle + 70, 0x2000)
    sc.read(rg.STATUS)
    sc.read(rg.STATUS_B)
    load_value = 0x20000000
    sc.write(rg.SYNC_LOAD_LO, load_value)
    sc.write(rg.CTRL, 0x1)
    pulse = max(sc.next_apb + 10, cycle_of(middle + 3 - 56) + 2)
    sc.sync(pulse)
    load = pulse + 5
    sc.next_apb = max(sc.next_apb, load + 20)
    reads(sc)
    for addr in (0x094, 0x098, 0x0B0):
        sc.read(addr)
    flush_end = load

    # traffic and both queues in the new timebase
    slot = slot_after(time_of(load + 20, load, load_value), 100)
    base = slot_after(time_of(sc.next_apb, load, load_value), lead(8))
    for lane in range(4):
        sc.push(sq.RETUNE, base + 128 * lane + lane, ftw(centers[0] - 0.0003 * lane), 0)
        sc.push(sq.RETUNE, base + 128 * lane + lane, ftw(centers[1] + 0.0003 * lane),
                lane % 2 << 16, band=1)
    sc.wait(300)
    sc.write(rg.IRQ_STATUS, IRQ_ALL)
    reads(sc)
    sc.cycles = sc.next_apb + 100

    # streams up to the load, then again in the new timebase
    for band in (0, 1):
        stream(sc, rng, 10 + band, start, flush_end - 10, 0.4, band)
        cut(sc, flush_end, band)
        stream_after(sc, rng, load + 20, slot, sc.cycles, 0.4, band, load, load_value)
    return sc


def cut(sc, cycle, band):
    """Bursts of one port end before a load: later ones go, an open one ends on its next beat."""
    keep = [b for b in sc.port_beats(band) if b.earliest < cycle]
    if keep and not keep[-1].last:
        keep[-1].last = True
    kept = {id(b) for b in keep}
    sc.beats[:] = [b for b in sc.beats if b.band != band or id(b) in kept]


def stream_after(sc, rng, cycle, slot, end_cycle, amplitude, band, load, value, lead=900):
    while cycle_of(slot, load, value) < end_cycle:
        length = rng.randint(40, 200)
        sc.burst(cycle, slot, tone_samples(rng, length, amplitude), band=band)
        slot += 16 * length
        cycle = max(cycle + length + rng.randint(1, 20), cycle_of(slot - lead, load, value))
    return slot


def tx4d_clamp(rng):
    """Two large gains push the sum past the clamp, then the count holds still."""
    centers = CENTERS[4]
    sc = top.Scenario(9000)
    start = bring_up(sc, rng, centers, (0x3000, 0x3000))
    sc.write(rg.IRQ_ENABLE, 1 << rg.IRQ_BITS["clamp"])
    sc.read(CNT_CLAMP)

    # both gains up on one sample, then down on the next round
    rounds = []
    for r in range(3):
        base = slot_after(time_of(sc.next_apb), lead(4))
        high = 0xF000 - 0x1000 * r
        push_all(sc, [(base + r, sq.GAIN, high, 0, 0), (base + r + 1, sq.GAIN, high, 0, 1),
                      (base + 400 + r, sq.GAIN, 0x3000, 0, 0),
                      (base + 400 + r, sq.GAIN, 0x3000, 0, 1)])
        rounds.append(base)
        after_sample(sc, base + 500)
        sc.read(CNT_CLAMP)
        sc.read(rg.IRQ_STATUS)
        sc.write(rg.IRQ_STATUS, 1 << rg.IRQ_BITS["clamp"])
        sc.read(rg.IRQ_STATUS)

    # a clear while the sum clamps
    base = slot_after(time_of(sc.next_apb), lead(4))
    push_all(sc, [(base, sq.GAIN, 0xFFFF, 0, 0), (base, sq.GAIN, 0xFFFF, 0, 1),
                  (base + 800, sq.GAIN, 0x3000, 0, 0), (base + 800, sq.GAIN, 0x3000, 0, 1)])
    sc.next_apb = cycle_of(base + 200)
    sc.write(rg.CTRL, 0x4)
    after_sample(sc, base + 900)
    sc.read(CNT_CLAMP)
    sc.write(rg.CTRL, 0x4)
    sc.read(CNT_CLAMP)
    sc.read(rg.IRQ_STATUS)
    sc.cycles = sc.next_apb + 100
    for band in (0, 1):
        stream(sc, rng, 10 + band, start, sc.cycles, 0.9, band)
    sc.verify = clamp_checks
    return sc


def clamp_checks(sc, model):
    """The scenario is only worth running when the model clamps in it."""
    if sum(model.clamp_counts.values()) == 0:
        return ["the sum never clamps"]
    return []


def tx4_dual_bank(rng):
    """TX4 with dual-band banks, then a bank rewritten for one band with 24-bit D words.

    The last bank keeps the stale KC2 and KC3 of the dual-band bank before it,
    and its writes clear the band bits, so it must run as a single-band bank.
    """
    centers = CENTERS[4]
    single = dict(coef.design_bank("butter", centers[0], BANDWIDTH, 4).image)
    sc = top.Scenario(17000)
    sc.model = top.Top
    gain = 0x5000
    sc.write(rg.IRQ_ENABLE, 0x1FF)
    start = slot_after(time_of(sc.next_apb), lead(3))
    push_all(sc, [(start, sq.GAIN, gain, 0, 0),
                  (start, sq.RETUNE, ftw(centers[0]), 1 << 16 | 0x2000, 0),
                  (start + 64, sq.MUTE, 0, 0, 0)])

    # a dual-band bank in bank 1, then another in bank 0
    for bank, image, lane in ((1, dual_bank(4, centers), 2),
                              (0, dual_bank(4, (centers[0], MOVED_B[4])), 3)):
        program_bank(sc, bank, image)
        bank_reads(sc, bank)
        prepare(sc)
        swap = tx4_swap(sc, rng, lane, centers[0], gain)
        after_sample(sc, swap)

    # bank 1 rewritten as single-band software writes it
    program_bank(sc, 1, single, narrow=True)
    bank_reads(sc, 1)
    prepare(sc)
    sc.read(rg.STATUS)
    swap = tx4_swap(sc, rng, 1, centers[0], gain)
    after_sample(sc, swap + 2000)
    for addr in (rg.STATUS, rg.IRQ_STATUS, 0x090, 0x0A8):
        sc.read(addr)
    sc.cycles = sc.next_apb + 100
    stream(sc, rng, 10, start, sc.cycles, 0.5, 0)
    return sc


def tx4_swap(sc, rng, lane, center, gain):
    """Swap on a lane with a retune hop on its sample and a gain change after it."""
    base = slot_after(time_of(sc.next_apb), lead(3))
    push_all(sc, [(base + lane, sq.SWAP, 0, 0, 0),
                  (base + lane, sq.RETUNE, ftw(center), 1 << 16 | rng.randint(0, 0xFFFF), 0),
                  (base + 16 + rng.randint(0, 3), sq.GAIN, gain, 0, 0)])
    sc.read(rg.STATUS)
    return base + lane


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    scenario = globals()[args.test](rng)
    out = pathlib.Path(args.out)
    model = getattr(scenario, "model", top.Top4D)(scenario).run()
    model.write_files(out / "stim.txt", out / "apb.txt")
    failed = False
    for line in model.log:
        print(line)
    for access in scenario.accesses:
        if access.error and not access.note.startswith("error") and not access.aborted:
            print("unexpected PSLVERR: cycle %d %s %03x %08x %s" % (
                access.cycle, "write" if access.write else "read", access.addr,
                access.data, getattr(access, "reason", "")))
            failed = True
        if not access.error and access.note.startswith("error") and not access.aborted:
            print("expected PSLVERR missing: cycle %d %s %03x %08x" % (
                access.cycle, "write" if access.write else "read", access.addr, access.data))
            failed = True
    print("overload restarts:", len(model.overloads))
    print("clamped samples:", sum(getattr(model, "clamp_counts", {}).values()))
    for message in getattr(scenario, "verify", lambda *_: [])(scenario, model):
        print(message)
        failed = True
    print("wrote", args.test)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
