"""Cycle model of hk_tx4 driven by a stimulus scenario."""

from . import frontend, loop
from . import obs
from . import ingress as ing
from . import regs as rg
from . import seqtime as sq

# Event bookkeeping may land a few cycles either side of the nominal cycle,
# so register reads and irq near a change are compared only where they are
# stable over this many cycles either side.
WINDOW = 3
PREP_CYCLES = 4096
APB_GAP = 8
# Setup, access and two wait cycles. The testbench master fails an access
# that waits longer, so scripted accesses must be at least this far apart.
APB_SPAN = 4
MASK32 = 0xFFFFFFFF


class Access:
    def __init__(self, cycle, write, addr, data=0, strobe=0xF, note="", held=False):
        self.cycle = cycle          # setup phase, the access phase is the next cycle
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.note = note
        self.held = held            # the master keeps presenting it through a reset
        self.begin = cycle + 1      # access phase as the block sees it
        self.rdata = 0
        self.rmask = MASK32
        self.error = False
        self.aborted = False
        self.snapshots = None


class Beat:
    def __init__(self, burst, data, last, user, earliest, held=False, band=0):
        self.band = band
        self.burst = burst
        self.data = data
        self.last = last
        self.user = user
        self.earliest = earliest
        self.held = held
        self.cycle = None


class Unwrapped:
    """A command seen by the data path, with its time unwrapped against an epoch."""

    def __init__(self, command, time):
        self.kind = command.kind
        self.time = time
        self.arg0 = command.arg0
        self.arg1 = command.arg1
        self.cycle = command.cycle


class Scenario:
    def __init__(self, cycles, reset_cycles=4):
        self.cycles = cycles
        self.resets = [(0, reset_cycles)]
        self.accesses = []
        self.beats = []             # both ports, each beat with its band
        self.sync_high = set()
        self.bursts = 0
        self.next_apb = reset_cycles + 2

    # APB

    def _slot(self, cycle):
        if cycle is None:
            cycle = self.next_apb
        self.next_apb = cycle + APB_GAP
        return cycle

    def write(self, addr, data, cycle=None, strobe=0xF, note="", held=False):
        access = Access(self._slot(cycle), True, addr, data & MASK32, strobe, note, held)
        self.accesses.append(access)
        return access

    def read(self, addr, cycle=None, note="", held=False):
        access = Access(self._slot(cycle), False, addr, note=note, held=held)
        self.accesses.append(access)
        return access

    def push(self, kind, time, arg0=0, arg1=0, cycle=None, note="", band=0):
        """Command registers then CMD_PUSH (CMD_B_* of band 1), returns the push access."""
        offset = rg.CMD_B_TIME_LO - rg.CMD_TIME_LO if band else 0
        self.write(rg.CMD_TIME_LO + offset, time & MASK32, cycle)
        self.write(rg.CMD_TIME_HI + offset, time >> 32)
        self.write(rg.CMD_ARG0 + offset, arg0)
        self.write(rg.CMD_ARG1 + offset, arg1)
        return self.write(rg.CMD_PUSH + offset, kind, note=note)

    def wait(self, cycles):
        self.next_apb += cycles

    # stream and sync

    def burst(self, cycle, start, samples, gaps=None, held=False, band=0):
        """Beats of one burst, sample n no earlier than cycle + n + gaps[n].

        The source gives up a burst that a reset cuts, unless it is held, in
        which case it presents every beat through the reset and on after it.
        Band 1 bursts go to the second stream port of TX4D.
        """
        self.bursts += 1
        offset = 0
        for n, (i, q) in enumerate(samples):
            if gaps is not None:
                offset += gaps[n]
            data = (i & 0xFFFF) | ((q & 0xFFFF) << 16)
            self.beats.append(Beat(self.bursts, data, n == len(samples) - 1,
                                   start if n == 0 else 0, cycle + n + offset, held, band))

    def port_beats(self, band):
        return [beat for beat in self.beats if beat.band == band]

    def sync(self, cycle, width=1):
        for c in range(cycle, cycle + width):
            self.sync_high.add(c)

    def reset(self, cycle, length=3):
        self.resets.append((cycle, cycle + length))


class Epoch:
    """One run of the timebase, from a reset or a sync load to the next."""

    def __init__(self, kind, first_cycle, start):
        self.kind = kind            # "reset" or "load"
        self.first_cycle = first_cycle
        self.last_cycle = None
        self.start = start          # t_out of the first cycle
        self.releases = {}
        self.phase0 = 0
        self.seed = 1
        self.commands = []
        self.prepares = []          # (cycle, set index, image)
        self.releases_b = {}
        self.phase0_b = 0
        self.commands_b = []


