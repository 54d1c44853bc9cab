#!/usr/bin/env python3
"""Stimulus and expected values of the hk_tx4d event, reset, sync and alignment tests."""

import argparse
import math
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

import tx4_scenarios as tx4  # noqa: E402
from hkmodel import coef, loop, top  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402

from tx4_scenarios import (FULL, cycle_of, ftw, random_gaps, slot_after,  # noqa: E402
                           time_of, tone_samples)

# band B rows and the new counter
STATUS_B = 0x40C
NCO_PHASE0_B = 0x428
CMD_B_TIME_LO, CMD_B_TIME_HI, CMD_B_ARG0, CMD_B_ARG1, CMD_B_PUSH = 0x440, 0x444, 0x448, 0x44C, 0x450
CNT_B_CMD_LATE, CNT_B_CMD_ORDER, CNT_B_CMD_SPACING, CNT_B_CMD_FULL = 0x480, 0x484, 0x488, 0x48C
CNT_B_CMD_FLUSH, CNT_B_ING_FLUSH = 0x494, 0x498
CNT_B_BURST_DROP, CNT_B_LATE, CNT_B_UNDERFLOW = 0x49C, 0x4A0, 0x4A4
CNT_CLAMP = 0x0B4

CNT_CMD_LATE, CNT_CMD_ORDER, CNT_CMD_SPACING, CNT_CMD_FULL = 0x080, 0x084, 0x088, 0x08C
CNT_SWAP_REJECT, CNT_CMD_FLUSH, CNT_ING_FLUSH = 0x090, 0x094, 0x098
CNT_BURST_DROP, CNT_LATE, CNT_UNDERFLOW = 0x09C, 0x0A0, 0x0A4
CNT_OVERLOAD, CNT_SYNC_LOAD = 0x0A8, 0x0B0

IRQ_ALL = 0x1FFFF
BANK_KC2 = (0x180, 0x1C0)

CMD_A = (rg.CMD_TIME_LO, rg.CMD_TIME_HI, rg.CMD_ARG0, rg.CMD_ARG1, rg.CMD_PUSH)
CMD_B = (CMD_B_TIME_LO, CMD_B_TIME_HI, CMD_B_ARG0, CMD_B_ARG1, CMD_B_PUSH)

INGRESS_A = (CNT_ING_FLUSH, CNT_BURST_DROP, CNT_LATE, CNT_UNDERFLOW)
INGRESS_B = (CNT_B_ING_FLUSH, CNT_B_BURST_DROP, CNT_B_LATE, CNT_B_UNDERFLOW)
QUEUE_A = (CNT_CMD_LATE, CNT_CMD_ORDER, CNT_CMD_SPACING, CNT_CMD_FULL)
QUEUE_B = (CNT_B_CMD_LATE, CNT_B_CMD_ORDER, CNT_B_CMD_SPACING, CNT_B_CMD_FULL)

# carriers and gain of both bands
CARRIER_A = tx4.CARRIER
CARRIER_B = 0.2
GAIN = 0x5000


# Banks

def program_bank(sc, bank, image, cycle=None, spacing=None):
    """Bank words in address order, then KC2 and KC3 when the image has them.

    An image without KC2 and KC3 is written as TX4 software writes it, with
    24-bit D words and no write to the second center.
    """
    accesses = []
    for index, name in enumerate(loop.BANK_FIELDS):
        accesses.append(sc.write(rg.BANK_BASE[bank] + 4 * index, image.get(name, 0), cycle))
        if cycle is not None:
            cycle += spacing
    for offset, name in enumerate(("KC2", "KC3")):
        if name in image:
            accesses.append(sc.write(BANK_KC2[bank] + 4 * offset, image[name], cycle))
            if cycle is not None:
                cycle += spacing
    return accesses


def single_bank():
    return tx4.bank_image()


def dual_bank(order=4, bandwidth=0.02):
    """Dual-band bank with its first center at band A's carrier and its second at band B's."""
    return coef.design_dual_bank("butter", (CARRIER_A, CARRIER_B), (bandwidth, bandwidth), order).image


def prepare(sc, cycle=None):
    access = sc.write(rg.CTRL, 0x2, cycle)
    sc.next_apb = max(sc.next_apb, access.cycle + top.PREP_CYCLES + 40)
    return access


# Stream and commands

def stream(sc, rng, band, cycle, slot, end_cycle, amplitude=0.45, lead=900, load=6, value=0, stop=None):
    """Bursts of a tone on one port that keep its memory fed from slot on, returns the next slot.

    With stop, no burst starts at or after that cycle.
    """
    while cycle_of(slot, load, value) < end_cycle and (stop is None or cycle < stop):
        length = rng.randint(40, 200)
        gaps = random_gaps(rng, length, 0.05, 3)
        sc.burst(cycle, slot, tone_samples(rng, length, amplitude), gaps, band=band)
        slot += 16 * length + 16 * rng.randint(0, 2)
        cycle = max(cycle + length + sum(gaps) + rng.randint(1, 20), cycle_of(slot - lead, load, value))
    return slot


