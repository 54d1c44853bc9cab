"""Ingress sample memory and release rules."""

from collections import deque

from .seqtime import MASK64, before, time_add

DEPTH = 128
SLOT = 16
LEAD = 128
HORIZON = 1 << 22
ARRIVAL = 5             # a beat takes part in releases five cycles after acceptance


class Burst:
    def __init__(self, start, dropped):
        self.start = start
        self.dropped = dropped
        self.flushing = False
        self.closed = False
        self.closed_cycle = None
        self.beats = 0          # beats seen on the port
        self.accepted = []      # accept cycle of each beat
        self.underflowed = set()

    def slot(self, index):
        return (self.start + SLOT * index) & MASK64


class Ingress:
    """Cycle model of the sample memory.

    Call step() once per cycle with the state at the start of that cycle.
    A beat counts as arrived for a release in cycle r when it was accepted
    in cycle r - 5 or earlier. Later beats are invisible to that release.
    """

    def __init__(self):
        self.memory = deque()   # ("hdr", burst) or ("smp", burst, slot, i, q)
        self.open = None        # last burst written while its TLAST is pending
        self.previous = None    # the burst written before it
        self.warnings = []

    @property
    def level(self):
        return len(self.memory)

    def tready(self):
        # A head beat writes its header too, so it needs two free entries.
        head_next = self.open is None or self.open.closed
        return self.level < DEPTH - (1 if head_next else 0)

    def flush(self):
        """Sync load at the start of this cycle, returns flushed samples."""
        flushed = sum(1 for entry in self.memory if entry[0] == "smp")
        self.memory.clear()
        self.previous = None
        if self.open is not None and not self.open.closed:
            if not self.open.dropped:
                self.open.flushing = True
        elif self.open is not None:
            # a burst whose TLAST was taken before the load has ended with it
            self.open = None
        return flushed

    def _head_burst(self, limit):
        """The burst at the head of the memory as a release with this arrival limit sees it.

        A burst whose head beat has not arrived is not yet written, so while
        the memory shows nothing the head burst is the one written before it.
        """
        if self.memory and self.memory[0][-1] <= limit:
            return self.memory[0][1]
        if self.open is not None and self.open.accepted[0] > limit:
            return self.previous
        return self.open

    def release(self, slot_time, cycle):
        """Release decision of one release cycle, returns (i, q, late, underflow)."""
        limit = cycle - ARRIVAL

        def visible(k):
            return k < len(self.memory) and self.memory[k][-1] <= limit

        late = 0
        while visible(0):
            entry = self.memory[0]
            if entry[0] == "hdr":
                if visible(1) and self.memory[1][0] == "smp" and before(self.memory[1][2], slot_time):
                    self.memory.popleft()
                    continue
                break
            if before(entry[2], slot_time):
                self.memory.popleft()
                late += 1
                continue
            break

        head = None
        if visible(0):
            if self.memory[0][0] == "smp":
                head = self.memory[0]
            elif visible(1):
                head = self.memory[1]
        if head is not None and head[2] == slot_time:
            if self.memory[0][0] == "hdr":
                self.memory.popleft()
            self.memory.popleft()
            return head[3], head[4], late, False

        underflow = False
        burst = self._head_burst(limit)
        open_here = (burst is not None and not burst.dropped and not burst.flushing
                     and not (burst.closed and burst.closed_cycle <= limit))
        if open_here and not any(e[0] == "smp" and e[1] is burst and e[-1] <= limit
                                 for e in self.memory):
            index = sum(1 for acc in burst.accepted if acc <= limit)
            while index in burst.underflowed:
                index += 1
            if burst.slot(index) == slot_time:
                burst.underflowed.add(index)
                underflow = True
                # an accepted but not yet arrived beat is the latecomer
                for k, e in enumerate(self.memory):
                    if e[0] == "smp" and e[1] is burst and e[2] == slot_time:
                        del self.memory[k]
                        break
        return 0, 0, late, underflow

    def accept(self, t_out, data, last, user, cycle):
        """A beat handshaken in this cycle, returns (dropped_burst, flushed)."""
        dropped = False
        flushed = 0
        burst = self.open
        if burst is None or burst.closed:
            start = user & MASK64
            bad = (start % SLOT) != 0 or not before(start, time_add(t_out, LEAD + HORIZON))
            burst = Burst(start, bad)
            self.previous = self.open
            self.open = burst
            dropped = bad
            if not bad:
                self.memory.append(("hdr", burst, cycle))
        index = burst.beats
        burst.beats += 1
        burst.accepted.append(cycle)
        if last:
            burst.closed = True
            burst.closed_cycle = cycle
        if burst.dropped:
            return dropped, 0
        if burst.flushing:
            return dropped, 1
        if index in burst.underflowed:
            return dropped, 0
        i = data & 0xFFFF
        q = (data >> 16) & 0xFFFF
        i = i - 0x10000 if i & 0x8000 else i
        q = q - 0x10000 if q & 0x8000 else q
        self.memory.append(("smp", burst, burst.slot(index), i, q, cycle))
        return dropped, flushed
