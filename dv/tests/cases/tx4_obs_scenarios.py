#!/usr/bin/env python3
"""Stimulus and expected values of the observation path tests at the hk_tx4 top level."""

import argparse
import math
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from hkmodel import coef, obs, top  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402
import tx4_scenarios as tx4  # noqa: E402

FULL = 1 << 15
GRID = 1 << 22
CARRIER_STEP = 307          # carrier 307/1024 of the output rate, on the LO grid
NOISE_STEP = 369            # 0.36, in the shaped noise of the 0.3 bank
FIRST = 6                   # first cycle after the reset at the start of a scenario


def reg(channel, offset):
    return obs.BASE + obs.STRIDE * channel + offset


def setup_word(ratio_log2, length):
    return ratio_log2 | (length - 1) << 16


def steady_stream(sc, rng, cycle, slot, count, amplitude, longest=240):
    """Back-to-back bursts of one constant sample, so the carrier is a clean tone."""
    value = (int(amplitude * FULL), 0)
    while count > 0:
        length = min(count, rng.randint(60, longest))
        gaps = tx4.random_gaps(rng, length, 0.05, 3)
        sc.burst(cycle, slot, [value] * length, gaps)
        cycle += length + sum(gaps) + rng.randint(1, 10)
        slot += 16 * length
        count -= length
    return slot


def carrier_on(sc, image, carrier_word, dither=0x21):
    """Bank 1 prepared and swapped in, carrier, gain, dither and unmute. Returns the swap time."""
    tx4.program_bank(sc, 1, image)
    tx4.prepare(sc)
    base = tx4.slot_after(tx4.time_of(sc.next_apb), 800)
    sc.push(sq.SWAP, base)
    sc.push(sq.RETUNE, base + 1, carrier_word, 1 << 16)
    sc.push(sq.GAIN, base + 2, 0x5000)
    sc.push(sq.DITHER, base + 3, dither)
    sc.push(sq.MUTE, base + 3, 0)
    return base


def order4_bank():
    return coef.design_bank("butter", 0.3, 0.02, 4).image


# Band power ratio against an FFT of the bitstream

def check_ratio(model, label):
    """In-band over out-of-band power from the registers against the FFT, in dB."""
    runs = {}
    for unit in model.obs_units:
        for channel, run, _ in unit.unit.finished:
            runs[channel] = run
    if set(runs) != {0, 1}:
        print("FAILED %s: both channels must complete a measurement, got %s" % (label, sorted(runs)))
        return False
    results = []
    for channel in (0, 1):
        run = runs[channel]
        if run.ftw % GRID:
            print("FAILED %s: channel %d LO off the table grid" % (label, channel))
            return False

        # the measured samples must reach the lane port unmuted, so the testbench compares them
        for cycle in range(run.start_cycle + 1, run.last_cycle + 1):
            lane, _, _, _, check = model.expected(cycle + 1)
            if lane != model._decision_word(cycle) or not check & 1:
                print("FAILED %s: channel %d sample at cycle %d not on the lane port" % (
                    label, channel, cycle + 1))
                return False
        band, spread = obs.fft_reference(run.bits, run.ftw, run.ratio_log2, run.length)
        register = obs.register_power(run.result, run.length)
        rounding = obs.rounding_bound(run.result, run.length)
        results.append((band, spread, register, rounding))
        print("%s channel %d: LO %.5f, r %d, L %d, POWER %d, P %.6g, F %.6g, "
              "phase spread %.4f, rounding %.2g" % (
                  label, channel, run.ftw / 2.0 ** 32, run.ratio_log2, run.length, run.result,
                  register, band, spread, rounding))

    (band0, spread0, reg0, rounding0), (band1, spread1, reg1, rounding1) = results
    tolerance = obs.ratio_tolerance_db((spread0, spread1), (rounding0, rounding1),
                                       (runs[0].length, runs[1].length))
    from_registers = 10 * math.log10(reg0 / reg1)
    from_fft = 10 * math.log10(band0 / band1)
    difference = from_registers - from_fft
    print("%s in-band over out-of-band: registers %.3f dB, FFT %.3f dB, difference %.3f dB, "
          "tolerance %.3f dB" % (label, from_registers, from_fft, difference, tolerance))
    if abs(difference) > tolerance:
        print("FAILED %s: ratio differs by %.3f dB" % (label, difference))
        return False
    return True


