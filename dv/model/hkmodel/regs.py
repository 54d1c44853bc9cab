"""Register map behaviour as seen at APB."""

ID_VALUE = 0x484B4453
RELEASE_MAJOR, RELEASE_MINOR = 1, 0
BUILD_VALUE = (RELEASE_MAJOR << 24) | (RELEASE_MINOR << 16) | 0x0004
BUILD_TX4, BUILD_OSC1, BUILD_TX4D = 0, 1, 2
BUILD_TX4D_VALUE = (RELEASE_MAJOR << 24) | (RELEASE_MINOR << 16) | (BUILD_TX4D << 8) | 0x04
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
# second center words, stored after the fifteen words of each bank
BANK_KC_B_BASE = (0x180, 0x1C0)
BANK_NAMES = (["CFG", "KC0", "KC1"] + [f"D{i}" for i in range(4)]
              + [f"A{i}" for i in range(4)] + [f"B{i}" for i in range(4)] + ["KC2", "KC3"])
BANK_D_BAND = 24

# band B rows of TX4D
STATUS_B, NCO_PHASE0_B = 0x40C, 0x428
CMD_B_TIME_LO, CMD_B_TIME_HI, CMD_B_ARG0, CMD_B_ARG1, CMD_B_PUSH = 0x440, 0x444, 0x448, 0x44C, 0x450
CNT_CLAMP = 0x0B4

# counters in address order
COUNTERS = ["cmd_late", "cmd_order", "cmd_spacing", "cmd_full", "swap_reject",
            "cmd_flush", "ing_flush", "burst_drop", "late", "underflow",
            "overload", "sync_unarmed", "sync_load"]
COUNTER_BASE = 0x080

IRQ_BITS = {"cmd_reject": 0, "swap_reject": 1, "sync_load": 2, "sync_unarmed": 3,
            "sync_flush": 4, "burst_drop": 5, "late": 6, "underflow": 7,
            "overload": 8, "prep_done": 9, "obs_done": 10,
            "b_cmd_reject": 11, "b_sync_flush": 12, "b_burst_drop": 13, "b_late": 14,
            "b_underflow": 15, "clamp": 16}
IRQ_MASK = 0x7FF
IRQ_MASK_TX4D = 0x1FFFF

# TX4D counters by address, 0x490 is a hole
COUNTERS_TX4D = {CNT_CLAMP: "clamp", 0x480: "b_cmd_late", 0x484: "b_cmd_order",
                 0x488: "b_cmd_spacing", 0x48C: "b_cmd_full", 0x494: "b_cmd_flush",
                 0x498: "b_ing_flush", 0x49C: "b_burst_drop", 0x4A0: "b_late",
                 0x4A4: "b_underflow"}

# counter events and the interrupt bit each raises
EVENT_IRQ = {"cmd_late": "cmd_reject", "cmd_order": "cmd_reject",
             "cmd_spacing": "cmd_reject", "cmd_full": "cmd_reject",
             "swap_reject": "swap_reject", "cmd_flush": "sync_flush",
             "ing_flush": "sync_flush", "burst_drop": "burst_drop",
             "late": "late", "underflow": "underflow", "overload": "overload",
             "sync_unarmed": "sync_unarmed", "sync_load": "sync_load",
             "b_cmd_late": "b_cmd_reject", "b_cmd_order": "b_cmd_reject",
             "b_cmd_spacing": "b_cmd_reject", "b_cmd_full": "b_cmd_reject",
             "b_cmd_flush": "b_sync_flush", "b_ing_flush": "b_sync_flush",
             "b_burst_drop": "b_burst_drop", "b_late": "b_late",
             "b_underflow": "b_underflow", "clamp": "clamp"}

RW_RESET = {CTRL: 0, IRQ_ENABLE: 0, SYNC_LOAD_LO: 0, SYNC_LOAD_HI: 0,
            NCO_PHASE0: 0, DITHER_SEED: 1, MUTE_PATTERN: 0x5, MARKER: 8,
            CMD_TIME_LO: 0, CMD_TIME_HI: 0, CMD_ARG0: 0, CMD_ARG1: 0}