class Control:
    """Everything but the data path, for one run between resets."""

    def __init__(self, top, first_cycle):
        self.time = sq.Timebase()
        self.seq = sq.Sequencer()
        self.ingress = ing.Ingress()
        self.regs = rg.Registers(top.BUILD)
        self.prep_end = None
        self.prep_cause = 0
        self.load_next = False
        self.epoch = Epoch("reset", first_cycle, 0)
        top.epochs.append(self.epoch)
        self.obs = obs.ObsRegisters()
        top.obs_units.append(self.obs)

    def swap_pending(self):
        return self.seq.swap_pending(self.time.t_out)

    def view(self, cycle):
        return {"t_out": self.time.t_out, "swap_pending": int(self.swap_pending()),
                "level": self.seq.level, "muted": 0, "epoch": self.epoch, "cycle": cycle}


class TopModel:
    """Reset timeline, APB, register file, counters and interrupt of a top model.

    A subclass supplies its own Control and the hooks for what its top does
    differently: command pushes, swaps, preparation, sync loads and the data path.
    """

    BUILD = rg.BUILD_TX4
    COUNTERS = rg.COUNTERS
    STABLE = {rg.CTRL, rg.STATUS, rg.IRQ_STATUS}
    # push registers and the band whose queue each feeds
    PUSH_BANDS = {rg.CMD_PUSH: 0}
    # Refused pushes that have a counter of their own
    REFUSALS = {"late": "cmd_late", "order": "cmd_order", "spacing": "cmd_spacing",
                "full": "cmd_full"}
    # Read bits that are never compared, by address
    UNCHECKED = {}

    def __init__(self, scenario):
        self.sc = scenario
        self.epochs = []
        self.overloads = set()
        self.log = []

    # control pass

    def _start_control(self):
        """Reset timeline and per-cycle records of a control pass."""
        sc = self.sc
        n = sc.cycles
        rst = [1] * n
        in_reset = [False] * n
        run_start = set()
        for assert_cycle, release_cycle in sc.resets:
            for c in range(assert_cycle, min(n, release_cycle)):
                rst[c] = 0
            for c in range(assert_cycle, min(n, release_cycle + 2)):
                in_reset[c] = True
            run_start.add(release_cycle + 2)

        self.rst = rst
        self.in_reset = in_reset
        self._place_accesses()
        self.obs_units = []
        self.t_out = [None] * n
        self.epoch_of = [None] * n
        self.irq_level = [0] * n
        self.irq_enable_prep = [False] * n
        self.prep_windows = []
        self.snap = {}
        self.patterns = {}
        self.markers = {}
        by_begin = {}
        for access in sc.accesses:
            if not access.aborted:
                by_begin.setdefault(access.begin, []).append(access)
        wanted = set()
        for access in sc.accesses:
            for c in range(access.begin - WINDOW, access.begin + 1 + WINDOW):
                wanted.add(c)
        return run_start, by_begin, wanted

    def _place_accesses(self):
        """Access phase of every access as the block sees it, after the resets.

        The block takes an access that is still presented when it leaves reset
        in its first cycle after reset. A held access is presented through the
        reset. Any other access comes from a master that is reset with the
        block, so it is given up when rst_n is low in its setup cycle or in an
        access cycle before pready, and presented otherwise. A write has
        pready in its first access cycle and a read in its second. A push may
        wait two cycles, so a scenario with a push whose wait a reset may cut
        is an error.
        """
        n = self.sc.cycles
        first_after = {}
        for assert_cycle, release_cycle in self.sc.resets:
            for c in range(assert_cycle, release_cycle + 2):
                first_after[c] = release_cycle + 2
        for access in self.sc.accesses:
            setup = access.cycle
            begin = setup + 1
            access.begin = begin
            access.aborted = False
            if begin >= n:
                continue
            if not self.in_reset[begin]:
                push = access.write and access.addr & 0xFFC in self.PUSH_BANDS
                if push and any(self.in_reset[c] for c in range(begin + 1, min(n, begin + 3))):
                    raise ValueError("push at cycle %d may still wait when a reset begins" % setup)
                if access.write or begin + 1 >= n or not self.in_reset[begin + 1]:
                    continue
                cut = begin + 1
            else:
                cut = begin
            if not access.held and (not self.rst[setup] or not self.rst[cut]):
                access.aborted = True
            else:
                access.begin = first_after[cut]

    def _cycle(self, ctl, c, accesses, wanted):
        sc = self.sc
        regs = ctl.regs
        t = ctl.time.t_out
        self.t_out[c] = t
        self.epoch_of[c] = ctl.epoch
        events = {}
        requests = set()
        self.patterns[c] = regs.rw[rg.MUTE_PATTERN]
        self.markers[c] = regs.rw[rg.MARKER]

        def count(name, value=1):
            if value:
                events[name] = events.get(name, 0) + value

        self._cycle_start(ctl, c, t, count)

        # APB access phase
        view = ctl.view(c)
        for access in accesses:
            if obs.owns(access.addr):
                access.error = ctl.obs.access(access, c)
            elif access.write and access.addr & 0xFFC in self.PUSH_BANDS:
                if access.strobe != 0xF:
                    access.error = True
                    access.reason = "strobe"
                    continue
                if self.PUSH_BANDS[access.addr & 0xFFC]:
                    reason = self._push_b(ctl, access.data & 0x7, t, c)
                    refusals = {key: "b_" + name for key, name in self.REFUSALS.items()}
                else:
                    reason = self._push(ctl, access.data & 0x7, t, c)
                    refusals = self.REFUSALS
                access.error = reason is not None
                access.reason = reason
                if reason in refusals:
                    count(refusals[reason])
            elif access.write:
                reason = regs.write_error(access.addr, access.data, access.strobe, view)
                access.error = reason is not None
                access.reason = reason
                if reason is None:
                    access.pending = True
            else:
                access.rdata, access.error = regs.read(access.addr, view)

        # sync pulse, sampled at the edge that starts this cycle
        armed, unarmed = ctl.time.step(c, int((c - 1) in sc.sync_high), regs.sync_arm,
                                       regs.sync_load)
        count("sync_unarmed", int(unarmed))

        self._stream(ctl, c, t, count)

        # command stage and swap bookkeeping
        for command in ctl.seq.step(c, t, regs.ready):
            if command.rejected:
                count("swap_reject")
            else:
                ctl.epoch.commands.append(command)
        swaps = self._swaps(ctl, c, t)

        # preparation
        prep_done = ctl.prep_end == c
        if prep_done:
            ctl.prep_end = None

        # register snapshots for reads near this cycle
        if c in wanted:
            self.snap[c] = (regs.snapshot(), ctl.view(c))

        # edge at the end of the cycle
        ctrl_written = False
        for access in accesses:
            if getattr(access, "pending", False):
                requests |= regs.write(access.addr, access.data)
                ctrl_written |= access.addr & 0xFFC == rg.CTRL
                self._written(ctl, c, t, access)
            if not access.write and not access.error:
                regs.read_side_effect(access.addr, view)

        # An accepted CTRL write in the cycle of an armed pulse keeps its
        # SYNC_ARM, so software can arm the next pulse in that cycle.
        if armed and not ctrl_written:
            regs.rw[rg.CTRL] &= ~1
        for _ in range(swaps):
            regs.active ^= 1
            regs.ready = False
        if prep_done:
            regs.prep_busy = False
            regs.ready = not ctl.prep_cause
            regs.prep_error = bool(ctl.prep_cause)
            regs.prep_cause = ctl.prep_cause
            count("prep_done")
        if "prepare" in requests:
            image, ctl.prep_cause = self._prepare(regs)
            regs.prep_busy = True
            regs.ready = False
            regs.prep_error = False
            regs.prep_cause = 0
            ctl.prep_end = c + PREP_CYCLES
            ctl.epoch.prepares.append((c, 1 - regs.active, image))
            self.prep_windows.append((c, c + PREP_CYCLES + 2 * WINDOW))
        if c in self.overloads:
            count("overload")

        # observation path, whose time_restart is high in the cycle before a load
        restart = ctl.time.pending_load is not None and ctl.time.pending_load[0] == c + 1
        count("obs_done", ctl.obs.step(c, restart))
        regs.end_cycle(events, requests)
        self.irq_level[c] = regs.irq_level()
        self.irq_enable_prep[c] = bool(regs.rw[rg.IRQ_ENABLE] >> 9 & 1)

        # timebase
        loading = ctl.time.pending_load is not None and ctl.time.pending_load[0] == c + 1
        if loading:
            counted = self._flush(ctl, t)
            if counted:
                regs.end_cycle({"cmd_flush": counted}, set())
        ctl.time.advance(c)
        if loading:
            ctl.epoch.last_cycle = c
            epoch = self._load(ctl, c)
            epoch.seed = regs.rw[rg.DITHER_SEED]
            regs.end_cycle({"sync_load": 1}, set())
            ctl.epoch = epoch
            self.epochs.append(epoch)
        else:
            ctl.epoch.last_cycle = c

    def _cycle_start(self, ctl, c, t, count):
        pass

    def _stream(self, ctl, c, t, count):
        pass

    def _written(self, ctl, c, t, access):
        pass

    def _flush(self, ctl, t):
        return ctl.seq.flush(t)

    # results

    def run(self):
        self.overload_cycles = set()
        self.run_control()
        self.run_data()
        if self.overload_cycles:
            self.overloads = set(self.overload_cycles)
            first = self.overload_cycles
            self.epochs = []
            self.overload_cycles = set()
            self.run_control()
            self.run_data()
            if self.overload_cycles != first:
                self.log.append("overload cycles moved between passes")
        for unit in self.obs_units:
            unit.resolve(self._decision_word)
        self._finish_reads()
        return self

    def _decision_word(self, cycle):
        """qz_dec of a cycle, the decisions that reach the lane port one cycle later."""
        epoch = self.epoch_of[cycle]
        if epoch.first_cycle == cycle:
            return 0
        if self.epoch_of[cycle + 1] is not epoch:
            raise ValueError("observation reads decisions across a load at cycle %d" % cycle)
        return self._decisions(epoch, cycle + 1)

    def _read_value(self, cycle, addr):
        regs, view = self.snap[cycle]
        view = dict(view)
        view["muted"] = self.muted_cycle.get(cycle, 1)
        return regs.read(addr, view)[0]

    def _finish_reads(self):
        stable = set(self.STABLE)
        stable.update(range(rg.COUNTER_BASE, rg.COUNTER_BASE + 4 * len(self.COUNTERS), 4))
        if self.BUILD == rg.BUILD_TX4D:
            stable.update(rg.COUNTERS_TX4D)
            stable.add(rg.STATUS_B)
        for access in self.sc.accesses:
            if access.aborted or access.write or obs.owns(access.addr):
                continue
            begin = access.begin
            addr = access.addr & 0xFFC
            access.rdata = self._read_value(begin, addr)
            access.rmask = MASK32
            if addr in stable:
                for c in range(begin - WINDOW, begin + WINDOW + 1):
                    if c in self.snap and self.epoch_of[c] is self.epoch_of[begin]:
                        access.rmask &= ~(self._read_value(c, addr) ^ access.rdata)
            access.rmask |= self.UNCHECKED.get(addr, 0)
            near_prep = any(a <= begin <= b for a, b in self.prep_windows)
            if near_prep and addr == rg.STATUS:
                access.rmask &= ~(0xE | rg.PREP_CAUSE_MASK)
            if near_prep and addr == rg.IRQ_STATUS:
                access.rmask &= ~(1 << 9)
            access.rdata &= access.rmask

    def _marker_irq(self, cycle):
        """(marker, irq, whether irq is compared) of a cycle out of reset."""
        t = self.t_out[cycle]
        log2 = self.markers.get(cycle - 1, 8)
        marker = int(t % (1 << log2) == 0)
        levels = [self.irq_level[c] for c in range(cycle - 2 - WINDOW, cycle - 1 + WINDOW)
                  if 0 <= c < self.sc.cycles and not self.in_reset[c]]
        irq = self.irq_level[cycle - 2] if cycle >= 2 and not self.in_reset[cycle - 2] else 0
        compared = all(level == irq for level in levels)
        if any(a <= cycle <= b for a, b in self.prep_windows) and self.irq_enable_prep[cycle - 1]:
            compared = False
        return marker, irq, compared

    def cycle_of(self, time, after=0):
        for c in range(after, self.sc.cycles):
            if self.t_out[c] == time:
                return c
        raise ValueError("time %d never reaches the lane port" % time)

    def _write_apb(self, apb_path):
        ordered = sorted(self.sc.accesses, key=lambda a: a.cycle)
        for before, after in zip(ordered, ordered[1:]):
            if after.cycle - before.cycle < APB_SPAN or after.cycle - before.begin < APB_SPAN - 1:
                raise ValueError("APB accesses at cycles %d and %d overlap" % (before.cycle, after.cycle))
        with open(apb_path, "w") as out:
            for access in ordered:
                out.write("%d %d %03x %08x %x %08x %08x %d %d\n" % (
                    access.cycle, int(access.write), access.addr, access.data,
                    access.strobe, access.rdata, access.rmask if not access.write else 0,
                    int(access.error), int(access.aborted)))


