"""Register map behaviour as seen at APB."""

ID_VALUE = 0x484B4453
RELEASE_MAJOR, RELEASE_MINOR = 1, 0
BUILD_VALUE = (RELEASE_MAJOR << 24) | (RELEASE_MINOR << 16) | 0x0004
MASK32 = 0xFFFFFFFF

ID, BUILD = 0x000, 0x004
CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x008, 0x00C, 0x010, 0x014
TIME_LO, TIME_HI = 0x018, 0x01C
SYNC_LOAD_LO, SYNC_LOAD_HI, NCO_PHASE0, DITHER_SEED = 0x020, 0x024, 0x028, 0x02C
MUTE_PATTERN, MARKER = 0x030, 0x034
CMD_TIME_LO, CMD_TIME_HI, CMD_ARG0, CMD_ARG1, CMD_PUSH = 0x040, 0x044, 0x048, 0x04C, 0x050
PREP_CAUSE_SHIFT = 16
PREP_CAUSE_MASK = 0x7 << PREP_CAUSE_SHIFT
BANK_BASE = (0x100, 0x140)
BANK_WORDS = 15

# counters in address order
COUNTERS = ["cmd_late", "cmd_order", "cmd_spacing", "cmd_full", "swap_reject",
            "cmd_flush", "ing_flush", "burst_drop", "late", "underflow",
            "overload", "sync_unarmed", "sync_load"]
COUNTER_BASE = 0x080

IRQ_BITS = {"cmd_reject": 0, "swap_reject": 1, "sync_load": 2, "sync_unarmed": 3,
            "sync_flush": 4, "burst_drop": 5, "late": 6, "underflow": 7,
            "overload": 8, "prep_done": 9, "obs_done": 10}

# counter events and the interrupt bit each raises
EVENT_IRQ = {"cmd_late": "cmd_reject", "cmd_order": "cmd_reject",
             "cmd_spacing": "cmd_reject", "cmd_full": "cmd_reject",
             "swap_reject": "swap_reject", "cmd_flush": "sync_flush",
             "ing_flush": "sync_flush", "burst_drop": "burst_drop",
             "late": "late", "underflow": "underflow", "overload": "overload",
             "sync_unarmed": "sync_unarmed", "sync_load": "sync_load"}

RW_RESET = {CTRL: 0, IRQ_ENABLE: 0, SYNC_LOAD_LO: 0, SYNC_LOAD_HI: 0,
            NCO_PHASE0: 0, DITHER_SEED: 1, MUTE_PATTERN: 0x5, MARKER: 8,
            CMD_TIME_LO: 0, CMD_TIME_HI: 0, CMD_ARG0: 0, CMD_ARG1: 0}
RW_MASK = {CTRL: 0x1, IRQ_ENABLE: 0x7FF, SYNC_LOAD_LO: MASK32, SYNC_LOAD_HI: MASK32,
           NCO_PHASE0: MASK32, DITHER_SEED: 0x7FFFFFFF, MUTE_PATTERN: 0xF,
           MARKER: 0x1F, CMD_TIME_LO: MASK32, CMD_TIME_HI: MASK32,
           CMD_ARG0: MASK32, CMD_ARG1: MASK32}


def bank_mask(word):
    return 0x0FFFFF03 if word == 0 else 0x00FFFFFF


def decode_bank(addr):
    """Returns (bank, word) for a bank register address, else None."""
    for bank, base in enumerate(BANK_BASE):
        if base <= addr < base + 4 * BANK_WORDS:
            return bank, (addr - base) // 4
    return None


