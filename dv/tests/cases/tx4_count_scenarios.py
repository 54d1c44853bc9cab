#!/usr/bin/env python3
"""Stimulus and expected values of the load count and preparation status tests of TX4 and TX4D."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

import osc1_scenarios as o1  # noqa: E402
import tx4_scenarios as tx4  # noqa: E402
import tx4d_event_scenarios as ev  # noqa: E402
from hkmodel import ingress as ing  # noqa: E402
from hkmodel import loop, top  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402

MASK32 = 0xFFFFFFFF

# Load sweep: a burst head accepted DELAYS cycles before the load cycle, its
# start time LAGS slots from the slot grid of t_out + 128 at its acceptance,
# with t_out of the load cycle at each phase of the 16-sample slot grid
BEATS = 12
DELAYS = range(1, 13)
LAGS = (-3, -2, -1, 0, 1, 2)
PHASES = range(4)
REPORTED = (6, -1, 3)

COUNTERS_A = {"ing_flush": ev.CNT_ING_FLUSH, "late": ev.CNT_LATE,
              "underflow": ev.CNT_UNDERFLOW, "burst_drop": ev.CNT_BURST_DROP}
COUNTERS_B = {"ing_flush": ev.CNT_B_ING_FLUSH, "late": ev.CNT_B_LATE,
              "underflow": ev.CNT_B_UNDERFLOW, "burst_drop": ev.CNT_B_BURST_DROP}
CNT_SYNC_LOAD = ev.CNT_SYNC_LOAD

# Preparation runs: one STATUS read every APB_SPAN cycles from a few cycles
# after the PREPARE write to the end of the specified bound
RUN_FIRST = 4
RUN_END = top.PREP_CYCLES - 4


# Sample fates in the model

class CountedIngress(ing.Ingress):
    """The model's sample memory, with the fate of every sample tallied by burst.

    A burst is named by its port and the cycle in which its head was taken.
    """

    def __init__(self, tally, band):
        super().__init__()
        self.tally = tally
        self.band = band

    def _add(self, burst, fate, count=1):
        key = (self.band, burst.accepted[0])
        fates = self.tally.setdefault(key, {})
        fates[fate] = fates.get(fate, 0) + count

    def _samples(self):
        return {id(entry): entry for entry in self.memory if entry[0] == "smp"}

    def flush(self):
        held = self._samples()
        flushed = super().flush()
        for entry in held.values():
            self._add(entry[1], "flushed")
        return flushed

    def release(self, slot_time, cycle):
        held = self._samples()
        result = super().release(slot_time, cycle)
        left = self._samples()
        underflow = result[3]
        for key, entry in held.items():
            if key in left:
                continue
            if sq.before(entry[2], slot_time):
                self._add(entry[1], "late")
            elif underflow:
                self._add(entry[1], "underflow")
            else:
                self._add(entry[1], "released")
        return result

    def accept(self, t_out, data, last, user, cycle):
        held = len(self._samples())
        dropped, flushed = super().accept(t_out, data, last, user, cycle)
        burst = self.open
        self._add(burst, "accepted")
        if len(self._samples()) > held:
            self._add(burst, "stored")
        elif burst.dropped:
            self._add(burst, "dropped")
        elif flushed:
            self._add(burst, "flushed")
        else:
            self._add(burst, "underflow")
        return dropped, flushed


class Counted:
    """Top model whose sample memories tally the fate of every sample."""

    def run_control(self):
        self.tally = {}
        super().run_control()

    def _stream(self, ctl, c, t, count):
        for name, band in (("ingress", 0), ("ingress_b", 1)):
            memory = getattr(ctl, name, None)
            if memory is not None and not isinstance(memory, CountedIngress):
                if memory.memory or memory.open is not None:
                    raise ValueError("sample memory in use before its first cycle at %d" % c)
                setattr(ctl, name, CountedIngress(self.tally, band))
        super()._stream(ctl, c, t, count)


class CountedTop(Counted, top.Top):
    pass


class CountedTop4D(Counted, top.Top4D):
    pass


# Scenario helpers

def access(sc, addr, data=None):
    """One access at the next free APB cycle, APB_SPAN cycles after the last one."""
    cycle = sc.next_apb
    if data is None:
        result = sc.read(addr, cycle=cycle)
    else:
        result = sc.write(addr, data, cycle=cycle)
    sc.next_apb = cycle + top.APB_SPAN
    return result


def nonzero_samples(rng, count):
    """Tone samples with I never zero, so every released sample shows in the model's releases."""
    return [(i or 1, q) for i, q in tx4.tone_samples(rng, count, 0.45)]