# Scenarios

def tx4_obs_tone(rng):
    sc = top.Scenario(21600)
    carrier_word = CARRIER_STEP * GRID
    swap = carrier_on(sc, order4_bank(), carrier_word)
    steady_stream(sc, rng, 40, tx4.slot_after(tx4.time_of(40), 200), 5200, 0.5)

    # 4096 x 16 samples on each channel, its own stretch from its own START
    length = 4092
    sc.next_apb = max(sc.next_apb, tx4.cycle_of(swap) + 150)
    sc.write(reg(0, obs.FTW), carrier_word)
    sc.write(reg(0, obs.SETUP), setup_word(4, length))
    sc.write(reg(1, obs.FTW), NOISE_STEP * GRID)
    sc.write(reg(1, obs.SETUP), setup_word(4, length))
    sc.write(rg.IRQ_ENABLE, 1 << 10)
    start = sc.write(reg(0, obs.CTRL), 1)
    sc.write(reg(1, obs.CTRL), 1)
    sc.read(reg(0, obs.STATUS))
    sc.next_apb = start.cycle + 1 + obs.end_offset(4, length) + 20
    for channel in (0, 1):
        sc.read(reg(channel, obs.STATUS))
        sc.read(reg(channel, obs.POWER_LO))
        sc.read(reg(channel, obs.POWER_HI))
    sc.read(rg.IRQ_STATUS)
    sc.write(rg.IRQ_STATUS, 1 << 10)
    sc.read(rg.IRQ_STATUS)
    sc.cycles = sc.next_apb + 40
    sc.obs_ratio = "tone"
    return sc