RW_MASK = {CTRL: 0x1, IRQ_ENABLE: 0x7FF, SYNC_LOAD_LO: MASK32, SYNC_LOAD_HI: MASK32,
           NCO_PHASE0: MASK32, DITHER_SEED: 0x7FFFFFFF, MUTE_PATTERN: 0xF,
           MARKER: 0x1F, CMD_TIME_LO: MASK32, CMD_TIME_HI: MASK32,
           CMD_ARG0: MASK32, CMD_ARG1: MASK32}
RW_RESET_B = {NCO_PHASE0_B: 0, CMD_B_TIME_LO: 0, CMD_B_TIME_HI: 0, CMD_B_ARG0: 0, CMD_B_ARG1: 0}


def bank_mask(word, dual=False):
    if word == 0:
        return 0x0FFFFF03
    if dual and 3 <= word < 7:
        return 0x01FFFFFF
    return 0x00FFFFFF


def decode_bank(addr, dual=False):
    """Returns (bank, word) for a bank register address, else None.

    With dual set, KC2 and KC3 of each bank are words 15 and 16.
    """
    for bank, base in enumerate(BANK_BASE):
        if base <= addr < base + 4 * BANK_WORDS:
            return bank, (addr - base) // 4
        if dual and addr in (BANK_KC_B_BASE[bank], BANK_KC_B_BASE[bank] + 4):
            return bank, BANK_WORDS + (addr - BANK_KC_B_BASE[bank]) // 4
    return None


class Registers:
    """Register file of one build.

    Without a build the bank map is the single-center one of OSC1, so the
    OSC1 model's own register class keeps it.
    """

    def __init__(self, build=None):
        self.build = build
        self.dual = build in (BUILD_TX4, BUILD_TX4D)
        self.band_b = build == BUILD_TX4D
        self.rw = dict(RW_RESET)
        if self.band_b:
            self.rw.update(RW_RESET_B)
        self.banks = [[0] * len(BANK_NAMES) for _ in range(2)]
        self.time_hi = 0
        self.counters = {name: 0 for name in COUNTERS}
        if self.band_b:
            self.counters.update({name: 0 for name in COUNTERS_TX4D.values()})
        self.irq_status = 0
        self.active = 0
        self.prep_busy = False
        self.ready = False
        self.prep_error = False
        self.prep_cause = 0

    def snapshot(self):
        """Copy of everything a read can see."""
        copy = type(self)() if self.build is None else type(self)(self.build)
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

    @property
    def cmd_b_time(self):
        return (self.rw[CMD_B_TIME_HI] << 32) | self.rw[CMD_B_TIME_LO]

    @property
    def irq_mask(self):
        return IRQ_MASK_TX4D if self.band_b else IRQ_MASK

    def bank_image(self, bank):
        """Words of a bank by name, as preparation reads them."""
        return dict(zip(BANK_NAMES, self.banks[bank]))

    def irq_level(self):
        return int((self.irq_status & self.rw[IRQ_ENABLE]) != 0)

    def read(self, addr, view):
        """Returns (data, error). view holds t_out, swap_pending, muted, level."""
        addr &= 0xFFC
        if addr == 0x000:
            return ID_VALUE, False
        if addr == 0x004:
            return BUILD_TX4D_VALUE if self.band_b else BUILD_VALUE, False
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
        if self.band_b:
            if addr == STATUS_B:
                return view["level_b"] << 8, False
            if addr == CMD_B_PUSH:
                return 0, False
            if addr in COUNTERS_TX4D:
                return self.counters[COUNTERS_TX4D[addr]], False
        if addr in self.rw:
            return self.rw[addr], False
        if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
            return self.counters[COUNTERS[(addr - COUNTER_BASE) // 4]], False
        bank = decode_bank(addr, self.dual)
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
        bank = decode_bank(addr, self.dual)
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
            requests.add(("w1c", data & self.irq_mask))
            return requests
        if addr in self.rw:
            mask = RW_MASK.get(addr, MASK32)
            if addr == IRQ_ENABLE:
                mask = self.irq_mask
            self.rw[addr] = data & mask
            return requests
        bank = decode_bank(addr, self.dual)
        if bank is not None:
            self.banks[bank[0]][bank[1]] = data & bank_mask(bank[1], self.dual)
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
            if name in ("sync_flush", "prep_done", "obs_done", "b_sync_flush"):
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