def settle_bring_up(sc, rng, image, irq):
    """Carrier, gain and unmute, then the bank prepared and swapped in before the first load."""
    _, swap, _ = tx4.bring_up(sc, rng, image, tx4.CARRIER, 0x5000, 1, irq=irq)
    tx4.after_sample(sc, swap + 100)


def load_round(sc, rng, line, value, delay, lags, phase):
    """One armed load with a 12-beat burst on each port of lags, and the counter reads after it.

    lags maps a port to the lag of its head. CLEAR_COUNTERS is written with
    SYNC_ARM, so every count read after the load belongs to this round.
    """
    access(sc, rg.SYNC_LOAD_LO, value)
    ctrl = access(sc, rg.CTRL, 0x5)

    # load cycle with t_out at the wanted slot phase
    load = max(ctrl.begin + 1 + delay, ctrl.begin + 6)
    while line.time_of(load) % ing.SLOT != 4 * phase:
        load += 1
    head = load - delay
    grid = (line.time_of(head) + ing.LEAD) // ing.SLOT * ing.SLOT

    beats = {}
    for band, lag in lags.items():
        sc.burst(head, grid + ing.SLOT * lag, nonzero_samples(rng, BEATS), band=band)
        beats[band] = [sc.beats[-BEATS:]]
    sc.sync(load - 5)
    line.add(load, value)
    round_reads(sc, load, max(load, head + BEATS - 1), {"delay": delay, "phase": phase,
                                                       "lags": dict(lags), "beats": beats})


def round_reads(sc, load, last_event, rnd):
    """Counter reads once every count of a round is stable for the model's window."""
    sc.next_apb = last_event + top.WINDOW + 3
    reads = {}
    for band, counters in enumerate(sc.counter_sets):
        for name, addr in counters.items():
            reads[(band, name)] = access(sc, addr)
    reads["sync_load"] = access(sc, CNT_SYNC_LOAD)
    reads["irq"] = access(sc, rg.IRQ_STATUS)
    access(sc, rg.IRQ_STATUS, sc.irq_all)
    rnd.update(load=load, reads=reads)
    sc.rounds.append(rnd)


def tail_round(sc, rng, line, value, offset, phase, ports):
    """A burst still open at a release because its TLAST has not arrived, then a load.

    The burst has two beats. The first is released on time, and the TLAST is
    taken offset cycles (2 to 4) before the release of its own slot, so that
    release is an underflow. The head of a 12-beat burst on time is taken in
    between, and the load comes one to four cycles after the release.
    """
    access(sc, rg.SYNC_LOAD_LO, value)
    ctrl = access(sc, rg.CTRL, 0x5)
    load = ctrl.begin + 20
    while line.time_of(load) % ing.SLOT != 4 * phase:
        load += 1
    release = load - 1
    while line.time_of(release) % ing.SLOT:
        release -= 1
    first = release - 10
    closing = release - offset
    beats = {}
    for band in ports:
        slot = line.time_of(release) + ing.LEAD - ing.SLOT
        sc.burst(first, slot, nonzero_samples(rng, 2), [0, closing - first - 1], band=band)
        leading = sc.beats[-2:]
        grid = (line.time_of(closing + 1) + ing.LEAD) // ing.SLOT * ing.SLOT
        sc.burst(closing + 1, grid + 2 * ing.SLOT, nonzero_samples(rng, BEATS), band=band)
        beats[band] = [leading, sc.beats[-BEATS:]]
    sc.sync(load - 5)
    line.add(load, value)
    round_reads(sc, load, closing + BEATS, {"delay": None, "phase": phase,
                                            "lags": {band: None for band in ports}, "beats": beats,
                                            "offset": offset})


def tail_rounds(sc, rng, line, port_sets, value):
    for ports in port_sets:
        for phase in PHASES:
            for offset in (2, 3, 4):
                tail_round(sc, rng, line, value, offset, phase, ports)
                value += 0x10000
    return value