def band_x(releases, commands, start, count, ftw, gain, phase, end=None):
    """Front end of one band: x of samples start to start + count - 1.

    Also returns the word and gain in effect at sample start + end - 1 (the
    last sample by default).
    """
    int_i, int_q = frontend.interpolate(releases, start, count)
    retunes = {c.time: c for c in commands if c.kind == sq.RETUNE}
    gains = {c.time: c for c in commands if c.kind == sq.GAIN}
    end = count if end is None else end
    settled = (ftw, gain)
    x = []
    for n in range(count):
        t = start + n
        if t in retunes:
            command = retunes[t]
            ftw = command.arg0 & MASK32
            if command.arg1 >> 16 & 1:
                phase = (command.arg1 & 0xFFFF) << 16
            elif n > 0:
                phase = (phase + ftw) & MASK32
        elif n > 0:
            phase = (phase + ftw) & MASK32
        if t in gains:
            gain = gains[t].arg0 & 0xFFFF
        if n == end - 1:
            settled = (ftw, gain)
        x.append(frontend.upconvert(int_i[n], int_q[n], phase, gain))
    return (x,) + settled


class Top(TopModel):
    # control pass

    def run_control(self):
        run_start, by_begin, wanted = self._start_control()
        n = self.sc.cycles
        self.tready = [0] * n
        self.stream = [(0, 0, 0, 0)] * n
        self.beats = self.sc.beats
        if any(beat.band for beat in self.beats):
            raise ValueError("a band B burst in a scenario of a top without band B")
        self.beat_index = 0
        aborted_bursts = set()
        beats = self.beats
        ctl = None
        for c in range(n):
            if self.in_reset[c]:
                ctl = None
                # the source gives up the burst it was in the middle of, unless it holds it
                index = self.beat_index
                if (0 < index < len(beats) and beats[index - 1].burst == beats[index].burst
                        and not beats[index].held):
                    aborted_bursts.add(beats[index].burst)
                while self.beat_index < len(beats) and beats[self.beat_index].burst in aborted_bursts:
                    self.beat_index += 1
                index = self.beat_index
                if index < len(beats) and beats[index].held and beats[index].earliest <= c:
                    beat = beats[index]
                    self.stream[c] = (1, beat.last, beat.data, beat.user)
                continue
            if c in run_start or ctl is None:
                ctl = Control(self, c)
            self._cycle(ctl, c, by_begin.get(c, []), wanted)
            if self.stream[c][0] and self.tready[c]:
                self.beat_index += 1

    def _stream(self, ctl, c, t, count):
        # load cycle
        if ctl.load_next:
            ctl.load_next = False
            count("ing_flush", ctl.ingress.flush())

        # stream handshake of this cycle
        tready = int(ctl.ingress.tready())
        self.tready[c] = tready
        beat = None
        if self.beat_index < len(self.beats) and self.beats[self.beat_index].earliest <= c:
            beat = self.beats[self.beat_index]
            self.stream[c] = (1, beat.last, beat.data, beat.user)

        # ingress release and the beat of this cycle
        if t % ing.SLOT == 0:
            slot = sq.time_add(t, ing.LEAD)
            i, q, late, underflow = ctl.ingress.release(slot, c)
            count("late", late)
            count("underflow", int(underflow))
            if i or q:
                ctl.epoch.releases[slot] = (i, q)
        if beat is not None and tready:
            beat.cycle = c
            dropped, flushed = ctl.ingress.accept(t, beat.data, beat.last, beat.user, c)
            count("burst_drop", int(dropped))
            count("ing_flush", flushed)

    def _push(self, ctl, kind, t, c):
        regs = ctl.regs
        reason = ctl.seq.push(kind, regs.cmd_time, regs.rw[rg.CMD_ARG0],
                              regs.rw[rg.CMD_ARG1], t, c)
        if reason == "full" or ctl.seq.level >= sq.QDEPTH - 1:
            self.log.append("push near a full queue at cycle %d" % c)
        return reason

    def _swaps(self, ctl, c, t):
        for command in ctl.seq.accepted:
            if (command.kind == sq.SWAP and not command.rejected
                    and 0 <= sq.time_diff(command.time, t) <= 3):
                command.done_cycle = c
        return sum(1 for command in ctl.seq.history
                   if getattr(command, "done_cycle", None) == c and not command.undone)

    def _prepare(self, regs):
        image = regs.bank_image(1 - regs.active)
        return image, loop.prepare(image).cause

    def _flush(self, ctl, t):
        counted = ctl.seq.flush(t)
        for command in ctl.seq.history:
            if command.kind == sq.SWAP and command.undone and getattr(command, "done_cycle", None) is not None:
                if not getattr(command, "reverted", False):
                    command.reverted = True
                    ctl.regs.active ^= 1
        return counted

    def _load(self, ctl, c):
        ctl.load_next = True
        epoch = Epoch("load", c + 1, ctl.time.t_out)
        epoch.phase0 = ctl.regs.rw[rg.NCO_PHASE0]
        return epoch

    # data path

    def run_data(self):
        self.lanes = [0x5] * self.sc.cycles
        self.muted = {}
        self.muted_cycle = {}
        carried = None
        for epoch in self.epochs:
            if epoch.kind == "reset":
                carried = {"ftw": 0, "gain": 0, "mute": True, "loop": None}
            carried = self._run_epoch(epoch, carried)

    def _run_epoch(self, epoch, carried):
        cycles = epoch.last_cycle - epoch.first_cycle + 1
        count = 4 * cycles

        # The data path counts samples on from the epoch's start without the
        # wrap, so every time below is unwrapped against it.
        start = epoch.start

        def unwrap(time):
            return start + sq.time_diff(time, start)

        # settings timeline
        commands = sorted([Unwrapped(c, unwrap(c.time)) for c in epoch.commands if not c.undone],
                          key=lambda c: (c.time, c.cycle))
        commands = [c for c in commands if c.time < start + count]
        x, settings = self._nco_x(epoch, carried, commands, unwrap, count)
        self.x_of = getattr(self, "x_of", {})
        self.x_of[id(epoch)] = x

        # loop
        model = carried["loop"]
        if epoch.kind == "reset" or model is None:
            model = loop.LoopModel(seed=1)
        else:
            model.seed = epoch.seed
            model.load(start)
        swaps = {c.time: c for c in commands if c.kind == sq.SWAP}
        dithers = {c.time: c for c in commands if c.kind == sq.DITHER}
        prepares = list(epoch.prepares)
        y = []
        for block in range(cycles):
            cycle = epoch.first_cycle + block
            while prepares and prepares[0][0] + 2 < cycle:
                _, index, image = prepares.pop(0)
                model.prepare(image, set_index=index)
            t0 = start + 4 * block
            swap_lane = None
            dither = None
            for k in range(4):
                if t0 + k in swaps:
                    swap_lane = k
                if t0 + k in dithers:
                    arg0 = dithers[t0 + k].arg0
                    dither = (k, arg0 & 1, (arg0 >> 4) & 0xF)
            y4 = model.run_block(x[4 * block:4 * block + 4], swap_lane=swap_lane,
                                 dither=dither)
            if model.last.state_flag or model.last.base_flag:
                self.overload_cycles.add(cycle - 2)
            y.extend(y4)
        self.y_of = getattr(self, "y_of", {})
        self.y_of[id(epoch)] = y
        for _, index, image in prepares:
            model.prepare(image, set_index=index)

        # mute and lanes
        mute = carried["mute"]
        mutes = {c.time: c for c in commands if c.kind == sq.MUTE}
        pattern_of = self._pattern
        for block in range(cycles):
            cycle = epoch.first_cycle + block
            bits = 0
            pattern = pattern_of(cycle - 1)
            for k in range(4):
                t = start + 4 * block + k
                if t in mutes:
                    mute = bool(mutes[t].arg0 & 1)
                forced = epoch.kind == "load" and t < start + 12
                muted = mute or forced
                self.muted[(id(epoch), t)] = muted
                bit = (pattern >> k) & 1 if muted else int(y[4 * block + k] > 0)
                bits |= bit << k
            self.lanes[cycle] = bits
            self.muted_cycle[cycle] = int(mute or (epoch.kind == "load" and start + 4 * block + 3 < start + 12))
        settings.update(mute=mute, loop=model)
        return settings

    def _nco_x(self, epoch, carried, commands, unwrap, count):
        """x of the epoch's samples and the word and gain it ends with."""
        releases = {unwrap(slot): pair for slot, pair in epoch.releases.items()}
        phase = epoch.phase0 if epoch.kind == "load" else 0
        x, ftw, gain = band_x(releases, commands, epoch.start, count, carried["ftw"],
                              carried["gain"], phase)
        return x, {"ftw": ftw, "gain": gain}

    def _pattern(self, cycle):
        return self.patterns.get(cycle, 0x5)

    # results

    def overload_restarts(self):
        """Restart samples of the overloads, from a single pass."""
        self.overload_cycles = set()
        self.run_control()
        self.run_data()
        return sorted(self.t_out[c + 4] for c in self.overload_cycles
                      if c + 4 < self.sc.cycles and self.epoch_of[c + 4] is self.epoch_of[c])

    def _decisions(self, epoch, cycle):
        y = self.y_of[id(epoch)]
        n = 4 * (cycle - epoch.first_cycle)
        return sum(int(y[n + k] > 0) << k for k in range(4))

    def expected(self, cycle):
        """(lane, marker, tready, irq, check mask) of one cycle."""
        if self.in_reset[cycle]:
            return 0x5, 0, 0, 0, 0x1F
        marker, irq, compared = self._marker_irq(cycle)
        check = 0xF if compared else 0x7
        return self.lanes[cycle], marker, self.tready[cycle], irq, check

    def write_measure(self, path, windows):
        """Latency windows: (label, after cycle, first time, samples, freq, beats, expected).

        The testbench counts only the beats that were taken, so the beat range
        of a window is moved past the beats that a reset made the source give up.
        """
        taken = [0]
        for beat in self.sc.beats:
            taken.append(taken[-1] + int(beat.cycle is not None))
        with open(path, "w") as out:
            for label, after, time, samples, freq, beats, expected in windows:
                first = self.cycle_of(time, after)
                out.write("%s %d %d %d %.12f %d %d %d %d %d\n" % (
                    label, first, samples // 4, time, freq, expected - 40, expected + 40,
                    taken[beats[0]], taken[beats[1]], expected))

    def write_files(self, stim_path, apb_path):
        with open(stim_path, "w") as out:
            for c in range(self.sc.cycles):
                valid, last, data, user = self.stream[c]
                lane, marker, tready, irq, check = self.expected(c)
                restart = int(self.epoch_of[c] is not None and self.epoch_of[c].first_cycle == c)
                accept = int(valid and self.tready[c])
                out.write("%d %d %d %d %08x %016x %x %d %d %d %x %d %d\n" % (
                    self.rst[c], int(c in self.sc.sync_high), valid, last, data, user,
                    lane, marker, tready, irq, check, restart, accept))
        self._write_apb(apb_path)


