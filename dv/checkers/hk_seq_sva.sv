// Command sequencer checker
module hk_seq_sva #(
    parameter int LANES  = 4,
    parameter int LANE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] time_out,
    input logic time_restart,
    input logic time_restart_early,
    input logic reg_cmd_push,
    input logic [2:0] reg_cmd_type,
    input logic [63:0] reg_cmd_time,
    input logic [31:0] reg_cmd_arg0,
    input logic [31:0] reg_cmd_arg1,
    input logic reg_ready,
    input logic seq_push_done,
    input logic seq_push_error,
    input logic seq_rej_late,
    input logic seq_rej_order,
    input logic seq_rej_spacing,
    input logic seq_rej_full,
    input logic [5:0] seq_level,
    input logic seq_swap_pending,
    input logic seq_swap_reject,
    input logic seq_swap_done,
    input logic [5:0] seq_flush_inc,
    input logic seq_rt_valid,
    input logic [LANE_W-1:0] seq_rt_lane,
    input logic seq_gain_valid,
    input logic [LANE_W-1:0] seq_gain_lane,
    input logic seq_rt_valid_next,
    input logic [LANE_W-1:0] seq_rt_lane_next,
    input logic seq_gain_valid_next,
    input logic [LANE_W-1:0] seq_gain_lane_next,
    input logic seq_swap_valid,
    input logic [LANE_W-1:0] seq_swap_lane,
    input logic seq_dith_valid,
    input logic [LANE_W-1:0] seq_dith_lane,
    input logic seq_mute_valid,
    input logic [LANE_W-1:0] seq_mute_lane,
    input logic push_accept,
    input logic push_slow_q,
    input logic swap_check_q,
    input logic [63:0] queue_time[0:31]
);

  `include "hk_defs.vh"

  localparam int TYPES = 5;
  localparam int WAIT_SWAP = HK_CMD_SWAP;
  localparam int POST_SWAP = TYPES;

  // Tap depth of each list, the last list holds swaps between their tap and the lane port
  function automatic int depth_of(int list);
    case (list)
      HK_CMD_RETUNE, HK_CMD_GAIN: return HK_D_CMD;
      HK_CMD_SWAP: return HK_D_XT;
      HK_CMD_MUTE: return HK_D_DEC;
      HK_CMD_DITHER: return HK_D_DITH;
      default: return HK_D_OUT;
    endcase
  endfunction

  function automatic logic in_window(logic [63:0] cmd_time, int depth);
    logic [63:0] offset = cmd_time - time_out - 64'(LANES * depth);
    return offset < 64'(LANES);
  endfunction

  // Time order, a is before b
  function automatic logic time_before(logic [63:0] time_a, logic [63:0] time_b);
    return $signed(time_a - time_b) < 0;
  endfunction

  function automatic logic overdue(logic [63:0] cmd_time, int depth);
    return time_before(cmd_time, time_out + 64'(LANES * depth));
  endfunction

  function automatic logic [LANE_W-1:0] lane_of(logic [63:0] cmd_time);
    return LANE_W'(cmd_time % 64'(LANES));
  endfunction

  // Accepted commands still owed a tap, per type, in acceptance order.
  // The fronts are copied into registers so assertions see values from
  // before the edge.
  logic [63:0] owed[TYPES+1][$];
  logic [TYPES:0] front_valid;
  logic [63:0] front_time[TYPES+1];
  int owed_count;
  int push_age;

  function automatic logic fire_ok(int list, logic [LANE_W-1:0] lane);
    return front_valid[list] && in_window(front_time[list], depth_of(list)) &&
        lane == lane_of(front_time[list]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int list = 0; list <= TYPES; list++) owed[list].delete();
      front_valid <= '0;
      for (int list = 0; list <= TYPES; list++) front_time[list] <= 64'd0;
      owed_count <= 0;
      push_age   <= 0;
    end else begin
      if (time_restart) begin
        for (int list = 0; list <= TYPES; list++) owed[list].delete();
      end else begin
        if (seq_rt_valid) void'(owed[HK_CMD_RETUNE].pop_front());
        if (seq_gain_valid) void'(owed[HK_CMD_GAIN].pop_front());
        if (seq_mute_valid) void'(owed[HK_CMD_MUTE].pop_front());
        if (seq_dith_valid) void'(owed[HK_CMD_DITHER].pop_front());
        if (seq_swap_done) void'(owed[POST_SWAP].pop_front());
        if (seq_swap_reject) void'(owed[WAIT_SWAP].pop_front());
        if (seq_swap_valid) owed[POST_SWAP].push_back(owed[WAIT_SWAP].pop_front());
        if (push_accept) owed[reg_cmd_type].push_back(reg_cmd_time);
      end
      for (int list = 0; list <= TYPES; list++) begin
        front_valid[list] <= owed[list].size() != 0;
        front_time[list]  <= owed[list].size() != 0 ? owed[list][0] : 64'd0;
      end
      owed_count <= owed[0].size() + owed[1].size() + owed[2].size() + owed[3].size() + owed[4].size();
      if (reg_cmd_push) push_age <= 1;
      else if (seq_push_done) push_age <= 0;
      else if (push_age != 0) push_age <= push_age + 1;
    end
  end


  // Push handshake
  a_push_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_push |-> push_age == 0);
  a_push_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) push_age <= 2);
  a_fields_early :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_push |-> $stable(
      reg_cmd_time
  ) && $stable(
      reg_cmd_arg0
  ) && $stable(
      reg_cmd_arg1
  ));
  a_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) push_age != 0 && !seq_push_done |=> $stable(
      reg_cmd_time
  ) && $stable(
      reg_cmd_type
  ));
  a_slow_not_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) push_slow_q |-> !time_restart);
  a_done_has_push :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_done |-> push_age != 0);
  a_reason_needs_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_rej_late || seq_rej_order || seq_rej_spacing || seq_rej_full) |-> seq_push_done && seq_push_error);
  a_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {seq_rej_late, seq_rej_order, seq_rej_spacing, seq_rej_full}
  ));
  a_error_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_error |-> seq_push_done);

  // Queue
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_level <= 6'(HK_QDEPTH));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry + 1 < HK_QDEPTH; entry++) begin
        if (entry + 1 < int'(seq_level))
          a_queue_order :
          assert (!time_before(queue_time[entry+1], queue_time[entry]))
          else $error("queue out of time order at entry %0d", entry);
      end
    end
  end

  // Every tap belongs to an owed command and lands on its sample
  a_rt_tap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rt_valid |-> fire_ok(
      HK_CMD_RETUNE, seq_rt_lane
  ));
  a_gain_tap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_gain_valid |-> fire_ok(
      HK_CMD_GAIN, seq_gain_lane
  ));
  a_swap_tap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap_valid |-> fire_ok(
      WAIT_SWAP, seq_swap_lane
  ));
  a_mute_tap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mute_valid |-> fire_ok(
      HK_CMD_MUTE, seq_mute_lane
  ));
  a_dith_tap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dith_valid |-> fire_ok(
      HK_CMD_DITHER, seq_dith_lane
  ));
  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap_done |-> fire_ok(
      POST_SWAP, lane_of(front_time[POST_SWAP])
  ));
  a_swap_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_check_q |-> front_valid[WAIT_SWAP] && in_window(
      front_time[WAIT_SWAP], HK_D_CMD
  ));
  a_reject_cause :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap_reject |-> swap_check_q && !reg_ready);
  a_swap_travel :
  assert property (@(posedge clk) disable iff (!rst_n || time_restart)
      swap_check_q && reg_ready |-> ##7 seq_swap_valid ##7 seq_swap_done);

  // Nothing owed is passed over
  for (genvar list = 0; list <= TYPES; list++) begin : g_owed
    a_not_overdue :
    assert property (@(posedge clk) disable iff (!rst_n) front_valid[list] |-> !overdue(
        front_time[list], depth_of(list)
    ));
  end

  // Restart accounting and pending swaps
  a_flush_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_flush_inc == (time_restart ? 6'(owed_count + int'(push_accept) - int'(seq_swap_reject)) : 6'd0));
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_swap_pending == (front_valid[WAIT_SWAP] || front_valid[POST_SWAP]));
  a_taps_quiet_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |->
      !(seq_rt_valid || seq_gain_valid || seq_swap_valid || seq_mute_valid || seq_dith_valid));

  // Early taps, as hk_nco registers them
  a_rt_early :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rt_valid == ($past(
      seq_rt_valid_next
  ) && !time_restart));
  a_rt_lane_early :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rt_valid |-> seq_rt_lane == $past(
      seq_rt_lane_next
  ));
  a_gain_early :
  assert property (@(posedge clk) disable iff (!rst_n) seq_gain_valid == ($past(
      seq_gain_valid_next
  ) && !time_restart));
  a_gain_lane_early :
  assert property (@(posedge clk) disable iff (!rst_n) seq_gain_valid |-> seq_gain_lane == $past(
      seq_gain_lane_next
  ));

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