def tx4_obs_events(rng):
    sc = top.Scenario(9000)
    errors = []

    def bad_write(addr, value, strobe=0xF):
        errors.append(sc.write(addr, value, strobe=strobe, note="error"))

    # a start in the first cycle after reset, on the reset setup (FTW 0, r 4, L 1)
    sc.write(reg(0, obs.CTRL), 1, cycle=FIRST - 1)
    sc.write(rg.IRQ_ENABLE, 0x400)
    sc.read(reg(0, obs.STATUS))
    sc.read(reg(0, obs.SETUP))
    sc.next_apb = FIRST + obs.end_offset(4, 1) + 4
    for offset in (obs.STATUS, obs.POWER_HI, obs.POWER_LO, obs.POWER_HI):
        sc.read(reg(0, offset))
    sc.read(rg.IRQ_STATUS)

    # refused addresses, fields and strobes
    for addr in (0x218, 0x23C, 0x258, 0x27C, 0x2FC):
        bad_write(addr, 1)
        errors.append(sc.read(addr, note="error"))
    bad_write(reg(1, obs.STATUS), 0)
    bad_write(reg(1, obs.POWER_LO), 0)
    bad_write(reg(1, obs.SETUP), setup_word(3, 1))
    bad_write(reg(1, obs.SETUP), setup_word(11, 1))
    bad_write(reg(1, obs.FTW), 0x55, strobe=0x7)
    sc.read(reg(1, obs.SETUP))
    sc.read(reg(1, obs.FTW))
    sc.read(reg(1, obs.CTRL))
    sc.write(reg(1, obs.CTRL), 0)
    sc.read(reg(1, obs.STATUS))

    # the loop running on a tone, then a restart of a measurement on channel 0
    swap = carrier_on(sc, order4_bank(), CARRIER_STEP * GRID)
    tx4.feed(sc, rng, 40, tx4.slot_after(tx4.time_of(40), 200), 2000, 0.45)
    sc.next_apb = max(sc.next_apb, tx4.cycle_of(swap) + 60)
    sc.write(reg(0, obs.FTW), rng.getrandbits(32))
    sc.write(reg(0, obs.SETUP), setup_word(5, 40))
    sc.write(reg(1, obs.FTW), CARRIER_STEP * GRID)
    sc.write(reg(1, obs.SETUP), setup_word(7, 6))
    sc.write(reg(0, obs.CTRL), 1)
    sc.write(reg(1, obs.CTRL), 1)
    sc.wait(100)
    restart = sc.write(reg(0, obs.CTRL), 1)
    sc.read(reg(0, obs.STATUS))
    sc.next_apb = restart.cycle + 1 + obs.end_offset(5, 40) + 2
    for channel in (0, 1):
        for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
            sc.read(reg(channel, offset))
    sc.read(rg.IRQ_STATUS)
    sc.write(rg.IRQ_STATUS, 0x400)

    # a sync load aborts channel 1, and channel 0 starts in the cycle before the load
    sc.write(rg.SYNC_LOAD_LO, 0x10000000)
    sc.write(rg.CTRL, 0x1)
    sc.write(reg(1, obs.SETUP), setup_word(8, 20))
    sc.write(reg(0, obs.SETUP), setup_word(4, 8))
    sc.write(reg(1, obs.CTRL), 1)
    pulse = sc.next_apb + 200
    sc.sync(pulse)
    sc.write(reg(0, obs.CTRL), 1, cycle=pulse + 3)
    sc.next_apb = pulse + 12
    for channel in (1, 0):
        for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
            sc.read(reg(channel, offset))
    sc.next_apb = pulse + 5 + obs.end_offset(4, 8) + 4
    for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
        sc.read(reg(0, offset))
    sc.read(rg.IRQ_STATUS)

    # a reset in the middle of two measurements, and a read in the first cycle after it
    sc.write(reg(0, obs.SETUP), setup_word(6, 30))
    sc.write(reg(0, obs.CTRL), 1)
    sc.write(reg(1, obs.CTRL), 1)
    middle = sc.next_apb + 150
    sc.reset(middle, 3)
    first = middle + 3 + 2
    sc.read(reg(1, obs.STATUS), cycle=first - 1)
    for offset in (obs.POWER_LO, obs.POWER_HI, obs.SETUP, obs.FTW):
        sc.read(reg(1, offset))
    sc.write(reg(1, obs.SETUP), setup_word(4, 3))
    start = sc.write(reg(1, obs.CTRL), 1)
    sc.next_apb = start.cycle + 1 + obs.end_offset(4, 3) + 2
    for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
        sc.read(reg(1, offset))
    sc.read(reg(0, obs.STATUS))
    sc.read(rg.IRQ_STATUS)
    sc.cycles = sc.next_apb + 40
    sc.obs_needs = ["start 0 in the first cycle", "start 0 busy", "load aborts 1",
                    "start 0 with the load", "reset while busy"]
    return sc