# TX4D

SUM_LEAD = 6            # blocks from the lane port back to the cycle that counts a clamp


class Control4D(Control):
    """Control of TX4D, with band B's queue and sample memory."""

    def __init__(self, top, first_cycle):
        super().__init__(top, first_cycle)
        self.seq_b = sq.Sequencer(sq.TYPES_BAND_B)
        self.ingress_b = ing.Ingress()

    def view(self, cycle):
        view = super().view(cycle)
        view["level_b"] = self.seq_b.level
        return view


class Port:
    """Scripted beats of one stream port and the handshake of every cycle."""

    def __init__(self, beats, cycles):
        self.beats = beats
        self.index = 0
        self.aborted = set()
        self.stream = [(0, 0, 0, 0)] * cycles
        self.tready = [0] * cycles

    def reset_cycle(self, c):
        # the source gives up the burst it was in the middle of, unless it holds it
        beats = self.beats
        index = self.index
        if (0 < index < len(beats) and beats[index - 1].burst == beats[index].burst
                and not beats[index].held):
            self.aborted.add(beats[index].burst)
        while self.index < len(beats) and beats[self.index].burst in self.aborted:
            self.index += 1
        index = self.index
        if index < len(beats) and beats[index].held and beats[index].earliest <= c:
            beat = beats[index]
            self.stream[c] = (1, beat.last, beat.data, beat.user)

    def offer(self, c):
        if self.index < len(self.beats) and self.beats[self.index].earliest <= c:
            beat = self.beats[self.index]
            self.stream[c] = (1, beat.last, beat.data, beat.user)
            return beat
        return None

    def advance(self, c):
        if self.stream[c][0] and self.tready[c]:
            self.index += 1


