"""Cycle model of hk_osc1 driven by a scenario."""

from . import loop, obs, osc, top
from . import regs as rg
from . import seqtime as sq

MASK32 = rg.MASK32
TIME_MOD = 1 << 64

BUILD_VALUE = (rg.BUILD_VALUE & 0xFFFF0000) | 0x0101
CNT_OSC_SLOT = 0x0B4
OSC_SLOTS, OSC_STATUS = 0x300, 0x304
OSC_SPACE = (0x300, 0x400)
SLOT_BASE = (0x340, 0x380)
SLOT_FIELDS = ("K0", "K1", "IC1", "IC2")
SLOT_MASKS = (MASK32, (1 << osc.K1_W) - 1, (1 << osc.IC_W) - 1, (1 << osc.IC_W) - 1)
COUNTERS = rg.COUNTERS + ["osc_slot"]

D_CMD = 14
PREWINDOW = 22
LOAD_MUTE = 3
SLOTS_GAP = 8
# Accepted pushes count in PENDING from the cycle after pready, one cycle
# after the access phase begins, and reads near that edge are masked.
PUSH_ANSWER = 1
# RUNNING follows the lane port exactly, so only PENDING is masked near a change
RUNNING_MASK = 0x7

# stage of each type, in samples ahead of the lane port
STAGE = {sq.SWAP: 7, sq.DITHER: 4, sq.MUTE: 1, sq.OSC: 1}
TYPES = (sq.SWAP, sq.MUTE, sq.DITHER, sq.OSC)


def slot_word_address(bank, slot, field):
    return SLOT_BASE[bank] + 0x10 * slot + 4 * SLOT_FIELDS.index(field)


def decode_slot(addr):
    """(bank, slot, word) of a slot word address, else None."""
    for bank, base in enumerate(SLOT_BASE):
        if base <= addr < base + 0x10 * osc.SLOTS:
            return bank, (addr - base) >> 4, (addr >> 2) & 3
    return None


def slot_of(time, t_sync, slots):
    return ((time - t_sync) % TIME_MOD) % slots


def check_push(kind, time, arg0, t_out, slots, t_sync, last_any, last_same, level):
    """OSC1 write-time checks 1 to 6, returns None or the refusal reason."""
    if kind not in TYPES or (kind == sq.DITHER and ((arg0 >> 4) & 0xF) > 11):
        return "type"
    if kind == sq.OSC:
        slot = (arg0 >> 4) & 3
        if slot >= slots:
            return "type"
        if slot_of(time, t_sync, slots) != slot:
            return "osc_slot"
    if sq.before(time, sq.time_add(t_out, sq.MIN_LEAD)):
        return "late"
    if last_any is not None and sq.before(time, last_any):
        return "order"
    if last_same.get(kind) is not None and sq.before(time, sq.time_add(last_same[kind], sq.SPACING)):
        return "spacing"
    if level >= sq.QDEPTH:
        return "full"
    return None