class Registers:
    def __init__(self):
        self.rw = dict(RW_RESET)
        self.banks = [[0] * BANK_WORDS for _ in range(2)]
        self.time_hi = 0
        self.counters = {name: 0 for name in COUNTERS}
        self.irq_status = 0
        self.active = 0
        self.prep_busy = False
        self.ready = False
        self.prep_error = False
        self.prep_cause = 0

    def snapshot(self):
        """Copy of everything a read can see."""
        copy = type(self)()
        copy.rw = dict(self.rw)
        copy.banks = [list(bank) for bank in self.banks]
        copy.time_hi = self.time_hi
        copy.counters = dict(self.counters)
        copy.irq_status = self.irq_status
        copy.active = self.active
        copy.prep_busy = self.prep_busy
        copy.ready = self.ready
        copy.prep_error = self.prep_error
        copy.prep_cause = self.prep_cause
        return copy

    # views used by the rest of the model
    @property
    def sync_arm(self):
        return self.rw[CTRL] & 1

    @property
    def sync_load(self):
        return (self.rw[SYNC_LOAD_HI] << 32) | self.rw[SYNC_LOAD_LO]

    @property
    def cmd_time(self):
        return (self.rw[CMD_TIME_HI] << 32) | self.rw[CMD_TIME_LO]

    def irq_level(self):
        return int((self.irq_status & self.rw[IRQ_ENABLE]) != 0)

    def read(self, addr, view):
        """Returns (data, error). view holds t_out, swap_pending, muted, level."""
        addr &= 0xFFC
        if addr == 0x000:
            return ID_VALUE, False
        if addr == 0x004:
            return BUILD_VALUE, False
        if addr == STATUS:
            value = (self.active | (self.prep_busy << 1) | (self.ready << 2)
                     | (self.prep_error << 3) | (view["swap_pending"] << 4)
                     | (view["muted"] << 5) | (view["level"] << 8)
                     | (self.prep_cause << PREP_CAUSE_SHIFT))
            return value, False
        if addr == IRQ_STATUS:
            return self.irq_status, False
        if addr == TIME_LO:
            return view["t_out"] & MASK32, False
        if addr == TIME_HI:
            return self.time_hi, False
        if addr == CMD_PUSH:
            return 0, False
        if addr in self.rw:
            return self.rw[addr], False
        if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
            return self.counters[COUNTERS[(addr - COUNTER_BASE) // 4]], False
        bank = decode_bank(addr)
        if bank is not None:
            return self.banks[bank[0]][bank[1]], False
        return 0, True

    def read_side_effect(self, addr, view):
        if addr & 0xFFC == TIME_LO:
            self.time_hi = (view["t_out"] >> 32) & MASK32

    def write_error(self, addr, data, strobe, view):
        """PSLVERR of a write other than CMD_PUSH, None when it is accepted."""
        addr &= 0xFFC
        if strobe != 0xF:
            return "strobe"
        if addr == CTRL:
            if (data >> 1) & 1 and (self.prep_busy or view["swap_pending"]):
                return "prepare"
            return None
        if addr == SYNC_LOAD_LO and data & 0xF:
            return "load"
        if addr == DITHER_SEED and data & 0x7FFFFFFF == 0:
            return "seed"
        if addr == MARKER and data & 0x1F < 2:
            return "marker"
        if addr == IRQ_STATUS or addr in self.rw:
            return None
        bank = decode_bank(addr)
        if bank is not None:
            if bank[0] == self.active:
                return "active"
            if self.prep_busy or view["swap_pending"]:
                return "busy"
            return None
        return "address"

    def write(self, addr, data):
        """Applies an accepted write, returns the W1S requests."""
        addr &= 0xFFC
        requests = set()
        if addr == CTRL:
            if (data >> 1) & 1:
                requests.add("prepare")
            if (data >> 2) & 1:
                requests.add("clear")
        if addr == IRQ_STATUS:
            requests.add(("w1c", data & 0x7FF))
            return requests
        if addr in self.rw:
            self.rw[addr] = data & RW_MASK[addr]
            return requests
        bank = decode_bank(addr)
        if bank is not None:
            self.banks[bank[0]][bank[1]] = data & bank_mask(bank[1])
            self.ready = False
        return requests

    def end_cycle(self, events, requests):
        """Edge at the end of a cycle: events and W1C/W1S requests of that cycle."""
        clear = "clear" in requests
        set_bits = 0
        for name, count in events.items():
            if count <= 0:
                continue
            if name in self.counters and not clear:
                self.counters[name] = min(MASK32, self.counters[name] + count)
            if name in ("sync_flush", "prep_done", "obs_done"):
                set_bits |= 1 << IRQ_BITS[name]
            elif name in EVENT_IRQ:
                set_bits |= 1 << IRQ_BITS[EVENT_IRQ[name]]
        for request in requests:
            if isinstance(request, tuple) and request[0] == "w1c":
                self.irq_status &= ~request[1]
        self.irq_status |= set_bits
        if clear:
            for name in self.counters:
                self.counters[name] = 0
