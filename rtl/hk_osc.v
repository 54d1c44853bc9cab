// Oscillator slots of the OSC1 build.
// hk_osc keeps the slot words of both banks and the slot count, and screens
// every push before hk_seq sees it, answering refused oscillator commands
// itself. hk_seq carries accepted oscillator commands on the command-stage tap,
// and we delay them to the loop input (D = 7) as slot restarts and on to the
// lane port for the status. A slot counter, cleared at reset and at every sync
// load, names the slot and round parity of the sample that enters the loop
// input at the next edge.
module hk_osc (
    clk,
    rst_n,
    time_restart_early,
    time_arm_clear,
    reg_sync_load,
    reg_osc_sel,
    reg_osc_write,
    reg_osc_addr,
    reg_osc_wdata,
    reg_active,
    reg_prep_busy,
    seq_swap_pending,
    reg_cmd_push,
    reg_cmd_type,
    reg_cmd_time,
    reg_cmd_arg0,
    seq_push_done,
    seq_push_error,
    seq_rt_valid,
    seq_rt_ftw,
    osc_rdata,
    osc_error,
    osc_bank_write,
    osc_cmd_push,
    osc_cmd_type,
    osc_push_done,
    osc_push_error,
    osc_rej_slot,
    osc_slot_next,
    osc_round_odd_next,
    osc_running,
    osc_load_valid,
    osc_load_run,
    osc_clear,
    osc_prep_k0,
    osc_prep_k1,
    osc_prep_ic1,
    osc_prep_ic2
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, most names belong to other units
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = HK_OSC_SLOT_W;
  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer WORDS = HK_OSC_BANKS * HK_OSC_SLOTS;
  localparam integer INDEX_W = 3;
  localparam integer MOD3_W = 2;
  localparam integer PHASE6_W = 3;
  localparam integer PHASE4_W = 2;
  localparam integer WAIT_W = 4;
  localparam integer LINE = HK_OSC_PORT_CYC - 1;
  localparam integer LOOP_STAGE = HK_OSC_LOOP_CYC - 1;
  localparam integer LAST_STAGE = LINE - 1;
  localparam integer PHASE6_AT_LOOP = HK_OSC_D_LOOP % 6;
  localparam integer PHASE4_AT_LOOP = HK_OSC_D_LOOP % 4;
  localparam integer WAIT_CYC = HK_OSC_SLOTS_DELAY - HK_OSC_D_LOOP - 1;
  localparam [PHASE6_W-1:0] PHASE6_START = PHASE6_AT_LOOP[PHASE6_W-1:0];
  localparam [PHASE6_W-1:0] PHASE6_LAST = 5;
  localparam [PHASE4_W-1:0] PHASE4_START = PHASE4_AT_LOOP[PHASE4_W-1:0];
  localparam [WAIT_W-1:0] WAIT_LOAD = WAIT_CYC[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_LAST = 1;
  localparam [SLOT_W-1:0] SLOTS_ONE = 1;
  localparam [SLOT_W-1:0] SLOTS_TWO = 2;
  localparam [SLOT_W-1:0] SLOTS_THREE = 3;
  localparam [HK_OSC_PENDING_W-1:0] PENDING_ONE = 1;
  localparam [HK_CMD_TYPE_W-1:0] TYPE_RETUNE = HK_CMD_RETUNE[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_GAIN = HK_CMD_GAIN[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_OSC = HK_CMD_OSC[HK_CMD_TYPE_W-1:0];
  localparam [HK_OSC_ADDR_W-1:0] ADDR_SLOTS = HK_OSC_REG_SLOTS[HK_OSC_ADDR_W-1:0];
  localparam [HK_OSC_ADDR_W-1:0] ADDR_STATUS = HK_OSC_REG_STATUS[HK_OSC_ADDR_W-1:0];
  localparam [1:0] FIELD_BANK0 = HK_OSC_REG_BANK0[5:4];
  localparam [1:0] FIELD_BANK1 = HK_OSC_REG_BANK1[5:4];
  localparam [1:0] WORD_K0 = HK_OSC_WORD_K0[1:0];
  localparam [1:0] WORD_K1 = HK_OSC_WORD_K1[1:0];
  localparam [1:0] WORD_IC1 = HK_OSC_WORD_IC1[1:0];
  localparam [1:0] WORD_IC2 = HK_OSC_WORD_IC2[1:0];

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire time_arm_clear;
  input wire [HK_TIME_W-1:0] reg_sync_load;
  input wire reg_osc_sel;
  input wire reg_osc_write;
  input wire [HK_OSC_ADDR_W-1:0] reg_osc_addr;
  input wire [HK_DATA_W-1:0] reg_osc_wdata;
  input wire reg_active;
  input wire reg_prep_busy;
  input wire seq_swap_pending;
  input wire reg_cmd_push;
  input wire [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  input wire [HK_TIME_W-1:0] reg_cmd_time;
  /* verilator lint_off UNUSEDSIGNAL */  // only the start flag and the slot are arguments
  input wire [HK_DATA_W-1:0] reg_cmd_arg0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_push_done;
  input wire seq_push_error;
  input wire seq_rt_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HK_FTW_W-1:0] seq_rt_ftw;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [HK_DATA_W-1:0] osc_rdata;
  output wire osc_error;
  output wire osc_bank_write;
  output wire osc_cmd_push;
  output wire [HK_CMD_TYPE_W-1:0] osc_cmd_type;
  output wire osc_push_done;
  output wire osc_push_error;
  output reg osc_rej_slot;
  output wire [SLOT_W-1:0] osc_slot_next;
  output wire osc_round_odd_next;
  output reg [SLOTS-1:0] osc_running;
  output wire osc_load_valid;
  output wire osc_load_run;
  output reg osc_clear;
  output wire [SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  output wire [SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  output wire [SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  output wire [SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  integer index;

  // Slot and round parity from the sample's offset to t_sync, modulo 6 and 4
  function [SLOT_W-1:0] slot_of;
    input [PHASE6_W-1:0] mod6;
    input odd;
    input [SLOT_W-1:0] slots;
    begin
      if (slots == SLOTS_THREE) begin
        slot_of = (mod6 >= 3'd3) ? mod6[SLOT_W-1:0] - 2'd3 : mod6[SLOT_W-1:0];
      end else if (slots == SLOTS_TWO) begin
        slot_of = {1'b0, odd};
      end else begin
        slot_of = {SLOT_W{1'b0}};
      end
    end
  endfunction

  function round_odd_of;
    input [PHASE6_W-1:0] mod6;
    input [PHASE4_W-1:0] mod4;
    input [SLOT_W-1:0] slots;
    begin
      if (slots == SLOTS_THREE) begin
        round_odd_of = mod6 >= 3'd3;
      end else if (slots == SLOTS_TWO) begin
        round_odd_of = mod4[1];
      end else begin
        round_odd_of = mod4[0];
      end
    end
  endfunction

  // Slot words, bank 0 at indices 0 to 2 and bank 1 at 3 to 5
  reg [HK_OSC_K0_W-1:0] bank_k0[0:WORDS-1];
  reg [HK_OSC_K1_W-1:0] bank_k1[0:WORDS-1];
  reg [HK_OSC_IC_W-1:0] bank_ic1[0:WORDS-1];
  reg [HK_OSC_IC_W-1:0] bank_ic2[0:WORDS-1];
  reg [SLOT_W-1:0] slots_reg;
  reg [SLOTS-1:0] run_port;
  reg [HK_OSC_PENDING_W-1:0] pending;
  reg [WAIT_W-1:0] slots_wait;
  reg [WAIT_W-1:0] slots_guard;

  // Register decode
  wire [1:0] addr_field = reg_osc_addr[5:4];
  wire [SLOT_W-1:0] addr_slot = reg_osc_addr[3:2];
  wire [1:0] addr_word = reg_osc_addr[1:0];
  wire addr_slots = reg_osc_addr == ADDR_SLOTS;
  wire addr_status = reg_osc_addr == ADDR_STATUS;
  wire addr_bank1 = addr_field == FIELD_BANK1;
  wire addr_in_bank = ((addr_field == FIELD_BANK0) | addr_bank1) & (addr_slot != SLOTS_THREE);
  wire [INDEX_W-1:0] addr_index = addr_bank1 ? {1'b0, addr_slot} + 3'd3 : {1'b0, addr_slot};

  // Write permission
  wire [SLOT_W-1:0] slots_value = reg_osc_wdata[SLOT_W-1:0];
  wire slots_busy = (run_port != {SLOTS{1'b0}}) | (pending != {HK_OSC_PENDING_W{1'b0}}) |
                    (slots_guard != {WAIT_W{1'b0}});
  wire slots_ok = addr_slots & (slots_value != {SLOT_W{1'b0}}) & ~slots_busy;
  wire bank_ok = addr_in_bank & (addr_bank1 != reg_active) & ~reg_prep_busy & ~seq_swap_pending;
  wire read_ok = addr_slots | addr_status | addr_in_bank;
  wire access_write = reg_osc_sel & reg_osc_write;
  wire slots_write = access_write & slots_ok;

  assign osc_error = reg_osc_sel & (reg_osc_write ? ~(slots_ok | bank_ok) : ~read_ok);
  assign osc_bank_write = access_write & bank_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < WORDS; index = index + 1) begin
        bank_k0[index]  <= {HK_OSC_K0_W{1'b0}};
        bank_k1[index]  <= {HK_OSC_K1_W{1'b0}};
        bank_ic1[index] <= {HK_OSC_IC_W{1'b0}};
        bank_ic2[index] <= {HK_OSC_IC_W{1'b0}};
      end
    end else if (osc_bank_write) begin
      case (addr_word)
        WORD_K0:  bank_k0[addr_index] <= reg_osc_wdata[HK_OSC_K0_W-1:0];
        WORD_K1:  bank_k1[addr_index] <= reg_osc_wdata[HK_OSC_K1_W-1:0];
        WORD_IC1: bank_ic1[addr_index] <= reg_osc_wdata[HK_OSC_IC_W-1:0];
        WORD_IC2: bank_ic2[addr_index] <= reg_osc_wdata[HK_OSC_IC_W-1:0];
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_reg <= SLOTS_ONE;
    end else if (slots_write) begin
      slots_reg <= slots_value;
    end
  end

  // Read data
  always @(*) begin
    osc_rdata = {HK_DATA_W{1'b0}};
    if (addr_slots) begin
      osc_rdata[SLOT_W-1:0] = slots_reg;
    end else if (addr_status) begin
      osc_rdata[SLOTS-1:0] = run_port;
      osc_rdata[HK_OSC_STATUS_PENDING_LSB+:HK_OSC_PENDING_W] = pending;
    end else if (addr_in_bank) begin
      case (addr_word)
        WORD_K0:  osc_rdata[HK_OSC_K0_W-1:0] = bank_k0[addr_index];
        WORD_K1:  osc_rdata[HK_OSC_K1_W-1:0] = bank_k1[addr_index];
        WORD_IC1: osc_rdata[HK_OSC_IC_W-1:0] = bank_ic1[addr_index];
        WORD_IC2: osc_rdata[HK_OSC_IC_W-1:0] = bank_ic2[addr_index];
      endcase
    end
  end

  // Words of the inactive bank for preparation
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_prep
      assign osc_prep_k0[slot*HK_OSC_K0_W+:HK_OSC_K0_W] = reg_active ? bank_k0[slot] :
          bank_k0[SLOTS+slot];
      assign osc_prep_k1[slot*HK_OSC_K1_W+:HK_OSC_K1_W] = reg_active ? bank_k1[slot] :
          bank_k1[SLOTS+slot];
      assign osc_prep_ic1[slot*HK_OSC_IC_W+:HK_OSC_IC_W] = reg_active ? bank_ic1[slot] :
          bank_ic1[SLOTS+slot];
      assign osc_prep_ic2[slot*HK_OSC_IC_W+:HK_OSC_IC_W] = reg_active ? bank_ic2[slot] :
          bank_ic2[SLOTS+slot];
    end
  endgenerate

  // t_sync and its residue modulo 3
  // The value taken by an armed pulse is held, and its residue is ready two
  // cycles later, one cycle ahead of the restart. Load values are multiples of
  // 16, so t_sync is always even and needs no residue modulo 2.
  wire [MOD3_W-1:0] load_mod3;
  reg [MOD3_W-1:0] load_mod3_q;
  reg [MOD3_W-1:0] sync_mod3;
  reg [HK_TIME_W-1:0] sync_held;
  reg [HK_TIME_W-1:0] sync_time;

  hk_osc_mod3 #(
      .WIDTH(HK_TIME_W)
  ) u_load_mod3 (
      .value  (sync_held),
      .residue(load_mod3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_held   <= {HK_TIME_W{1'b0}};
      sync_time   <= {HK_TIME_W{1'b0}};
      load_mod3_q <= {MOD3_W{1'b0}};
      sync_mod3   <= {MOD3_W{1'b0}};
    end else begin
      load_mod3_q <= load_mod3;
      if (time_arm_clear) sync_held <= reg_sync_load;
      if (time_restart) begin
        sync_time <= sync_held;
        sync_mod3 <= load_mod3_q;
      end
    end
  end

  // Push screen
  // The command time is stable from the cycle before its push, so its residue
  // and its compare with t_sync are registered, and only the small slot compare
  // sits in the push cycle. Both use t_sync of the push cycle, also in a load
  // cycle. A time below t_sync has wrapped past 2^64, which is 1 modulo 3, so
  // its slot is one further on.
  wire [MOD3_W-1:0] cmd_mod3;
  reg [MOD3_W-1:0] cmd_mod3_q;
  reg cmd_wrap_q;
  reg [SLOT_W-1:0] cmd_unwrapped;
  reg [SLOT_W-1:0] cmd_time_slot;
  reg screen_done_q;

  hk_osc_mod3 #(
      .WIDTH(HK_TIME_W)
  ) u_cmd_mod3 (
      .value  (reg_cmd_time),
      .residue(cmd_mod3)
  );

  wire [SLOT_W-1:0] cmd_slot = reg_cmd_arg0[HK_OSC_ARG_SLOT_LSB+:SLOT_W];
  wire [MOD3_W-1:0] cmd_mod3_diff = cmd_mod3_q - sync_mod3;

  wire [HK_TIME_W-1:0] sync_time_next = time_restart ? sync_held : sync_time;

  always @(*) begin
    cmd_unwrapped = (cmd_mod3_q >= sync_mod3) ? cmd_mod3_diff : cmd_mod3_diff + 2'd3;
    if (slots_reg == SLOTS_THREE) begin
      if (!cmd_wrap_q) begin
        cmd_time_slot = cmd_unwrapped;
      end else begin
        cmd_time_slot = (cmd_unwrapped == SLOTS_TWO) ? {SLOT_W{1'b0}} : cmd_unwrapped + 2'd1;
      end
    end else if (slots_reg == SLOTS_TWO) begin
      cmd_time_slot = {1'b0, reg_cmd_time[0]};
    end else begin
      cmd_time_slot = {SLOT_W{1'b0}};
    end
  end

  wire cmd_is_osc = reg_cmd_type == TYPE_OSC;
  wire cmd_no_stage = (reg_cmd_type == TYPE_RETUNE) | (reg_cmd_type == TYPE_GAIN);
  wire cmd_slot_bad = cmd_slot >= slots_reg;
  wire cmd_off_slot = cmd_is_osc & ~cmd_slot_bad & (cmd_slot != cmd_time_slot);
  wire screen_reject = cmd_no_stage | (cmd_is_osc & cmd_slot_bad) | cmd_off_slot;

  assign osc_cmd_push   = reg_cmd_push & ~screen_reject;
  assign osc_cmd_type   = cmd_is_osc ? TYPE_RETUNE : reg_cmd_type;
  assign osc_push_done  = seq_push_done | screen_done_q;
  assign osc_push_error = seq_push_error | screen_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_mod3_q    <= {MOD3_W{1'b0}};
      cmd_wrap_q    <= 1'b0;
      screen_done_q <= 1'b0;
      osc_rej_slot  <= 1'b0;
    end else begin
      cmd_mod3_q    <= cmd_mod3;
      cmd_wrap_q    <= reg_cmd_time < sync_time_next;
      screen_done_q <= reg_cmd_push & screen_reject;
      osc_rej_slot  <= reg_cmd_push & cmd_off_slot;
    end
  end

  // Oscillator pushes forwarded to hk_seq
  // A push that hk_seq checks in the restart cycle is flushed, and its answer
  // arrives in the load cycle, so that answer does not count as pending.
  reg  forward_q;
  reg  load_cycle_q;

  wire osc_accepted = forward_q & seq_push_done & ~seq_push_error & ~load_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q    <= 1'b0;
      load_cycle_q <= 1'b0;
    end else begin
      forward_q    <= (osc_cmd_push & cmd_is_osc) | (forward_q & ~seq_push_done);
      load_cycle_q <= time_restart;
    end
  end

  // Command line from the command stage to the lane port
  // Stage k holds a command k + 1 cycles after its tap, so LOOP_STAGE holds it
  // while its sample is at the loop input and LAST_STAGE in the cycle before
  // its sample is on the lane port.
  reg [  LINE-1:0] line_valid;
  reg [  LINE-1:0] line_run;
  reg [SLOT_W-1:0] line_slot  [0:LINE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= {LINE{1'b0}};
      line_run   <= {LINE{1'b0}};
      for (index = 0; index < LINE; index = index + 1) begin
        line_slot[index] <= {SLOT_W{1'b0}};
      end
    end else if (time_restart) begin
      line_valid <= {LINE{1'b0}};
    end else begin
      line_valid   <= {line_valid[LINE-2:0], seq_rt_valid};
      line_run     <= {line_run[LINE-2:0], seq_rt_ftw[HK_OSC_ARG_START]};
      line_slot[0] <= seq_rt_ftw[HK_OSC_ARG_SLOT_LSB+:SLOT_W];
      for (index = 1; index < LINE; index = index + 1) begin
        line_slot[index] <= line_slot[index-1];
      end
    end
  end

  assign osc_load_valid = line_valid[LOOP_STAGE];
  assign osc_load_run   = line_run[LOOP_STAGE];

  // Running slots at the loop input and at the lane port, and pending commands
  // A load keeps the running state of the lane port and undoes every command
  // between the command stage and the port.
  wire port_valid = line_valid[LAST_STAGE];
  wire [SLOT_W-1:0] port_slot = line_slot[LAST_STAGE];
  wire loop_valid = line_valid[LOOP_STAGE-1];
  wire [SLOT_W-1:0] loop_slot = line_slot[LOOP_STAGE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_port    <= {SLOTS{1'b0}};
      osc_running <= {SLOTS{1'b0}};
      pending     <= {HK_OSC_PENDING_W{1'b0}};
    end else if (time_restart) begin
      osc_running <= run_port;
      pending     <= {HK_OSC_PENDING_W{1'b0}};
    end else begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        if (port_valid && port_slot == index[SLOT_W-1:0]) run_port[index] <= line_run[LAST_STAGE];
        if (loop_valid && loop_slot == index[SLOT_W-1:0]) begin
          osc_running[index] <= line_run[LOOP_STAGE-1];
        end
      end
      if (osc_accepted & ~port_valid) begin
        pending <= pending + PENDING_ONE;
      end else if (port_valid & ~osc_accepted) begin
        pending <= pending - PENDING_ONE;
      end
    end
  end

  // Slot counter at the loop input
  // The residues of (t - t_sync) modulo 6 and 4 give the slot and the round
  // parity for every N, so a new N takes effect without a divide. A slot-count
  // write reaches the loop input as sample t_w + 16 there, unless a load comes
  // first and applies it. The guard refuses another write until the first has
  // reached the loop input, even across a load.
  reg [PHASE6_W-1:0] phase6;
  reg [PHASE4_W-1:0] phase4;
  reg [SLOT_W-1:0] slots_now;
  reg [PHASE6_W-1:0] phase6_next;
  reg [PHASE4_W-1:0] phase4_next;
  reg [SLOT_W-1:0] slots_next;

  wire slots_take = slots_wait == WAIT_LAST;

  always @(*) begin
    if (time_restart) begin
      phase6_next = PHASE6_START;
      phase4_next = PHASE4_START;
    end else begin
      phase6_next = (phase6 == PHASE6_LAST) ? {PHASE6_W{1'b0}} : phase6 + 3'd1;
      phase4_next = phase4 + 2'd1;
    end
    if (time_restart & slots_write) begin
      slots_next = slots_value;
    end else if ((time_restart & (slots_wait != {WAIT_W{1'b0}})) | slots_take) begin
      slots_next = slots_reg;
    end else begin
      slots_next = slots_now;
    end
  end

  // The loop registers the slot and parity of the next cycle itself
  assign osc_slot_next      = slot_of(phase6_next, phase4_next[0], slots_next);
  assign osc_round_odd_next = round_odd_of(phase6_next, phase4_next, slots_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase6      <= PHASE6_START;
      phase4      <= PHASE4_START;
      slots_now   <= SLOTS_ONE;
      slots_wait  <= {WAIT_W{1'b0}};
      slots_guard <= {WAIT_W{1'b0}};
      osc_clear   <= 1'b0;
    end else begin
      phase6    <= phase6_next;
      phase4    <= phase4_next;
      slots_now <= slots_next;
      osc_clear <= slots_take & ~time_restart;
      if (time_restart) begin
        slots_wait <= {WAIT_W{1'b0}};
      end else if (slots_write) begin
        slots_wait <= WAIT_LOAD;
      end else if (slots_wait != {WAIT_W{1'b0}}) begin
        slots_wait <= slots_wait - 4'd1;
      end
      if (slots_write) begin
        slots_guard <= WAIT_LOAD;
      end else if (slots_guard != {WAIT_W{1'b0}}) begin
        slots_guard <= slots_guard - 4'd1;
      end
    end
  end

endmodule
