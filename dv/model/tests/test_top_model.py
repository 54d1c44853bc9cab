"""Self-checks of the top-level model parts."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from hkmodel import frontend, top  # noqa: E402
from hkmodel import ingress as ing  # noqa: E402
from hkmodel import regs as rg  # noqa: E402
from hkmodel import seqtime as sq  # noqa: E402


def beat(i, q=0):
    return (i & 0xFFFF) | ((q & 0xFFFF) << 16)


def run_ingress(beats, releases, cycles=200):
    """beats: cycle -> (data, last, user). Returns released values and counts."""
    model = ing.Ingress()
    out = {}
    late = underflow = drops = 0
    for cycle in range(cycles):
        t_out = 4 * cycle
        if t_out % 16 == 0 and t_out + 128 in releases:
            i, q, count, flag = model.release(t_out + 128, cycle)
            out[t_out + 128] = i
            late += count
            underflow += flag
        if cycle in beats and model.tready():
            dropped, _ = model.accept(t_out, *beats[cycle], cycle)
            drops += dropped
    return out, late, underflow, drops


# ingress release rules

def test_on_time_burst_is_released_in_its_slots():
    beats = {0: (beat(100), 0, 256), 1: (beat(200), 0, 0), 2: (beat(300), 1, 0)}
    out, late, underflow, drops = run_ingress(beats, {256, 272, 288, 304})
    assert out == {256: 100, 272: 200, 288: 300, 304: 0}
    assert (late, underflow, drops) == (0, 0, 0)


def test_late_samples_are_counted_and_skipped():
    beats = {40: (beat(1), 0, 128), 41: (beat(2), 0, 0), 42: (beat(3), 1, 0)}
    out, late, underflow, _ = run_ingress(beats, set(range(128, 400, 16)))
    assert late == 3
    assert underflow == 0
    assert all(value == 0 for value in out.values())


def test_missing_beat_of_open_burst_underflows_and_is_dropped():
    # beat 8 is accepted only three cycles before the release of its slot, so it
    # has not arrived yet either
    beats = {0: (beat(5), 0, 256), 1: (beat(6), 0, 0), 41: (beat(7), 0, 0),
             42: (beat(8), 0, 0), 43: (beat(9), 1, 0)}
    out, late, underflow, _ = run_ingress(beats, set(range(256, 400, 16)))
    assert out[256] == 5 and out[272] == 6
    assert out[288] == 0 and out[304] == 0 and out[320] == 9
    assert underflow == 2 and late == 0


def test_bad_start_drops_the_whole_burst():
    beats = {0: (beat(5), 0, 264), 1: (beat(6), 1, 0),
             2: (beat(7), 1, 8 + 128 + (1 << 22))}
    out, _, _, drops = run_ingress(beats, {264 - 8, 272})
    assert drops == 2
    assert all(value == 0 for value in out.values())


def test_memory_full_lowers_tready():
    model = ing.Ingress()
    model.accept(0, beat(1), 0, 1 << 20, 0)
    for n in range(126):
        assert model.tready()
        model.accept(0, beat(1), 0, 0, n + 1)
    assert model.level == 128
    assert not model.tready()


def test_head_beat_needs_two_entries():
    model = ing.Ingress()
    model.accept(0, beat(1), 0, 1 << 20, 0)
    for n in range(124):
        model.accept(0, beat(1), 0, 0, n + 1)
    model.accept(0, beat(1), 1, 0, 125)
    assert model.level == 127
    assert not model.tready()


def test_sync_flush_discards_the_open_burst():
    model = ing.Ingress()
    model.accept(0, beat(1), 0, 1024, 0)
    model.accept(0, beat(2), 0, 0, 1)
    assert model.flush() == 2
    assert model.accept(8, beat(3), 0, 0, 2) == (False, 1)
    assert model.accept(8, beat(4), 1, 0, 3) == (False, 1)
    assert model.accept(8, beat(5), 1, 512, 4) == (False, 0)
    assert model.level == 2


# write-time checks

def test_checks_in_order():
    same = {sq.MUTE: 1000}
    assert sq.check_push(5, 2000, 0, 0, None, {}, 0) == "type"
    assert sq.check_push(sq.DITHER, 2000, 12 << 4, 0, None, {}, 0) == "type"
    assert sq.check_push(sq.MUTE, 127, 0, 0, None, {}, 0) == "late"
    assert sq.check_push(sq.MUTE, 128, 0, 0, None, {}, 0) is None
    assert sq.check_push(sq.GAIN, 999, 0, 0, 1000, same, 0) == "order"
    assert sq.check_push(sq.MUTE, 1063, 0, 0, 1000, same, 0) == "spacing"
    assert sq.check_push(sq.GAIN, 1000, 0, 0, 1000, same, 0) is None
    assert sq.check_push(sq.MUTE, 1064, 0, 0, 1000, same, 32) == "full"


def test_sync_load_forgets_last_times():
    seq = sq.Sequencer()
    assert seq.push(sq.GAIN, 5000, 0, 0, 0, 0) is None
    assert seq.push(sq.GAIN, 5010, 0, 0, 0, 0) == "spacing"
    assert seq.flush(100) == 1
    assert seq.push(sq.GAIN, 400, 0, 0, 0, 0) is None


def test_pulse_before_the_load_cycle_is_ignored_when_rearmed():
    # SYNC_ARM reads set at every pulse, as after a write right behind the armed one
    for distance in (2, 3, 4, 5):
        timebase = sq.Timebase()
        pulses = {10: 0x100, 10 + distance: 0x200}
        loads = []
        unarmed = 0
        for cycle in range(30):
            _, ignored = timebase.step(cycle, int(cycle in pulses), 1, pulses.get(cycle, 0))
            unarmed += ignored
            if timebase.advance(cycle):
                loads.append((cycle + 1, timebase.t_out))
        if distance < sq.SYNC_LAT:
            assert (unarmed, loads) == (1, [(14, 0x100)])
        else:
            assert (unarmed, loads) == (0, [(14, 0x100), (14 + distance, 0x200)])


CNT_SYNC_UNARMED = rg.COUNTER_BASE + 4 * rg.COUNTERS.index("sync_unarmed")
CNT_SYNC_LOAD = rg.COUNTER_BASE + 4 * rg.COUNTERS.index("sync_load")


def run_arm_write(offset, before=0x1, written=0x1, prepare=False):
    """Pulse at cycle 60, a CTRL write whose access phase is offset cycles from it, a pulse at 100."""
    sc = top.Scenario(200)
    sc.write(rg.SYNC_LOAD_LO, 0x1000, cycle=10)
    if prepare:
        sc.write(rg.CTRL, 0x2, cycle=20)
    sc.write(rg.CTRL, before, cycle=30)
    sc.sync(59)
    write = sc.write(rg.CTRL, written, cycle=59 + offset)
    between = sc.read(rg.CTRL, cycle=80)
    sc.sync(99)
    reads = [sc.read(addr, cycle=cycle) for addr, cycle in
             ((rg.CTRL, 120), (CNT_SYNC_UNARMED, 130), (CNT_SYNC_LOAD, 140))]
    model = top.Top(sc).run()
    assert write.error == prepare
    loads = [epoch.first_cycle for epoch in model.epochs if epoch.kind == "load"]
    return loads, between.rdata & 1, [read.rdata for read in reads]


def test_arm_write_in_the_cycle_of_an_armed_pulse_holds():
    # before the pulse the write is seen and cleared, in and after it the write stays
    assert run_arm_write(-1) == ([64], 0, [0, 1, 1])
    assert run_arm_write(0) == ([64, 104], 1, [0, 0, 2])
    assert run_arm_write(1) == ([64, 104], 1, [0, 0, 2])


def test_pulse_sees_sync_arm_before_a_write_in_its_cycle():
    assert run_arm_write(0, before=0x0) == ([104], 1, [0, 1, 1])
    assert run_arm_write(0, written=0x0) == ([64], 0, [0, 1, 1])


def test_refused_ctrl_write_leaves_the_clear_of_an_armed_pulse():
    assert run_arm_write(0, written=0x3, prepare=True) == ([64], 0, [0, 1, 1])


# time order across the wrap of the timebase

WRAP = 1 << 64


def test_time_difference_is_signed_modulo_2_64():
    assert sq.time_diff(64, WRAP - 64) == 128
    assert sq.time_diff(WRAP - 64, 64) == -128
    assert sq.time_diff(1 << 63, 0) == -(1 << 63)
    assert sq.time_diff((1 << 63) - 1, 0) == (1 << 63) - 1
    assert sq.time_add(WRAP - 4, 4) == 0


def test_checks_across_the_wrap():
    t_out = WRAP - 64
    assert sq.check_push(sq.MUTE, 64, 0, t_out, None, {}, 0) is None
    assert sq.check_push(sq.MUTE, 63, 0, t_out, None, {}, 0) == "late"
    assert sq.check_push(sq.MUTE, WRAP - 1, 0, t_out, None, {}, 0) == "late"
    same = {sq.MUTE: WRAP - 32}
    assert sq.check_push(sq.GAIN, 16, 0, WRAP - 512, WRAP - 32, same, 0) is None
    assert sq.check_push(sq.GAIN, WRAP - 48, 0, WRAP - 512, WRAP - 32, same, 0) == "order"
    assert sq.check_push(sq.MUTE, 31, 0, WRAP - 512, WRAP - 32, same, 0) == "spacing"
    assert sq.check_push(sq.MUTE, 32, 0, WRAP - 512, WRAP - 32, same, 0) is None
    # a time more than 2^63 - 1 after t_out reads as before it
    assert sq.check_push(sq.MUTE, (1 << 63) + 256, 0, 0, None, {}, 0) == "late"


def run_ingress_from(t0, beats, releases, cycles=200):
    """run_ingress with the timebase starting at t0 and wrapping."""
    model = ing.Ingress()
    out = {}
    late = underflow = drops = 0
    for cycle in range(cycles):
        t_out = (t0 + 4 * cycle) % WRAP
        slot = (t_out + 128) % WRAP
        if t_out % 16 == 0 and slot in releases:
            i, q, count, flag = model.release(slot, cycle)
            out[slot] = i
            late += count
            underflow += flag
        if cycle in beats and model.tready():
            dropped, _ = model.accept(t_out, *beats[cycle], cycle)
            drops += dropped
    return out, late, underflow, drops


def test_burst_straddles_the_wrap():
    t0 = WRAP - 512
    start = WRAP - 16
    beats = {0: (beat(1), 0, start), 1: (beat(2), 0, 0), 2: (beat(3), 1, 0)}
    slots = {start, 0, 16, 32}
    out, late, underflow, drops = run_ingress_from(t0, beats, slots)
    assert out == {start: 1, 0: 2, 16: 3, 32: 0}
    assert (late, underflow, drops) == (0, 0, 0)


def test_late_samples_across_the_wrap():
    # slots from 2^64 - 32 to 64 have passed when the release of slot 80 looks at them
    t0 = WRAP - 256
    beats = {40 + n: (beat(n + 1), int(n == 7), WRAP - 32 if n == 0 else 0) for n in range(8)}
    out, late, underflow, drops = run_ingress_from(t0, beats, {80})
    assert out == {80: 8}
    assert (late, underflow, drops) == (7, 0, 0)


def test_horizon_across_the_wrap():
    t0 = WRAP - 1024
    edge = (t0 + 128 + (1 << 22)) % WRAP
    out, _, _, drops = run_ingress_from(t0, {0: (beat(1), 1, edge - 16)}, set(), cycles=4)
    assert drops == 0
    out, _, _, drops = run_ingress_from(t0, {0: (beat(1), 1, edge)}, set(), cycles=4)
    assert drops == 1


def test_dither_counts_on_across_the_wrap():
    value = WRAP - 4096
    model = top.loop.LoopModel(seed=0x1234567)
    model.load(value)
    fresh = top.loop.DitherSource(0x1234567, 0)
    expected = [fresh.value(t) for t in range(4080 + 8)][4080:]
    source = model.dither_source
    got = [source.value(t) for t in range(value, WRAP + 8)][-8:]
    assert got == expected


def test_command_after_the_wrap_lands_on_its_sample():
    load = WRAP - 1024
    sc = top.Scenario(900)
    sc.write(rg.SYNC_LOAD_LO, load & 0xFFFFFFFF)
    sc.write(rg.SYNC_LOAD_HI, load >> 32)
    sc.write(rg.CTRL, 1)
    sc.sync(60)
    sc.wait(60)
    push = sc.push(sq.MUTE, 256, 0)
    model = top.Top(sc).run()
    assert not push.error
    unmute = model.cycle_of(256)
    assert model.t_out[unmute - 256 // 4] == 0
    assert model.muted_cycle[unmute - 1] == 1 and model.muted_cycle[unmute] == 0


# front end

def test_interpolator_example():
    y, _ = frontend.interpolate({256: (16384, 0)}, 0, 400)
    nonzero = [t for t, value in enumerate(y) if value]
    assert y[256] == 0
    assert (nonzero[0], nonzero[-1]) == (257, 371)
    assert max(y) == 31300 and y.index(31300) == 314


def test_interpolator_forgets_slots_before_restart():
    y, _ = frontend.interpolate({1000: (16384, 0), 1200: (16384, 0)}, 1024, 400)
    reference, _ = frontend.interpolate({1200: (16384, 0)}, 1024, 400)
    assert y == reference


def test_nco_example_and_table():
    assert frontend.TABLE[0] == 262143 and frontend.TABLE[511] == 402
    assert frontend.upconvert(32768, 0, 0x15555555, 32768) == 113512


def test_nco_quadrants_and_saturation():
    assert frontend.upconvert(32768, 0, 0x40000000, 32768) == frontend.upconvert(0, -32768, 0, 32768)
    assert frontend.upconvert(131071, 131071, 0xE0000000, 65535) == (1 << 19) - 1


# registers

def test_register_reset_values_and_errors():
    regs = rg.Registers()
    view = {"t_out": 0x1234_0000_0010, "swap_pending": 0, "muted": 1, "level": 0}
    assert regs.read(rg.ID, view) == (0x484B4453, False)
    assert regs.read(rg.DITHER_SEED, view) == (1, False)
    assert regs.read(rg.MARKER, view) == (8, False)
    assert regs.read(0x200, view)[1]
    assert regs.write_error(rg.SYNC_LOAD_LO, 0x18, 0xF, view) == "load"
    assert regs.write_error(rg.DITHER_SEED, 1 << 31, 0xF, view) == "seed"
    assert regs.write_error(rg.MARKER, 0x21, 0xF, view) == "marker"
    assert regs.write_error(rg.BANK_BASE[0], 0, 0xF, view) == "active"
    assert regs.write_error(rg.BANK_BASE[1], 0, 0xF, view) is None
    assert regs.write_error(rg.NCO_PHASE0, 0, 0x7, view) == "strobe"
    regs.read_side_effect(rg.TIME_LO, view)
    assert regs.read(rg.TIME_HI, view)[0] == 0x1234


def test_event_beats_w1c_and_clear_beats_event():
    regs = rg.Registers()
    regs.end_cycle({"late": 1}, set())
    regs.end_cycle({"late": 2}, {("w1c", 1 << 6)})
    assert regs.irq_status == 1 << 6
    regs.end_cycle({"late": 1}, {"clear"})
    assert regs.counters["late"] == 0


# whole model

def test_first_cycles_after_reset():
    sc = top.Scenario(200)
    time_read = sc.read(rg.TIME_LO, cycle=30)
    model = top.Top(sc).run()
    assert model.t_out[6] == 0
    assert model.expected(6) == (0x5, 1, 1, 0, 0xF)
    assert model.expected(2)[4] == 0x1F
    assert time_read.rdata == 4 * (31 - 6)


def test_retune_with_phase_reset_lands_on_its_sample():
    sc = top.Scenario(400)
    sc.push(sq.RETUNE, 600, 0x10000000, 1 << 16 | 0x8000)
    sc.push(sq.GAIN, 600, 0x4000)
    sc.push(sq.MUTE, 600, 0)
    model = top.Top(sc).run()
    assert [access.error for access in sc.accesses] == [False] * 15
    lanes = [model.lanes[6 + 600 // 4 + n] for n in range(-2, 2)]
    assert lanes[0] == 0x5 and lanes[1] == 0x5


def test_overlapping_accesses_are_refused(tmp_path):
    sc = top.Scenario(100)
    sc.read(rg.STATUS, cycle=20)
    sc.read(rg.STATUS, cycle=20 + top.APB_SPAN - 1)
    model = top.Top(sc).run()
    try:
        model.write_files(tmp_path / "stim.txt", tmp_path / "apb.txt")
    except ValueError:
        return
    raise AssertionError("accesses one cycle too close were accepted")


def test_read_value_is_taken_where_the_access_phase_begins():
    sc = top.Scenario(100)
    reads = [sc.read(rg.TIME_LO, cycle=cycle) for cycle in (20, 24, 29)]
    top.Top(sc).run()
    assert [read.rdata for read in reads] == [4 * (cycle + 1 - 6) for cycle in (20, 24, 29)]


def test_refused_bank_sets_the_cause_and_rejects_the_swap():
    path = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "loop_banks_points.txt"
    line = next(line for line in path.read_text().splitlines() if line.startswith("cheby2_0.4_0.01_6"))
    words = [int(value, 16) for value in line.split()[1:]]
    sc = top.Scenario(5400)
    for index, word in enumerate(words[:rg.BANK_WORDS]):
        sc.write(rg.BANK_BASE[1] + 4 * index, word)
    prepare = sc.write(rg.CTRL, 0x2)
    sc.next_apb = prepare.cycle + top.PREP_CYCLES + 40
    status = sc.read(rg.STATUS)
    irq = sc.read(rg.IRQ_STATUS)
    time = 4 * (sc.next_apb - 6) + 400
    push = sc.push(sq.SWAP, time)
    sc.wait(200)
    after = sc.read(rg.STATUS)
    rejected = sc.read(rg.COUNTER_BASE + 4 * rg.COUNTERS.index("swap_reject"))
    top.Top(sc).run()
    assert status.rdata & 0x7000F == (6 << 16 | 1 << 3) and status.rmask & 0x7000F == 0x7000F
    assert irq.rdata >> 9 & 1
    assert not push.error
    assert after.rdata & 0x7001F == (6 << 16 | 1 << 3)
    assert rejected.rdata == 1


# TX4D

VIEW_4D = {"t_out": 0, "swap_pending": 0, "muted": 1, "level": 0, "level_b": 3}


def test_tx4d_register_map():
    regs = rg.Registers(rg.BUILD_TX4D)
    assert regs.read(rg.BUILD, VIEW_4D) == (0x01000204, False)
    assert regs.read(rg.STATUS_B, VIEW_4D) == (3 << 8, False)
    for addr in [rg.CNT_CLAMP, rg.NCO_PHASE0_B, rg.CMD_B_PUSH] + list(range(0x440, 0x450, 4)):
        assert regs.read(addr, VIEW_4D) == (0, False)
    for addr in list(range(0x480, 0x490, 4)) + list(range(0x494, 0x4A8, 4)):
        assert regs.read(addr, VIEW_4D) == (0, False)
    for addr in (0x400, 0x404, 0x408, 0x410, 0x42C, 0x454, 0x490, 0x4A8, 0xFFC):
        assert regs.read(addr, VIEW_4D)[1]
        assert regs.write_error(addr, 1, 0xF, VIEW_4D) == "address"
    assert regs.write_error(0x480, 1, 0xF, VIEW_4D) == "address"
    regs.write(rg.IRQ_ENABLE, 0xFFFFFFFF)
    assert regs.read(rg.IRQ_ENABLE, VIEW_4D)[0] == 0x1FFFF
    regs.write(rg.NCO_PHASE0_B, 0x12345678)
    assert regs.read(rg.NCO_PHASE0_B, VIEW_4D)[0] == 0x12345678


def test_band_b_rows_are_unmapped_in_tx4_and_bank_words_follow_the_build():
    tx4 = rg.Registers(rg.BUILD_TX4)
    one_center = rg.Registers()
    for regs in (tx4, one_center):
        assert regs.read(rg.BUILD, VIEW_4D)[0] == 0x01000004
        for addr in (rg.CNT_CLAMP, rg.STATUS_B, rg.NCO_PHASE0_B, 0x480):
            assert regs.read(addr, VIEW_4D)[1]
        regs.write(rg.IRQ_ENABLE, 0xFFFFFFFF)
        assert regs.read(rg.IRQ_ENABLE, VIEW_4D)[0] == 0x7FF
    d0 = rg.BANK_BASE[1] + 12
    for regs, stored in ((tx4, 0x1ABCDEF), (one_center, 0xABCDEF)):
        regs.write(d0, 0xFFABCDEF)
        assert regs.read(d0, VIEW_4D)[0] == stored
    assert tx4.write_error(rg.BANK_KC_B_BASE[1], 1, 0xF, VIEW_4D) is None
    assert tx4.write_error(rg.BANK_KC_B_BASE[0], 1, 0xF, VIEW_4D) == "active"
    assert one_center.write_error(rg.BANK_KC_B_BASE[1], 1, 0xF, VIEW_4D) == "address"

    # a 24-bit write clears the band bit, KC2 stays
    tx4.write(rg.BANK_KC_B_BASE[1], 0x1FFFFFF)
    tx4.write(d0, 0xABCDEF)
    assert tx4.read(d0, VIEW_4D)[0] == 0xABCDEF
    assert tx4.bank_image(1)["KC2"] == 0xFFFFFF
    assert tx4.bank_image(1)["D0"] == 0xABCDEF


def test_band_b_irq_bits_and_clear():
    regs = rg.Registers(rg.BUILD_TX4D)
    names = ["b_cmd_late", "b_cmd_flush", "b_burst_drop", "b_late", "b_underflow", "clamp"]
    regs.end_cycle({name: 1 for name in names}, set())
    assert regs.irq_status == 0x1F800
    regs.end_cycle({"clamp": 5}, {("w1c", 1 << 16)})
    assert regs.irq_status >> 16 & 1
    assert regs.counters["clamp"] == 6
    regs.end_cycle({"clamp": 1}, {"clear"})
    assert regs.counters["clamp"] == 0


def test_band_b_queue_refuses_other_types():
    seq = sq.Sequencer(sq.TYPES_BAND_B)
    for kind in (sq.SWAP, sq.MUTE, sq.DITHER, 5, 6, 7):
        assert seq.push(kind, 1000, 0, 0, 0, 0) == "type"
    assert seq.push(sq.RETUNE, 1000, 0, 0, 0, 0) is None
    assert seq.push(sq.GAIN, 1000, 0, 0, 0, 0) is None
    assert seq.push(sq.GAIN, 1063, 0, 0, 0, 0) == "spacing"


def tone(count, amplitude=0.9, step=0.02):
    import math
    return [(int(amplitude * 32767 * math.cos(step * n)), int(amplitude * 32767 * math.sin(step * n)))
            for n in range(count)]


def test_silent_band_b_leaves_the_tx4_bitstream():
    def scenario():
        sc = top.Scenario(900)
        sc.push(sq.RETUNE, 600, 0x4CCCCCCD, 1 << 16)
        sc.push(sq.GAIN, 600, 0x5000)
        sc.push(sq.MUTE, 640, 0)
        sc.burst(20, 512, tone(160, 0.5))
        return sc
    single = top.Top(scenario()).run()
    dual = top.Top4D(scenario()).run()
    assert single.lanes == dual.lanes
    assert any(lane != 0x5 for lane in single.lanes)
    assert not dual.clamp_counts


def test_band_b_commands_and_refusals_stay_in_band_b():
    sc = top.Scenario(700)
    sc.push(sq.RETUNE, 2000, 0x40000000, band=1)
    sc.push(sq.GAIN, 1900, 0x4000, band=1, note="error order")
    sc.push(sq.SWAP, 2100, band=1, note="error type")
    sc.push(sq.GAIN, 1900, 0x4000)
    sc.wait(20)
    reads = [sc.read(addr) for addr in (0x080, 0x084, 0x480, 0x484, rg.IRQ_STATUS, rg.STATUS,
                                        rg.STATUS_B)]
    model = top.Top4D(sc).run()
    errors = [access.error for access in sc.accesses if access.addr in (rg.CMD_PUSH, rg.CMD_B_PUSH)]
    assert errors == [False, True, True, False]
    assert [read.rdata for read in reads] == [0, 0, 0, 1, 1 << 11, 0x120, 0x100]
    assert model.log == []


def test_clamped_sum_is_counted_at_its_cycle():
    sc = top.Scenario(900)
    for band in (0, 1):
        sc.push(sq.RETUNE, 1200, 0x4CCCCCCD if band else 0x40000000, 1 << 16, band=band)
        sc.push(sq.GAIN, 1200, 0xFFFF, band=band)
        sc.burst(20 + band, 1024, tone(160), band=band)
    model = top.Top4D(sc).run()
    assert model.clamp_counts
    epoch = model.epochs[0]
    a, b = model.x_b_of[id(epoch)]
    x = model.x_of[id(epoch)]
    for n, (xa, xb) in enumerate(zip(a, b)):
        assert x[n] == max(-(1 << 19), min((1 << 19) - 1, xa + xb))
    checked = 0
    for cycle, count in model.clamp_counts.items():
        first = model.t_out[cycle] + 24 - epoch.start
        if first + 4 <= len(a):
            checked += 1
            assert count == sum(int(not -(1 << 19) <= a[n] + b[n] < 1 << 19)
                                for n in range(first, first + 4))
    assert checked > 10


def test_sync_load_flushes_each_band_into_its_own_counters():
    sc = top.Scenario(700)
    sc.write(rg.SYNC_LOAD_LO, 0x1000)
    sc.write(rg.CTRL, 1)
    for n in range(3):
        sc.push(sq.GAIN, 4000 + 64 * n, 0x4000, band=1)
    sc.push(sq.GAIN, 4000, 0x4000)
    sc.burst(30, 1024, tone(40), band=1)
    sc.sync(300)
    sc.next_apb = 320
    reads = [sc.read(addr) for addr in (0x094, 0x098, 0x494, 0x498, rg.IRQ_STATUS)]
    top.Top4D(sc).run()
    flushed = [read.rdata for read in reads]
    assert flushed[:3] == [1, 0, 3]
    assert flushed[3] > 0
    assert flushed[4] == (1 << 2 | 1 << 4 | 1 << 12)