def load_sweep(sc, rng, line, port_sets, value):
    """Every delay, lag and phase once for each set of ports, in a shuffled order."""
    plan = []
    for ports in port_sets:
        for phase in PHASES:
            for delay in DELAYS:
                for index, lag in enumerate(LAGS):
                    lags = {band: LAGS[(index + 3 * band) % len(LAGS)] if len(ports) > 1 else lag
                            for band in ports}
                    plan.append((delay, lags, phase))
    rng.shuffle(plan)
    for delay, lags, phase in plan:
        load_round(sc, rng, line, value, delay, lags, phase)
        value += 0x10000
    return value


def sweep_scenario(rng, bands, port_sets):
    sc = top.Scenario(100)
    sc.rounds = []
    sc.counter_sets = [COUNTERS_A, COUNTERS_B][:bands]
    sc.irq_all = rg.IRQ_MASK_TX4D if bands > 1 else rg.IRQ_MASK
    irq = sum(1 << rg.IRQ_BITS[name] for name in ("sync_flush", "late", "underflow"))
    settle_bring_up(sc, rng, tx4.bank_image(), irq)
    line = tx4.Timeline()
    value = load_sweep(sc, rng, line, port_sets, 0x100000)
    tail_rounds(sc, rng, line, port_sets, value)
    sc.cycles = sc.next_apb + 60
    sc.verify = sweep_checks
    return sc


def tx4_load_ingress(rng):
    """Loads with a 12-beat burst whose head is taken 1 to 12 cycles before the load cycle.

    Heads start from three slots behind the slot grid of t_out + 128 to two
    slots ahead of it, so they are late, underflow or are released on time,
    at every phase of t_out of the load cycle on the slot grid (288 loads).
    Twelve more loads follow a burst whose TLAST has not arrived at the
    release of its slot while the next burst has begun.
    """
    return sweep_scenario(rng, 1, [(0,)])


def tx4d_load_ingress(rng):
    """The loads of tx4_load_ingress on port A, on port B and on both ports at once (900 loads)."""
    return sweep_scenario(rng, 2, [(0,), (1,), (0, 1)])


def sweep_checks(sc, model):
    """Every sample of a round's burst has one fate, and the counters read agree with it.

    Per load and port, the accepted samples equal the released, late,
    underflow-discarded and flushed ones. The late and flushed counts must
    equal CNT_LATE and CNT_ING_FLUSH, and the underflow discards cannot
    exceed CNT_UNDERFLOW. The released samples must be among the releases of
    the timebase that the load ends, with their values.
    """
    messages = []
    outcomes = {}
    by_last = {epoch.last_cycle: epoch for epoch in model.epochs}
    for rnd in sc.rounds:
        if rnd["delay"] is None:
            where = "load at cycle %d (tail %d, phase %d)" % (rnd["load"], rnd["offset"], rnd["phase"])
        else:
            where = "load at cycle %d (delay %d, phase %d)" % (rnd["load"], rnd["delay"], rnd["phase"])
        for key, read in rnd["reads"].items():
            if read.rmask != MASK32:
                messages.append("%s: read of %03x at cycle %d is not compared in every bit"
                                % (where, read.addr, read.cycle))
        if rnd["reads"]["sync_load"].rdata != 1:
            messages.append("%s: CNT_SYNC_LOAD is %d" % (where, rnd["reads"]["sync_load"].rdata))
        old = by_last.get(rnd["load"] - 1)
        for band in range(len(sc.counter_sets)):
            read = {name: rnd["reads"][(band, name)].rdata for name in COUNTERS_A}
            if band not in rnd["lags"]:
                if any(read.values()):
                    messages.append("%s: port %d has no burst and counts %s" % (where, band, read))
                continue
            lag = rnd["lags"][band]
            label = "%s, port %d, lag %s" % (where, band, lag)
            totals = dict.fromkeys(("released", "late", "underflow", "flushed"), 0)
            for beats in rnd["beats"][band]:
                fates = burst_fates(model, band, beats, old, label, messages)
                for name in totals:
                    totals[name] += fates.get(name, 0)
            if totals["late"] != read["late"] or totals["flushed"] != read["ing_flush"]:
                messages.append("%s: fates %s, CNT_LATE %d, CNT_ING_FLUSH %d"
                                % (label, totals, read["late"], read["ing_flush"]))
            if totals["underflow"] > read["underflow"] or read["burst_drop"]:
                messages.append("%s: %d underflow discards, CNT_UNDERFLOW %d, CNT_BURST_DROP %d"
                                % (label, totals["underflow"], read["underflow"], read["burst_drop"]))
            counted = (totals["flushed"], totals["late"], read["underflow"])
            if (rnd["delay"], lag, rnd["phase"]) == REPORTED and counted != (12, 0, 0):
                messages.append("%s: the reported case flushes %d, with %d late and %d underflows"
                                % ((label,) + counted))
            if rnd["delay"] is None and (read["underflow"], totals["underflow"]) != (1, 1):
                messages.append("%s: the open burst's TLAST is not the beat of an underflow" % label)
            outcome = counted + (totals["released"],)
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
    print("loads:", len(sc.rounds))
    for outcome in sorted(outcomes):
        print("flushed %d, late %d, underflows %d, released %d: %d bursts" % (outcome + (outcomes[outcome],)))
    return messages


