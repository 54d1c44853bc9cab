"""Timebase, sync loads and the command sequencer."""

from collections import deque

RETUNE, GAIN, SWAP, MUTE, DITHER, OSC = range(6)
NAMES = {RETUNE: "retune", GAIN: "gain", SWAP: "swap", MUTE: "mute", DITHER: "dither"}

# stage depth of each command type, in cycles ahead of the lane port
STAGE = {RETUNE: 14, GAIN: 14, SWAP: 7, DITHER: 4, MUTE: 1}

D_CMD = 14
MIN_LEAD = 128
SPACING = 64
QDEPTH = 32
PREWINDOW = 88
SYNC_LAT = 4
MASK64 = (1 << 64) - 1

# types each queue takes
TYPES_ALL = frozenset((RETUNE, GAIN, SWAP, MUTE, DITHER))
TYPES_BAND_B = frozenset((RETUNE, GAIN))


# Time order

def time_diff(a, b):
    """a - b modulo 2^64, read as a signed 64-bit number."""
    d = (a - b) & MASK64
    return d - (1 << 64) if d >> 63 else d


def time_add(a, n):
    return (a + n) & MASK64


def before(a, b):
    return time_diff(a, b) < 0


class Command:
    def __init__(self, kind, time, arg0, arg1, cycle):
        self.kind = kind
        self.time = time
        self.arg0 = arg0
        self.arg1 = arg1
        self.cycle = cycle          # access cycle of the push
        self.apply_cycle = None     # command stage cycle
        self.rejected = False       # bank swap found no prepared set
        self.flushed = False
        self.undone = False

    def __repr__(self):
        return "%s@%d" % (NAMES.get(self.kind, self.kind), self.time)


def check_push(kind, time, arg0, t_out, last_any, last_same, level, types=TYPES_ALL):
    """Write-time checks, returns None or the refusal reason."""
    if kind not in types or (kind == DITHER and ((arg0 >> 4) & 0xF) > 11):
        return "type"
    if before(time, time_add(t_out, MIN_LEAD)):
        return "late"
    if last_any is not None and before(time, last_any):
        return "order"
    if last_same.get(kind) is not None and before(time, time_add(last_same[kind], SPACING)):
        return "spacing"
    if level >= QDEPTH:
        return "full"
    return None


class Timebase:
    """t_out and sync pulse handling, one call of step() per cycle."""

    def __init__(self):
        self.t_out = 0
        self.sync_prev = 1          # the sampling register reads high in reset
        self.first = True           # it still holds that value in the first cycle
        self.pending_load = None    # (load cycle, value)

    def step(self, cycle, sync_registered, sync_arm, sync_load):
        """sync_registered is sync_in as sampled at the edge that starts this cycle.

        Returns (pulse_armed, pulse_unarmed).
        """
        armed = unarmed = False
        if self.first:
            sync_registered = 1
            self.first = False
        if sync_registered and not self.sync_prev:
            # A pulse while a load is in flight is ignored even when software
            # has set SYNC_ARM again, and SYNC_ARM stays set for a later pulse.
            if sync_arm and self.pending_load is None:
                armed = True
                self.pending_load = (cycle + SYNC_LAT, sync_load)
            else:
                unarmed = True
        self.sync_prev = sync_registered
        return armed, unarmed

    def advance(self, cycle):
        """t_out of the next cycle and whether it is a load cycle."""
        if self.pending_load is not None and self.pending_load[0] == cycle + 1:
            value = self.pending_load[1]
            self.pending_load = None
            self.t_out = value
            return True
        self.t_out = time_add(self.t_out, 4)
        return False


class Sequencer:
    """Command queue, staging and application at the command stage."""

    def __init__(self, types=TYPES_ALL):
        self.types = types
        self.queue = deque()
        self.staged = {}
        self.inflight = []          # applied at D = 14, sample not yet at the lane port
        self.last_any = None
        self.last_same = {}
        self.accepted = []          # this timebase epoch only
        self.history = []

    @property
    def level(self):
        return len(self.queue)

    def push(self, kind, time, arg0, arg1, t_out, cycle):
        reason = check_push(kind, time, arg0, t_out, self.last_any, self.last_same, self.level,
                            self.types)
        if reason is not None:
            return reason
        command = Command(kind, time, arg0, arg1, cycle)
        self.queue.append(command)
        self.accepted.append(command)
        self.history.append(command)
        self.last_any = time
        self.last_same[kind] = time
        return None

    def step(self, cycle, t_out, ready):
        """Staging and command stage of one cycle, returns the applied commands."""
        applied = []
        for kind in list(self.staged):
            command = self.staged[kind]
            if 0 <= time_diff(command.time, time_add(t_out, 4 * D_CMD)) <= 3:
                del self.staged[kind]
                command.apply_cycle = cycle
                if kind == SWAP and not ready:
                    command.rejected = True
                else:
                    self.inflight.append(command)
                applied.append(command)
        if self.queue and before(self.queue[0].time, time_add(t_out, PREWINDOW)):
            command = self.queue.popleft()
            self.staged[command.kind] = command
        self.inflight = [c for c in self.inflight if not before(c.time, time_add(t_out, 4))]
        return applied

    def swap_pending(self, t_out):
        """A swap accepted and neither rejected nor past the lane port."""
        for command in self.accepted:
            if command.kind == SWAP and not command.rejected and not command.flushed:
                if not before(command.time, t_out):
                    return True
        return False

    def flush(self, restart_t_out):
        """Sync load after the cycle with t_out = restart_t_out.

        Every accepted command whose sample has not reached the lane port is
        undone and counted once, wherever it is in the pipeline. A swap that
        was rejected at the command stage is neither.
        """
        end = time_add(restart_t_out, 4)
        counted = 0
        for command in self.accepted:
            if command.rejected or command.undone or before(command.time, end):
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
