// Oscillator slot checker
module hk_osc_sva (
    input logic clk,
    input logic rst_n,
    input logic time_restart,
    input logic time_restart_early,
    input logic time_arm_clear,
    input logic [63:0] reg_sync_load,
    input logic reg_osc_sel,
    input logic reg_osc_write,
    input logic [5:0] reg_osc_addr,
    input logic reg_active,
    input logic reg_prep_busy,
    input logic seq_swap_pending,
    input logic reg_cmd_push,
    input logic [63:0] reg_cmd_time,
    input logic [31:0] reg_cmd_arg0,
    input logic seq_push_done,
    input logic seq_push_error,
    input logic osc_error,
    input logic osc_bank_write,
    input logic osc_cmd_push,
    input logic osc_push_done,
    input logic osc_push_error,
    input logic osc_rej_slot,
    input logic [1:0] osc_slot_next,
    input logic osc_round_odd_next,
    input logic [2:0] osc_running,
    input logic osc_load_valid,
    input logic osc_clear,
    input logic [1:0] slots_reg,
    input logic [1:0] slots_now,
    input logic [2:0] run_port,
    input logic [5:0] pending,
    input logic [1:0] sync_mod3,
    input logic [1:0] cmd_mod3_q,
    input logic [63:0] sync_time,
    input logic [1:0] cmd_time_slot,
    input logic screen_done_q,
    input logic osc_accepted,
    input logic port_valid,
    input logic [12:0] line_valid,
    input logic [1:0] line_slot[0:12]
);

  localparam int LOOP_STAGE = 6;
  localparam int LOOP_DEPTH = 7;

  logic rst_prev;
  logic [1:0] slot_prev;
  logic round_prev;

  // Slot and parity at the loop input, as the slot core registers them
  logic [1:0] osc_slot;
  logic osc_round_odd;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      osc_slot <= 2'd0;
      osc_round_odd <= (LOOP_DEPTH % 2) == 1;
    end else begin
      osc_slot <= osc_slot_next;
      osc_round_odd <= osc_round_odd_next;
    end
  logic [ 1:0] slots_now_prev;
  logic [63:0] expect_held;
  logic [63:0] expect_sync;

  always_ff @(posedge clk) begin
    rst_prev <= rst_n;
    slot_prev <= osc_slot;
    round_prev <= osc_round_odd;
    slots_now_prev <= slots_now;
  end

  // t_sync as the timebase defines it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_held <= '0;
      expect_sync <= '0;
    end else begin
      if (time_arm_clear) expect_held <= reg_sync_load;
      if (time_restart) expect_sync <= expect_held;
    end
  end

  function automatic logic [1:0] slot_after(logic [1:0] slot, logic [1:0] slots);
    return (32'(slot) + 1 == 32'(slots)) ? 2'd0 : slot + 2'd1;
  endfunction

  // Slot counter
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) osc_slot < slots_now && slots_now != 2'd0);
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && !$past(
      time_restart
  ) && slots_now == slots_now_prev |-> osc_slot == slot_after(
      slot_prev, slots_now
  ));
  a_round_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && !$past(
      time_restart
  ) && slots_now == slots_now_prev |-> osc_round_odd ==
      (round_prev ^ (32'(slot_prev) + 1 == 32'(slots_now))));
  a_load_cycle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && $past(
      time_restart
  ) |-> 32'(osc_slot) == LOOP_DEPTH % 32'(slots_now) &&
      osc_round_odd == (((LOOP_DEPTH / 32'(slots_now)) % 2) == 1));

  // Starts and stops land on their own slot
  a_load_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      osc_load_valid |-> line_slot[LOOP_STAGE] == osc_slot);
  a_running_below_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (osc_running >> slots_now) == 3'd0);
  a_port_below_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (run_port >> slots_reg) == 3'd0);
  a_load_takes_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && $past(
      time_restart
  ) |-> slots_now == slots_reg);
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      osc_clear |-> osc_running == 3'd0 && !osc_load_valid);

  // Slot count changes only while idle
  a_slots_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && slots_reg != $past(
      slots_reg
  ) |-> $past(
      run_port
  ) == 3'd0 && $past(
      pending
  ) == 6'd0);

  // Push screen: a push is answered once, by the screen or by hk_seq. The
  // slot check uses a residue registered in the cycle before the push.
  a_fields_early :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && reg_cmd_push |-> $stable(
      reg_cmd_time
  ) && $stable(
      reg_cmd_arg0
  ));
  a_forward_needs_push :
  assert property (@(posedge clk) disable iff (!rst_n) osc_cmd_push |-> reg_cmd_push);
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_push_done && screen_done_q));
  a_screen_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cmd_push && !osc_cmd_push |=> screen_done_q && osc_push_done && osc_push_error);
  a_slot_count_is_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) osc_rej_slot |-> screen_done_q);
  a_accept_needs_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      osc_accepted |-> osc_push_done && !osc_push_error);

  // Pending commands
  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_valid && !osc_accepted && !time_restart |-> pending != 6'd0);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 6'd34);
  a_line_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(line_valid)) <= 32'(pending));

  // Residues and the slot of a command time, with the difference taken modulo 2^64
  a_residues :
  assert property (@(posedge clk) disable iff (!rst_n) sync_mod3 != 2'd3 && cmd_mod3_q != 2'd3);
  a_sync_time :
  assert property (@(posedge clk) disable iff (!rst_n) sync_time == expect_sync);
  a_command_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev && reg_cmd_push && slots_reg != 2'd0
      |-> 64'(cmd_time_slot) == (reg_cmd_time - expect_sync) % 64'(slots_reg));

  // Register access
  a_status_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_osc_sel && reg_osc_write && reg_osc_addr == 6'd1 |-> osc_error);
  a_bank_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      osc_bank_write |-> reg_osc_addr[5] != reg_active && !reg_prep_busy && !seq_swap_pending &&
      !osc_error);

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
