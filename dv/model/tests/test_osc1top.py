import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import coef, osc  # noqa: E402
from hkmodel import osc1top as ot  # noqa: E402
from hkmodel import oscfloat as of  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402
from hkmodel import top  # noqa: E402

FIRST = 6
CNT_CMD_FLUSH = rg.COUNTER_BASE + 4 * rg.COUNTERS.index("cmd_flush")


def run(sc):
    return ot.Osc1Top(sc).run()


def time_of(cycle):
    return cycle - FIRST


def osc_arg(start, slot):
    return (start & 1) | (slot << 4)


def load(sc, load_cycle, value):
    sc.write(rg.SYNC_LOAD_LO, value & ot.MASK32, cycle=load_cycle - 60)
    sc.write(rg.SYNC_LOAD_HI, value >> 32)
    sc.write(rg.CTRL, 0x1)
    sc.sync(load_cycle - 5)


# Slot arithmetic

def test_slot_wraps_with_the_timebase():
    value = (1 << 64) - (1 << 20)
    assert ot.slot_of((1 << 64) - 1, value, 3) == 0
    assert ot.slot_of(0, value, 3) == 1
    assert ot.slot_of(value, value, 3) == 0


# Write-time checks

@pytest.mark.parametrize("kind", [sq.RETUNE, sq.GAIN, 6, 7])
def test_retune_gain_and_unknown_types_are_refused_without_a_counter(kind):
    assert ot.check_push(kind, 1000, 0, 0, 1, 0, None, {}, 0) == "type"


def test_check_order():
    def check(kind, time, arg0, slots=2, t_out=0, last_any=None, last_same=None, level=0):
        return ot.check_push(kind, time, arg0, t_out, slots, 0, last_any, last_same or {}, level)

    assert check(sq.OSC, 1000, osc_arg(1, 2)) == "type"
    assert check(sq.OSC, 1000, osc_arg(1, 1), slots=1) == "type"
    assert check(sq.DITHER, 1000, 1 | 12 << 4) == "type"
    assert check(sq.OSC, 1001, osc_arg(1, 0)) == "osc_slot"
    assert check(sq.OSC, 11, osc_arg(1, 0), t_out=10) == "osc_slot"
    assert check(sq.OSC, 10, osc_arg(1, 0), t_out=10) == "late"
    assert check(sq.OSC, 1000, osc_arg(1, 0), last_any=1001) == "order"
    assert check(sq.OSC, 1001, osc_arg(0, 1), last_same={sq.OSC: 1000}) == "spacing"
    assert check(sq.OSC, 1065, osc_arg(0, 1), last_same={sq.OSC: 1000}) is None
    assert check(sq.MUTE, 1000, 0, last_same={sq.OSC: 1000}) is None
    assert check(sq.OSC, 1000, osc_arg(1, 0), level=32) == "full"


# Registers

def test_build_and_oscillator_rows_after_reset():
    regs = ot.Registers()
    view = {"t_out": 0, "swap_pending": 0, "level": 0, "muted": 1, "running": 0,
            "pending": 0, "cycle": 0}
    assert regs.read(rg.BUILD, view) == (0x01000101, False)
    assert regs.read(ot.OSC_SLOTS, view) == (1, False)
    assert regs.read(ot.OSC_STATUS, view) == (0, False)
    assert regs.read(ot.CNT_OSC_SLOT, view) == (0, False)
    for bank in range(2):
        for s in range(3):
            for field in ot.SLOT_FIELDS:
                assert regs.read(ot.slot_word_address(bank, s, field), view) == (0, False)
    for hole in (0x308, 0x33C, 0x370, 0x37C, 0x3B0, 0x3FC):
        assert regs.read(hole, view)[1]
        assert regs.write_error(hole, 1, 0xF, view) == "address"
    assert regs.write_error(ot.OSC_STATUS, 1, 0xF, view) == "address"
    assert regs.write_error(ot.CNT_OSC_SLOT, 1, 0xF, view) == "address"