def burst_fates(model, band, beats, old, label, messages):
    """Fates of one burst's samples in the model, checked against its beats and releases."""
    if any(beat.cycle != beat.earliest for beat in beats):
        messages.append("%s: a beat was not taken in its own cycle" % label)
    fates = model.tally.get((band, beats[0].cycle), {})
    accepted = sum(1 for beat in beats if beat.cycle is not None)
    parts = sum(fates.get(name, 0) for name in ("released", "late", "underflow", "flushed"))
    if fates.get("accepted", 0) != accepted or parts != accepted or fates.get("dropped"):
        messages.append("%s: %d accepted, fates %s" % (label, accepted, fates))
    releases = {} if old is None else (old.releases_b if band else old.releases)
    shown = 0
    for n, beat in enumerate(beats):
        pair = releases.get(sq.time_add(beats[0].user, ing.SLOT * n))
        shown += int(pair == (signed16(beat.data & 0xFFFF), signed16(beat.data >> 16)))
    if shown != fates.get("released", 0):
        messages.append("%s: %d samples released, %d in the releases" % (label, fates.get("released", 0), shown))
    return fates


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


# Preparation runs

def refused_copy(image):
    """The image with a digit at position -12 in A0, which preparation refuses with cause 2."""
    refused = dict(image, A0=loop.encode_word([(1, -12)]))
    if loop.prepare(refused).cause != loop.CAUSE_POSITION:
        raise ValueError("the copy with a digit at -12 is not refused with cause 2")
    return refused


def status_run(sc, prep, phase, cause):
    """Back-to-back STATUS reads from the PREPARE write to the specified bound."""
    first = prep.cycle + RUN_FIRST + phase
    sc.next_apb = first
    while sc.next_apb <= prep.cycle + RUN_END:
        access(sc, rg.STATUS)
    sc.prep_runs.append((first, sc.next_apb - top.APB_SPAN, cause))
    sc.next_apb = max(sc.next_apb, prep.cycle + top.PREP_CYCLES + 40)


def command_plan(sc, rng, bands, count):
    """Retunes, gain and dither changes and mutes spread over the next preparation.

    The commands of every queue are pushed now, in time order, and the first
    of them applies about when the pushes end, so the rest apply during the
    preparation that follows.
    """
    time = 0
    plan = []
    muted = False
    for n in range(count):
        base = time + 1900 * n
        plan.append((base + 3, sq.RETUNE, tx4.ftw(tx4.CARRIER + 0.0004 * (n % 3 - 1)),
                     (n % 2) << 16 | rng.randint(0, 0xFFFF), 0))
        plan.append((base + 600 + rng.randint(0, 3), sq.GAIN, rng.randint(0x3800, 0x5800), 0, 0))
        plan.append((base + 1200 + rng.randint(0, 3), sq.DITHER, int(n % 3 != 2) | rng.randint(0, 8) << 4, 0, 0))
        if n % 3 == 1:
            muted = not muted
            plan.append((base + 1500 + rng.randint(0, 3), sq.MUTE, int(muted), 0, 0))
        if bands > 1:
            plan.append((base + 300 + rng.randint(0, 3), sq.RETUNE,
                         tx4.ftw(ev.CARRIER_B + 0.0004 * (n % 3 - 1)), rng.randint(0, 1) << 16, 1))
            plan.append((base + 900 + rng.randint(0, 3), sq.GAIN, rng.randint(0x3800, 0x5800), 0, 1))
    if muted:
        plan.append((time + 1900 * count, sq.MUTE, 0, 0, 0))
    pushing = 4 * len(plan) * 5 * top.APB_GAP
    lead = tx4.slot_after(sc.time_now(), pushing + 200)
    ev.push_all(sc, [(lead + entry[0],) + entry[1:] for entry in plan])


