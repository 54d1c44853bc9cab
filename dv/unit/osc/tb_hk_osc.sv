// Unit testbench for hk_osc
module tb_hk_osc;

  `include "hk_defs.vh"

  localparam int MAX_CYCLES = 2_000_000;
  localparam int SLOTS = 3;
  localparam int PUSH_LIMIT = 3;
  localparam int K1_W = 30;
  localparam logic [5:0] IDX_SLOTS = 6'd0;
  localparam logic [5:0] IDX_STATUS = 6'd1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT inputs
  logic time_restart = 1'b0;
  logic time_restart_early = 1'b0;
  logic time_arm_clear = 1'b0;
  logic [HK_TIME_W-1:0] reg_sync_load = '0;
  logic reg_osc_sel = 1'b0;
  logic reg_osc_write = 1'b0;
  logic [5:0] reg_osc_addr = '0;
  logic [31:0] reg_osc_wdata = '0;
  logic reg_active = 1'b0;
  logic reg_prep_busy = 1'b0;
  logic seq_swap_pending = 1'b0;
  logic reg_cmd_push = 1'b0;
  logic [HK_CMD_TYPE_W-1:0] reg_cmd_type = '0;
  logic [HK_TIME_W-1:0] reg_cmd_time = '0;
  logic [31:0] reg_cmd_arg0 = '0;
  logic seq_push_done = 1'b0;
  logic seq_push_error = 1'b0;
  logic seq_rt_valid = 1'b0;
  logic [31:0] seq_rt_ftw = '0;

  // DUT outputs
  wire [31:0] osc_rdata;
  wire osc_error;
  wire osc_bank_write;
  wire osc_cmd_push;
  wire [HK_CMD_TYPE_W-1:0] osc_cmd_type;
  wire osc_push_done;
  wire osc_push_error;
  wire osc_rej_slot;
  wire [3*32-1:0] osc_prep_k0;
  wire [3*K1_W-1:0] osc_prep_k1;
  wire [3*20-1:0] osc_prep_ic1;
  wire [3*20-1:0] osc_prep_ic2;
  wire [1:0] osc_slot_next;
  wire osc_round_odd_next;
  wire [2:0] osc_running;
  wire osc_load_valid;
  wire osc_load_run;
  wire osc_clear;

  // Slot and parity at the loop input, registered as the slot core does
  logic [1:0] osc_slot;
  logic osc_round_odd;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      osc_slot <= 2'd0;
      osc_round_odd <= 1'b1;
    end else begin
      osc_slot <= osc_slot_next;
      osc_round_odd <= osc_round_odd_next;
    end

  hk_osc dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(time_restart_early),
      .time_arm_clear    (time_arm_clear),
      .reg_sync_load     (reg_sync_load),
      .reg_osc_sel       (reg_osc_sel),
      .reg_osc_write     (reg_osc_write),
      .reg_osc_addr      (reg_osc_addr),
      .reg_osc_wdata     (reg_osc_wdata),
      .reg_active        (reg_active),
      .reg_prep_busy     (reg_prep_busy),
      .seq_swap_pending  (seq_swap_pending),
      .reg_cmd_push      (reg_cmd_push),
      .reg_cmd_type      (reg_cmd_type),
      .reg_cmd_time      (reg_cmd_time),
      .reg_cmd_arg0      (reg_cmd_arg0),
      .seq_push_done     (seq_push_done),
      .seq_push_error    (seq_push_error),
      .seq_rt_valid      (seq_rt_valid),
      .seq_rt_ftw        (seq_rt_ftw),
      .osc_rdata         (osc_rdata),
      .osc_error         (osc_error),
      .osc_bank_write    (osc_bank_write),
      .osc_cmd_push      (osc_cmd_push),
      .osc_cmd_type      (osc_cmd_type),
      .osc_push_done     (osc_push_done),
      .osc_push_error    (osc_push_error),
      .osc_rej_slot      (osc_rej_slot),
      .osc_prep_k0       (osc_prep_k0),
      .osc_prep_k1       (osc_prep_k1),
      .osc_prep_ic1      (osc_prep_ic1),
      .osc_prep_ic2      (osc_prep_ic2),
      .osc_slot_next     (osc_slot_next),
      .osc_round_odd_next(osc_round_odd_next),
      .osc_running       (osc_running),
      .osc_load_valid    (osc_load_valid),
      .osc_load_run      (osc_load_run),
      .osc_clear         (osc_clear)
  );

  // Reference model, written from the specification

  typedef struct {
    logic [63:0] t;
    int slot;
    bit run;
    bit tapped;
  } osc_cmd_t;

  typedef struct {
    logic [63:0] sample;
    int value;
  } slot_change_t;

  logic [63:0] t_out;
  logic [63:0] t_sync;
  logic [63:0] captured_load;
  bit last_active;
  int last_slots_write = -1000;
  int loop_slots;
  int reg_slots;
  bit running_loop[SLOTS];
  bit running_lane[SLOTS];
  int pending;
  osc_cmd_t cmds[$];
  slot_change_t changes[$];
  logic [31:0] words[2][SLOTS][4];

  // Expected registered outputs of the current cycle
  int exp_slot;
  bit exp_round_odd;
  bit exp_load_valid;
  bit exp_load_run;
  bit exp_clear;
  int quiet_prep;

  // Push bookkeeping
  bit push_busy = 0;
  int push_start;
  bit push_screened;
  bit push_rej_slot;
  bit push_forwarded;
  int seq_answer_cycle;
  bit seq_answer_error;
  bit push_done_seen;
  osc_cmd_t push_cmd;
  bit push_is_osc;
  bit push_flushed;
  int pushes = 0;
  int flushed_pushes = 0;
  int refusals = 0;
  int slot_refusals = 0;
  int loads_seen = 0;
  int clears_seen = 0;
  int sync_loads_seen = 0;

  // Stimulus

  int seq_error_rate = 10;  // percent of forwarded pushes that hk_seq refuses
  int off_slot_rate = 20;  // percent of oscillator pushes off their slot
  logic [63:0] last_osc_time = '0;
  int load_sequence = -1;  // cycles since time_arm_clear

  int cycle = 0;
  string test_name;
  int checks = 0;
  int failures = 0;
  int max_failures = 10;
  bit trace_pushes = 0;

  function automatic void fail(input string reason);
    $display("FAIL at cycle %0d, t_out %0d: %s", cycle, t_out, reason);
    failures++;
    if (failures >= max_failures) begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, reason);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [31:0] field_mask(input int word);
    case (word)
      0: return 32'hFFFF_FFFF;
      1: return 32'(1 << K1_W) - 1;
      default: return 32'h000F_FFFF;
    endcase
  endfunction

  function automatic int slot_word_index(input logic [5:0] idx, output int bank, output int slot,
                                         output int word);
    int low;
    if (idx >= 16 && idx < 28) bank = 0;
    else if (idx >= 32 && idx < 44) bank = 1;
    else return 0;
    low  = int'(idx) & 15;
    slot = low / 4;
    word = low % 4;
    return 1;
  endfunction

  function automatic bit access_error();
    int bank, slot, word;
    if (reg_osc_addr == IDX_SLOTS)
      return reg_osc_write && (reg_osc_wdata[1:0] == 0 || running_bits(
          running_lane
      ) != 0 || pending != 0 || cycle - last_slots_write <= 8);
    if (reg_osc_addr == IDX_STATUS) return reg_osc_write;
    if (slot_word_index(reg_osc_addr, bank, slot, word))
      return reg_osc_write && (bank == int'(reg_active) || reg_prep_busy || seq_swap_pending);
    return 1;
  endfunction

  function automatic logic [2:0] running_bits(input bit running[SLOTS]);
    logic [2:0] bits = '0;
    for (int s = 0; s < SLOTS; s++) bits[s] = running[s];
    return bits;
  endfunction

  function automatic void model_reset();
    t_out = '0;
    t_sync = '0;
    last_active = reg_active;
    loop_slots = 1;
    reg_slots = 1;
    pending = 0;
    cmds.delete();
    changes.delete();
    for (int s = 0; s < SLOTS; s++) begin
      running_loop[s] = 0;
      running_lane[s] = 0;
    end
    for (int b = 0; b < 2; b++)
    for (int s = 0; s < SLOTS; s++) for (int w = 0; w < 4; w++) words[b][s][w] = '0;
    quiet_prep = 0;
    loop_input(0);
  endfunction

  // Events of the sample at the loop input and at the lane port, at the start of a cycle
  function automatic void loop_input(input bit load_cycle);
    logic [63:0] t = t_out + 7;
    exp_clear = 0;
    exp_load_valid = 0;
    exp_load_run = 0;
    while (changes.size() > 0 && changes[0].sample <= t) begin
      if (changes[0].sample == t && !load_cycle) begin
        exp_clear = 1;
        clears_seen++;
      end
      loop_slots = changes[0].value;
      void'(changes.pop_front());
    end
    exp_slot = int'((t - t_sync) % 64'(loop_slots));
    exp_round_odd = ((t - t_sync) / 64'(loop_slots)) % 2 == 1;
    foreach (cmds[i]) begin
      if (cmds[i].t == t) begin
        exp_load_valid = 1;
        loads_seen++;
        exp_load_run = cmds[i].run;
        running_loop[cmds[i].slot] = cmds[i].run;
        if (exp_slot != cmds[i].slot)
          fail($sformatf(
               "command for slot %0d reached the loop input on slot %0d", cmds[i].slot, exp_slot));
      end
    end
    // Compared as distances from the load, as T may lie past the 64-bit wrap
    while (cmds.size() > 0 && cmds[0].t - t_sync <= t_out - t_sync) begin
      running_lane[cmds[0].slot] = cmds[0].run;
      pending--;
      void'(cmds.pop_front());
    end
  endfunction

  function automatic void expect_push();
    int slot = int'(reg_cmd_arg0[5:4]);
    push_screened = 0;
    push_rej_slot = 0;
    push_is_osc   = reg_cmd_type == 5;
    if (reg_cmd_type == 0 || reg_cmd_type == 1) push_screened = 1;
    else if (push_is_osc && slot >= reg_slots) push_screened = 1;
    else if (push_is_osc && int'((reg_cmd_time - t_sync) % 64'(reg_slots)) != slot) begin
      push_screened = 1;
      push_rej_slot = 1;
    end
    push_cmd = '{reg_cmd_time, slot, reg_cmd_arg0[0], 0};
  endfunction

  // Compare in the middle of each cycle
  always @(negedge clk) begin
    int bank, slot, word;
    bit slot_word;
    logic [31:0] exp_rdata, mask;
    bit exp_error;
    if (rst_n) begin
      // Loop input
      if (osc_slot !== 2'(exp_slot))
        fail($sformatf(
             "osc_slot %0d, expected %0d for sample %0d (N %0d, t_sync %0d)",
             osc_slot,
             exp_slot,
             t_out + 7,
             loop_slots,
             t_sync
             ));
      if (osc_round_odd !== exp_round_odd)
        fail($sformatf(
             "osc_round_odd %b, expected %b for sample %0d", osc_round_odd, exp_round_odd, t_out + 7
             ));
      if (osc_running !== running_bits(running_loop))
        fail($sformatf("osc_running %b, expected %b", osc_running, running_bits(running_loop)));
      if (osc_load_valid !== exp_load_valid) fail($sformatf("osc_load_valid %b", osc_load_valid));
      if (exp_load_valid && osc_load_run !== exp_load_run) fail("osc_load_run");
      if (osc_clear !== exp_clear) fail($sformatf("osc_clear %b", osc_clear));

      // Register access of this cycle
      if (reg_osc_sel) begin
        slot_word = slot_word_index(reg_osc_addr, bank, slot, word) != 0;
        exp_error = access_error();
        exp_rdata = '0;
        mask = '0;
        if (reg_osc_addr == IDX_SLOTS) begin
          exp_rdata = 32'(reg_slots);
          mask = 32'h3;
        end else if (reg_osc_addr == IDX_STATUS) begin
          exp_rdata = {18'b0, 6'(pending), 5'b0, running_bits(running_lane)};
          mask = 32'h3F07;
        end else if (slot_word) begin
          exp_rdata = words[bank][slot][word];
          mask = field_mask(word);
        end
        if (osc_error !== exp_error)
          fail($sformatf(
               "osc_error %b, expected %b, index %0d write %b data %h",
               osc_error,
               exp_error,
               reg_osc_addr,
               reg_osc_write,
               reg_osc_wdata
               ));
        if (!reg_osc_write && !exp_error && (osc_rdata & mask) !== (exp_rdata & mask))
          fail($sformatf(
               "osc_rdata %h, expected %h, index %0d",
               osc_rdata & mask,
               exp_rdata & mask,
               reg_osc_addr
               ));
        if (osc_bank_write !== (reg_osc_write && slot_word && !exp_error))
          fail($sformatf("osc_bank_write %b, index %0d", osc_bank_write, reg_osc_addr));
        checks++;
      end else if (osc_bank_write !== 0) begin
        fail("osc_bank_write without an access");
      end

      // Slot words toward the engine
      if (quiet_prep >= 2) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (osc_prep_k0[32*s+:32] !== words[!reg_active][s][0]) fail("osc_prep_k0");
          if (osc_prep_k1[K1_W*s+:K1_W] !== K1_W'(words[!reg_active][s][1])) fail("osc_prep_k1");
          if (osc_prep_ic1[20*s+:20] !== 20'(words[!reg_active][s][2])) fail("osc_prep_ic1");
          if (osc_prep_ic2[20*s+:20] !== 20'(words[!reg_active][s][3])) fail("osc_prep_ic2");
        end
      end

      // Push screen
      if (osc_push_done && !push_busy) fail("osc_push_done without a push");
      if (osc_cmd_push && !push_busy) fail("osc_cmd_push without a push");
      if (push_busy) begin
        if (osc_cmd_push) begin
          if (push_screened)
            fail($sformatf(
                 "push forwarded, expected refused: type %0d, T %0d, slot %0d, N %0d, t_sync %0d",
                 reg_cmd_type,
                 reg_cmd_time,
                 reg_cmd_arg0[5:4],
                 reg_slots,
                 t_sync
                 ));
          if (push_forwarded) fail("push forwarded twice");
          if (cycle != push_start) fail("osc_cmd_push not in the cycle of reg_cmd_push");
          if (osc_cmd_type !== (push_is_osc ? HK_CMD_TYPE_W'(0) : reg_cmd_type))
            fail($sformatf("osc_cmd_type %0d for type %0d", osc_cmd_type, reg_cmd_type));
          osc_cmd_push_seen = 1;
          push_forwarded = 1;
        end
        if (osc_push_done) begin
          if (push_screened) begin
            if (cycle != push_start + 1) fail("refusal not one cycle after the push");
            if (osc_push_error !== 1) fail("refused push without osc_push_error");
            if (osc_rej_slot !== push_rej_slot)
              fail($sformatf("osc_rej_slot %b, expected %b", osc_rej_slot, push_rej_slot));
          end else begin
            if (seq_answer_cycle < 0 || cycle != seq_answer_cycle)
              fail($sformatf(
                   "push answered (error %b, rej_slot %b) without the answer of hk_seq: type %0d, T %0d, slot %0d, N %0d, t_sync %0d",
                   osc_push_error,
                   osc_rej_slot,
                   reg_cmd_type,
                   reg_cmd_time,
                   reg_cmd_arg0[5:4],
                   reg_slots,
                   t_sync
                   ));
            if (osc_push_error !== seq_answer_error) fail("osc_push_error differs from hk_seq");
            if (osc_rej_slot !== 0) fail("osc_rej_slot on a forwarded push");
          end
          if (cycle - push_start > PUSH_LIMIT) fail("push answered late");
          if (trace_pushes)
            $display(
                "push at t_out %0d (t_sync %0d, N %0d): type %0d, T %0d, slot %0d, error %b, rej_slot %b, forwarded %b",
                t_out,
                t_sync,
                reg_slots,
                reg_cmd_type,
                reg_cmd_time,
                reg_cmd_arg0[5:4],
                osc_push_error,
                osc_rej_slot,
                push_forwarded
            );
          push_done_seen = 1;
          checks++;
        end
      end
    end
  end

  // Model update at each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Results of the cycle that ends
      if (reg_osc_sel && reg_osc_write && !access_error()) begin
        int bank, slot, word;
        if (reg_osc_addr == IDX_SLOTS) begin
          last_slots_write = cycle;
          reg_slots = int'(reg_osc_wdata[1:0]);
          changes.push_back('{t_out + 16, reg_slots});
        end else if (slot_word_index(reg_osc_addr, bank, slot, word)) begin
          words[bank][slot][word] = reg_osc_wdata & field_mask(word);
          quiet_prep = 0;
        end
      end
      // A push that the screen should have refused but forwarded is failed above and
      // then followed, so that the later checks keep their meaning.
      // A push whose access phase began before the load cycle is flushed by the load,
      // even when hk_seq accepts it in or after that cycle.
      if (push_busy && time_restart && cycle >= push_start && !push_flushed) begin
        push_flushed = 1;
        if (push_is_osc && !push_screened) flushed_pushes++;
      end
      if (push_busy && seq_push_done && !seq_push_error && push_is_osc && !push_flushed) begin
        cmds.push_back(push_cmd);
        pending++;
      end
      if (time_arm_clear) captured_load = reg_sync_load;
      if (reg_active != last_active) quiet_prep = 0;
      last_active = reg_active;

      // Next cycle
      quiet_prep++;
      if (time_restart) begin
        t_out  = captured_load;
        t_sync = captured_load;
        cmds.delete();
        pending = 0;
        for (int s = 0; s < SLOTS; s++) running_loop[s] = running_lane[s];
        while (changes.size() > 0) begin
          loop_slots = changes[0].value;
          void'(changes.pop_front());
        end
        sync_loads_seen++;
        last_load_cycle = cycle + 1;
        loop_input(1);
      end else begin
        t_out = t_out + 1;
        loop_input(0);
      end
    end
  end

  // Fake hk_seq: answers a forwarded push one cycle later, or two when the push
  // falls in a load cycle or the cycle after one
  int seq_due = -1;
  int last_load_cycle = -10;
  bit osc_cmd_push_seen = 0;
  always @(posedge clk) begin
    #1;
    seq_push_done  = 0;
    seq_push_error = 0;
    if (rst_n && push_busy) begin
      if (osc_cmd_push_seen && seq_due < 0)
        seq_due = push_start + (push_start - last_load_cycle inside {0, 1} ? 2 : 1);
      if (seq_due == cycle) begin
        seq_push_done = 1;
        seq_push_error = $urandom_range(0, 99) < seq_error_rate;
        seq_answer_cycle = cycle;
        seq_answer_error = seq_push_error;
      end
    end
  end


  // The oscillator tap at the command stage
  always @(posedge clk) begin
    #1;
    seq_rt_valid = 0;
    if (rst_n && !time_restart) begin
      foreach (cmds[i]) begin
        if (!cmds[i].tapped && cmds[i].t == t_out + 14) begin
          seq_rt_valid = 1;
          seq_rt_ftw = {26'b0, 2'(cmds[i].slot), 3'b0, cmds[i].run};
          cmds[i].tapped = 1;
        end
      end
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // One access in the cycle after the next edge
  task automatic access (input bit write, input logic [5:0] idx, input logic [31:0] data = '0);
    @(posedge clk);
    #2;
    reg_osc_sel   = 1;
    reg_osc_write = write;
    reg_osc_addr  = idx;
    reg_osc_wdata = data;
    @(posedge clk);
    #2;
    reg_osc_sel   = 0;
    reg_osc_write = 0;
  endtask

  task automatic push(input int cmd_type, input logic [63:0] t, input logic [31:0] arg0);
    @(posedge clk);
    #2;
    while (load_sequence >= 0) begin
      @(posedge clk);
      #2;
    end
    push_at(cycle + 1, cmd_type, t, arg0);
  endtask

  task automatic to_cycle(input int target);
    while (cycle < target) begin
      @(posedge clk);
      #2;
    end
  endtask

  // A push whose access phase begins in cycle first. The fields are hk_reg
  // registers and the write data of CMD_PUSH, so they are stable from the
  // setup cycle of the push on.
  task automatic push_at(input int first, input int cmd_type, input logic [63:0] t,
                         input logic [31:0] arg0);
    to_cycle(first - 1);
    reg_cmd_type = HK_CMD_TYPE_W'(cmd_type);
    reg_cmd_time = t;
    reg_cmd_arg0 = arg0;
    to_cycle(first);
    reg_cmd_push = 1;
    expect_push();
    push_busy = 1;
    push_start = cycle;
    push_forwarded = 0;
    push_flushed = 0;
    osc_cmd_push_seen = 0;
    seq_due = -1;
    seq_answer_cycle = -1;
    push_done_seen = 0;
    pushes++;
    if (push_screened) refusals++;
    if (push_rej_slot) slot_refusals++;
    @(posedge clk);
    #2;
    reg_cmd_push = 0;
    while (!push_done_seen) begin
      @(posedge clk);
      #2;
      if (cycle - push_start > 10) begin
        fail("push never answered");
        break;
      end
    end
    push_busy = 0;
  endtask

  // An armed sync whose load cycle is the given one
  task automatic load_at(input int load_cycle, input logic [63:0] v);
    to_cycle(load_cycle - 5);
    reg_sync_load = v;
    to_cycle(load_cycle - 4);
    time_arm_clear = 1;
    load_sequence  = 0;
    to_cycle(load_cycle - 3);
    time_arm_clear = 0;
    to_cycle(load_cycle - 2);
    time_restart_early = 1;
    to_cycle(load_cycle - 1);
    time_restart_early = 0;
    time_restart = 1;
    to_cycle(load_cycle);
    time_restart  = 0;
    load_sequence = -1;
    last_osc_time = '0;
  endtask

  // One access in the current cycle
  task automatic access_now(input bit write, input logic [5:0] idx, input logic [31:0] data);
    reg_osc_sel   = 1;
    reg_osc_write = write;
    reg_osc_addr  = idx;
    reg_osc_wdata = data;
    @(posedge clk);
    #2;
    reg_osc_sel   = 0;
    reg_osc_write = 0;
  endtask

  // An oscillator command for slot s on its own slot, at least lead samples ahead
  function automatic logic [63:0] slot_time(input int s, input int lead);
    logic [63:0] t = t_out + 64'(lead);
    if (t < last_osc_time + 64) t = last_osc_time + 64;
    while (int'((t - t_sync) % 64'(reg_slots)) != s) t++;
    return t;
  endfunction

  task automatic osc_push(input int s, input bit run, input bit off_slot = 0);
    logic [63:0] t = slot_time(s, 128 + $urandom_range(0, 300));
    if (off_slot && reg_slots > 1) t = t + 64'($urandom_range(1, reg_slots - 1));
    push(5, t, {26'b0, 2'(s), 3'b0, run});
    if (!push_screened && !seq_answer_error) last_osc_time = t;
  endtask

  // A late load value reaches hk_osc in the cycle of the armed pulse, as when
  // software rewrites SYNC_LOAD while the sync is armed.
  task automatic sync_load(input logic [63:0] v, input bit scramble = 1, input bit late = 0);
    while (push_busy) @(posedge clk);
    @(posedge clk);
    #2;
    if (!late) reg_sync_load = v;
    @(posedge clk);
    #2;
    if (late) reg_sync_load = v;
    time_arm_clear = 1;
    load_sequence  = 0;
    @(posedge clk);
    #2;
    time_arm_clear = 0;
    if (scramble) reg_sync_load = {$urandom, $urandom} & ~64'hF;
    @(posedge clk);
    #2;
    time_restart_early = 1;
    @(posedge clk);
    #2;
    time_restart_early = 0;
    time_restart = 1;
    @(posedge clk);
    #2;
    time_restart  = 0;
    load_sequence = -1;
    last_osc_time = '0;
  endtask

  task automatic write_slot_words(input int bank, input int slot);
    for (int w = 0; w < 4; w++) access (1, 6'(16 + 16 * bank + 4 * slot + w), $urandom);
  endtask

  task automatic do_reset();
    rst_n = 0;
    wait_cycles(2);
    @(posedge clk) #2 rst_n = 1;
  endtask

  // Stop every slot and wait until nothing is pending
  task automatic stop_all();
    for (int s = 0; s < reg_slots; s++) begin
      if (running_lane[s] || running_loop[s]) osc_push(s, 0);
    end
    while (pending != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic set_slots(input int n);
    stop_all();
    if (cycle - last_slots_write < 20) wait_cycles(20);
    access (1, IDX_SLOTS, 32'(n));
  endtask

  task automatic test_basic();
    // Idle values and every address after reset
    for (int i = 0; i < 64; i++) access (0, 6'(i));
    for (int i = 0; i < 64; i++) if (i != 0) access (1, 6'(i), 32'hFFFF_FFFF);

    // Slot words of both banks, with the busy flags and the active bank
    for (int s = 0; s < SLOTS; s++) write_slot_words(1, s);
    for (int s = 0; s < SLOTS; s++) write_slot_words(0, s);
    reg_prep_busy = 1;
    write_slot_words(1, 2);
    reg_prep_busy = 0;
    seq_swap_pending = 1;
    write_slot_words(1, 0);
    seq_swap_pending = 0;
    wait_cycles(3);
    #2 reg_active = 1;
    wait_cycles(3);
    for (int s = 0; s < SLOTS; s++) write_slot_words(0, s);
    for (int i = 16; i < 44; i++) access (0, 6'(i));

    // Refused types, slot numbers and slot counts
    push(0, t_out + 200, 0);
    push(1, t_out + 200, 0);
    push(5, t_out + 200, {26'b0, 2'd1, 4'b0001});
    push(5, t_out + 200, {26'b0, 2'd3, 4'b0001});
    push(6, t_out + 200, 0);
    push(7, t_out + 200, 0);
    push(4, t_out + 300, 32'h0000_000F);
    access (1, IDX_SLOTS, 0);
    access (1, IDX_SLOTS, 32'h4);
    access (0, IDX_SLOTS);

    // Starts and stops of each slot count
    for (int n = 1; n <= SLOTS; n++) begin
      set_slots(n);
      wait_cycles(20);
      for (int s = 0; s < n; s++) osc_push(s, 1);
      for (int s = 0; s < n; s++) if (n > 1) osc_push(s, 1, 1);
      access (1, IDX_SLOTS, 32'(n));
      repeat (40) begin
        access (0, IDX_STATUS);
        wait_cycles($urandom_range(5, 40));
      end
      osc_push(0, 0);
      osc_push(0, 0);
      while (pending != 0) begin
        access (0, IDX_STATUS);
        access (1, IDX_SLOTS, 32'(n));
      end
      wait_cycles(20);
      access (1, IDX_SLOTS, 32'(n));
      access (0, IDX_SLOTS);
      wait_cycles(20);
    end
    stop_all();
    set_slots(2);
    wait_cycles(20);
    set_slots(2);
    wait_cycles(30);
  endtask

  // Slot counts changed back and forth, then writes and pushes inside the 16 cycles
  // after a write, and loads inside them
  task automatic test_slots();
    for (int round = 0; round < 40; round++) begin
      access (1, IDX_SLOTS, 32'($urandom_range(1, 3)));
      wait_cycles($urandom_range(17, 40));
    end
    for (int n = 1; n <= SLOTS; n++) begin
      set_slots(n);
      wait_cycles(20);
      for (int s = 0; s < n; s++) osc_push(s, 1);
      wait_cycles(600);
      stop_all();
      wait_cycles(20);
    end
    for (int delay = 0; delay < 20; delay++) begin
      access (1, IDX_SLOTS, 32'($urandom_range(1, 3)));
      wait_cycles(delay);
      sync_load({$urandom, $urandom} & 64'h0FFF_FFFF_FFFF_FFF0, 0);
      wait_cycles(30);
    end
    for (int round = 0; round < 20; round++) begin
      access (1, IDX_SLOTS, 32'($urandom_range(1, 3)));
      wait_cycles($urandom_range(0, 12));
      for (int s = 0; s < reg_slots; s++) osc_push(s, 1, $urandom_range(0, 1));
      stop_all();
      wait_cycles(20);
    end
    for (int round = 0; round < 40; round++) begin
      access (1, IDX_SLOTS, 32'($urandom_range(1, 3)));
      wait_cycles($urandom_range(0, 15));
    end
  endtask

  // Loads with every t_sync mod 3, before and after starts, with commands in flight
  task automatic test_sync();
    logic [63:0] v;
    set_slots(3);
    for (int round = 0; round < 30; round++) begin
      v = 64'(round) * 64'h1_0000_0010 + 64'h100;
      sync_load(v);
      wait_cycles($urandom_range(0, 20));
      for (int s = 0; s < 3; s++) osc_push(s, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      // A load while the commands are queued, at the command stage or between stages
      if (round % 3 == 1) begin
        while (cmds.size() > 0 && cmds[0].t > t_out + 20 + 64'(round % 7)) @(posedge clk);
        sync_load(v + 64'h1000);
      end else begin
        wait_cycles(400);
      end
      for (int s = 0; s < 3; s++) begin
        access (0, IDX_STATUS);
        osc_push(s, 1, 1);
      end
    end
    sync_load(64'hFFFF_FFFF_FFFF_F000);
    for (int s = 0; s < 3; s++) osc_push(s, 1);
    wait_cycles(500);

    // Load values written in the cycle before the pulse
    for (int round = 0; round < 6; round++) begin
      sync_load(64'(round + 1) * 64'h10, 1, 1);
      wait_cycles(20);
      for (int s = 0; s < 3; s++) osc_push(s, $urandom_range(0, 1));
      wait_cycles(200);
    end
  endtask

  // Reset in the middle of traffic, and an access in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 20; round++) begin
      set_slots($urandom_range(1, 3));
      wait_cycles(20);
      for (int s = 0; s < reg_slots; s++) osc_push(s, 1);
      // Odd rounds reset while the starts are still pending, even ones after they ran
      wait_cycles(round % 2 ? $urandom_range(0, 300) : $urandom_range(500, 800));
      do_reset();
      #1;
      reg_osc_sel   = 1;
      reg_osc_write = 0;
      reg_osc_addr  = IDX_STATUS;
      @(posedge clk);
      #2;
      reg_osc_sel = 0;
      access (0, IDX_SLOTS);
      last_osc_time = '0;
      wait_cycles(20);
    end
  endtask

  task automatic test_random();
    for (int round = 0; round < 400; round++) begin
      int choice = $urandom_range(0, 9);
      case (choice)
        0: set_slots($urandom_range(1, 3));
        1: if ($urandom_range(0, 3) == 0) sync_load({$urandom, $urandom} & 64'h0FFF_FFFF_FFFF_FFF0);
        2: write_slot_words(!reg_active, $urandom_range(0, 2));
        3: begin
          wait_cycles(3);
          #2 reg_active = !reg_active;
          wait_cycles(3);
        end
        4: push($urandom_range(0, 7), t_out + 200 + 64'($urandom_range(0, 100)), $urandom & 32'h1);
        5: access ($urandom_range(0, 1), 6'($urandom), $urandom);
        6: begin
          reg_prep_busy = $urandom_range(0, 3) == 0;
          seq_swap_pending = $urandom_range(0, 3) == 0;
          write_slot_words(!reg_active, $urandom_range(0, 2));
          reg_prep_busy = 0;
          seq_swap_pending = 0;
        end
        default: begin
          int s = $urandom_range(0, reg_slots - 1);
          osc_push(s, $urandom_range(0, 3) != 0, $urandom_range(0, 99) < off_slot_rate);
        end
      endcase
      wait_cycles($urandom_range(0, 80));
      if ($urandom_range(0, 5) == 0) access (0, IDX_STATUS);
    end
  endtask

  // Loads just before the 64-bit wrap of t_out, with starts on every slot on both
  // sides of it, and pushes that the integer difference would put on another slot
  task automatic test_wrap();
    logic [63:0] v, t, to_wrap;
    int wrong;
    seq_error_rate = 0;
    set_slots(3);
    wait_cycles(20);
    for (int round = 0; round < 4; round++) begin
      // The last round is the example of the specification, V = 2^64 - 2^20
      to_wrap = round < 3 ? 64'(1024 + 16 * round) : 64'h10_0000;
      v = -to_wrap;
      sync_load(v, 0);
      for (int side = 0; side < 2; side++) begin
        for (int s = 0; s < 3; s++) begin
          t = v + to_wrap + 64'(side ? 40 + 70 * s : -250 + 70 * s);
          while (int'((t - t_sync) % 64'd3) != s) t++;
          wrong = side ? (s + 2) % 3 : s;
          if (wrong != s) push(5, t, {26'b0, 2'(wrong), 3'b0, 1'b1});
          push(5, t, {26'b0, 2'(s), 3'b0, 1'b1});
        end
      end
      while (t_out >= v || t_out < 64'd400) begin
        if (t_out >= v && -t_out > 64'd1400) begin
          wait_cycles(1000);
        end else begin
          access (0, IDX_STATUS);
          wait_cycles(25);
        end
      end
    end
  endtask

  // A start pushed in every cycle from four before the load cycle to two after it,
  // for each residue of T, with old and new t_sync on different residues
  task automatic test_push_load();
    logic [63:0] v, t;
    int load_cycle;
    seq_error_rate = 0;
    set_slots(3);
    wait_cycles(20);
    for (int offset = -4; offset <= 2; offset++) begin
      for (int residue = 0; residue < 3; residue++) begin
        v = t_sync + 64'h1_0000 + 64'(16 * (residue + 1));
        t = v + 64'(130 + residue);
        load_cycle = cycle + 14;
        fork
          load_at(load_cycle, v);
          push_at(load_cycle + offset, 5, t, {26'b0, 2'd0, 3'b0, 1'b1});
        join
        repeat (4) access (0, IDX_STATUS);
        wait_cycles(160);
      end
    end
    wait_cycles(600);
    access (0, IDX_STATUS);
  endtask

  // OSC_SLOTS written to 2 and 9 cycles later to 3, with the load cycle swept
  // across both writes
  task automatic test_slots_load();
    int first;
    set_slots(1);
    wait_cycles(30);
    for (int delay = 1; delay <= 30; delay++) begin
      // A load in the cycle of a write is left out, as its order is not specified
      if (delay == 9) continue;
      first = cycle + 10;
      fork
        begin
          to_cycle(first);
          access_now(1, IDX_SLOTS, 32'd2);
          to_cycle(first + 9);
          access_now(1, IDX_SLOTS, 32'd3);
        end
        load_at(first + delay, {$urandom, $urandom} & 64'h0FFF_FFFF_FFFF_FFF0);
      join
      wait_cycles(40);
      access (0, IDX_SLOTS);
      for (int s = 0; s < reg_slots; s++) osc_push(s, 1);
      stop_all();
      wait_cycles(10);
      access (1, IDX_SLOTS, 32'd1);
      wait_cycles(30);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("max_failures=%d", max_failures));
    trace_pushes = $test$plusargs("trace_pushes");
    #1 do_reset();
    case (test_name)
      "basic": test_basic();
      "slots": test_slots();
      "sync": test_sync();
      "reset": test_reset();
      "random": test_random();
      "wrap": test_wrap();
      "push_load": test_push_load();
      "slots_load": test_slots_load();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    wait_cycles(10);
    if (failures > 0) begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, "mismatches");
    end
    // Every test must have exercised what it is about
    if (loads_seen == 0 ||
        (test_name != "reset" && test_name != "sync" && test_name != "wrap" && clears_seen == 0) ||
        (test_name == "sync" && sync_loads_seen == 0) ||
        (test_name != "reset" && test_name != "slots_load" && slot_refusals == 0) ||
        (test_name == "wrap" && (sync_loads_seen < 4 || loads_seen < 24)) ||
        (test_name == "push_load" && (sync_loads_seen < 21 || flushed_pushes == 0 || loads_seen < 3)) ||
        (test_name == "slots_load" && sync_loads_seen < 29)) begin
      $display(
          "TEST FAILED: starts %0d, slot-count changes %0d, sync loads %0d, off-slot refusals %0d",
          loads_seen, clears_seen, sync_loads_seen, slot_refusals);
      $fatal(1, "stimulus missed its target");
    end
    $display(
        "%0d checks, %0d pushes (%0d refused, %0d off their slot, %0d flushed), %0d starts and stops, %0d slot-count changes, %0d sync loads",
        checks, pushes, refusals, slot_refusals, flushed_pushes, loads_seen, clears_seen,
        sync_loads_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