def tx4_obs_setup(rng):
    sc = top.Scenario(9000)
    swap = carrier_on(sc, order4_bank(), CARRIER_STEP * GRID)
    tx4.feed(sc, rng, 40, tx4.slot_after(tx4.time_of(40), 200), 2400, 0.45)
    sc.next_apb = max(sc.next_apb, tx4.cycle_of(swap) + 60)
    sc.write(rg.IRQ_ENABLE, 0x400)

    # channel 0 runs on its first setup while the second is written, then starts on the second
    sc.write(reg(0, obs.FTW), CARRIER_STEP * GRID)
    sc.write(reg(0, obs.SETUP), setup_word(5, 40))
    sc.write(reg(1, obs.FTW), NOISE_STEP * GRID)
    sc.write(reg(1, obs.SETUP), setup_word(6, 12))
    first = sc.write(reg(0, obs.CTRL), 1)
    sc.write(reg(1, obs.CTRL), 1)
    sc.write(reg(0, obs.FTW), rng.randrange(1024) * GRID)
    sc.write(reg(0, obs.SETUP), setup_word(4, 8))
    sc.read(reg(0, obs.STATUS))
    sc.read(reg(0, obs.FTW))
    sc.read(reg(0, obs.SETUP))

    # channel 1 gets a new setup while busy and a START that restarts it on that setup
    sc.write(reg(1, obs.FTW), rng.getrandbits(32))
    sc.write(reg(1, obs.SETUP), setup_word(7, 3))
    sc.wait(40)
    restart = sc.write(reg(1, obs.CTRL), 1)
    sc.read(reg(1, obs.STATUS))
    sc.next_apb = max(first.cycle + 1 + obs.end_offset(5, 40),
                      restart.cycle + 1 + obs.end_offset(7, 3)) + 2
    for channel in (0, 1):
        for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI, obs.SETUP):
            sc.read(reg(channel, offset))
    sc.read(rg.IRQ_STATUS)
    sc.write(rg.IRQ_STATUS, 0x400)
    second = sc.write(reg(0, obs.CTRL), 1)
    sc.next_apb = second.cycle + 1 + obs.end_offset(4, 8) + 2
    for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
        sc.read(reg(0, offset))

    # START in the cycle in which time_restart is high, on a channel busy for 200 cycles
    sc.write(rg.SYNC_LOAD_LO, 0x10000000)
    sc.write(rg.CTRL, 0x1)
    sc.write(reg(0, obs.SETUP), setup_word(6, 60))
    sc.write(reg(1, obs.SETUP), setup_word(8, 20))
    sc.write(reg(0, obs.CTRL), 1)
    sc.write(reg(1, obs.CTRL), 1)
    sc.write(reg(0, obs.SETUP), setup_word(4, 8))
    pulse = sc.next_apb + 200
    sc.sync(pulse)
    sc.write(reg(0, obs.CTRL), 1, cycle=pulse + 3)
    sc.next_apb = pulse + 12
    for channel in (0, 1):
        sc.read(reg(channel, obs.STATUS))
    sc.next_apb = pulse + 5 + obs.end_offset(4, 8) + 4
    for offset in (obs.STATUS, obs.POWER_LO, obs.POWER_HI):
        sc.read(reg(0, offset))
    sc.read(reg(1, obs.STATUS))
    sc.read(rg.IRQ_STATUS)
    sc.cycles = sc.next_apb + 40
    sc.obs_needs = ["setup 0 busy", "setup 1 busy", "start 1 busy", "start 0 busy with the load",
                    "load aborts 1"]
    return sc


def events_seen(model, sc):
    """Names of the corner cases that the run really contains."""
    seen = set()
    for unit in model.obs_units:
        loads = {cycle for cycle, what in unit.events if what == "load"}
        for cycle, what in unit.events:
            if what.startswith("start") and model.epoch_of[cycle].first_cycle == cycle \
                    and model.epoch_of[cycle].kind == "reset":
                seen.add(what.split(" busy")[0] + " in the first cycle")
            if what in ("start 0 busy", "start 1 busy") or what.startswith("setup"):
                seen.add(what)
            if what == "start 0" and cycle in loads:
                seen.add("start 0 with the load")
            if what == "start 0 busy" and cycle in loads:
                seen.add("start 0 busy with the load")
        for cycle in loads:
            if any(what == "start 1" and c < cycle for c, what in unit.events):
                seen.add("load aborts 1")
    for assert_cycle, _ in sc.resets[1:]:
        for unit in model.obs_units:
            if unit.last_cycle == assert_cycle - 1 and any(ch.busy for ch in unit.unit.channels):
                seen.add("reset while busy")
    return seen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sc = globals()[args.test](rng)
    out = pathlib.Path(args.out)
    model = top.Top(sc).run()
    model.write_files(out / "stim.txt", out / "apb.txt")
    failed = False
    for line in model.log:
        print(line)
    for access in sc.accesses:
        expected_error = access.note.startswith("error")
        if access.error != expected_error and not access.aborted:
            print("FAILED: cycle %d %s %03x %08x PSLVERR %d in the model, scenario expects %d" % (
                access.cycle, "write" if access.write else "read", access.addr, access.data,
                access.error, expected_error))
            failed = True
    for unit in model.obs_units:
        for channel, run, _ in unit.unit.finished:
            print("measurement of channel %d from cycle %d to %d: POWER %d" % (
                channel, run.start_cycle, run.end_cycle, run.result))
    if getattr(sc, "obs_ratio", None):
        failed |= not check_ratio(model, sc.obs_ratio)
    missing = [name for name in getattr(sc, "obs_needs", []) if name not in events_seen(model, sc)]
    if missing:
        print("FAILED: scenario misses " + ", ".join(missing))
        failed = True
    print("wrote", args.test)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