def prep_scenario(rng, bands):
    """Preparations of a valid and a refused bank in turn, each read back to back.

    Each bank is prepared four times, with the reads at each of the four
    phases of the APB spacing, so one run reads every cycle at the end of the
    preparation. Streams run throughout, and commands of every queue apply
    during the last four preparations. The last bank prepared is the valid
    one, and a swap to it closes the run.
    """
    sc = top.Scenario(100)
    sc.prep_runs = []
    sc.time_now = lambda: tx4.time_of(sc.next_apb)
    if bands > 1:
        image = ev.dual_bank(8, 0.04)
        program = ev.program_bank
    else:
        image = tx4.bank_image()
        program = tx4.program_bank
    refused = refused_copy(image)
    if loop.prepare(image).cause != 0:
        raise ValueError("the valid bank does not prepare")

    # bank 1 swapped in under the carriers
    sc.write(rg.IRQ_ENABLE, 0x3FF if bands == 1 else 0x1FFFF)
    start = tx4.slot_after(sc.time_now(), 600 * bands)
    if bands > 1:
        ev.carriers_on(sc, start)
    else:
        tx4.carrier_on(sc, start)
    program(sc, 1, image)
    tx4.prepare(sc)
    swap = tx4.slot_after(sc.time_now(), 300) + 2
    sc.push(sq.SWAP, swap)
    tx4.after_sample(sc, swap + 40)
    sc.read(rg.STATUS)

    # bank 0 prepared eight times
    for index in range(8):
        phase = index // 2
        bank = image if index % 2 else refused
        cause = 0 if index % 2 else loop.CAUSE_POSITION
        program(sc, 0, bank)
        if index >= 4:
            command_plan(sc, rng, bands, 8)
        prep = access(sc, rg.CTRL, 0x2)
        status_run(sc, prep, phase, cause)
        sc.read(rg.IRQ_STATUS)
        sc.write(rg.IRQ_STATUS, 1 << rg.IRQ_BITS["prep_done"])

    # the last set, valid, swapped in
    swap = tx4.slot_after(sc.time_now(), 300) + 1
    sc.push(sq.SWAP, swap)
    tx4.after_sample(sc, swap + 200)
    for addr in (rg.STATUS, rg.IRQ_STATUS, ev.CNT_SWAP_REJECT):
        sc.read(addr)
    sc.cycles = sc.next_apb + 100
    for band in range(bands):
        ev.stream(sc, rng, band, 10, start + 16 * band, sc.cycles)
    sc.verify = prep_checks
    return sc


def tx4_prep_status(rng):
    return prep_scenario(rng, 1)


def tx4d_prep_status(rng):
    return prep_scenario(rng, 2)


def prep_checks(sc, model):
    """Every run sits inside the model's preparation window, where the outcome bits are left to it."""
    messages = []
    for first, last, cause in sc.prep_runs:
        if not any(a < first and last < b for a, b in model.prep_windows):
            messages.append("STATUS run from cycle %d to %d is outside a preparation" % (first, last))
    for access in sc.accesses:
        if access.write and access.addr == rg.CTRL and access.data & 0x2 and access.error:
            messages.append("PREPARE at cycle %d refused" % access.cycle)
    return messages


def write_prep_runs(path, runs):
    with open(path, "w") as handle:
        for run in runs:
            handle.write("%d %d %d\n" % run)


def counted_model(test):
    return CountedTop4D if test.startswith("tx4d_") else CountedTop


def main(cases, model_for):
    """Inputs and model log of one test, also for the OSC1 count script."""
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    scenario = cases[args.test](rng)
    out = pathlib.Path(args.out)
    model = model_for(args.test)(scenario).run()
    model.write_files(out / "stim.txt", out / "apb.txt")
    runs = getattr(scenario, "prep_runs", None)
    if runs is not None:
        write_prep_runs(out / "prep_runs.txt", runs)
    for line in model.log:
        print(line)

    failed = o1.check_accesses(scenario)
    print("overload restarts:", len(model.overloads))
    for message in getattr(scenario, "verify", lambda *_: [])(scenario, model):
        print(message)
        failed = True
    print("wrote", args.test, "with", scenario.cycles, "cycles")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(globals(), counted_model))
