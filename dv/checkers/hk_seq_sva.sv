// Command sequencer checker
module hk_seq_sva #(
    parameter int LANES = 4,
    parameter int LANE_W = 2,
    parameter int QDEPTH = 32,
    parameter int TIME_W = 64,
    parameter logic [4:0] SEQ_TYPES = 5'b11111
) (
    input logic clk,
    input logic rst_n,
    input logic [TIME_W-1:0] time_out,
    input logic time_restart,
    input logic time_restart_early,
    input logic reg_cmd_push,
    input logic [2:0] reg_cmd_type,
    input logic [TIME_W-1:0] reg_cmd_time,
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
    input logic [31:0] seq_rt_ftw,
    input logic [15:0] seq_rt_pword,
    input logic seq_rt_preset,
    input logic [15:0] seq_gain_value,
    input logic seq_swap_valid,
    input logic [LANE_W-1:0] seq_swap_lane,
    input logic seq_dith_valid,
    input logic [LANE_W-1:0] seq_dith_lane,
    input logic seq_dith_enable,
    input logic [3:0] seq_dith_level,
    input logic seq_mute_valid,
    input logic [LANE_W-1:0] seq_mute_lane,
    input logic seq_mute_on,
    input logic push_accept,
    input logic push_slow_q,
    input logic swap_check_q,
    input logic seq_wr_valid_s1,
    input logic [2:0] seq_wr_type_s1,
    input logic [TIME_W-1:0] queue_time[0:QDEPTH-1],
    input logic [2:0] queue_type[0:QDEPTH-1],
    input logic [4:0] stage_valid
);

  `include "hk_defs.vh"

  localparam int TYPES = 5;
  localparam int WAIT_SWAP = HK_CMD_SWAP;
  localparam int POST_SWAP = TYPES;

  // Taken types over every 3-bit code
  localparam logic [7:0] TAKEN = 8'(SEQ_TYPES);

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

  function automatic logic in_window(logic [TIME_W-1:0] cmd_time, int depth);
    logic [TIME_W-1:0] offset = cmd_time - time_out - TIME_W'(LANES * depth);
    return offset < TIME_W'(LANES);
  endfunction

  // Time order, a is before b
  function automatic logic time_before(logic [TIME_W-1:0] time_a, logic [TIME_W-1:0] time_b);
    return $signed(time_a - time_b) < 0;
  endfunction

  function automatic logic overdue(logic [TIME_W-1:0] cmd_time, int depth);
    return time_before(cmd_time, time_out + TIME_W'(LANES * depth));
  endfunction

  // Sample on the lane port in the next cycle or earlier
  function automatic logic port_next(logic [TIME_W-1:0] cmd_time);
    return time_before(cmd_time, time_out + TIME_W'(2 * LANES));
  endfunction

  function automatic logic [LANE_W-1:0] lane_of(logic [TIME_W-1:0] cmd_time);
    return LANE_W'(cmd_time % TIME_W'(LANES));
  endfunction

  // Accepted commands still owed a tap, per type, in acceptance order.
  // The fronts are copied into registers so assertions see values from
  // before the edge.
  logic [TIME_W-1:0] owed[TYPES+1][$];
  logic [TYPES:0] front_valid;
  logic [TIME_W-1:0] front_time[TYPES+1];
  int owed_count;
  int push_age;

  // Accepted commands whose sample has not reached the lane port, per type.
  // An entry leaves in the cycle before its sample is on the port, so the
  // registered count in a restart cycle holds exactly the samples from the
  // load cycle on.
  logic [TIME_W-1:0] ahead[TYPES][$];
  int ahead_count;

  function automatic logic fire_ok(int list, logic [LANE_W-1:0] lane);
    return front_valid[list] && in_window(front_time[list], depth_of(list)) &&
        lane == lane_of(front_time[list]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int list = 0; list <= TYPES; list++) owed[list].delete();
      front_valid <= '0;
      for (int list = 0; list <= TYPES; list++) front_time[list] <= '0;
      for (int kind = 0; kind < TYPES; kind++) ahead[kind].delete();
      owed_count  <= 0;
      ahead_count <= 0;
      push_age    <= 0;
    end else begin
      if (time_restart) begin
        for (int list = 0; list <= TYPES; list++) owed[list].delete();
        for (int kind = 0; kind < TYPES; kind++) ahead[kind].delete();
      end else begin
        if (seq_swap_reject) begin
          automatic logic [TIME_W-1:0] kept[$];
          foreach (ahead[HK_CMD_SWAP][entry]) begin
            if (ahead[HK_CMD_SWAP][entry] != owed[WAIT_SWAP][0])
              kept.push_back(ahead[HK_CMD_SWAP][entry]);
          end
          ahead[HK_CMD_SWAP] = kept;
        end
        for (int kind = 0; kind < TYPES; kind++) begin
          repeat (ahead[kind].size()) begin
            if (port_next(ahead[kind][0])) void'(ahead[kind].pop_front());
          end
        end
        if (push_accept) ahead[reg_cmd_type].push_back(reg_cmd_time);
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
        front_time[list]  <= owed[list].size() != 0 ? owed[list][0] : '0;
      end
      owed_count <= owed[0].size() + owed[1].size() + owed[2].size() + owed[3].size() + owed[4].size();
      ahead_count <= ahead[0].size() + ahead[1].size() + ahead[2].size() + ahead[3].size() +
          ahead[4].size();
      if (reg_cmd_push) push_age <= 1;
      else if (seq_push_done) push_age <= 0;
      else if (push_age != 0) push_age <= push_age + 1;
    end
  end

  // Write-time checks on the reference's own last accepted times and queue.
  // A push in the two cycles after a load is decided one cycle later, on the
  // outcome of its own cycle. The outcome is {full, spacing, order, late, error}.
  localparam int POP_LIMIT = LANES * (HK_D_CMD + HK_PREWIN_CYC);

  logic ref_last_valid;
  logic [TIME_W-1:0] ref_last_time;
  logic [TYPES-1:0] ref_kind_valid;
  logic [TIME_W-1:0] ref_kind_time[TYPES];
  logic [TIME_W-1:0] ref_queue[$];
  int ref_level;
  logic [1:0] recent_load;
  logic slow_q;
  logic [4:0] slow_expect;
  logic slow_untaken;
  logic decided_q;
  logic [4:0] decided_expect;
  logic decided_untaken;

  function automatic logic [4:0] outcome_now();
    if (!TAKEN[reg_cmd_type] || (reg_cmd_type == 3'(HK_CMD_DITHER) && reg_cmd_arg0[7:4] > 4'd11))
      return 5'b00001;
    if (time_before(reg_cmd_time, time_out + TIME_W'(HK_MIN_LEAD))) return 5'b00011;
    if (ref_last_valid && time_before(reg_cmd_time, ref_last_time)) return 5'b00101;
    if (ref_kind_valid[reg_cmd_type] && time_before(
            reg_cmd_time, ref_kind_time[reg_cmd_type] + TIME_W'(HK_SPACING)
        ))
      return 5'b01001;
    if (ref_queue.size() >= QDEPTH) return 5'b10001;
    return 5'b00000;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_last_valid <= 1'b0;
      ref_kind_valid <= '0;
      ref_queue.delete();
      ref_level       <= 0;
      recent_load     <= 2'b11;
      slow_q          <= 1'b0;
      slow_expect     <= 5'b00000;
      slow_untaken    <= 1'b0;
      decided_q       <= 1'b0;
      decided_expect  <= 5'b00000;
      decided_untaken <= 1'b0;
    end else begin
      logic [4:0] expect_now;
      logic decide;
      logic [4:0] decide_expect;
      expect_now    = outcome_now();
      decide        = (reg_cmd_push && recent_load == 2'b00) || slow_q;
      decide_expect = slow_q ? slow_expect : expect_now;
      if (time_restart) begin
        ref_last_valid <= 1'b0;
        ref_kind_valid <= '0;
        ref_queue.delete();
      end else begin
        if (ref_queue.size() != 0 && time_before(ref_queue[0], time_out + TIME_W'(POP_LIMIT)))
          void'(ref_queue.pop_front());
        if (decide && decide_expect == 5'b00000) begin
          ref_last_valid <= 1'b1;
          ref_last_time <= reg_cmd_time;
          ref_kind_valid[reg_cmd_type] <= 1'b1;
          ref_kind_time[reg_cmd_type] <= reg_cmd_time;
          ref_queue.push_back(reg_cmd_time);
        end
      end
      ref_level       <= ref_queue.size();
      recent_load     <= {recent_load[0], time_restart};
      slow_q          <= reg_cmd_push && recent_load != 2'b00;
      slow_expect     <= expect_now;
      slow_untaken    <= !TAKEN[reg_cmd_type];
      decided_q       <= decide;
      decided_expect  <= decide_expect;
      decided_untaken <= slow_q ? slow_untaken : !TAKEN[reg_cmd_type];
    end
  end

  a_push_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_done == decided_q &&
      (!decided_q || {seq_rej_full, seq_rej_spacing, seq_rej_order, seq_rej_late, seq_push_error} ==
      decided_expect));
  a_level_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(seq_level) + int'(seq_wr_valid_s1) == ref_level);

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
  assert property (@(posedge clk) disable iff (!rst_n) seq_level <= 6'(QDEPTH));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry + 1 < QDEPTH; entry++) begin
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
      seq_flush_inc == (time_restart ? 6'(ahead_count + int'(push_accept) - int'(seq_swap_reject)) : 6'd0));
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_swap_pending == (front_valid[WAIT_SWAP] || front_valid[POST_SWAP]));
  a_taps_quiet_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |->
      !(seq_rt_valid || seq_gain_valid || seq_swap_valid || seq_mute_valid || seq_dith_valid));

  // A type the queue does not take is refused and never staged, and its
  // outputs stay at zero
  logic untaken_quiet;

  always_comb begin
    untaken_quiet = 1'b1;
    if (!SEQ_TYPES[HK_CMD_RETUNE]) begin
      untaken_quiet &= !seq_rt_valid && !seq_rt_valid_next && seq_rt_lane == '0 &&
          seq_rt_ftw == '0 && seq_rt_pword == '0 && !seq_rt_preset;
    end
    if (!SEQ_TYPES[HK_CMD_GAIN]) begin
      untaken_quiet &= !seq_gain_valid && !seq_gain_valid_next && seq_gain_lane == '0 &&
          seq_gain_value == '0;
    end
    if (!SEQ_TYPES[HK_CMD_SWAP]) begin
      untaken_quiet &= !seq_swap_valid && !seq_swap_reject && !seq_swap_done &&
          !seq_swap_pending && seq_swap_lane == '0;
    end
    if (!SEQ_TYPES[HK_CMD_MUTE])
      untaken_quiet &= !seq_mute_valid && seq_mute_lane == '0 && !seq_mute_on;
    if (!SEQ_TYPES[HK_CMD_DITHER]) begin
      untaken_quiet &= !seq_dith_valid && seq_dith_lane == '0 && !seq_dith_enable &&
          seq_dith_level == '0;
    end
  end

  a_untaken_refused :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_done && decided_untaken |->
      seq_push_error && !(seq_rej_late || seq_rej_order || seq_rej_spacing || seq_rej_full));
  a_untaken_never_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_valid & ~SEQ_TYPES) == '0 && (!seq_wr_valid_s1 || TAKEN[seq_wr_type_s1]));
  a_untaken_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) untaken_quiet);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (entry < int'(seq_level))
          a_untaken_not_queued :
          assert (TAKEN[queue_type[entry]])
          else $error("queue entry %0d holds type %0d", entry, queue_type[entry]);
      end
    end
  end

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

  // Cover points
  c_rej_late :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rej_late);
  c_rej_order :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rej_order);
  c_rej_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rej_spacing);
  c_rej_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rej_full);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_level == 6'(HK_QDEPTH));
  c_swap_reject :
  cover property (@(posedge clk) disable iff (!rst_n) seq_swap_reject);
  c_sync_queued :
  cover property (@(posedge clk) disable iff (!rst_n) time_restart && seq_level != 6'd0);
  c_sync_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) time_restart && owed_count > int'(seq_level));
  c_sync_swap_pending :
  cover property (@(posedge clk) disable iff (!rst_n) time_restart && seq_swap_pending);
  c_sync_applied :
  cover property (@(posedge clk) disable iff (!rst_n) time_restart && ahead_count > owed_count);
  if (SEQ_TYPES != 5'b11111) begin : g_untaken_covers
    c_untaken_refused :
    cover property (@(posedge clk) disable iff (!rst_n) seq_push_done && decided_untaken &&
        reg_cmd_type <= 3'(HK_CMD_DITHER));
  end

  if (LANES > 1) begin : g_lane_covers
    c_retune_last_lane :
    cover property (@(posedge clk) disable iff (!rst_n)
        seq_rt_valid && seq_rt_lane == LANE_W'(LANES - 1));
  end

endmodule