def test_slot_word_fields_and_bank_rules():
    regs = ot.Registers()
    view = {"swap_pending": 0}
    assert regs.write_error(ot.slot_word_address(0, 1, "K1"), 1, 0xF, view) == "active"
    address = ot.slot_word_address(1, 2, "K1")
    assert regs.write_error(address, 0xFFFFFFFF, 0xF, view) is None
    regs.ready = True
    regs.write(address, 0xFFFFFFFF)
    assert not regs.ready
    assert regs.slot_words[1][2][1] == 0x3FFFFFFF
    regs.write(ot.slot_word_address(1, 0, "IC2"), 0xFFFFFFFF)
    assert regs.slot_words[1][0][3] == 0xFFFFF
    regs.write(ot.slot_word_address(1, 0, "K0"), 0x80000001)
    assert regs.slot_words[1][0][0] == 0x80000001
    regs.prep_busy = True
    assert regs.write_error(address, 1, 0xF, view) == "busy"
    regs.prep_busy = False
    assert regs.write_error(address, 1, 0xF, {"swap_pending": 1}) == "busy"


def test_slots_write_rules():
    regs = ot.Registers()
    idle = {"running": 0, "pending": 0, "cycle": 100}
    assert regs.write_error(ot.OSC_SLOTS, 0, 0xF, idle) == "slots"
    assert regs.write_error(ot.OSC_SLOTS, 4, 0xF, idle) == "slots"
    assert regs.write_error(ot.OSC_SLOTS, 2, 0xF, dict(idle, running=1)) == "slots busy"
    assert regs.write_error(ot.OSC_SLOTS, 2, 0xF, dict(idle, pending=1)) == "slots busy"
    assert regs.write_error(ot.OSC_SLOTS, 2, 0xF, idle) is None
    regs.write(ot.OSC_SLOTS, 2)
    regs.slots_cycle = 100
    assert regs.write_error(ot.OSC_SLOTS, 3, 0xF, dict(idle, cycle=108)) == "slots spacing"
    assert regs.write_error(ot.OSC_SLOTS, 3, 0xF, dict(idle, cycle=109)) is None


# Output and restarts of the cycle model

def test_reset_pattern_alternates_by_sample():
    sc = top.Scenario(40)
    model = run(sc)
    lanes = [model.lanes[c] for c in range(FIRST, FIRST + 8)]
    assert lanes == [1, 0, 1, 0, 1, 0, 1, 0]
    assert [model.expected(c)[0] for c in range(FIRST)] == [1] * FIRST


def test_mute_pattern_bit_of_sample():
    sc = top.Scenario(80)
    sc.write(rg.MUTE_PATTERN, 0x6, cycle=10)
    model = run(sc)
    for c in range(20, 40):
        assert model.lanes[c] == (0x6 >> (model.t_out[c] % 4)) & 1


def test_loop_restarts_at_sample_3_after_reset():
    sc = top.Scenario(40)
    model = run(sc)
    assert [t for _, t, _ in model.restart_samples] == [3]
    assert not model.views[FIRST + 2].valid
    assert model.views[FIRST + 3].valid


def test_load_mutes_three_samples_and_restarts_at_v_plus_3():
    sc = top.Scenario(500)
    sc.push(sq.MUTE, 200, 0, cycle=10)
    load(sc, 400, 0x1230)
    model = run(sc)
    assert model.t_out[399] == time_of(399)
    assert model.t_out[400] == 0x1230
    assert [model.muted_cycle[c] for c in range(396, 406)] == [0] * 4 + [1] * 3 + [0] * 3
    assert (403, 0x1233, 0) in model.restart_samples


def test_slots_write_takes_effect_at_tw_plus_16():
    sc = top.Scenario(200)
    access = sc.write(ot.OSC_SLOTS, 3, cycle=40)
    model = run(sc)
    t_w = model.t_out[access.cycle + 1]
    assert not access.error
    effect = model.cycle_of(t_w + 16)
    assert (effect, t_w + 16, (t_w + 16) % 3) in model.restart_samples
    assert model.views[effect - 1].slot == 0
    assert [model.views[effect + k].slot for k in range(6)] == [ot.slot_of(t_w + 16 + k, 0, 3)
                                                               for k in range(6)]


def test_slots_example_with_a_load_inside_the_16_cycles():
    sc = top.Scenario(400)
    first = 200
    load(sc, first + 1 + 12, 0x500)
    one = sc.write(ot.OSC_SLOTS, 2, cycle=first)
    two = sc.write(ot.OSC_SLOTS, 3, cycle=first + 9)
    model = run(sc)
    assert not one.error and not two.error
    assert model.t_out[first + 13] == 0x500
    assert all(t < 0x500 or t >= 0x503 for _, t, _ in model.restart_samples[:-3])
    assert [model.views[first + 13 + k].slot for k in range(3, 9)] == [0, 1, 2, 0, 1, 2]