class Registers(rg.Registers):
    def __init__(self):
        super().__init__()
        self.counters["osc_slot"] = 0
        self.slot_words = [[[0] * len(SLOT_FIELDS) for _ in range(osc.SLOTS)] for _ in range(2)]
        self.osc_slots = 1
        self.slots_cycle = None

    def read(self, addr, view):
        addr &= 0xFFC
        if addr == rg.BUILD:
            return BUILD_VALUE, False
        if addr == CNT_OSC_SLOT:
            return self.counters["osc_slot"], False
        if OSC_SPACE[0] <= addr < OSC_SPACE[1]:
            if addr == OSC_SLOTS:
                return self.osc_slots, False
            if addr == OSC_STATUS:
                return view["running"] | (view["pending"] << 8), False
            slot = decode_slot(addr)
            if slot is None:
                return 0, True
            bank, s, word = slot
            return self.slot_words[bank][s][word], False
        return super().read(addr, view)

    def write_error(self, addr, data, strobe, view):
        addr &= 0xFFC
        if strobe != 0xF:
            return "strobe"
        if OSC_SPACE[0] <= addr < OSC_SPACE[1]:
            if addr == OSC_SLOTS:
                if data & 3 == 0:
                    return "slots"
                if view["running"] or view["pending"]:
                    return "slots busy"
                if self.slots_cycle is not None and view["cycle"] - self.slots_cycle <= SLOTS_GAP:
                    return "slots spacing"
                return None
            slot = decode_slot(addr)
            if slot is None:
                return "address"
            if slot[0] == self.active:
                return "active"
            if self.prep_busy or view["swap_pending"]:
                return "busy"
            return None
        return super().write_error(addr, data, strobe, view)

    def write(self, addr, data):
        addr &= 0xFFC
        if addr == OSC_SLOTS:
            self.osc_slots = data & 3
            return {"slots"}
        slot = decode_slot(addr)
        if slot is not None:
            bank, s, word = slot
            self.slot_words[bank][s][word] = data & SLOT_MASKS[word]
            self.ready = False
            return set()
        return super().write(addr, data)

    def end_cycle(self, events, requests):
        events = dict(events)
        refused = events.pop("osc_slot", 0)
        super().end_cycle(events, requests)
        if refused > 0:
            if "clear" not in requests:
                self.counters["osc_slot"] = min(MASK32, self.counters["osc_slot"] + refused)
            self.irq_status |= 1 << rg.IRQ_BITS["cmd_reject"]

    def snapshot(self):
        copy = super().snapshot()
        copy.slot_words = [[list(words) for words in bank] for bank in self.slot_words]
        copy.osc_slots = self.osc_slots
        return copy

    def image(self, bank):
        """Bank words and slot words of one bank, as preparation reads them."""
        image = {name: self.banks[bank][index] for index, name in enumerate(loop.BANK_FIELDS)}
        for s in range(osc.SLOTS):
            for word, name in enumerate(SLOT_FIELDS):
                image[f"{name}_{s}"] = self.slot_words[bank][s][word]
        return image


class Timebase(sq.Timebase):
    """t_out advances by one sample a cycle and wraps at 2^64."""

    def advance(self, cycle):
        if self.pending_load is not None and self.pending_load[0] == cycle + 1:
            self.t_out = self.pending_load[1]
            self.pending_load = None
            return True
        self.t_out = (self.t_out + 1) % TIME_MOD
        return False


class Sequencer(sq.Sequencer):
    """The TX4 queue with one sample per cycle and the oscillator checks."""

    def push(self, kind, time, arg0, arg1, t_out, cycle, slots=1, t_sync=0):
        reason = check_push(kind, time, arg0, t_out, slots, t_sync, self.last_any,
                            self.last_same, self.level)
        if reason is not None:
            return reason
        command = sq.Command(kind, time, arg0, arg1, cycle)
        self.queue.append(command)
        self.accepted.append(command)
        self.history.append(command)
        self.last_any = time
        self.last_same[kind] = time
        return None

    def step(self, cycle, t_out, ready):
        applied = []
        for kind in list(self.staged):
            command = self.staged[kind]
            if command.time == sq.time_add(t_out, D_CMD):
                del self.staged[kind]
                command.apply_cycle = cycle
                if kind == sq.SWAP and not ready:
                    command.rejected = True
                else:
                    self.inflight.append(command)
                applied.append(command)
        if self.queue and sq.before(self.queue[0].time, sq.time_add(t_out, PREWINDOW)):
            command = self.queue.popleft()
            self.staged[command.kind] = command
        self.inflight = [c for c in self.inflight if not sq.before(c.time, sq.time_add(t_out, 1))]
        return applied

    def pending(self, cycle, t_out):
        """Oscillator commands whose push is answered and whose sample is still ahead."""
        return sum(1 for c in self.accepted
                   if c.kind == sq.OSC and not c.undone and c.cycle + PUSH_ANSWER < cycle
                   and sq.time_diff(c.time, t_out) > 0)

    def flush(self, restart_t_out):
        counted = 0
        for command in self.accepted:
            if command.rejected or command.undone or sq.time_diff(command.time, restart_t_out) <= 0:
                continue
            command.undone = True
            command.flushed = True
            counted += 1
        self.queue.clear()
        self.staged.clear()
        self.inflight = []
        self.last_any = None
        self.last_same = {}
        self.accepted = []
        return counted