def steady(sc, rng, band, cycle, slot, until, lead=600, load=6, value=0):
    """Bursts on one port from slot up to the slot until, returns the next cycle."""
    while slot < until:
        length = max(1, min(rng.randint(30, 120), (until - slot) // 16))
        gaps = random_gaps(rng, length, 0.05, 3)
        cycle = max(cycle, cycle_of(slot - lead, load, value))
        sc.burst(cycle, slot, tone_samples(rng, length, 0.45), gaps, band=band)
        cycle += length + sum(gaps) + rng.randint(1, 10)
        slot += 16 * length
    return cycle


def pulse_train(sc, rng, band, cycle, slot, pulses, width=8.0, spacing=150, amplitude=0.9):
    """Bursts with a Gaussian envelope on one port, returns the beat range and the next slot."""
    first = len(sc.port_beats(band))
    for n in range(pulses):
        angle = rng.random() * 2 * math.pi
        samples = []
        for k in range(spacing):
            level = amplitude * math.exp(-((k - spacing // 2) / width) ** 2 / 2)
            samples.append((int(level * FULL * math.cos(angle)), int(level * FULL * math.sin(angle))))
        sc.burst(cycle + spacing * n, slot + 16 * spacing * n, samples, band=band)
    return (first, len(sc.port_beats(band))), slot + 16 * spacing * pulses


def push_all(sc, plan):
    """Pushes (time, kind, arg0, arg1, band) in time order."""
    for time, kind, arg0, arg1, band in sorted(plan, key=lambda entry: entry[0]):
        sc.push(kind, time, arg0, arg1, band=band)


def carriers_on(sc, time, gains=(GAIN, GAIN), carriers=(CARRIER_A, CARRIER_B)):
    """Gain and carrier of both bands at time, unmute 64 samples later."""
    push_all(sc, [(time, sq.GAIN, gains[0], 0, 0), (time, sq.RETUNE, ftw(carriers[0]), 1 << 16 | 0x4000, 0),
                  (time + 64, sq.MUTE, 0, 0, 0),
                  (time + 1, sq.GAIN, gains[1], 0, 1), (time + 1, sq.RETUNE, ftw(carriers[1]), 1 << 16, 1)])


def after_sample(sc, time, margin=20, load=6, value=0):
    sc.next_apb = max(sc.next_apb, cycle_of(time, load, value) + margin)


def reads(sc, addresses):
    for addr in addresses:
        sc.read(addr)


def band_rounds(sc, rng, rounds, load=6, value=0):
    """Retunes and gain changes of band B about its carrier, on rotating lanes."""
    for r in range(rounds):
        base = slot_after(time_of(sc.next_apb, load, value), 500)
        push_all(sc, [(base + r % 4, sq.RETUNE, ftw(CARRIER_B + 0.0005 * (r % 3 - 1)),
                       (r % 2) << 16 | rng.randint(0, 0xFFFF), 1),
                      (base + 16 + (r + 1) % 4, sq.GAIN, rng.randint(0x3800, 0x5800), 0, 1)])


def swap_in(sc, lane, load=6, value=0):
    swap = slot_after(time_of(sc.next_apb, load, value), 400) + lane
    sc.push(sq.SWAP, swap)
    return swap


# Queue independence

def interleaved_push(sc, first, second):
    """Command registers of both queues written alternately, then both pushes.

    first and second are (band, kind, time, arg0, arg1). The words of the
    first band go out first in every pair, and the second band's push leads.
    """
    words = []
    for entry in (first, second):
        band, kind, time, arg0, arg1 = entry
        names = CMD_B if band else CMD_A
        words.append([(names[0], time & top.MASK32), (names[1], time >> 32), (names[2], arg0),
                      (names[3], arg1)])
    for pair in zip(*words):
        for addr, data in pair:
            sc.write(addr, data)
    for band, kind, _, _, _ in (second, first):
        sc.write(CMD_B_PUSH if band else rg.CMD_PUSH, kind)


def tx4d_queue_independence(rng):
    """Band A commands beside a far-future command and a full queue of band B."""
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    carriers_on(sc, start)
    program_bank(sc, 1, single_bank())
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10

    # command registers of both queues interleaved before each push, also on one sample
    kinds_a = (sq.RETUNE, sq.GAIN, sq.DITHER, sq.MUTE)
    args_a = {sq.RETUNE: (ftw(CARRIER_A + 0.0004), 0), sq.GAIN: (0x4800, 0), sq.DITHER: (0x31, 0),
              sq.MUTE: (0, 0)}
    for r in range(8):
        base = slot_after(time_of(sc.next_apb), 700)
        kind_a = kinds_a[r % 4]
        kind_b = (sq.RETUNE, sq.GAIN)[r % 2]
        arg_b = (ftw(CARRIER_B + 0.0003 * (r % 3)), (r % 2) << 16 | 0x1111 * r) if kind_b == sq.RETUNE \
            else (0x4000 + 0x200 * r, 0)
        time_a = base + r % 4
        time_b = base + (r % 4 if r < 4 else 3)
        first = (0, kind_a, time_a) + args_a[kind_a]
        second = (1, kind_b, time_b) + arg_b
        if r % 2:
            first, second = second, first
        interleaved_push(sc, first, second)
    reads(sc, (rg.CMD_TIME_LO, CMD_B_TIME_LO, rg.CMD_ARG0, CMD_B_ARG0, rg.CMD_ARG1, CMD_B_ARG1,
               rg.STATUS, STATUS_B))
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)
    swap = swap_in(sc, 1)
    after_sample(sc, swap)

    # a band B retune about 2.4 million samples ahead, then band A rounds
    now = time_of(sc.next_apb)
    far = slot_after(now, 2400000) + 3
    sc.push(sq.RETUNE, far, ftw(CARRIER_B + 0.001), 0, band=1)
    for r in range(4):
        base = slot_after(time_of(sc.next_apb), 900)
        push_all(sc, [(base + 3, sq.RETUNE, ftw(CARRIER_A + 0.0003 * (r % 2)), (r % 2) << 16, 0),
                      (base + 16 + r % 4, sq.GAIN, 0x4400 + 0x400 * r, 0, 0),
                      (base + 32 + (r + 1) % 4, sq.DITHER, 1 | (r + 2) << 4, 0, 0)])
    late_b = slot_after(time_of(sc.next_apb), 400)
    sc.push(sq.GAIN, late_b, 0x3000, band=1, note="error order")
    reads(sc, (rg.STATUS, STATUS_B, rg.IRQ_STATUS) + QUEUE_A + QUEUE_B)
    sc.write(rg.IRQ_STATUS, IRQ_ALL)

    # band B's queue filled with far-future commands, band A pushes go on
    for n in range(31):
        kind = (sq.GAIN, sq.RETUNE)[n % 2]
        arg0 = 0x4000 + 0x100 * n if kind == sq.GAIN else ftw(CARRIER_B + 0.0001 * n)
        sc.push(kind, far + 32 * (n + 1), arg0, 0, band=1)
        if n % 8 == 7:
            base = slot_after(time_of(sc.next_apb), 400)
            push_all(sc, [(base + n % 4, sq.GAIN, 0x4800 + 0x100 * n, 0, 0)])
    reads(sc, (rg.STATUS, STATUS_B))
    sc.push(sq.GAIN, far + 32 * 40, 0x4000, band=1, note="error full")
    sc.push(sq.RETUNE, slot_after(time_of(sc.next_apb), 40), ftw(CARRIER_B), band=1, note="error late")
    sc.push(sq.SWAP, far + 32 * 41, band=1, note="error type")
    for r in range(3):
        base = slot_after(time_of(sc.next_apb), 900)
        push_all(sc, [(base + 3, sq.RETUNE, ftw(CARRIER_A + 0.0002 * r), 1 << 16 | 0x2000 * r, 0),
                      (base + 20, sq.MUTE, r % 2, 0, 0), (base + 40, sq.GAIN, 0x5000, 0, 0)])
    sc.push(sq.MUTE, time_of(sc.next_apb + 40), 1, note="error late")
    reads(sc, (rg.STATUS, STATUS_B, rg.IRQ_STATUS) + QUEUE_A + QUEUE_B)
    sc.wait(400)
    reads(sc, (rg.STATUS, STATUS_B, CNT_SWAP_REJECT))
    sc.cycles = sc.next_apb + 100
    stream(sc, rng, 0, 10, start, sc.cycles)
    stream(sc, rng, 1, 12, start, sc.cycles)
    return sc


# Ingress events on one band while the other runs

def ingress_events(sc, rng, band, cycle, slot):
    """A misaligned burst, a late burst and an underflow on one port, returns (cycle, slot)."""
    # a misaligned start, dropped whole
    sc.burst(cycle, slot + 8, tone_samples(rng, 24, 0.45), band=band)
    cycle = steady(sc, rng, band, cycle + 30, slot, slot + 16 * 80)
    slot += 16 * 80

    # a burst that arrives ten slots after its first slot was released
    release = cycle_of(slot - 128)
    sc.burst(max(cycle, release + 40), slot, tone_samples(rng, 60, 0.45), band=band)
    cycle = max(cycle, release + 40) + 70
    slot += 16 * 60

    # an open burst whose beats stop for 100 cycles
    release = cycle_of(slot - 128)
    cycle = max(cycle, release - 30)
    gaps = [0] * 50
    gaps[20] = 100
    sc.burst(cycle, slot, tone_samples(rng, 50, 0.45), gaps, band=band)
    cycle += 50 + 100 + 10
    slot += 16 * 50
    cycle = steady(sc, rng, band, cycle, slot, slot + 16 * 60)
    return cycle, slot + 16 * 60


def latency_windows(sc, rng, windows, label, slot, carriers):
    """A pulse train on each port in turn, each alone in its band, returns the next slot."""
    for band in (0, 1):
        beats, end = pulse_train(sc, rng, band, cycle_of(slot) - 100, slot, 3)
        windows.append(("%s_%s" % (label, "ab"[band]), 0, slot - 64, end - slot + 128, carriers[band],
                        beats, 58, band))
        slot = end + 256
    return slot


def tx4d_ingress_events(rng):
    """Underflow, late samples and a dropped burst on band B and then on band A, with both latencies.

    We use the dual-band bank of order 8 with bandwidth 0.04 at both
    centers. With the one of order 4 and bandwidth 0.02 the pulses read about
    44.5 samples in both bands.
    """
    bank = dual_bank(8, 0.04)
    sc = top.Scenario(100)
    windows = []
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    program_bank(sc, 1, bank)
    prepare(sc)
    base = slot_after(time_of(sc.next_apb), 1400)
    push_all(sc, [(base, sq.SWAP, 0, 0, 0), (base + 1, sq.GAIN, GAIN, 0, 0),
                  (base + 2, sq.RETUNE, ftw(CARRIER_A), 0, 0), (base + 3, sq.MUTE, 0, 0, 0),
                  (base + 1, sq.GAIN, GAIN, 0, 1), (base + 3, sq.RETUNE, ftw(CARRIER_B), 0, 1)])

    # both latencies before any event
    slot = latency_windows(sc, rng, windows, "before", slot_after(base, 256), (CARRIER_A, CARRIER_B))

    # events on band B while band A streams, then the reverse
    for events in (1, 0):
        other = 1 - events
        first = slot
        cycle, slot = ingress_events(sc, rng, events, cycle_of(first - 600), first)
        steady(sc, rng, other, cycle_of(first - 600), first, slot)
        sc.next_apb = max(sc.next_apb, cycle_of(slot) + 20)
        reads(sc, INGRESS_A + INGRESS_B + (rg.IRQ_STATUS,))
        sc.write(rg.IRQ_STATUS, 0xE0 | 0xE000)
        slot = latency_windows(sc, rng, windows, "events_%s" % "ab"[events], slot + 256,
                               (CARRIER_A, CARRIER_B))
    after_sample(sc, slot)
    reads(sc, INGRESS_A + INGRESS_B + (rg.IRQ_STATUS, CNT_CLAMP))
    sc.cycles = sc.next_apb + 100
    sc.measure = windows
    return sc


# Backpressure

def fill(sc, rng, band, cycle, slot, length=200, lead=2400):
    """One long burst far ahead of its slots, which fills the port's memory."""
    cycle = max(cycle, cycle_of(slot - lead))
    sc.burst(cycle, slot, tone_samples(rng, length, 0.45), band=band)
    return cycle + length, slot + 16 * length


def tx4d_backpressure(rng):
    """Sample memories full on port A, on port B and on both, with the beats held."""
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    carriers_on(sc, start)
    slots = [start, start]
    cycles = [10, 10]

    # one port full while the other streams, then both
    for full in ((0,), (1,), (0, 1)):
        first = max(slots)
        until = first + 16 * 400
        for band in (0, 1):
            cycle = max(cycles[band], cycle_of(first - 600))
            if band in full:
                cycles[band] = steady(sc, rng, band, cycle, slots[band], first)
                cycles[band], slot = fill(sc, rng, band, cycles[band], first)
                cycles[band] = steady(sc, rng, band, cycles[band], slot, until)
            else:
                cycles[band] = steady(sc, rng, band, cycle, slots[band], until)
            slots[band] = until
        after_sample(sc, until)
        reads(sc, INGRESS_A + INGRESS_B + (rg.IRQ_STATUS,))

    # one-beat bursts at full rate on both ports near a full memory
    first = max(slots)
    for band in (0, 1):
        cycle, slot = fill(sc, rng, band, max(cycles[band], cycle_of(first - 2400)), first, 140)
        for n in range(60):
            sc.burst(cycle + n, slot + 16 * n, tone_samples(rng, 1, 0.45), band=band)
        cycles[band] = cycle + 60
        slots[band] = slot + 16 * 60
    until = max(slots) + 16 * 100
    for band in (0, 1):
        cycles[band] = steady(sc, rng, band, cycles[band], slots[band], until)
    after_sample(sc, until)
    reads(sc, INGRESS_A + INGRESS_B + (rg.IRQ_STATUS,))
    sc.cycles = sc.next_apb + 100
    return sc


# Reset in mid-traffic

BAND_B_READABLE = [STATUS_B, NCO_PHASE0_B, CMD_B_TIME_LO, CMD_B_TIME_HI, CMD_B_ARG0, CMD_B_ARG1, CMD_B_PUSH,
                   CNT_B_CMD_LATE, CNT_B_CMD_ORDER, CNT_B_CMD_SPACING, CNT_B_CMD_FULL, CNT_B_CMD_FLUSH,
                   CNT_B_ING_FLUSH, CNT_B_BURST_DROP, CNT_B_LATE, CNT_B_UNDERFLOW, CNT_CLAMP,
                   BANK_KC2[0], BANK_KC2[0] + 4, BANK_KC2[1], BANK_KC2[1] + 4]


def first_cycle(sc, rng, first, addr, held_from=None):
    """An access and a beat on each port in the first cycle after a reset.

    With held_from, the master and both sources present them from that cycle
    inside the reset and hold them, so the block takes them in the same cycle.
    """
    held = held_from is not None
    presented = held_from if held else first
    sc.read(addr, cycle=presented - 1, held=held)
    sc.next_apb = first + 3
    for band in (0, 1):
        sc.burst(presented, 256 + 16 * band, tone_samples(rng, 40, 0.4), band=band, held=held)
    reads(sc, [rg.CTRL, rg.STATUS, rg.IRQ_STATUS, rg.IRQ_ENABLE, rg.NCO_PHASE0, rg.TIME_LO, rg.TIME_HI]
          + BAND_B_READABLE)


def busy_traffic(sc, rng, first):
    """Settings, commands of both queues and traffic on both ports, returns the cycle of a reset.

    A burst is open on each port when the reset comes, and commands of both
    bands are still queued.
    """
    for addr, value in ((rg.IRQ_ENABLE, IRQ_ALL), (rg.MUTE_PATTERN, 0xA), (NCO_PHASE0_B, 0x3000),
                        (rg.NCO_PHASE0, 0x1000), (CMD_B_ARG1, 0x10000), (BANK_KC2[1], 0x123456)):
        sc.write(addr, value)
    start = slot_after(time_of(sc.next_apb, first), 1000)
    middle = cycle_of(start, first) + 700
    for band in (0, 1):
        slot = stream(sc, rng, band, cycle_of(start - 600, first) + band, start, middle + 400,
                      load=first, stop=middle - 300)
        sc.burst(middle - 30 - 20 * band, slot, tone_samples(rng, 80, 0.45), band=band)
    carriers_on(sc, start)
    band_rounds(sc, rng, 2, first)
    base = slot_after(time_of(sc.next_apb, first), 2000)
    push_all(sc, [(base, sq.RETUNE, ftw(CARRIER_A + 0.001), 0, 0), (base + 1, sq.GAIN, 0x3000, 0, 1),
                  (base + 2, sq.RETUNE, ftw(CARRIER_B + 0.001), 1 << 16, 1)])
    reads(sc, (rg.STATUS, STATUS_B))
    if sc.next_apb > middle - 10:
        raise ValueError("accesses reach the reset at cycle %d" % middle)
    return middle


def tx4d_reset_traffic(rng):
    """Resets in mid-traffic on both ports, and accesses and beats in the first cycle after each."""
    sc = top.Scenario(100)
    first = 6
    first_cycle(sc, rng, first, rg.ID)
    for round_index in range(3):
        middle = busy_traffic(sc, rng, first)
        sc.write(rg.MUTE_PATTERN, 0x3, cycle=middle - (4 if round_index == 2 else 1))
        sc.reset(middle, 3)
        first = middle + 3 + 2
        first_cycle(sc, rng, first, (rg.STATUS, CNT_B_UNDERFLOW, rg.TIME_LO)[round_index],
                    middle + 1 if round_index == 2 else None)
    middle = busy_traffic(sc, rng, first)
    sc.next_apb = middle
    reads(sc, (rg.STATUS, STATUS_B, rg.IRQ_STATUS) + INGRESS_A + INGRESS_B)
    sc.cycles = sc.next_apb + 50
    return sc


# Sync load with both bands busy

def tx4d_sync_pending(rng):
    """A sync load with commands in both queues, staged and in flight, and bursts in both memories."""
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    carriers_on(sc, start)
    program_bank(sc, 1, single_bank())
    prepare(sc)
    swap = swap_in(sc, 2)
    after_sample(sc, swap)
    program_bank(sc, 0, single_bank())
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10
    band_rounds(sc, rng, 3)
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)

    # commands queued, staged and in flight in both queues when the pulse comes
    value = 0x30000000
    sc.write(rg.SYNC_LOAD_LO, value)
    sc.write(rg.NCO_PHASE0, 0x2468ACE0)
    sc.write(NCO_PHASE0_B, 0x13579BD0)
    sc.write(rg.CTRL, 0x1)
    base = slot_after(time_of(sc.next_apb), 2000)
    push_all(sc, [(base + 2, sq.DITHER, 0x41, 0, 0), (base + 3, sq.RETUNE, ftw(CARRIER_A + 0.0004), 0, 0),
                  (base + 3, sq.RETUNE, ftw(CARRIER_B + 0.0004), 1 << 16 | 0x4000, 1),
                  (base + 9, sq.GAIN, 0x3800, 0, 1),
                  (base + 40, sq.GAIN, 0x3800, 0, 0), (base + 41, sq.SWAP, 0, 0, 0),
                  (base + 90, sq.RETUNE, ftw(CARRIER_B - 0.0004), 0, 1),
                  (base + 400, sq.MUTE, 1, 0, 0), (base + 500, sq.GAIN, 0x2000, 0, 1)])
    reads(sc, (rg.STATUS, STATUS_B))
    load = cycle_of(base + 3 - 56) + 4
    sc.sync(load - 5)

    # an open burst on each port at the load, with samples of both in the memories
    for band in (0, 1):
        first = slot_after(time_of(load - 60), 40)
        gaps = [0] * 80
        gaps[30 + 5 * band] = 40
        sc.burst(load - 60 + band, first + 16 * band, tone_samples(rng, 80, 0.45), gaps, band=band)
    sc.next_apb = max(sc.next_apb, load + 20)
    reads(sc, (rg.STATUS, STATUS_B, CNT_CMD_FLUSH, CNT_ING_FLUSH, CNT_B_CMD_FLUSH, CNT_B_ING_FLUSH,
               CNT_BURST_DROP, CNT_B_BURST_DROP, CNT_SYNC_LOAD, rg.IRQ_STATUS))

    # the new timebase, pushes at small times pass in both queues
    slot = slot_after(time_of(load + 150, load, value), 100)
    base = slot_after(time_of(sc.next_apb, load, value), 1200)
    push_all(sc, [(base + 1, sq.SWAP, 0, 0, 0), (base + 1, sq.RETUNE, ftw(0.1), 1 << 16 | 0x8000, 0),
                  (base + 1, sq.RETUNE, ftw(0.25), 1 << 16 | 0x2000, 1), (base + 66, sq.GAIN, 0x4000, 0, 0),
                  (base + 67, sq.GAIN, 0x4800, 0, 1)])
    after_sample(sc, base + 200, load=load, value=value)
    reads(sc, (rg.STATUS, STATUS_B, rg.IRQ_STATUS, CNT_SWAP_REJECT, CNT_CMD_FLUSH, CNT_B_CMD_FLUSH) + QUEUE_B)
    sc.cycles = sc.next_apb + 300
    for band in (0, 1):
        stream(sc, rng, band, 10 + band, start, load - 80, 0.45)
        stream(sc, rng, band, load + 150, slot, sc.cycles, 0.45, load=load, value=value)
    return sc


# Two instances

def common_settings(sc, rng, image, history):
    """Bank 1, carriers, gains, dither and unmute, after an instance's own history."""
    program_bank(sc, 1, image)
    prep = prepare(sc)
    sc.next_apb = prep.cycle + 10
    for band in (0, 1):
        slot = 512 + 16 * band
        cycle = 8 + band
        for n in range(history):
            length = rng.randint(30, 120)
            sc.burst(cycle, slot, tone_samples(rng, length, 0.4), random_gaps(rng, length), band=band)
            slot += 16 * (length + rng.randint(0, 30))
            cycle += length + 40
    for r in range(history):
        base = slot_after(time_of(sc.next_apb), 900)
        push_all(sc, [(base, sq.RETUNE, ftw(CARRIER_A + 0.002 * rng.random()), rng.randint(0, 1) << 16, 0),
                      (base + rng.randint(0, 3), sq.MUTE, rng.randint(0, 1), 0, 0),
                      (base + 1, sq.RETUNE, ftw(CARRIER_B + 0.002 * rng.random()), rng.randint(0, 1) << 16, 1),
                      (base + 2, sq.GAIN, rng.randint(0x2000, 0x6000), 0, 1)])
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40 + 100 * history)
    base = slot_after(time_of(sc.next_apb), 1600)
    push_all(sc, [(base, sq.SWAP, 0, 0, 0), (base + 1, sq.RETUNE, ftw(CARRIER_A), 0, 0),
                  (base + 2, sq.GAIN, GAIN, 0, 0), (base + 3, sq.DITHER, 0x21, 0, 0), (base + 3, sq.MUTE, 0, 0, 0),
                  (base + 2, sq.RETUNE, ftw(CARRIER_B), 0, 1), (base + 3, sq.GAIN, GAIN, 0, 1)])
    sc.write(rg.NCO_PHASE0, 0x40000000)
    sc.write(NCO_PHASE0_B, 0x10000000)
    sc.write(rg.DITHER_SEED, 0x2345)
    if history:
        sc.next_apb = max(sc.next_apb, cycle_of(base) + 20)
        program_bank(sc, 0, image)
        prepare(sc)


def tx4d_two_instance(rng):
    """Two instances with different histories, then the same loads, streams and commands."""
    image = single_bank()
    first = top.Scenario(9800)
    second = top.Scenario(9800)
    common_settings(first, random.Random(rng.random()), image, 6)
    common_settings(second, random.Random(rng.random()), image, 0)
    start = max(first.next_apb, second.next_apb) + 50
    first.next_apb = second.next_apb = start

    loads = []
    value = 0x20000000
    for sc in (first, second):
        sc.write(rg.SYNC_LOAD_LO, value, cycle=start)
        sc.write(rg.CTRL, 0x1, cycle=start + 10)
    pulse = start + 40
    load = pulse + 5
    loads.append(load)
    kinds = [(sq.RETUNE, 1), (sq.GAIN, 1), (sq.RETUNE, 0), (sq.GAIN, 0), (sq.SWAP, 0), (sq.DITHER, 0)]
    stream_rng = random.Random(rng.random())

    # rounds: a command of either band that only the first instance holds, undone by the next load
    for r in range(12):
        for sc in (first, second):
            sc.sync(pulse)
        for band in (0, 1):
            slot = slot_after(value, 128) + 16 * band
            samples = tone_samples(stream_rng, 48, 0.4)
            for sc in (first, second):
                sc.burst(load + 2 + band, slot, samples, band=band)
        arm = load + 8
        for sc in (first, second):
            sc.write(rg.SYNC_LOAD_LO, value + 0x100000, cycle=arm)
            sc.write(rg.CTRL, 0x1, cycle=arm + 8)
        push_cycle = arm + 16
        command_time = time_of(push_cycle + 40, load, value) + 128 + 40 + r % 4
        kind, band = kinds[r % len(kinds)]
        arg0 = {sq.RETUNE: ftw(0.31), sq.GAIN: 0x7000, sq.DITHER: 0x51, sq.SWAP: 0}[kind]
        first.push(kind, command_time, arg0, 1 << 16 | 0x1234, cycle=push_cycle, band=band)
        apply_cycle = cycle_of(command_time - 56, load, value)
        pulse = apply_cycle + r - 5
        load = pulse + 5
        loads.append(load)
        value += 0x100000
    for sc in (first, second):
        sc.sync(pulse)
        sc.cycles = load + 300
        sc.next_apb = load + 20
        reads(sc, (CNT_CMD_FLUSH, CNT_B_CMD_FLUSH, CNT_SYNC_LOAD))
    for band in (0, 1):
        samples = tone_samples(stream_rng, 60, 0.4)
        for sc in (first, second):
            sc.burst(load + 2 + band, slot_after(value, 128) + 16 * band, samples, band=band)
    first.pair_from = second.pair_from = loads[0]
    return first, second


# Swaps between single-band and dual-band banks

def overload_restarts(sc, until):
    """Overload restart samples of the scenario so far, up to cycle until."""
    cycles = sc.cycles
    sc.cycles = until
    model = top.Top4D(sc).run()
    sc.cycles = cycles
    return sorted(model.t_out[c + 4] for c in model.overloads
                  if c + 4 < until and model.epoch_of[c + 4] is model.epoch_of[c])


def tx4d_swap_overload(rng):
    """Swaps between a dual-band and a single-band bank, two of them in the block of an overload restart.

    Both bands run at about 0.79 with the dual-band bank of order 8, past its
    stable amplitude, so restarts come often. The single-band bank of order 2
    does not overload at this level, so the swaps on a restart leave the
    dual-band bank, on lane 0 and on lane 2. The time of each comes from a
    model run of the scenario up to that point.
    """
    single = single_bank()
    dual = dual_bank(8)
    sc = top.Scenario(20000)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    slots = [stream(sc, rng, band, 10 + band, start, sc.cycles, 0.9) for band in (0, 1)]
    carriers_on(sc, start, (0x7000, 0x7000))
    program_bank(sc, 1, dual)
    prepare(sc)
    swap = swap_in(sc, 1)
    placed = []
    plan = ((single, 0, True), (dual, 1, False), (single, 2, True), (dual, 3, False))
    for index, (image, lane, on_restart) in enumerate(plan):
        after_sample(sc, swap)
        if index < 2:
            program_bank(sc, index % 2, image)
        prep = prepare(sc)
        sc.next_apb = prep.cycle + top.PREP_CYCLES + 40
        if not on_restart:
            swap = swap_in(sc, lane)
            sc.read(rg.STATUS)
            continue
        earliest = time_of(sc.next_apb + 40) + 128 + 64
        restarts = []
        for window in (400, 3000):
            restarts = [t for t in overload_restarts(sc, cycle_of(earliest) + window) if t >= earliest]
            if restarts:
                break
        if not restarts:
            raise RuntimeError("no overload restart after sample %d" % earliest)
        swap = restarts[0] + lane
        sc.push(sq.SWAP, swap)
        placed.append(swap)
        sc.read(rg.STATUS)
    after_sample(sc, swap, 100)
    reads(sc, (rg.STATUS, rg.IRQ_STATUS, CNT_SWAP_REJECT, CNT_OVERLOAD, CNT_CLAMP))
    sc.cycles = sc.next_apb + 100
    for band in (0, 1):
        stream(sc, rng, band, cycle_of(slots[band] - 900) + band, slots[band], sc.cycles, 0.9)
    sc.placed = placed
    return sc


# Full scale on both bands

def tx4d_overload_fullscale(rng):
    """Full-scale tones on both bands past the stable amplitude, then pulses that measure both latencies."""
    bank = dual_bank(8, 0.04)
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    program_bank(sc, 1, bank)
    prepare(sc)
    base = slot_after(time_of(sc.next_apb), 1400)
    push_all(sc, [(base, sq.SWAP, 0, 0, 0), (base + 1, sq.GAIN, 0x7FFF, 0, 0),
                  (base + 2, sq.RETUNE, ftw(CARRIER_A), 0, 0), (base + 3, sq.MUTE, 0, 0, 0),
                  (base + 1, sq.GAIN, 0x7FFF, 0, 1), (base + 2, sq.RETUNE, ftw(CARRIER_B), 0, 1)])
    windows = []
    slot = base + 256
    for episode in range(2):
        length = 300
        for band in (0, 1):
            step = 0.05 * (1 + band)
            full = [(int(0.999 * FULL * math.cos(step * n)), int(0.999 * FULL * math.sin(step * n)))
                    for n in range(length)]
            sc.burst(cycle_of(slot) - 200 + band, slot, full, band=band)
        slot += 16 * (length + 20)

        # both gains back at 0.625 for the pulses, then full again
        gain_time = slot - 64 + episode
        sc.next_apb = max(sc.next_apb, cycle_of(gain_time) - 160)
        push_all(sc, [(gain_time, sq.GAIN, GAIN, 0, 0), (gain_time + 1, sq.GAIN, GAIN, 0, 1)])
        slot = latency_windows(sc, rng, windows, "overload%d" % episode, slot, (CARRIER_A, CARRIER_B))
        sc.next_apb = max(sc.next_apb, cycle_of(slot) - 160)
        push_all(sc, [(slot + episode, sq.GAIN, 0x7FFF, 0, 0), (slot + 2, sq.GAIN, 0x7FFF, 0, 1)])
        slot += 256
    after_sample(sc, slot, 100)
    reads(sc, (rg.STATUS, rg.IRQ_STATUS, CNT_OVERLOAD, CNT_CLAMP, CNT_UNDERFLOW, CNT_B_UNDERFLOW))
    sc.cycles = sc.next_apb + 100
    sc.measure = windows
    return sc


# Shortest swap spacing

def tx4d_swap_spacing(rng):
    """Two swaps at the shortest spacing of the specification, and a second swap pushed closer.

    The first pair swaps to a dual-band bank at T1 and back to band A's bank,
    rewritten as TX4 software writes it, at T2 = T1 + 4 (Nw + Np) + 128. Nw
    runs from the first cycle in which the old bank takes a write to the end
    of the PREPARE write, and Np is the specification's longest preparation,
    4096 cycles. The bank words go out four cycles apart and the swap is
    pushed with the minimum lead. Then a swap 64 samples after another is
    accepted at push and rejected at its time, because PREPARE is refused
    while the first swap is pending.
    """
    single = single_bank()
    dual = dual_bank()
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    carriers_on(sc, start)
    program_bank(sc, 1, dual)
    prepare(sc)

    # T1 to the dual-band bank, the old bank rewritten from the first cycle it takes a write
    first = slot_after(time_of(sc.next_apb), 400) + 2
    sc.push(sq.SWAP, first)
    writable = cycle_of(first) + 1
    sc.read(rg.STATUS, cycle=writable - 6)
    sc.next_apb = writable - 1
    words = program_bank(sc, 0, single, cycle=writable - 1, spacing=top.APB_SPAN)
    prep = prepare(sc, cycle=words[-1].cycle + top.APB_SPAN)
    write_cycles = prep.begin + 1 - writable
    second = first + 4 * (write_cycles + top.PREP_CYCLES) + 128
    push_begin = cycle_of((second - 128) // 4 * 4)
    for addr, data in zip(CMD_A[:4], (second & top.MASK32, second >> 32, 0, 0)):
        sc.write(addr, data, cycle=prep.cycle + 40 + 8 * CMD_A.index(addr))
    sc.write(rg.CMD_PUSH, sq.SWAP, cycle=push_begin - 1)
    sc.read(rg.STATUS, cycle=push_begin + 8)
    sc.next_apb = push_begin + 16
    after_sample(sc, second, 20)
    sc.spacing = (first, second, write_cycles, sc.read(rg.STATUS), sc.read(CNT_SWAP_REJECT))
    sc.read(rg.IRQ_STATUS)

    # a swap 64 samples after another, with PREPARE refused in between
    sc.write(rg.IRQ_STATUS, IRQ_ALL)
    program_bank(sc, 1, dual)
    prepare(sc)
    third = slot_after(time_of(sc.next_apb), 600) + 1
    sc.push(sq.SWAP, third)
    sc.push(sq.SWAP, third + 64)
    sc.write(rg.CTRL, 0x2, note="error prepare")
    sc.write(rg.CTRL, 0x2, cycle=cycle_of(third) - 1, note="error prepare")
    after_sample(sc, third + 64, 20)
    sc.rejected = sc.read(CNT_SWAP_REJECT)
    reads(sc, (rg.STATUS, rg.IRQ_STATUS))
    sc.cycles = sc.next_apb + 100
    for band in (0, 1):
        stream(sc, rng, band, 10 + band, start, sc.cycles, 0.45)
    sc.verify = spacing_checks
    return sc


def spacing_checks(sc, model):
    """Both swaps of the shortest spacing took effect, and only the closer one was rejected."""
    first, second, write_cycles, status, rejects = sc.spacing
    print("swaps at %d and %d, spacing %d samples, Nw = %d cycles" % (first, second, second - first,
                                                                     write_cycles))
    messages = []
    if second - first != 4 * (write_cycles + top.PREP_CYCLES) + 128:
        messages.append("the swaps are %d samples apart, not the shortest spacing" % (second - first))
    if status.rmask & 1 == 0 or status.rdata & 1 != 0 or rejects.rdata != 0:
        messages.append("the second swap of the shortest spacing did not take effect in the model")
    if sc.rejected.rdata != 1:
        messages.append("the model counts %d rejected swaps, not one" % sc.rejected.rdata)
    return messages


def pair_checks(first, one, other):
    """The two models' lanes and markers are equal in every cycle from the first shared load on."""
    if one.sc.cycles != other.sc.cycles:
        return ["the instances run %d and %d cycles" % (one.sc.cycles, other.sc.cycles)]
    differ = [c for c in range(first, one.sc.cycles) if one.expected(c)[:2] != other.expected(c)[:2]]
    if differ:
        return ["%d cycles differ between the instances from cycle %d, the first at %d"
                % (len(differ), first, differ[0])]
    print("instances equal in all %d cycles from cycle %d" % (one.sc.cycles - first, first))
    return []


# Flush counts of both queues at every distance from a load

FLUSH_BOUNDARIES = (-8, -3, -2, -1, 0, 1, 2, 3, 4, 5, 11, 12, 13, 22, 23, 24, 25, 50, 51, 52, 53, 54, 55,
                    56, 57, 60, 64, 84, 120)
# (band A type, d, band B type, d), one command in each queue at one load
FLUSH_PAIRS = ((sq.RETUNE, 0, sq.RETUNE, 0), (sq.GAIN, -1, sq.RETUNE, 52), (sq.DITHER, 51, sq.GAIN, -1),
               (sq.MUTE, 12, sq.GAIN, 55), (sq.RETUNE, 52, sq.GAIN, 51), (sq.GAIN, 24, sq.RETUNE, 3),
               (sq.DITHER, 56, sq.RETUNE, 56), (sq.RETUNE, -4, sq.GAIN, -4), (sq.MUTE, 3, sq.RETUNE, 84),
               (sq.GAIN, 30, sq.GAIN, 11))
FLUSH_READS_4D = (CNT_CMD_FLUSH, CNT_B_CMD_FLUSH, rg.IRQ_STATUS, rg.STATUS, STATUS_B)
FLUSH_IRQ_4D = tx4.FLUSH_IRQ | 1 << rg.IRQ_BITS["b_sync_flush"]


def tx4d_cmd_flush(rng):
    """One command per armed load at a distance d from it, in band A's queue and in band B's.

    Band A runs every type and band B its retune and gain. Each command is
    counted in its own queue's counter and interrupt for every d >= 0, and a
    few loads hold one command in each queue.
    """
    sc = top.Scenario(100)
    sc.write(rg.IRQ_ENABLE, IRQ_ALL)
    start = slot_after(time_of(sc.next_apb), 1000)
    carriers_on(sc, start)
    program_bank(sc, 1, dual_bank())
    prepare(sc)
    swap = swap_in(sc, 2)
    after_sample(sc, swap)
    program_bank(sc, 0, single_bank())
    prep = sc.write(rg.CTRL, 0x2)

    def lead_in(until):
        for band in (0, 1):
            steady(sc, rng, band, 10 + band, start, until)

    train = tx4.FlushTrain(sc, rng, lead_in, FLUSH_READS_4D, FLUSH_IRQ_4D, bands=(0, 1))
    band_a = tx4.FlushOrders(rng, CARRIER_A)
    band_b = tx4.FlushOrders(rng, CARRIER_B, band=1)
    rounds = tx4.flush_schedule(rng, [(band_a, sq.RETUNE, tx4.FLUSH_DISTANCES),
                                      (band_b, sq.RETUNE, tx4.FLUSH_DISTANCES),
                                      (band_b, sq.GAIN, FLUSH_BOUNDARIES),
                                      (band_a, sq.GAIN, FLUSH_BOUNDARIES),
                                      (band_a, sq.DITHER, FLUSH_BOUNDARIES),
                                      (band_a, sq.MUTE, FLUSH_BOUNDARIES)])
    for index, (kind_a, d_a, kind_b, d_b) in enumerate(FLUSH_PAIRS):
        rounds.insert(20 + 30 * index, [band_a(kind_a, d_a), band_b(kind_b, d_b)])
    swaps = list(FLUSH_BOUNDARIES)
    rng.shuffle(swaps)
    tx4.run_flush_rounds(sc, train, rounds, swaps, prep.cycle + top.PREP_CYCLES + 40)
    samples = [sc.read(addr) for addr in (CNT_ING_FLUSH, CNT_B_ING_FLUSH)]
    sc.cycles = sc.next_apb + 200

    def verify(sc, model):
        tx4.flush_summary(train)
        messages = tx4.flush_checks(train, {0: (CNT_CMD_FLUSH, rg.IRQ_BITS["sync_flush"]),
                                            1: (CNT_B_CMD_FLUSH, rg.IRQ_BITS["b_sync_flush"])})
        for band, access in enumerate(samples):
            if access.rdata:
                messages.append("the loads flush %d samples of band %s" % (access.rdata, "AB"[band]))
        return messages

    sc.verify = verify
    return sc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    result = globals()[args.test](rng)
    out = pathlib.Path(args.out)
    pairs = result if isinstance(result, tuple) else (result,)
    suffixes = ["", "_b"]
    failed = False
    models = []
    for index, scenario in enumerate(pairs):
        model = top.Top4D(scenario).run()
        models.append(model)
        model.write_files(out / f"stim{suffixes[index]}.txt", out / f"apb{suffixes[index]}.txt")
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
        if getattr(scenario, "measure", None):
            model.write_measure(out / "meas.txt", scenario.measure)
        if getattr(scenario, "placed", None):
            print("swaps placed at", " ".join(str(t) for t in scenario.placed))
            restarts = {model.t_out[c + 4] for c in model.overloads if c + 4 < scenario.cycles}
            for time in scenario.placed:
                if time - time % 4 not in restarts:
                    print("swap at %d is not in the block of an overload restart" % time)
                    failed = True
        print("overload restarts:", len(model.overloads))
        for message in getattr(scenario, "verify", lambda *_: [])(scenario, model):
            print(message)
            failed = True
        if getattr(scenario, "pair_from", None) is not None:
            (out / "pair.txt").write_text("%d\n" % scenario.pair_from)
    if len(models) == 2:
        for message in pair_checks(pairs[0].pair_from, *models):
            print(message)
            failed = True
    print("wrote", args.test)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