def test_start_pending_running_and_status():
    sc = top.Scenario(700)
    sc.write(ot.OSC_SLOTS, 2, cycle=10)
    time = time_of(400)
    push = sc.push(sq.OSC, time, osc_arg(1, 0), cycle=30)
    pending = sc.read(ot.OSC_STATUS)
    before = sc.read(ot.OSC_STATUS, cycle=398)
    on_time = sc.read(ot.OSC_STATUS, cycle=399)
    refused = sc.write(ot.OSC_SLOTS, 1, cycle=420, note="error")
    model = run(sc)
    assert not push.error

    # exact values, without the masks the testbench applies near a change
    def value(access):
        return model._read_value(access.cycle + 1, ot.OSC_STATUS)

    assert value(pending) == 1 << 8
    assert value(before) == 1 << 8
    assert value(on_time) == 1
    assert refused.error
    assert model.running_of[400] == 1 and model.running_of[399] == 0


def test_off_slot_push_counts_and_raises_cmd_reject():
    sc = top.Scenario(300)
    sc.write(ot.OSC_SLOTS, 2, cycle=10)
    push = sc.push(sq.OSC, time_of(400) + 1, osc_arg(1, 0), cycle=30)
    count = sc.read(ot.CNT_OSC_SLOT)
    status = sc.read(rg.IRQ_STATUS)
    late = sc.read(rg.COUNTER_BASE)
    run(sc)
    assert push.error and push.reason == "osc_slot"
    assert count.rdata == 1
    assert status.rdata == 1
    assert late.rdata == 0


def test_load_flushes_a_pending_start_and_keeps_running():
    sc = top.Scenario(900)
    sc.push(sq.OSC, time_of(300), osc_arg(1, 0), cycle=10)
    sc.push(sq.OSC, time_of(500), osc_arg(0, 0), cycle=300)
    load(sc, 500 - 6 + 1, 0x2000)
    status = sc.read(ot.OSC_STATUS, cycle=520)
    flushed = sc.read(CNT_CMD_FLUSH)
    model = run(sc)
    assert status.rdata == 1
    assert flushed.rdata == 1
    assert model.running_of[600] == 1


def test_osc_command_on_the_lane_port_in_the_last_cycle_is_kept():
    sc = top.Scenario(700)
    sc.push(sq.OSC, time_of(300), osc_arg(1, 0), cycle=10)
    load(sc, 301, 0x2000)
    flushed = sc.read(CNT_CMD_FLUSH, cycle=320)
    model = run(sc)
    assert flushed.rdata == 0
    assert model.running_of[320] == 1


# Overload restarts of running slots

def test_overload_restart_reloads_the_initial_conditions():
    image = coef.design_bank("butter", 0.3, 0.02, 6).image
    words = [of.program_tone(0.3, 1.2)]
    model = osc.OscModel()
    model.prepare(dict(image, K0_0=words[0].k0, K1_0=words[0].k1, IC1_0=words[0].ic1,
                       IC2_0=words[0].ic2))
    ic2 = osc.signed(words[0].ic2, osc.IC_W)
    events = {20: {"swap": True}, 30: {"osc": (1, 0)}}
    flagged = []
    bases = {}
    for t in range(4000):
        model.step(**events.get(t, {}))
        bases[t] = model.last.base
        if model.last.state_flag or model.last.base_flag:
            flagged.append(t)
    assert flagged
    for t in flagged:
        if t + 2 < 4000:
            assert bases[t + 2] == ic2


def test_load_mute_counts_samples_across_the_wrap():
    sc = top.Scenario(300)
    value = (1 << 64) - 16
    sc.push(sq.MUTE, 200, 0, cycle=10)
    load(sc, 250, value)
    model = run(sc)
    assert [model.muted_cycle[c] for c in range(248, 256)] == [0, 0, 1, 1, 1, 0, 0, 0]
    assert model.t_out[250 + 16] == 0
    assert model.muted_cycle[250 + 16] == 0