def timeline(commands, unwrap, end):
    """Commands before sample end with their times unwrapped, in time order."""
    ordered = sorted([Unwrapped(c, unwrap(c.time)) for c in commands],
                     key=lambda c: (c.time, c.cycle))
    return [c for c in ordered if c.time < end]


class Top4D(Top):
    """hk_tx4d: two stream ports, two NCOs, their clamped sum and band B's queue."""

    BUILD = rg.BUILD_TX4D
    PUSH_BANDS = {rg.CMD_PUSH: 0, rg.CMD_B_PUSH: 1}

    def __init__(self, scenario):
        super().__init__(scenario)
        self.clamp_counts = {}
        self.clamps = {}

    def run(self):
        # Clamps come from the data path and overloads from the loop, so a
        # first pass finds both and a second one counts them.
        self.clamp_counts = {}
        self.clamps = {}
        self.overload_cycles = set()
        self.run_control()
        self.run_data()
        first = set(self.overload_cycles)
        self.overloads = set(first)
        self.clamp_counts = dict(self.clamps)
        self.epochs = []
        self.overload_cycles = set()
        self.clamps = {}
        self.run_control()
        self.run_data()
        if self.overload_cycles != first or self.clamps != self.clamp_counts:
            self.log.append("overload or clamp cycles moved between passes")
        for unit in self.obs_units:
            unit.resolve(self._decision_word)
        self._finish_reads()
        return self

    # control pass

    def run_control(self):
        run_start, by_begin, wanted = self._start_control()
        n = self.sc.cycles
        self.ports = [Port(self.sc.port_beats(band), n) for band in (0, 1)]
        self.stream = self.ports[0].stream
        self.tready = self.ports[0].tready
        self.beats = self.ports[0].beats
        ctl = None
        for c in range(n):
            if self.in_reset[c]:
                ctl = None
                for port in self.ports:
                    port.reset_cycle(c)
                continue
            if c in run_start or ctl is None:
                ctl = Control4D(self, c)
            self._cycle(ctl, c, by_begin.get(c, []), wanted)
            for port in self.ports:
                port.advance(c)

    def _cycle_start(self, ctl, c, t, count):
        count("clamp", self.clamp_counts.get(c, 0))

    def _stream(self, ctl, c, t, count):
        # load cycle
        if ctl.load_next:
            ctl.load_next = False
            count("ing_flush", ctl.ingress.flush())
            count("b_ing_flush", ctl.ingress_b.flush())

        bands = ((self.ports[0], ctl.ingress, "", ctl.epoch.releases),
                 (self.ports[1], ctl.ingress_b, "b_", ctl.epoch.releases_b))
        for port, ingress, prefix, releases in bands:
            tready = int(ingress.tready())
            port.tready[c] = tready
            beat = port.offer(c)
            if t % ing.SLOT == 0:
                slot = sq.time_add(t, ing.LEAD)
                i, q, late, underflow = ingress.release(slot, c)
                count(prefix + "late", late)
                count(prefix + "underflow", int(underflow))
                if i or q:
                    releases[slot] = (i, q)
            if beat is not None and tready:
                beat.cycle = c
                dropped, flushed = ingress.accept(t, beat.data, beat.last, beat.user, c)
                count(prefix + "burst_drop", int(dropped))
                count(prefix + "ing_flush", flushed)

        # band B command stage, after this cycle's push as in band A
        ctl.epoch.commands_b.extend(ctl.seq_b.step(c, t, True))

    def _push_b(self, ctl, kind, t, c):
        regs = ctl.regs
        reason = ctl.seq_b.push(kind, regs.cmd_b_time, regs.rw[rg.CMD_B_ARG0],
                                regs.rw[rg.CMD_B_ARG1], t, c)
        if reason == "full" or ctl.seq_b.level >= sq.QDEPTH - 1:
            self.log.append("band B push near a full queue at cycle %d" % c)
        return reason

    def _flush(self, ctl, t):
        counted = super()._flush(ctl, t)
        counted_b = ctl.seq_b.flush(t)
        if counted_b:
            ctl.regs.end_cycle({"b_cmd_flush": counted_b}, set())
        return counted

    def _load(self, ctl, c):
        epoch = super()._load(ctl, c)
        epoch.phase0_b = ctl.regs.rw[rg.NCO_PHASE0_B]
        return epoch

    # data path

    def _nco_x(self, epoch, carried, commands, unwrap, count):
        """Clamped sum of both bands, and the clamp count of every cycle.

        The block on nco_x in the last cycles before a load or the end is
        still counted, so both bands run SUM_LEAD blocks past the epoch with
        every command that had reached the command stage.
        """
        start = epoch.start
        extended = count + 4 * SUM_LEAD
        reset = epoch.kind != "load"
        a = band_x({unwrap(slot): pair for slot, pair in epoch.releases.items()},
                   timeline(epoch.commands, unwrap, start + extended), start, extended,
                   carried["ftw"], carried["gain"], 0 if reset else epoch.phase0, count)
        b = band_x({unwrap(slot): pair for slot, pair in epoch.releases_b.items()},
                   timeline(epoch.commands_b, unwrap, start + extended), start, extended,
                   carried.get("ftw_b", 0), carried.get("gain_b", 0),
                   0 if reset else epoch.phase0_b, count)
        x = []
        for block in range(extended // 4):
            clamped = 0
            for k in range(4):
                total = a[0][4 * block + k] + b[0][4 * block + k]
                value = max(frontend.X_MIN, min(frontend.X_MAX, total))
                clamped += int(value != total)
                x.append(value)
            if clamped and block >= SUM_LEAD:
                self.clamps[epoch.first_cycle + block - SUM_LEAD] = clamped
        self.x_b_of = getattr(self, "x_b_of", {})
        self.x_b_of[id(epoch)] = (a[0][:count], b[0][:count])
        return x[:count], {"ftw": a[1], "gain": a[2], "ftw_b": b[1], "gain_b": b[2]}

    # results

    def expected_b(self, cycle):
        """(valid, last, data, user, tready, accept) of band B's port in one cycle."""
        port = self.ports[1]
        valid, last, data, user = port.stream[cycle]
        return valid, last, data, user, port.tready[cycle], int(valid and port.tready[cycle])

    def write_measure(self, path, windows):
        """Latency windows as for TX4, each with its band as an eighth entry (0 when left out).

        The beat range of a window counts the beats of its own port, in the
        order in which they were scripted.
        """
        taken = []
        for beats in (self.sc.port_beats(0), self.sc.port_beats(1)):
            counts = [0]
            for beat in beats:
                counts.append(counts[-1] + int(beat.cycle is not None))
            taken.append(counts)
        with open(path, "w") as out:
            for window in windows:
                label, after, time, samples, freq, beats, expected = window[:7]
                band = window[7] if len(window) > 7 else 0
                first = self.cycle_of(time, after)
                out.write("%s %d %d %d %.12f %d %d %d %d %d %d\n" % (
                    label, first, samples // 4, time, freq, expected - 40, expected + 40,
                    taken[band][beats[0]], taken[band][beats[1]], expected, band))

    def write_files(self, stim_path, apb_path):
        """TX4's stream file with band B's beat, tready and acceptance appended to each line."""
        with open(stim_path, "w") as out:
            for c in range(self.sc.cycles):
                valid, last, data, user = self.stream[c]
                lane, marker, tready, irq, check = self.expected(c)
                restart = int(self.epoch_of[c] is not None and self.epoch_of[c].first_cycle == c)
                accept = int(valid and self.tready[c])
                out.write("%d %d %d %d %08x %016x %x %d %d %d %x %d %d %d %d %08x %016x %d %d\n" % (
                    (self.rst[c], int(c in self.sc.sync_high), valid, last, data, user,
                     lane, marker, tready, irq, check, restart, accept) + self.expected_b(c)))
        self._write_apb(apb_path)
