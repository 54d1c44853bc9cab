// hk_seq testbench, with hk_time providing the stage times
`timescale 1ns / 1ps

module tb_hk_seq;
  import hk_time_model_pkg::*;
  import hk_seq_model_pkg::*;

  parameter int LANES = 4;
  // Band B's queue of TX4D, which takes retune and gain only
  parameter int BAND_B = 0;

  `include "hk_defs.vh"

  localparam bit [HK_CMD_CODES-1:0] SEQ_TYPES = BAND_B ? HK_CMD_TYPES_BAND_B : HK_CMD_TYPES_ALL;
  localparam int TAKEN_COUNT = $countones(SEQ_TYPES);
  localparam int MAX_CYCLES = 400000;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sync_in = 1'b0;
  logic reg_sync_arm = 1'b0;
  logic [63:0] reg_sync_load = '0;
  logic reg_cmd_push = 1'b0;
  logic [2:0] reg_cmd_type = '0;
  logic [63:0] reg_cmd_time = '0;
  logic [31:0] reg_cmd_arg0 = '0;
  logic [31:0] reg_cmd_arg1 = '0;
  logic reg_ready = 1'b1;

  wire [63:0] time_out;
  wire [63:0] time_out_next;
  wire [63:0] time_cmd;
  wire [63:0] time_ing;
  wire time_restart_early;
  logic time_restart;
  wire time_arm_clear;
  wire time_sync_unarmed;
  wire seq_push_done;
  wire seq_push_error;
  wire seq_rej_late;
  wire seq_rej_order;
  wire seq_rej_spacing;
  wire seq_rej_full;
  wire [5:0] seq_level;
  wire seq_swap_pending;
  wire seq_swap_reject;
  wire seq_swap_done;
  wire [5:0] seq_flush_inc;
  wire seq_rt_valid;
  wire [LANE_W-1:0] seq_rt_lane;
  wire [31:0] seq_rt_ftw;
  wire [15:0] seq_rt_pword;
  wire seq_rt_preset;
  wire seq_gain_valid;
  wire [LANE_W-1:0] seq_gain_lane;
  wire [15:0] seq_gain_value;
  wire seq_swap_valid;
  wire [LANE_W-1:0] seq_swap_lane;
  wire seq_dith_valid;
  wire [LANE_W-1:0] seq_dith_lane;
  wire seq_dith_enable;
  wire [3:0] seq_dith_level;
  wire seq_mute_valid;
  wire [LANE_W-1:0] seq_mute_lane;
  wire seq_mute_on;

  hk_time #(
      .LANES(LANES)
  ) u_time (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .reg_sync_arm(reg_sync_arm),
      .reg_sync_load(reg_sync_load),
      .time_out(time_out),
      .time_out_next(time_out_next),
      .time_cmd(time_cmd),
      .time_ing(time_ing),
      .time_restart_early(time_restart_early),
      .time_arm_clear(time_arm_clear),
      .time_sync_unarmed(time_sync_unarmed)
  );

  hk_seq #(
      .LANES(LANES),
      .SEQ_TYPES(SEQ_TYPES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_out(time_out),
      .time_cmd(time_cmd),
      .time_restart_early(time_restart_early),
      .reg_cmd_push(reg_cmd_push),
      .reg_cmd_type(reg_cmd_type),
      .reg_cmd_time(reg_cmd_time),
      .reg_cmd_arg0(reg_cmd_arg0),
      .reg_cmd_arg1(reg_cmd_arg1),
      .reg_ready(reg_ready),
      .seq_push_done(seq_push_done),
      .seq_push_error(seq_push_error),
      .seq_rej_late(seq_rej_late),
      .seq_rej_order(seq_rej_order),
      .seq_rej_spacing(seq_rej_spacing),
      .seq_rej_full(seq_rej_full),
      .seq_level(seq_level),
      .seq_swap_pending(seq_swap_pending),
      .seq_swap_reject(seq_swap_reject),
      .seq_swap_done(seq_swap_done),
      .seq_flush_inc(seq_flush_inc),
      .seq_rt_valid(seq_rt_valid),
      .seq_rt_lane(seq_rt_lane),
      .seq_rt_ftw(seq_rt_ftw),
      .seq_rt_pword(seq_rt_pword),
      .seq_rt_preset(seq_rt_preset),
      .seq_gain_valid(seq_gain_valid),
      .seq_gain_lane(seq_gain_lane),
      .seq_gain_value(seq_gain_value),
      .seq_swap_valid(seq_swap_valid),
      .seq_swap_lane(seq_swap_lane),
      .seq_dith_valid(seq_dith_valid),
      .seq_dith_lane(seq_dith_lane),
      .seq_dith_enable(seq_dith_enable),
      .seq_dith_level(seq_dith_level),
      .seq_mute_valid(seq_mute_valid),
      .seq_mute_lane(seq_mute_lane),
      .seq_mute_on(seq_mute_on)
  );

  always #5 clk = ~clk;

  // Restart as a unit registers it from the early restart
  always @(posedge clk or negedge rst_n)
    if (!rst_n) time_restart <= 1'b0;
    else time_restart <= time_restart_early;

  hk_time_model tmodel = new(LANES);
  hk_seq_model smodel = new(LANES, SEQ_TYPES);
  string test_name = "random";
  int seed = 1;
  int cycle = 0;

  // Statistics
  int outcome_count[6];
  int taps_seen = 0;
  int flushed_seen = 0;
  int dut_flushed = 0;
  int rejects_seen = 0;
  int loads_seen = 0;
  int max_level = 0;
  int last_lane_pairs = 0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d, t_out %0d)", reason, cycle, time_out);
    $fatal(1);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  // Scoreboard state
  bit arm_cleared = 1'b0;
  bit arm_write = 1'b0;
  bit load_cycle = 1'b1;
  bit load_cycle_d1 = 1'b1;
  bit push_busy = 1'b0;
  bit push_armed = 1'b0;
  int push_cycle = 0;
  int done_cycle = -10;
  outcome_e push_expect;
  int skip_pending_cycle = -1;
  outcome_e last_outcome;

  function automatic void check_tap(int kind, bit valid, logic [LANE_W-1:0] lane);
    seq_cmd cmd = smodel.tap[kind];
    if (valid !== (cmd != null))
      fail($sformatf("tap of type %0d: valid %0b, expected %0b", kind, valid, cmd != null));
    if (cmd == null) return;
    taps_seen++;
    if (lane !== LANE_W'(cmd.t % LANES))
      fail($sformatf("tap of type %0d on lane %0d, expected %0d", kind, lane, cmd.t % LANES));
    case (kind)
      RETUNE: begin
        if (seq_rt_ftw !== cmd.arg0 || seq_rt_pword !== cmd.arg1[15:0] || seq_rt_preset !== cmd.arg1[16])
          fail("retune arguments");
      end
      GAIN: if (seq_gain_value !== cmd.arg0[15:0]) fail("gain value");
      MUTE: if (seq_mute_on !== cmd.arg0[0]) fail("mute argument");
      DITHER:
      if (seq_dith_enable !== cmd.arg0[0] || seq_dith_level !== cmd.arg0[7:4])
        fail("dither arguments");
      default: ;
    endcase
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      tmodel.reset();
      smodel.reset();
      arm_cleared = 1'b0;
      load_cycle = 1'b1;
      load_cycle_d1 = 1'b1;
      push_busy = 1'b0;
    end else begin
      tmodel.eval(reg_sync_arm, reg_sync_load);
      if (time_out !== tmodel.t) fail($sformatf("time_out %0d, expected %0d", time_out, tmodel.t));
      if (time_restart !== tmodel.restart) fail("time_restart");

      // Pending is registered, so it shows the model state from before this cycle.
      if (seq_swap_pending !== (smodel.pending != 0) && cycle != skip_pending_cycle)
        fail($sformatf(
             "seq_swap_pending %0b, expected %0d pending", seq_swap_pending, smodel.pending));

      smodel.eval(tmodel.t, tmodel.restart, reg_cmd_push, int'(reg_cmd_type), reg_cmd_time,
                  reg_cmd_arg0, reg_cmd_arg1, reg_ready);

      // Push results
      if (reg_cmd_push) begin
        if (push_busy) fail("push while busy");
        push_busy   = 1'b1;
        push_cycle  = cycle;
        push_expect = smodel.outcome;
        outcome_count[int'(smodel.outcome)]++;
        // a push just after a load is decided a cycle later, and so is its pending flag
        if ((load_cycle || load_cycle_d1) && reg_cmd_type == 3'(SWAP))
          skip_pending_cycle = cycle + 1;
      end
      if (seq_push_done) begin
        if (!push_busy) fail("done without a push");
        if (seq_push_error !== (push_expect != ACCEPT) ||
            seq_rej_late !== (push_expect == LATE) ||
            seq_rej_order !== (push_expect == ORDER) ||
            seq_rej_spacing !== (push_expect == TOO_CLOSE) ||
            seq_rej_full !== (push_expect == FULL))
          fail($sformatf("push result, expected %s", push_expect.name()));
        push_busy = 1'b0;
        done_cycle = cycle;
        last_outcome = push_expect;
      end else if (push_busy && cycle - push_cycle >= 2) begin
        fail("no seq_push_done within two cycles");
      end

      // Taps and events
      check_tap(RETUNE, seq_rt_valid, seq_rt_lane);
      check_tap(GAIN, seq_gain_valid, seq_gain_lane);
      check_tap(SWAP, seq_swap_valid, seq_swap_lane);
      check_tap(MUTE, seq_mute_valid, seq_mute_lane);
      check_tap(DITHER, seq_dith_valid, seq_dith_lane);
      if (seq_swap_done !== smodel.swap_done) fail("seq_swap_done");
      if (seq_swap_reject !== smodel.swap_reject) fail("seq_swap_reject");
      if (seq_swap_reject) rejects_seen++;
      if (seq_rt_valid && seq_gain_valid && seq_rt_lane == LANE_W'(LANES - 1) &&
          seq_gain_lane == LANE_W'(LANES - 1))
        last_lane_pairs++;
      if (int'(seq_flush_inc) != smodel.flush)
        fail($sformatf("seq_flush_inc %0d, expected %0d", seq_flush_inc, smodel.flush));
      flushed_seen += smodel.flush;
      dut_flushed += int'(seq_flush_inc);

      // The level is compared only away from a push, because the write lands after the done.
      if (!push_busy && !reg_cmd_push && cycle - done_cycle >= 2 && int'(seq_level) != smodel.level)
        fail($sformatf("seq_level %0d, expected %0d", seq_level, smodel.level));
      if (int'(seq_level) > max_level) max_level = int'(seq_level);

      if (tmodel.restart) loads_seen++;
      load_cycle_d1 = load_cycle;
      load_cycle = tmodel.restart;
      arm_cleared = time_arm_clear;
      tmodel.step(sync_in);
    end
  end

  // Stimulus helpers, each cycle starts just after the clock edge
  task automatic tick();
    @(posedge clk);
    #1;
    if (arm_cleared) reg_sync_arm = 1'b0;
    if (arm_write) reg_sync_arm = 1'b1;
    arm_write = 1'b0;
    reg_cmd_push = push_armed;
    push_armed = 1'b0;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    reg_sync_arm = 1'b0;
    arm_write = 1'b0;
    reg_cmd_push = 1'b0;
    push_armed = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  // Like the register block, the fields are set a cycle before the push,
  // and the push comes two cycles after the previous done at the earliest.
  function automatic bit push_idle();
    return !push_busy && !reg_cmd_push && !push_armed && cycle - done_cycle >= 1;
  endfunction

  function automatic void start_push(int kind, longint unsigned cmd_time, bit [31:0] arg0,
                                     bit [31:0] arg1);
    push_armed   = 1'b1;
    reg_cmd_type = 3'(kind);
    reg_cmd_time = cmd_time;
    reg_cmd_arg0 = arg0;
    reg_cmd_arg1 = arg1;
  endfunction

  task automatic push_wait(int kind, longint unsigned cmd_time);
    bit [31:0] arg0 = $urandom();
    bit [31:0] arg1 = $urandom();
    while (!push_idle()) tick();
    if (kind == DITHER) arg0[7:4] = 4'($urandom_range(0, 11));
    start_push(kind, cmd_time, arg0, arg1);
    tick();
    tick();
    while (push_busy) tick();
  endtask

  // Fields now and the push in the next cycle
  task automatic push_now(int kind, longint unsigned cmd_time, bit [31:0] arg0);
    start_push(kind, cmd_time, arg0, $urandom());
    tick();
    tick();
    while (push_busy) tick();
  endtask

  task automatic expect_outcome(outcome_e expected, string what);
    if (last_outcome != expected)
      fail($sformatf(
           "%s: model says %s, test expects %s", what, last_outcome.name(), expected.name()));
  endtask

  // Arm and pulse so that the restart cycle has t_out = restart_time, and
  // return in the cycle before the restart cycle
  task automatic sync_at(longint unsigned restart_time, longint unsigned value);
    reg_sync_load = value;
    while (tmodel.t + 6 * LANES > restart_time) fail("sync_at: too late to arm");
    while (tmodel.t + 6 * LANES < restart_time) tick();
    arm_write = 1'b1;
    tick();
    tick();
    sync_in = 1'b1;
    tick();
    sync_in = 1'b0;
    wait_cycles(2);
  endtask

  task automatic wait_quiet();
    while (smodel.owed.size() != 0 || smodel.post.size() != 0 || !push_idle()) tick();
    wait_cycles(4);
  endtask

  // The index-th type the queue takes, counted round the taken types
  function automatic int taken_kind(int index);
    int seen = 0;
    for (int kind = 0; kind < TYPES; kind++) begin
      if (!SEQ_TYPES[kind]) continue;
      if (seen == index % TAKEN_COUNT) return kind;
      seen++;
    end
    return 0;
  endfunction

  function automatic longint unsigned next_free(int kind, longint unsigned lead);
    longint unsigned free_time = tmodel.t + lead;
    if (smodel.last_valid && time_before(free_time, smodel.last_time)) free_time = smodel.last_time;
    if (smodel.next_valid[kind] && time_before(free_time, smodel.next_time[kind]))
      free_time = smodel.next_time[kind];
    return free_time;
  endfunction

  // Same-sample commands of every pair of types
  task automatic run_pairs();
    longint unsigned base;
    int step = 0;
    reg_ready = 1'b1;
    // With fewer types, more rounds put every ordered pair on every lane
    repeat (TAKEN_COUNT == TYPES ? 1 : LANES) begin
      for (int first = 0; first < TYPES; first++) begin
        for (int second = 0; second < TYPES; second++) begin
          if (first == second || !SEQ_TYPES[first] || !SEQ_TYPES[second]) continue;
          // With one lane the queue drains four times slower
          while (smodel.queue.size() > QDEPTH - 4) tick();
          base = next_free(first, 200);
          if (next_free(second, 200) > base) base = next_free(second, 200);
          base = base + LANES - (base % LANES) + (step++ % LANES);
          push_wait(first, base);
          expect_outcome(ACCEPT, "pair first");
          push_wait(second, base);
          expect_outcome(ACCEPT, "pair second");
        end
      end
    end
    wait_quiet();
    base = next_free(0, 300) + 2;
    for (int kind = 0; kind < TYPES; kind++) begin
      if (!SEQ_TYPES[kind]) continue;
      push_wait(kind, base);
      expect_outcome(ACCEPT, "every taken type at one sample");
    end
    wait_quiet();
    if (BAND_B != 0 && LANES > 1 && last_lane_pairs == 0)
      fail("no retune and gain on the last lane in one cycle");
  endtask

  // Spacing, order and lead at their limits
  task automatic run_limits();
    longint unsigned base;
    reg_ready = 1'b1;
    for (int index = 0; index < TAKEN_COUNT; index++) begin
      int kind = taken_kind(index);
      base = next_free(kind, 300);
      push_wait(kind, base);
      expect_outcome(ACCEPT, "spacing base");
      push_wait(kind, base + 63);
      expect_outcome(TOO_CLOSE, "spacing 63");
      push_wait(kind, base + 64);
      expect_outcome(ACCEPT, "spacing 64");
      push_wait(kind, base + 64 + 65);
      expect_outcome(ACCEPT, "spacing 65");
      push_wait(taken_kind(index + 1), base + 64 + 64);
      expect_outcome(ORDER, "order by one");
      push_wait(taken_kind(index + 1), base + 64 + 65);
      expect_outcome(ACCEPT, "order equal");
      wait_quiet();
    end

    // Lead, measured from t_out of the push cycle
    for (int index = 0; index < TAKEN_COUNT; index++) begin
      int kind = taken_kind(index);
      while (!push_idle()) tick();
      push_now(kind, tmodel.t + LANES + 127, 0);
      expect_outcome(LATE, "late by one");
      while (!push_idle()) tick();
      push_now(kind, tmodel.t + LANES + 128, 0);
      expect_outcome(ACCEPT, "lead exactly 128");
    end
    wait_quiet();

    // The same limit for pushes in the load cycle and the one after
    for (int round = 0; round < 4; round++) begin
      longint unsigned value = tmodel.t + 64'(16 * $urandom_range(100, 1000));
      value[3:0] = 4'd0;
      sync_at(tmodel.t + 10 * LANES, value);
      wait_cycles(1 + round / 2);
      push_now(taken_kind(round), value + 64'(LANES * (round / 2)) + 127 + 64'(round % 2), 0);
      expect_outcome(round % 2 ? ACCEPT : LATE, "lead limit right after a load");
      wait_quiet();
    end

    // Invalid pushes count nothing and change nothing
    push_wait(5, next_free(0, 300));
    expect_outcome(INVALID, "oscillator start");
    push_wait(7, next_free(0, 300));
    expect_outcome(INVALID, "type 7");
    while (!push_idle()) tick();
    push_now(DITHER, next_free(DITHER, 300), 32'h0000_00C1);
    expect_outcome(INVALID, "dither level 12");

    // A type the queue does not take is refused with a time that would pass
    // every check, and leaves the order and spacing state alone. A later
    // push of each taken type at an earlier time is then accepted.
    for (int kind = 0; kind < TYPES; kind++) begin
      if (SEQ_TYPES[kind]) continue;
      base = next_free(0, 300);
      for (int index = 0; index < TAKEN_COUNT; index++) begin
        if (next_free(taken_kind(index), 300) > base) base = next_free(taken_kind(index), 300);
      end
      push_wait(kind, base + 100);
      expect_outcome(INVALID, "type not taken");
      for (int index = 0; index < TAKEN_COUNT; index++) begin
        push_wait(taken_kind(index), base + 64'(index));
        expect_outcome(ACCEPT, "earlier push after a refused type");
      end
    end
    wait_quiet();
  endtask

  // 32 accepted, the 33rd refused, and a push in the cycle the head leaves
  task automatic run_full();
    longint unsigned base;
    longint unsigned head;
    // Gap between pushes, so that commands of one type stay 64 samples apart
    longint unsigned gap = 16 * ((64 + 3 + 16 * TAKEN_COUNT - 1) / (16 * TAKEN_COUNT));
    reg_ready = 1'b1;
    base = next_free(0, 2000);
    head = base;
    for (int index = 0; index < 32; index++) begin
      push_wait(taken_kind(index), base + gap * index + (index % 4));
      expect_outcome(ACCEPT, "filling the queue");
    end
    if (seq_level != 6'd32) fail("queue not at 32");
    push_wait(0, base + gap * 40);
    expect_outcome(FULL, "33rd push");

    // The head leaves in the first cycle with head < t_out + 22 LANES.
    while (!push_idle()) tick();
    while (!(tmodel.t + LANES + 22 * LANES > head)) tick();
    if (smodel.queue.size() != 32) fail("queue drained early");
    push_now(taken_kind(1), base + gap * 40, 0);
    expect_outcome(FULL, "push in the cycle the head leaves");
    push_wait(taken_kind(1), base + gap * 40);
    expect_outcome(ACCEPT, "push after the head left");

    // A push that is not full in a cycle the head leaves
    while (!push_idle() || smodel.queue.size() >= QDEPTH) tick();
    head = smodel.queue[0].t;
    while (!(tmodel.t + LANES + 22 * LANES > head)) tick();
    push_now(taken_kind(2), base + gap * 45, 0);
    expect_outcome(ACCEPT, "push while the head leaves");
    wait_quiet();
  endtask

  // Swaps rejected and accepted at the command stage
  task automatic run_swaps();
    longint unsigned when;
    for (int round = 0; round < 24; round++) begin
      when = next_free(SWAP, 200 + $urandom_range(0, 3));
      push_wait(SWAP, when);
      expect_outcome(ACCEPT, "swap");
      // toggle ready around the command stage cycle
      while (tmodel.t + 14 * LANES + LANES * 3 <= when) tick();
      reg_ready = round[0];
      repeat (round % 5) tick();
      reg_ready = round[1];
      wait_quiet();
    end
    reg_ready = 1'b1;
  endtask

  // Restart at every cycle from queued to past the last tap
  task automatic run_flush();
    int delay;
    longint unsigned when;
    longint unsigned value;
    reg_ready = 1'b1;
    for (int offset = -40 * LANES; offset <= 4 * LANES; offset += LANES) begin
      when = next_free(0, 400);
      for (int kind = 0; kind < TYPES; kind++) begin
        when = next_free(kind, 400) > when ? next_free(kind, 400) : when;
      end
      when = when - when % LANES;
      reg_ready = $urandom_range(0, 1);
      for (int kind = 0; kind < TYPES; kind++) begin
        if (!SEQ_TYPES[kind]) continue;
        push_wait(kind, when + 64'((kind > 3 ? 3 : kind) % LANES));
        expect_outcome(ACCEPT, "command before a sync");
      end
      if ($urandom_range(0, 1) != 0 && tmodel.t > 2000)
        value = tmodel.t - 64'(16 * $urandom_range(1, 100));
      else value = tmodel.t + 64'(16 * $urandom_range(1, 100000));
      value[3:0] = 4'd0;
      sync_at(when + 64'(offset), value);

      // A push in the restart cycle or in one of the three after it. After
      // the load, stale order and spacing state would refuse it.
      delay = $urandom_range(0, 3);
      wait_cycles(delay);
      push_now(taken_kind($urandom_range(0, 4)),
               (delay == 0 ? tmodel.t + LANES : value + 64'(LANES * (delay - 1))) + 128 +
              64'($urandom_range(
               0, 3)), 0);
      if (delay != 0) expect_outcome(ACCEPT, "first push after a sync");
      wait_quiet();
    end
  endtask

  // One command of each taken type at every distance d = T - t_L from -8 to
  // 64 samples, with t_L the old t_out of the load cycle, against one load each.
  // The load must count the command once for d >= 0 and not at all below. In
  // the last round the swaps are refused, so only a swap flushed ahead of its
  // command stage counts.
  task automatic run_flush_sweep();
    longint unsigned load_time;
    longint unsigned value;
    int flushed_before;
    int flushed;
    int expected;
    int counted[TYPES + 1];
    for (int round = 0; round <= TYPES; round++) begin
      int kind = round == TYPES ? SWAP : round;
      bit refuse = round == TYPES;
      string what = refuse ? "refused swap" : $sformatf("type %0d", kind);
      counted[round] = 0;
      if (!SEQ_TYPES[kind]) continue;
      for (int distance = -8; distance <= 64; distance++) begin
        while (!push_idle()) tick();
        load_time = tmodel.t + 256;
        load_time = load_time - load_time % LANES;
        reg_ready = 1'b1;
        push_wait(kind, load_time + 64'(distance));
        expect_outcome(ACCEPT, "command ahead of the load");
        reg_ready = !refuse;
        value = tmodel.t + 64'(16 * $urandom_range(1, 100000));
        value[3:0] = 4'd0;
        flushed_before = dut_flushed;
        sync_at(load_time - LANES, value);
        wait_cycles(2);
        flushed  = dut_flushed - flushed_before;
        expected = distance >= 0 && !(refuse && distance < LANES * HK_D_CMD);
        if (flushed != expected)
          fail($sformatf("%s at d = %0d counted %0d", what, distance, flushed));
        counted[round] += flushed;
        wait_quiet();
      end
    end
    reg_ready = 1'b1;
    $display("flushed in each round: %0d %0d %0d %0d %0d, refused swaps %0d", counted[0],
             counted[1], counted[2], counted[3], counted[4], counted[5]);
  endtask

  // Lead, order and spacing across the wrap of the timebase, and the taps after it
  task automatic run_wrap();
    longint unsigned first;
    reg_ready = 1'b1;
    for (int round = 0; round < 5; round++) begin
      int kind = round % TYPES;
      int other = (round + 1) % TYPES;
      int third = (round + 2) % TYPES;
      sync_at(tmodel.t + 10 * LANES, 64'(-320));
      wait_cycles(3);

      first = 64'(-40);
      push_wait(kind, first);
      expect_outcome(ACCEPT, "last sample before the wrap");
      push_wait(kind, first + 63);
      expect_outcome(TOO_CLOSE, "spacing 63 across the wrap");
      push_wait(kind, first + 64);
      expect_outcome(ACCEPT, "spacing 64 across the wrap");
      push_wait(other, first + 63);
      expect_outcome(ORDER, "order by one across the wrap");
      push_wait(other, first + 64);
      expect_outcome(ACCEPT, "order equal across the wrap");

      // t_out + 128 has wrapped and t_out has not
      while (!push_idle()) tick();
      while (time_before(tmodel.t + LANES + 128, first + 72)) tick();
      push_now(third, tmodel.t + LANES + 127, 0);
      expect_outcome(LATE, "late by one across the wrap");
      while (!push_idle()) tick();
      push_now(third, tmodel.t + LANES + 128, 0);
      expect_outcome(ACCEPT, "lead exactly 128 across the wrap");
      wait_quiet();
    end
  endtask

  // Random streams
  task automatic run_random(int cycles);
    int kind;
    longint unsigned when;
    bit [31:0] arg0;
    int sync_wait = $urandom_range(200, 2000);
    for (int step = 0; step < cycles; step++) begin
      if ($urandom_range(0, 60) == 0) reg_ready = $urandom_range(0, 1);
      if (push_idle() && $urandom_range(0, 2) == 0) begin
        kind = $urandom_range(0, 4);
        arg0 = $urandom();
        arg0[7:4] = 4'($urandom_range(0, 11));
        // two pushes in three of a taken type when the queue takes fewer
        if (TAKEN_COUNT != TYPES && $urandom_range(0, 2) != 0)
          kind = taken_kind($urandom_range(0, TAKEN_COUNT - 1));
        case ($urandom_range(
            0, 19
        ))
          0: kind = $urandom_range(5, 7);
          1: arg0[7:4] = 4'($urandom_range(12, 15));
          default: ;
        endcase
        case ($urandom_range(
            0, 9
        ))
          0, 1: when = tmodel.t + 120 + 64'($urandom_range(0, 16));
          2: when = smodel.last_valid ? smodel.last_time - 64'($urandom_range(0, 2)) : tmodel.t;
          3:
          when = smodel.next_valid[kind%TYPES] ?
              smodel.next_time[kind%TYPES] - 64'($urandom_range(0, 2)) : tmodel.t;
          4: when = next_free(kind % TYPES, 128) + 64'($urandom_range(0, 800));
          default: when = next_free(kind % TYPES, 128) + 64'($urandom_range(0, 40));
        endcase
        start_push(kind, when, arg0, $urandom());
      end
      if (--sync_wait == 0) begin
        sync_wait = $urandom_range(100, 3000);
        reg_sync_load = ($urandom_range(0, 3) == 0 && tmodel.t > 4000) ?
            tmodel.t - 64'($urandom_range(0, 4000)) : tmodel.t + 64'($urandom_range(0, 100000));
        // now and then close to the top, so the timebase wraps
        if ($urandom_range(0, 7) == 0) reg_sync_load = 64'(-(16 * $urandom_range(1, 2000)));
        reg_sync_load[3:0] = 4'd0;
        if ($urandom_range(0, 3) != 0) arm_write = 1'b1;
        sync_in = 1'b1;
      end else if ($urandom_range(0, 3) == 0) begin
        sync_in = 1'b0;
      end
      if ($urandom_range(0, 20000) == 0) do_reset($urandom_range(1, 3));
      tick();
    end
    sync_in = 1'b0;
    wait_quiet();
  endtask

  // Reset in mid-traffic, then a push in the first cycle after reset
  task automatic run_reset();
    for (int round = 0; round < 20; round++) begin
      run_random_burst();
      rst_n = 1'b0;
      reg_sync_arm = 1'b0;
      start_push(round % TYPES, 64'(127 + round % 2), 0, 0);
      tick();
      rst_n = 1'b1;
      tick();
      while (push_busy) tick();
      expect_outcome(round % 2 ? ACCEPT : LATE, "push in the first cycle after reset");
      wait_quiet();
    end
  endtask

  task automatic run_random_burst();
    for (int index = 0; index < 12; index++) begin
      push_wait(index % TYPES, next_free(index % TYPES, 128) + 64'($urandom_range(0, 30)));
    end
    wait_cycles($urandom_range(0, 40));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    do_reset(3);
    case (test_name)
      "pairs":  run_pairs();
      "limits": run_limits();
      "full":   run_full();
      "swap":   run_swaps();
      "flush":  run_flush();
      "sweep":  run_flush_sweep();
      "reset":  run_reset();
      "wrap":   run_wrap();
      "random": run_random(60000);
      default:  fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    $display("LANES %0d, types %b", LANES, SEQ_TYPES);
    $display("accepted %0d, invalid %0d, late %0d, order %0d, spacing %0d, full %0d",
             outcome_count[0], outcome_count[1], outcome_count[2], outcome_count[3],
             outcome_count[4], outcome_count[5]);
    $display("taps %0d, rejects %0d, flushed %0d, loads %0d, max level %0d", taps_seen,
             rejects_seen, flushed_seen, loads_seen, max_level);
    if (outcome_count[0] == 0 || taps_seen == 0) fail("nothing was exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
