// Ingress testbench with a slot-level scoreboard
module tb_hk_ing;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint unsigned HORIZON = 64'd1 << HK_HORIZON_LOG2;
  // A release in cycle r is decided in cycle r - 3 and sees the beats
  // accepted up to cycle r - 5. Drops and flushed beats show two cycles
  // after acceptance.
  localparam int CUTOFF_CYCLES = 2;
  localparam int DECIDE_AHEAD = 3;
  localparam int EVENT_DELAY = 2;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [           31:0] s_axis_tdata;
  logic                   s_axis_tlast;
  logic [  HK_TIME_W-1:0] s_axis_tuser;
  logic [  HK_TIME_W-1:0] time_ing;
  logic                   time_restart_early;
  logic                   ing_stb;
  logic [    HK_IQ_W-1:0] ing_i;
  logic [    HK_IQ_W-1:0] ing_q;
  logic [HK_EV_INC_W-1:0] ing_late_inc;
  logic [HK_EV_INC_W-1:0] ing_flush_inc;
  logic                   ing_underflow;
  logic                   ing_drop;

  hk_ing dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .time_ing          (time_ing),
      .time_restart_early(time_restart_early),
      .ing_stb           (ing_stb),
      .ing_i             (ing_i),
      .ing_q             (ing_q),
      .ing_late_inc      (ing_late_inc),
      .ing_flush_inc     (ing_flush_inc),
      .ing_underflow     (ing_underflow),
      .ing_drop          (ing_drop)
  );

  always #5 clk = ~clk;

  // Stimulus
  typedef struct {
    logic [31:0]     data;
    bit              last;
    longint unsigned user;
    bit              relative;
  } beat_t;

  beat_t           beats                 [$];
  beat_t           drive_beat;
  bit              drive_valid = 0;
  int              valid_permille = 1000;
  bit              reset_request = 1;
  bit              reset_noise = 0;
  bit              hold_in_reset = 0;
  bit              restart_request = 0;
  longint unsigned restart_value;
  longint unsigned origin;
  longint          max_cycles = 200000;
  string           test_name;
  int unsigned     seed = 1;

  // Timebase
  longint          cycle = 0;
  longint unsigned now = 128;
  longint unsigned load_value;
  bit              restart_now = 0;
  bit              restart_prev = 0;
  bit              restart_early = 0;
  bit              reset_prev = 1;

  // Scoreboard state
  typedef struct {
    longint unsigned slot;
    logic [31:0]     data;
    int              entries;
    longint          accepted;
    int              burst;
    int              index;
  } item_t;

  typedef struct {
    int              id;
    longint unsigned start;
    bit              dropped;
    bit              flushed;
    bit              closed;
    longint          head_cycle;
    longint          close_cycle;
    longint          last_cycle;
    int              beats;
    int              skip;
  } burst_t;

  item_t         memory              [$];
  burst_t        bursts              [$];
  int            occupancy = 0;
  bit            head_next = 1;
  int            burst_count = 0;

  logic   [31:0] expect_data         [longint];
  int            expect_late         [longint];
  int            expect_flush        [longint];
  int            expect_drop         [longint];
  int            expect_underflow    [longint];
  int            pending_free        [longint];
  int            pending_samples     [longint];

  // Statistics
  int            released = 0;
  int            zero_slots = 0;
  int            late_total = 0;
  int            underflow_total = 0;
  int            silent_total = 0;
  int            open_tail_total = 0;
  int            drop_total = 0;
  int            flush_total = 0;
  int            full_cycles = 0;
  int            peak_occupancy = 0;
  int            accepted_beats = 0;

  function automatic void report();
    $display(
        "released %0d, zero slots %0d, late %0d, underflow %0d, silent %0d, drop %0d, flush %0d",
        released, zero_slots, late_total, underflow_total, silent_total, drop_total, flush_total);
    $display("full cycles %0d, peak occupancy %0d, beats %0d", full_cycles, peak_occupancy,
             accepted_beats);
  endfunction

  function automatic void fail(string reason);
    report();
    $display("TEST FAILED: %s (cycle %0d, time_ing %0d)", reason, cycle, now);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void model_reset();
    memory.delete();
    bursts.delete();
    occupancy = 0;
    head_next = 1;
    expect_data.delete();
    expect_late.delete();
    expect_flush.delete();
    expect_drop.delete();
    expect_underflow.delete();
    pending_free.delete();
    pending_samples.delete();
  endfunction

  function automatic int lookup(ref int table_in[longint], input longint key);
    return table_in.exists(key) ? table_in[key] : 0;
  endfunction

  // Underflow check on the burst that is last at the cutoff
  function automatic void check_underflow(longint release_cycle, longint unsigned slot);
    longint cutoff = cycle - CUTOFF_CYCLES;
    int last = -1;
    int arrived;
    int next;
    for (int k = 0; k < bursts.size(); k++) begin
      if (bursts[k].head_cycle <= cutoff) last = k;
    end
    if (last < 0) return;
    if (bursts[last].dropped || bursts[last].flushed) return;
    if (bursts[last].closed && bursts[last].close_cycle <= cutoff) return;
    arrived = bursts[last].beats - ((bursts[last].last_cycle > cutoff) ? 1 : 0);
    next = (arrived > bursts[last].skip) ? arrived : bursts[last].skip;
    if (bursts[last].start + 16 * longint'(next) != slot) return;
    expect_underflow[release_cycle] = 1;
    bursts[last].skip = next + 1;
    // The owed beat may already be on its way, it is dropped silently
    if (arrived < bursts[last].beats && arrived == next) begin
      if (memory.size() == 0 || memory[$].burst != bursts[last].id || memory[$].index != next)
        fail("scoreboard lost the owed beat");
      occupancy -= memory[$].entries;
      void'(memory.pop_back());
      silent_total++;
    end
  endfunction

  // Release rule, applied with the memory contents at the cutoff
  function automatic void decide(longint release_cycle, longint unsigned slot);
    longint cutoff = cycle - CUTOFF_CYCLES;
    int late = 0;
    int freed = 0;
    int samples = 0;
    while (memory.size() > 0 && memory[0].accepted <= cutoff && earlier(
        memory[0].slot, slot
    )) begin
      late++;
      freed += memory[0].entries;
      void'(memory.pop_front());
    end
    if (memory.size() > 0 && memory[0].accepted <= cutoff && memory[0].slot == slot) begin
      expect_data[release_cycle] = memory[0].data;
      freed += memory[0].entries;
      samples++;
      void'(memory.pop_front());
    end else if (!(memory.size() > 0 && memory[0].accepted <= cutoff)) begin
      check_underflow(release_cycle, slot);
    end
    samples += late;
    if (late > 0) expect_late[release_cycle] = late;
    pending_free[release_cycle]    = freed;
    pending_samples[release_cycle] = samples;
  endfunction

  function automatic void flush();
    int count = memory.size();
    longint key;
    if (pending_samples.first(key)) begin
      do begin
        if (key > cycle) begin
          count += pending_samples[key];
          expect_data.delete(key);
          expect_late.delete(key);
          expect_underflow.delete(key);
          pending_free.delete(key);
        end
      end while (pending_samples.next(
          key
      ));
    end
    if (count > 0) expect_flush[cycle+1] = lookup(expect_flush, cycle + 1) + count;
    memory.delete();
    occupancy = 0;
    if (bursts.size() > 0 && !bursts[$].dropped && !bursts[$].closed) bursts[$].flushed = 1;
  endfunction

  function automatic void accept(beat_t beat);
    int index;
    accepted_beats++;
    if (head_next) begin
      burst_t fresh;
      fresh.id = burst_count++;
      fresh.start = beat.user;
      fresh.dropped = (beat.user[3:0] != 0) || !earlier(beat.user, now + HORIZON);
      fresh.flushed = restart_now && !fresh.dropped;
      fresh.closed = 0;
      fresh.head_cycle = cycle;
      fresh.close_cycle = 0;
      fresh.last_cycle = cycle;
      fresh.beats = 0;
      fresh.skip = 0;
      if (fresh.dropped) expect_drop[cycle+EVENT_DELAY] = 1;
      bursts.push_back(fresh);
      if (bursts.size() > 2) void'(bursts.pop_front());
    end
    index = bursts[$].beats;
    bursts[$].beats++;
    bursts[$].last_cycle = cycle;
    if (!bursts[$].dropped) begin
      if (bursts[$].flushed) begin
        expect_flush[cycle+EVENT_DELAY] = lookup(expect_flush, cycle + EVENT_DELAY) + 1;
      end else if (index < bursts[$].skip) begin
        silent_total++;
      end else begin
        item_t item;
        item.slot = bursts[$].start + 16 * longint'(index);
        item.data = beat.data;
        item.entries = (index == 0) ? 2 : 1;
        item.accepted = cycle;
        item.burst = bursts[$].id;
        item.index = index;
        memory.push_back(item);
        occupancy += item.entries;
      end
    end
    if (beat.last) begin
      bursts[$].closed = 1;
      bursts[$].close_cycle = cycle;
    end
    head_next = beat.last;
  endfunction

  // Compare one cycle of outputs, then apply the end-of-cycle events
  task automatic scoreboard_cycle();
    int need;
    bit ready;
    logic [31:0] data;
    if (!rst_n) begin
      model_reset();
      if (s_axis_tready !== 1'b0) fail("tready high in reset");
      return;
    end

    if (now[3:0] == 4'd4 && !restart_now) decide(cycle + DECIDE_AHEAD, now + 12);

    need  = head_next ? 2 : 1;
    ready = (occupancy + need <= HK_FIFO_DEPTH);
    if (s_axis_tready !== ready)
      fail($sformatf("tready %b, expected %b at occupancy %0d", s_axis_tready, ready, occupancy));
    if (!ready) full_cycles++;
    if (occupancy > peak_occupancy) peak_occupancy = occupancy;

    if (ing_stb !== (now[3:0] == 0)) fail("ing_stb off the slot grid");
    data = expect_data.exists(cycle) ? expect_data[cycle] : 32'd0;
    if ({ing_q, ing_i} !== data)
      fail($sformatf("released %h, expected %h for slot %0d", {ing_q, ing_i}, data, now));
    if (ing_stb) begin
      if (expect_data.exists(cycle)) released++;
      else zero_slots++;
    end
    if (ing_late_inc !== lookup(expect_late, cycle))
      fail($sformatf("late %0d, expected %0d", ing_late_inc, lookup(expect_late, cycle)));
    if (ing_flush_inc !== lookup(expect_flush, cycle))
      fail($sformatf("flush %0d, expected %0d", ing_flush_inc, lookup(expect_flush, cycle)));
    if (ing_drop !== (lookup(expect_drop, cycle) != 0))
      fail($sformatf("drop %b, expected %0d", ing_drop, lookup(expect_drop, cycle)));
    if (ing_underflow !== (lookup(expect_underflow, cycle) != 0))
      fail($sformatf("underflow %b, expected %0d", ing_underflow, lookup(expect_underflow, cycle)));
    late_total += ing_late_inc;
    flush_total += ing_flush_inc;
    drop_total += ing_drop;
    underflow_total += ing_underflow;

    // Underflow with TLAST in flight
    if (ing_underflow && bursts.size() > 0 && bursts[$].closed && bursts[$].close_cycle >= cycle - 4)
      open_tail_total++;

    occupancy -= lookup(pending_free, cycle);
    expect_data.delete(cycle);
    expect_late.delete(cycle);
    expect_flush.delete(cycle);
    expect_drop.delete(cycle);
    expect_underflow.delete(cycle);
    pending_free.delete(cycle);
    pending_samples.delete(cycle);

    if (restart_now) flush();
    if (s_axis_tvalid && s_axis_tready) begin
      accept(drive_beat);
      drive_valid = 0;
    end
  endtask

  // Cycle loop: drive inputs at the falling edge, then check
  always @(negedge clk) begin
    cycle++;
    if (cycle > max_cycles) fail("watchdog");

    rst_n = !reset_request;
    if (!rst_n) now = 128;
    else if (reset_prev) now = 128;
    else if (restart_prev) now = load_value + 128;
    else now = now + 4;
    // The unit registers the early restart, so a restart is decided one cycle ahead
    restart_now = rst_n && restart_early;
    if (restart_now) begin
      load_value = restart_value;
      restart_request = 0;
    end
    restart_early = rst_n && restart_request && !restart_now;
    time_ing = now;
    time_restart_early = restart_early;

    if (!rst_n && !hold_in_reset) drive_valid = 0;
    else if (!drive_valid && beats.size() > 0 && $urandom_range(999) < valid_permille) begin
      drive_beat = beats.pop_front();
      if (drive_beat.relative)
        drive_beat.user = {now[63:4] + (now[3:0] != 0), 4'd0} + drive_beat.user;
      drive_valid = 1;
    end
    s_axis_tvalid = drive_valid || (!rst_n && reset_noise && 1'($urandom));
    s_axis_tdata  = drive_valid ? drive_beat.data : $urandom;
    s_axis_tlast  = drive_valid ? drive_beat.last : 1'($urandom);
    s_axis_tuser  = drive_valid ? drive_beat.user : {$urandom, $urandom};

    #1;
    scoreboard_cycle();
    reset_prev   = !rst_n;
    restart_prev = restart_now;
  end

  // Test helpers, called from the test process between edges
  task automatic tick(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic longint unsigned slot_now();
    return {now[63:4], 4'd0};
  endfunction

  // Time order: a is before b when their difference modulo 2^64 is negative
  function automatic bit earlier(longint unsigned a, longint unsigned b);
    return longint'(a - b) < 0;
  endfunction

  function automatic void push_burst(longint unsigned start, int length, bit relative = 0);
    for (int n = 0; n < length; n++) begin
      beat_t beat;
      beat.data = $urandom;
      beat.last = (n == length - 1);
      beat.user = (n == 0) ? start : {$urandom, $urandom};
      beat.relative = relative && (n == 0);
      beats.push_back(beat);
    end
  endfunction

  task automatic wait_sent();
    while (beats.size() > 0 || drive_valid) tick(1);
  endtask

  task automatic wait_empty(int limit);
    int spent = 0;
    wait_sent();
    while (memory.size() > 0 || occupancy > 0) begin
      tick(1);
      if (++spent > limit) fail("memory did not drain");
    end
    tick(8);
  endtask

  task automatic do_restart(longint unsigned value);
    restart_value   = value;
    restart_request = 1;
    while (restart_request) tick(1);
    tick(2);
  endtask

  task automatic do_reset(int length);
    reset_request = 1;
    beats.delete();
    tick(length);
    reset_request = 0;
  endtask

  // Stream of contiguous bursts, each starting at the slot cursor
  task automatic stream(ref longint unsigned cursor, input int total, input int max_length,
                        input int gap_permille);
    int sent = 0;
    while (sent < total) begin
      int length = $urandom_range(max_length, 1);
      if (beats.size() > 64) begin
        tick(1);
        continue;
      end
      push_burst(cursor, length);
      cursor += 16 * longint'(length);
      if ($urandom_range(999) < gap_permille) cursor += 16 * longint'($urandom_range(8, 1));
      sent += length;
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("coverage: %s", what));
  endfunction

  // Tests
  task automatic test_rate(bit full_rate);
    longint unsigned cursor;
    valid_permille = full_rate ? 1000 : 250;
    cursor = slot_now() + 16 * 48;
    stream(cursor, 6000, 24, 100);
    // Bursts longer than the memory
    stream(cursor, 1500, 500, 0);
    wait_empty(20000);
    if (full_rate) require(full_cycles > 0, "memory full");
    require(released > 6000, "released samples");
  endtask

  task automatic test_fill();
    longint unsigned base = slot_now() + 16 * 400;
    valid_permille = 1000;
    for (int n = 0; n < 80; n++) push_burst(base + 16 * n, 1);
    tick(100);
    require(full_cycles > 0, "tready low with one-beat bursts");
    require(peak_occupancy == HK_FIFO_DEPTH, "full memory");
    wait_empty(4000);
    require(released == 80, "all one-beat bursts released");
    // Just in time, one-beat bursts queue up behind the release rate
    base = slot_now() + 16 * 4;
    for (int n = 0; n < 300; n++) push_burst(base + 16 * n, 1);
    wait_empty(4000);
  endtask

  task automatic test_horizon();
    valid_permille = 1000;
    // The first head is presented in a release cycle, so it sits exactly on the horizon
    while (now[3:0] != 4'd12) tick(1);
    push_burst(HORIZON, 3, 1);
    push_burst(HORIZON + 16, 2, 1);
    push_burst(HORIZON - 16, 1, 1);
    wait_sent();
    tick(20);
    require(drop_total == 2, "two far-future bursts dropped");
    // Fill the memory behind the waiting burst
    for (int n = 0; n < 70; n++) push_burst(slot_now() + 16 * (n + 100), 1);
    tick(200);
    require(full_cycles > 0, "full behind a waiting burst");
    require(peak_occupancy == HK_FIFO_DEPTH, "full memory");
    max_cycles = 1300000;
    wait_empty(1200000);
    require(released == 1, "far burst released on its slot");
    require(late_total > 0, "bursts behind the far burst late");
  endtask

  task automatic test_misaligned();
    longint unsigned base = slot_now() + 16 * 40;
    valid_permille = 600;
    push_burst(base + 4, 5);
    push_burst(base + 16 * 5, 3);
    push_burst(base + 16 * 8 + 8, 1);
    push_burst(base + 16 * 9 + 12, 4);
    push_burst(base + 16 * 13, 3);
    wait_empty(2000);
    require(drop_total == 3, "misaligned bursts dropped");
    require(released == 6, "aligned bursts released");
  endtask

  task automatic test_overlap();
    longint unsigned base = slot_now() + 16 * 64;
    valid_permille = 700;
    for (int n = 0; n < 400; n++) begin
      int length = $urandom_range(20, 1);
      push_burst(base, length);
      base = base + 16 * longint'(length) - 16 * longint'($urandom_range(length + 8, 0));
      if (earlier(base, slot_now() + 16 * 4)) base = slot_now() + 16 * 40;
      if (beats.size() > 64) wait_sent();
    end
    wait_empty(20000);
    require(late_total > 200, "overlapped samples late");
  endtask

  task automatic test_late();
    longint unsigned base;
    valid_permille = 1000;
    // Partly and wholly late
    push_burst(slot_now() - 16 * 5, 12);
    push_burst(slot_now() - 16 * 200, 7);
    wait_empty(2000);
    // A run of late one-beat bursts ahead of an on-time burst
    for (int n = 0; n < 200; n++) push_burst(slot_now() - 16 * 100 + 16 * n, 1);
    push_burst(slot_now() + 16 * 60, 10);
    wait_empty(4000);
    // One far burst with many short ones behind it that all become late,
    // then a burst just in time after the far one
    base = slot_now() + 16 * 200;
    push_burst(base, 1);
    for (int n = 0; n < 63; n++) push_burst(base - 16 * 190 + 16 * n * 2, 1);
    tick(120);
    require(peak_occupancy == HK_FIFO_DEPTH, "memory full of doomed bursts");
    push_burst(base + 32, 4);
    wait_empty(4000);
    require(late_total >= 63 + 100, "late one-beat bursts");
    require(released >= 12 + 1 + 4, "on-time bursts released");
  endtask

  task automatic test_underflow();
    longint unsigned base = slot_now() + 16 * 12;
    valid_permille = 1000;
    push_burst(base, 16);
    // Hold the rest of the burst back past several slots
    while (beats.size() > 10) tick(1);
    begin
      beat_t held[$] = beats;
      beats.delete();
      wait_sent();
      while (earlier(now, base + 16 * 9)) tick(1);
      beats = held;
    end
    wait_empty(2000);
    require(underflow_total > 0, "underflow");
    require(silent_total > 0, "latecomer discarded");
    // Beats paced at the release rate with random jitter
    for (int round = 0; round < 40; round++) begin
      valid_permille = $urandom_range(320, 180);
      base = slot_now() + 16 * $urandom_range(3, 1);
      push_burst(base, $urandom_range(60, 10));
      wait_empty(4000);
    end
  endtask

  // We send the TLAST beat of an underflowing burst at each phase of the
  // release grid. A release up to four cycles after that beat is accepted
  // still sees an open burst and must count one more underflow.
  task automatic test_late_last();
    valid_permille = 1000;
    for (int round = 0; round < 24; round++) begin
      longint unsigned base = slot_now() + 16 * 12;
      push_burst(base, 3);
      while (beats.size() > 1) tick(1);
      begin
        beat_t held[$] = beats;
        beats.delete();
        wait_sent();
        while (earlier(now, base + 16 * (4 + round % 5) + 4 * (round % 4))) tick(1);
        beats = held;
      end
      wait_empty(2000);
    end
    require(underflow_total > 24, "underflow runs");
    require(silent_total == 24, "one latecomer per burst");
    require(open_tail_total == 24, "underflow with TLAST in flight");
  endtask

  task automatic test_flush();
    longint unsigned base = slot_now() + 16 * 80;
    valid_permille = 1000;
    // Closed bursts only
    push_burst(base, 10);
    push_burst(base + 16 * 10, 5);
    wait_sent();
    tick(10);
    do_restart(64'h10_0000);
    require(flush_total == 15, "closed bursts flushed");
    // An open burst, the rest of it arrives after the load
    base = slot_now() + 16 * 40;
    push_burst(base, 30);
    while (beats.size() > 18) tick(1);
    do_restart(64'h20_0000);
    wait_sent();
    tick(10);
    require(flush_total == 45, "open burst flushed to its end");
    // The next burst is a head again
    base = slot_now() + 16 * 20;
    push_burst(base, 8);
    wait_empty(2000);
    require(released == 8, "burst after the flush released");
    // Load while a dropped burst is open
    push_burst(slot_now() + 3, 12);
    while (beats.size() > 6) tick(1);
    do_restart(64'h30_0000);
    push_burst(slot_now() + 16 * 30, 4);
    wait_empty(2000);
    require(released == 12, "burst after the dropped one released");
    // Load with the memory full of one long open burst
    push_burst(slot_now() + 16 * 10, 400);
    tick(300);
    require(peak_occupancy == HK_FIFO_DEPTH, "memory full of one burst");
    do_restart(64'h40_0000);
    wait_empty(4000);
    require(flush_total > 45 + 300, "long burst flushed");
  endtask

  // Loads while two-beat bursts arrive at full rate, so that the heads of open
  // bursts meet the load cycle and the cycle after it
  task automatic test_flush_heads();
    valid_permille = 1000;
    for (int round = 0; round < 8; round++) begin
      longint unsigned base = slot_now() + 16 * 40;
      for (int n = 0; n < 12; n++) push_burst(base + 32 * longint'(n), 2);
      tick(4 + round);
      do_restart(slot_now());
      wait_empty(4000);
    end
    require(flush_total > 0, "heads flushed at a load");
    require(released > 0, "heads after a load released");
  endtask

  task automatic test_reset();
    longint unsigned base = slot_now() + 16 * 30;
    valid_permille = 1000;
    push_burst(base, 40);
    while (beats.size() > 20) tick(1);
    do_reset(5);
    // A head beat waiting for the first cycle after reset
    push_burst(16 * 20, 6);
    tick(1);
    require(accepted_beats > 0, "beats accepted");
    wait_empty(2000);
    require(released == 6, "burst after reset released");
  endtask

  // Random beats while rst_n is low, and a burst head presented from a cycle
  // of the reset (or the first cycle after it) and held until it is taken.
  // In every other round the beat that was waiting when rst_n fell is held
  // too, and in the others it is withdrawn.
  task automatic test_reset_beats();
    longint unsigned cursor;
    int held_heads = 0;
    for (int round = 0; round < 40; round++) begin
      int length = $urandom_range(5, 1);
      int head_cycle = $urandom_range(length, 0);
      valid_permille = $urandom_range(1000, 300);
      cursor = slot_now() + 16 * $urandom_range(40, 4);
      stream(cursor, $urandom_range(200, 20), 60, 100);
      tick($urandom_range(120, 1));

      reset_request = 1;
      reset_noise   = 1;
      hold_in_reset = 1;
      if (round[0]) drive_valid = 0;
      beats.delete();
      valid_permille = 1000;
      tick(head_cycle);
      push_burst(16 * $urandom_range(40, 9), $urandom_range(30, 1));
      if (head_cycle < length) held_heads++;
      tick(length - head_cycle);
      reset_request = 0;
      reset_noise   = 0;
      wait_sent();
      hold_in_reset = 0;
      wait_empty(4000);
    end
    require(held_heads > 20, "burst heads presented in reset");
    require(released > 0, "bursts after reset released");
  endtask

  task automatic test_random();
    longint unsigned cursor = slot_now() + 16 * 30;
    for (int round = 0; round < 60; round++) begin
      int choice = $urandom_range(10);
      valid_permille = $urandom_range(1000, 150);
      case (choice)
        0:
        if (slot_now() > 16 * 400) begin
          push_burst(slot_now() - 16 * $urandom_range(300), $urandom_range(30, 1));
        end
        6: begin
          valid_permille = $urandom_range(300, 200);
          push_burst(slot_now() + 16 * $urandom_range(4, 2), $urandom_range(50, 5));
        end
        1: push_burst(slot_now() + 16 * $urandom_range(300) + $urandom_range(15), 3);
        2: begin
          for (int n = 0; n < 40; n++) push_burst(cursor + 16 * n, 1);
          cursor += 16 * 40;
        end
        3: do_restart(16 * longint'($urandom));
        4:
        if ($urandom_range(3) == 0) begin
          do_reset($urandom_range(4, 1));
          cursor = slot_now() + 16 * 30;
        end
        5: push_burst(cursor - 16 * $urandom_range(40), $urandom_range(80, 1));
        default: begin
          if (earlier(cursor, slot_now())) cursor = slot_now() + 16 * $urandom_range(20);
          stream(cursor, $urandom_range(200, 10), 30, 200);
        end
      endcase
      tick($urandom_range(400));
      if (earlier(cursor, slot_now())) cursor = slot_now() + 16 * $urandom_range(20, 2);
    end
    wait_empty(40000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    do_reset(4);
    tick(3);
    // Move the timebase away from zero, or with +origin close to the wrap
    if (!$value$plusargs("origin=%h", origin)) origin = 64'h1_2345_6780;
    if (test_name != "reset") do_restart(origin);
    case (test_name)
      "rate": test_rate(0);
      "full_rate": test_rate(1);
      "fill": test_fill();
      "horizon": test_horizon();
      "misaligned": test_misaligned();
      "overlap": test_overlap();
      "late": test_late();
      "underflow": test_underflow();
      "late_last": test_late_last();
      "flush": test_flush();
      "flush_heads": test_flush_heads();
      "reset": test_reset();
      "reset_beats": test_reset_beats();
      "random": test_random();
      default: fail({"unknown test ", test_name});
    endcase
    report();
    $display("TEST PASSED");
    $finish;
  end

endmodule
