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
    int              hold;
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
    longint          flush_cycle;
    longint          head_cycle;
    longint          close_cycle;
    longint          last_cycle;
    int              beats;
    int              skip;
  } burst_t;

  // Underflow decided for a coming release, with the beat it discards
  typedef struct {
    int     burst;
    int     index;
    bit     taken;
    longint taken_cycle;
    bit     taken_last;
  } owed_t;

  // Where the discarded beat of an underflow is when a load cancels it
  typedef enum int {
    BEAT_FIND,
    BEAT_READ,
    BEAT_RESTART,
    BEAT_AFTER
  } beat_place_e;

  // Ledger entry of an accepted sample
  typedef struct {
    longint unsigned slot;
    logic [31:0]     data;
    longint          accepted;
    bit              released;
  } entry_t;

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
  owed_t         pending_owed        [longint];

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
    pending_owed.delete();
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
    pending_owed[release_cycle] = '{bursts[last].id, next, 0, 0, 0};
    // The owed beat may already be on its way, it is dropped silently
    if (arrived < bursts[last].beats && arrived == next) begin
      if (memory.size() == 0 || memory[$].burst != bursts[last].id || memory[$].index != next)
        fail("scoreboard lost the owed beat");
      pending_owed[release_cycle].taken = 1;
      pending_owed[release_cycle].taken_cycle = memory[$].accepted;
      pending_owed[release_cycle].taken_last = bursts[last].closed &&
          (bursts[last].close_cycle == memory[$].accepted);
      occupancy -= memory[$].entries;
      void'(memory.pop_back());
      silent_total++;
    end
  endfunction

  // Underflows cancelled by a load, by restart phase and beat place
  int              cancelled                   [4] [4];
  int              cancelled_last = 0;
  int              cancelled_head = 0;
  int              cancelled_counted = 0;
  int              cancelled_taken_restart = 0;
  int              cancelled_taken_after = 0;
  int              counted_at_restart = 0;
  longint          owed_counted_cycle = -100;
  int              cancel_burst = -1;
  int              cancel_index = -1;

  // Owed beats of counted underflows that meet a load
  int              owed_restart = 0;
  int              owed_restart_same = 0;
  int              owed_after = 0;
  int              head_restart = 0;
  int              kept_restart = 0;

  // Beats of a flushing burst taken in the restart cycle of a later load
  int              reload_restart = 0;

  // Sample ledger of one trial, kept from the stimulus and the output ports
  bit              ledger_on = 0;
  entry_t          ledger                      [$];
  longint unsigned ledger_underflows           [$];
  int              ledger_released;
  int              ledger_late_base;
  int              ledger_flush_base;
  longint          ledger_restart;

  function automatic bit owed_pending(int burst, int index);
    foreach (pending_owed[key]) begin
      if (pending_owed[key].burst == burst && pending_owed[key].index == index) return 1;
    end
    return 0;
  endfunction

  // Coverage of the underflows that a load cancels
  function automatic void cancel_note(longint release_cycle, owed_t owed);
    longint find_cycle = release_cycle - DECIDE_AHEAD;
    beat_place_e place;
    if (!owed.taken) place = BEAT_AFTER;
    else if (owed.taken_cycle + 1 == cycle) place = BEAT_RESTART;
    else if (owed.taken_cycle + 1 == find_cycle) place = BEAT_FIND;
    else place = BEAT_READ;
    cancelled[now[3:2]][place]++;
    if (owed.taken && owed.taken_last) cancelled_last++;
    if (bursts.size() > 0 && bursts[$].id != owed.burst) cancelled_head++;
    if (owed_counted_cycle >= find_cycle - 1) cancelled_counted++;
  endfunction

  // An owed beat that arrives before its release
  function automatic void take_owed(int burst, int index, bit last);
    foreach (pending_owed[key]) begin
      if (pending_owed[key].burst == burst && pending_owed[key].index == index) begin
        pending_owed[key].taken = 1;
        pending_owed[key].taken_cycle = cycle;
        pending_owed[key].taken_last = last;
      end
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
    // An underflow whose release the load cancels is not counted, and the
    // beat it has already discarded counts as flushed. If that beat has not
    // come yet it is owed nothing, so it is flushed as it arrives.
    foreach (pending_owed[release_cycle]) begin
      if (release_cycle > cycle) begin
        owed_t owed = pending_owed[release_cycle];
        if (owed.taken) count++;
        else begin
          foreach (bursts[k]) begin
            if (bursts[k].id == owed.burst && bursts[k].skip == owed.index + 1)
              bursts[k].skip = owed.index;
          end
          cancel_burst = owed.burst;
          cancel_index = owed.index;
        end
        cancel_note(release_cycle, owed);
      end
    end
    pending_owed.delete();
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
    if (bursts.size() > 0 && !bursts[$].dropped && !bursts[$].closed && !bursts[$].flushed) begin
      bursts[$].flushed = 1;
      bursts[$].flush_cycle = cycle;
    end
  endfunction

  // In the restart cycle a beat still takes the rules of the old timebase. A
  // stored beat is then emptied by the load, while the owed beat of a counted
  // underflow is discarded and counts nowhere.
  function automatic void accept(beat_t beat);
    int index;
    bit owed_restart_beat;
    accepted_beats++;
    if (head_next) begin
      burst_t fresh;
      fresh.id = burst_count++;
      fresh.start = beat.user;
      fresh.dropped = (beat.user[3:0] != 0) || !earlier(beat.user, now + HORIZON);
      fresh.flushed = restart_now && !fresh.dropped;
      fresh.closed = 0;
      fresh.flush_cycle = cycle;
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
    if (ledger_on && !bursts[$].dropped)
      ledger.push_back('{bursts[$].start + 16 * longint'(index), beat.data, cycle, 0});
    owed_restart_beat = bursts[$].flushed && bursts[$].flush_cycle == cycle &&
        index < bursts[$].skip;
    if (bursts[$].id == cancel_burst && index == cancel_index) begin
      if (bursts[$].flush_cycle == cycle) cancelled_taken_restart++;
      else cancelled_taken_after++;
    end
    if (restart_now && !bursts[$].dropped && !owed_restart_beat) begin
      if (index == 0) head_restart++;
      else kept_restart++;
    end
    if (restart_now && bursts[$].flushed && !bursts[$].dropped && bursts[$].flush_cycle != cycle)
      reload_restart++;
    if (!bursts[$].dropped) begin
      if (bursts[$].flushed && !owed_restart_beat) begin
        expect_flush[cycle+EVENT_DELAY] = lookup(expect_flush, cycle + EVENT_DELAY) + 1;
        if (index < bursts[$].skip) owed_after++;
      end else if (owed_restart_beat) begin
        silent_total++;
        owed_restart++;
        if (ing_underflow && bursts[$].start + 16 * longint'(index) == now) owed_restart_same++;
      end else if (index < bursts[$].skip) begin
        silent_total++;
        if (!owed_pending(bursts[$].id, index)) owed_counted_cycle = cycle;
        take_owed(bursts[$].id, index, beat.last);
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
    pending_owed.delete(cycle);
    if (restart_now && ing_underflow) counted_at_restart++;
    if (ledger_on) ledger_cycle();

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
    else if (!drive_valid && beats.size() > 0 && beats[0].hold > 0) beats[0].hold--;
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
      beat.hold = 0;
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

  // Ledger of the samples of one trial
  function automatic void ledger_open();
    ledger.delete();
    ledger_underflows.delete();
    ledger_released = 0;
    ledger_late_base = late_total;
    ledger_flush_base = flush_total;
    ledger_restart = -1;
    ledger_on = 1;
  endfunction

  function automatic void ledger_cycle();
    logic [31:0] data = {ing_q, ing_i};
    if (ing_stb && data != 0) begin
      foreach (ledger[n]) begin
        if (!ledger[n].released && ledger[n].slot == now && ledger[n].data == data) begin
          ledger[n].released = 1;
          ledger_released++;
          break;
        end
      end
    end
    if (ing_underflow) ledger_underflows.push_back(now);
    if (restart_now && ledger_restart < 0) ledger_restart = cycle;
  endfunction

  // Every accepted sample is released, counted late, counted flushed, or is
  // the beat of a counted underflow, exactly once. The owed beat of a counted
  // underflow counts nowhere up to the restart cycle, and is flushed when it
  // comes in the load cycle or later. With two loads the first one decides.
  function automatic void ledger_close(int beats_sent);
    int owed = 0;
    int late = late_total - ledger_late_base;
    int flushed = flush_total - ledger_flush_base;
    ledger_on = 0;
    if (ledger.size() != beats_sent)
      fail($sformatf("ledger: %0d beats taken, %0d sent", ledger.size(), beats_sent));
    foreach (ledger[n]) begin
      bit underflowed = 0;
      foreach (ledger_underflows[k]) underflowed |= (ledger_underflows[k] == ledger[n].slot);
      if (underflowed && ledger[n].released) fail("ledger: an underflowed slot was released");
      if (underflowed && (ledger_restart < 0 || ledger[n].accepted <= ledger_restart)) owed++;
    end
    if (ledger_released + late + flushed + owed != ledger.size()) begin
      $display("ledger: %0d released, %0d late, %0d flushed, %0d owed", ledger_released, late,
               flushed, owed);
      fail($sformatf("ledger: %0d samples not accounted once", ledger.size()));
    end
  endfunction

  // One burst around a load. The head is taken `ahead` cycles before the
  // restart cycle, whose place in the release grid is `phase`, and starts
  // `behind` slots before the first release it can reach. Beat `stall_at`
  // waits `stall` cycles, and with `follow` a two-beat burst comes right after.
  // With `again` a second restart cycle comes that many cycles after the first.
  task automatic load_trial(int phase, int ahead, int behind, int length, int stall_at, int stall,
                            bit follow, int again = 0);
    longint first_restart;
    longint unsigned head_time;
    longint unsigned start;
    int sent = length;
    int first = beats.size();
    valid_permille = 1000;
    while (((now + 4) & 15) != ((4 * phase - 4 * ahead) & 15)) tick(1);
    head_time = now + 4;
    start = {head_time[63:4] + 60'd2, 4'd0} - 16 * longint'(behind);
    ledger_open();
    push_burst(start, length);
    if (follow) begin
      push_burst(start + 16 * longint'(length + 40), 2);
      sent += 2;
    end
    // Released zero is no sample, so the ledger needs nonzero data
    for (int n = first; n < beats.size(); n++) beats[n].data[0] = 1'b1;
    if (stall_at > 0 && stall_at < length) beats[first+stall_at].hold = stall;
    // The new timebase lies far ahead, so a burst that starts after the load is late
    restart_value = slot_now() + 16 * 4096;
    if (ahead > 1) tick(ahead - 1);
    restart_request = 1;
    while (restart_request) tick(1);

    // Second load
    if (again > 0) begin
      first_restart = cycle;
      restart_value = slot_now() + 16 * 8192;
      tick(again - 2);
      restart_request = 1;
      while (restart_request) tick(1);
      if (cycle - first_restart != again) fail("second restart off its cycle");
    end

    wait_empty(4000);
    ledger_close(sent);
  endtask

  function automatic void cancel_report();
    $display("cancelled underflows (find, read, restart, after the load):");
    for (int phase = 0; phase < 4; phase++) begin
      $display("  restart phase %0d: %0d %0d %0d %0d", phase, cancelled[phase][BEAT_FIND],
               cancelled[phase][BEAT_READ], cancelled[phase][BEAT_RESTART],
               cancelled[phase][BEAT_AFTER]);
    end
    $display("  on TLAST %0d, head behind %0d, owed beat of a counted underflow %0d",
             cancelled_last, cancelled_head, cancelled_counted);
    $display("counted underflows in the restart cycle %0d", counted_at_restart);
    $display("cancelled underflow's beat taken in the restart cycle %0d, later %0d",
             cancelled_taken_restart, cancelled_taken_after);
    $display("owed beats taken in the restart cycle %0d (underflow counted there %0d), later %0d",
             owed_restart, owed_restart_same, owed_after);
    $display("heads taken in the restart cycle %0d, other beats %0d", head_restart, kept_restart);
    $display("flushing beats taken in a later restart cycle %0d", reload_restart);
  endfunction

  // One load trial with exact counts
  task automatic load_exact(int phase, int ahead, int behind, int length, int stall_at, int stall,
                            int late, int underflows, int flushed, int again = 0);
    int late_seen = late_total;
    int underflow_seen = underflow_total;
    int flush_seen = flush_total;
    int released_seen = released;
    load_trial(phase, ahead, behind, length, stall_at, stall, 0, again);
    late_seen = late_total - late_seen;
    underflow_seen = underflow_total - underflow_seen;
    flush_seen = flush_total - flush_seen;
    released_seen = released - released_seen;
    if (late_seen != late || underflow_seen != underflows || flush_seen != flushed ||
        released_seen != 0) begin
      $display("load trial %0d %0d %0d %0d %0d %0d %0d, released %0d", phase, ahead, behind,
               length, stall_at, stall, again, released_seen);
      fail($sformatf("late %0d, underflow %0d, flush %0d", late_seen, underflow_seen, flush_seen));
    end
  endtask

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

  // A load that falls between the find and decide phases of an underflow
  // cancels it, and the beat that the underflow has already discarded counts
  // as flushed. The directed trials come first. In the first, beat 3 of a
  // burst is discarded two cycles before the load. In the next three the
  // restart falls in the release cycle of slot T, whose underflow counts
  // there, and beat 1 of slot T is taken one cycle before, in, or after the
  // restart cycle. It counts nowhere unless it comes after the restart cycle,
  // when it is flushed. The last three put the restart in the decide phase,
  // so the load cancels the underflow and beat 1 is flushed wherever it comes.
  // Then we sweep the head from 1 to 12 cycles ahead of the restart, 0 to 5
  // slots late, with the restart in each phase.
  task automatic test_load_underflow();
    load_exact(2, 5, 3, 12, 0, 0, 0, 0, 12);
    require(cancelled[2][BEAT_FIND] == 1, "underflow cancelled in the read phase");
    load_exact(0, 5, 1, 3, 1, 3, 1, 1, 1);
    load_exact(0, 5, 1, 3, 1, 4, 1, 1, 1);
    require(owed_restart_same == 1, "owed beat taken where its underflow counts");
    load_exact(0, 5, 1, 3, 1, 5, 1, 1, 2);
    require(owed_after == 1, "owed beat taken in the load cycle");
    for (int stall = 3; stall <= 5; stall++) load_exact(3, 5, 1, 3, 1, stall, 0, 0, 3);
    require(cancelled_taken_restart == 1 && cancelled_taken_after == 1,
            "cancelled underflow's beat taken in and after the restart cycle");
    max_cycles = 400000;
    for (int phase = 0; phase < 4; phase++) begin
      for (int ahead = 1; ahead <= 12; ahead++) begin
        for (int behind = 0; behind <= 5; behind++) load_trial(phase, ahead, behind, 12, 0, 0, 0);
      end
    end
    cancel_report();
    require(cancelled[2][BEAT_FIND] > 1 && cancelled[3][BEAT_FIND] > 0,
            "underflows cancelled in the read and decide phases");
    require(released > 0 && late_total > 0, "samples released and late before a load");
  endtask

  // The same with a stall in the burst, so the discarded beat meets the load
  // in each cycle between the find phase and the load, or after it. Short
  // bursts end on the discarded beat, and a second burst may follow.
  task automatic test_load_underflow_stall();
    max_cycles = 1000000;
    for (int round = 0; round < 3000; round++) begin
      int length = $urandom_range(1) ? 12 : $urandom_range(6, 2);
      int stall_at = $urandom_range((length > 6) ? 5 : length - 1, 1);
      int again = ($urandom_range(3) == 0) ? $urandom_range(16, 4) : 0;
      load_trial($urandom_range(3), $urandom_range(12, 1), $urandom_range(5), length, stall_at,
                 $urandom_range(12), 1'($urandom), again);
    end
    cancel_report();
    for (int place = BEAT_FIND; place <= BEAT_AFTER; place++) begin
      require(cancelled[3][place] > 0, "underflow cancelled in the decide phase");
      if (place != BEAT_READ)
        require(cancelled[2][place] > 0, "underflow cancelled in the read phase");
    end
    for (int place = BEAT_FIND; place <= BEAT_AFTER; place++) begin
      if (cancelled[0][place] + cancelled[1][place] != 0)
        fail("underflow cancelled before its find phase");
    end
    require(cancelled_last > 0, "cancelled underflow on TLAST");
    require(cancelled_head > 0, "burst head after a cancelled underflow");
    require(cancelled_counted > 0, "owed beat of a counted underflow before a cancel");
    require(counted_at_restart > 0, "underflow counted in the restart cycle");
    require(cancelled_taken_restart > 0 && cancelled_taken_after > 0,
            "cancelled underflow's beat taken in and after the restart cycle");
    require(owed_restart_same > 0 && owed_restart > owed_restart_same,
            "owed beat taken in the restart cycle");
    require(owed_after > 0, "owed beat taken after the restart cycle");
    require(head_restart > 0 && kept_restart > 0,
            "head and stored beat taken in the restart cycle");
    require(reload_restart > 0, "flushing beat taken at a second load");
  endtask

  // Two loads in one open burst. The first restart falls in the release cycle
  // of slot T, whose underflow counts there, and beat 1 is held so that it
  // comes in or after that cycle. Every beat after the first load is flushed,
  // also the one taken in the second restart cycle, although the slot
  // registers stopped at the first load and still point at the owed beat.
  // The counts come from the reference model. We sweep the second load from
  // 4 to 16 cycles after the first and pick the beat taken in its restart
  // cycle with the hold of beat 1.
  task automatic test_load_twice();
    int beat_at[5] = '{1, 2, 3, 6, 11};
    int flushed[13][5] = '{
        '{11, 11, 11, 10, 0},
        '{11, 11, 11, 10, 0},
        '{11, 11, 11, 11, 10},
        '{11, 11, 11, 11, 10},
        '{11, 11, 11, 11, 10},
        '{11, 11, 11, 11, 10},
        '{11, 11, 11, 11, 10},
        '{11, 11, 11, 11, 11},
        '{11, 11, 11, 11, 11},
        '{11, 11, 11, 11, 11},
        '{11, 11, 11, 11, 11},
        '{11, 11, 11, 11, 11},
        '{11, 11, 11, 11, 11}
    };
    load_exact(0, 5, 1, 12, 1, 10, 1, 1, 11, 8);
    load_exact(0, 5, 1, 12, 1, 4, 1, 1, 10, 8);
    for (int again = 4; again <= 16; again++) begin
      foreach (beat_at[k]) begin
        int stall = 5 + again - beat_at[k];
        if (stall >= 0) load_exact(0, 5, 1, 12, 1, stall, 1, 1, flushed[again-4][k], again);
      end
    end
    require(reload_restart == 2 + 13 * 5 - 2, "one flushing beat at every second load");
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
      "load_underflow": test_load_underflow();
      "load_underflow_stall": test_load_underflow_stall();
      "load_twice": test_load_twice();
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