class Epoch(top.Epoch):
    def __init__(self, kind, first_cycle, start):
        super().__init__(kind, first_cycle, start)
        self.slot_writes = []       # (t_w, N)


class Control:
    """Everything but the loop, for one run between resets."""

    def __init__(self, model, first_cycle):
        self.time = Timebase()
        self.seq = Sequencer()
        self.regs = Registers()
        self.t_sync = 0
        self.running = 0
        self.prep_end = None
        self.prep_cause = 0
        self.epoch = Epoch("reset", first_cycle, 0)
        model.epochs.append(self.epoch)
        self.obs = obs.ObsRegisters(lanes=1)
        model.obs_units.append(self.obs)

    def view(self, cycle):
        t = self.time.t_out
        return {"t_out": t, "swap_pending": int(self.seq.swap_pending(t)),
                "level": self.seq.level, "muted": 0, "epoch": self.epoch, "cycle": cycle,
                "running": self.running, "pending": self.seq.pending(cycle, t)}


class Osc1Top(top.TopModel):
    COUNTERS = COUNTERS
    STABLE = top.TopModel.STABLE | {OSC_STATUS}
    REFUSALS = dict(top.TopModel.REFUSALS, osc_slot="osc_slot")
    UNCHECKED = {OSC_STATUS: RUNNING_MASK}

    # control pass

    def run_control(self):
        run_start, by_begin, wanted = self._start_control()
        self.running_of = [0] * self.sc.cycles
        ctl = None
        for c in range(self.sc.cycles):
            if self.in_reset[c]:
                ctl = None
                continue
            if c in run_start or ctl is None:
                ctl = Control(self, c)
            self._cycle(ctl, c, by_begin.get(c, []), wanted)

    def _cycle_start(self, ctl, c, t, count):
        # RUNNING follows the sample on the lane port
        for command in ctl.seq.accepted:
            if command.kind == sq.OSC and command.time == t and not command.undone:
                slot = (command.arg0 >> 4) & 3
                if command.arg0 & 1:
                    ctl.running |= 1 << slot
                else:
                    ctl.running &= ~(1 << slot)
        self.running_of[c] = ctl.running

    def _push(self, ctl, kind, t, c):
        regs = ctl.regs
        return ctl.seq.push(kind, regs.cmd_time, regs.rw[rg.CMD_ARG0], regs.rw[rg.CMD_ARG1],
                            t, c, regs.osc_slots, ctl.t_sync)

    def _swaps(self, ctl, c, t):
        return int(any(command.kind == sq.SWAP and not command.rejected and command.time == t
                       and not command.undone for command in ctl.seq.accepted))

    def _written(self, ctl, c, t, access):
        if access.addr & 0xFFC == OSC_SLOTS:
            ctl.regs.slots_cycle = c
            ctl.epoch.slot_writes.append((t, access.data & 3))

    def _prepare(self, regs):
        image = regs.image(1 - regs.active)
        return image, osc.prepare(image)[0].cause

    def _load(self, ctl, c):
        ctl.t_sync = ctl.time.t_out
        return Epoch("load", c + 1, ctl.time.t_out)

    # loop and lanes

    def run_data(self):
        n = self.sc.cycles
        self.lanes = [1] * n
        self.y = [None] * n
        self.muted_cycle = {}
        self.restart_samples = []
        self.overload_restarts = []
        self.views = {}
        model = None
        mute = True
        for epoch in self.epochs:
            if epoch.kind == "reset":
                model = osc.OscModel(seed=1)
                mute = True
            else:
                model.seed = epoch.seed
                model.load(epoch.start)
            mute = self._run_epoch(epoch, model, mute)

    def _run_epoch(self, epoch, model, mute):
        start = epoch.start
        commands = [c for c in epoch.commands if not c.undone]
        events = {}
        for command in commands:
            entry = events.setdefault(command.time, {})
            if command.kind == sq.SWAP:
                entry["swap"] = True
            elif command.kind == sq.OSC:
                entry["osc"] = (command.arg0 & 1, (command.arg0 >> 4) & 3)
            elif command.kind == sq.DITHER:
                entry["dither"] = (command.arg0 & 1, (command.arg0 >> 4) & 0xF)
        mutes = {c.time: bool(c.arg0 & 1) for c in commands if c.kind == sq.MUTE}
        slot_writes = dict(epoch.slot_writes)
        prepares = list(epoch.prepares)
        for cycle in range(epoch.first_cycle, epoch.last_cycle + 1):
            t = (start + cycle - epoch.first_cycle) % TIME_MOD
            while prepares and prepares[0][0] + 2 <= cycle:
                _, index, image = prepares.pop(0)
                if index != 1 - model.active:
                    raise ValueError("preparation of the active bank at cycle %d" % cycle)
                model.prepare(image)
            # The stop of a slot on this sample is applied only by step(), so
            # the accepted write is queued directly instead of by write_slots().
            if t in slot_writes:
                model.slot_changes.append((model.t + osc.SLOT_DELAY, slot_writes[t]))
            y = model.step(**events.get(t, {}))
            view = model.last
            self.views[cycle] = view
            if view.restart:
                self.restart_samples.append((cycle, t, view.slot))
            if view.state_flag or view.base_flag:
                self.overload_cycles.add(cycle - 2)
                self.overload_restarts.append(t + 2)
            running = sum(1 << s for s in range(osc.SLOTS) if model.running[s])
            if running != self.running_of[cycle]:
                raise ValueError("RUNNING differs between the passes at cycle %d" % cycle)
            if t in mutes:
                mute = mutes[t]
            muted = mute or (epoch.kind == "load" and (t - start) % TIME_MOD < LOAD_MUTE)
            pattern = self.patterns.get(cycle - 1, 0x5)
            self.y[cycle] = y
            self.lanes[cycle] = (pattern >> (t % 4)) & 1 if muted else int(y > 0)
            self.muted_cycle[cycle] = int(muted)
        for _, index, image in prepares:
            model.prepare(image)
        return mute

    # results

    def _decisions(self, epoch, cycle):
        return int(self.y[cycle] > 0)

    def expected(self, cycle):
        """(lane, marker, irq, check mask) of one cycle."""
        if self.in_reset[cycle]:
            return 1, 0, 0, 0x1B
        marker, irq, compared = self._marker_irq(cycle)
        check = 0xB if compared else 0x3
        return self.lanes[cycle], marker, irq, check

    def write_bits(self, path):
        """t_out, lane and unmuted decision of every cycle out of reset."""
        with open(path, "w") as out:
            for c in range(self.sc.cycles):
                if self.in_reset[c]:
                    continue
                y = self.y[c]
                out.write("%d %d %d %d\n" % (c, self.t_out[c], self.lanes[c],
                                              int(y is not None and y > 0)))

    def write_files(self, stim_path, apb_path):
        with open(stim_path, "w") as out:
            for c in range(self.sc.cycles):
                lane, marker, irq, check = self.expected(c)
                restart = int(self.epoch_of[c] is not None and self.epoch_of[c].first_cycle == c)
                out.write("%d %d %d %d %d %x %d\n" % (
                    self.rst[c], int(c in self.sc.sync_high), lane, marker, irq, check, restart))
        self._write_apb(apb_path)
