// Timed command sequencer. We compare a push against its lead, order and spacing limits in the
// cycle before it arrives, so the push cycle only combines flags. An accepted command enters a
// shift queue whose entry 0 is the head, moves to the staging register of its type once due and
// applies at the command stage, and the later taps run from small per-type countdowns. A restart
// drops everything and reports how many commands it dropped. SEQ_TYPES selects the types the
// queue takes, and a push of any other type is refused like an unknown type.
module hk_seq (
    clk,
    rst_n,
    time_out,
    time_cmd,
    time_restart_early,
    reg_cmd_push,
    reg_cmd_type,
    reg_cmd_time,
    reg_cmd_arg0,
    reg_cmd_arg1,
    reg_ready,
    seq_push_done,
    seq_push_error,
    seq_rej_late,
    seq_rej_order,
    seq_rej_spacing,
    seq_rej_full,
    seq_level,
    seq_swap_pending,
    seq_swap_reject,
    seq_swap_done,
    seq_flush_inc,
    seq_rt_valid,
    seq_rt_lane,
    seq_rt_ftw,
    seq_rt_pword,
    seq_rt_preset,
    seq_gain_valid,
    seq_gain_lane,
    seq_gain_value,
    seq_rt_valid_next,
    seq_rt_lane_next,
    seq_rt_ftw_next,
    seq_rt_pword_next,
    seq_rt_preset_next,
    seq_gain_valid_next,
    seq_gain_lane_next,
    seq_gain_value_next,
    seq_swap_valid,
    seq_swap_lane,
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    seq_mute_valid,
    seq_mute_lane,
    seq_mute_on
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, most names belong to other units
  `include "hk_defs.vh"
  `include "hk_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Samples per cycle, and a queue depth and time width that only the formal proof reduces
  parameter integer LANES = HK_LANES;
  parameter integer SEQ_QDEPTH = HK_QDEPTH;
  parameter integer SEQ_TIME_W = HK_TIME_W;

  // Command types the queue takes, one bit per code
  parameter [HK_CMD_CODES-1:0] SEQ_TYPES = HK_CMD_TYPES_ALL;

  localparam integer TIME_ORDER_W = SEQ_TIME_W;

  // Type bits that a taken code can set
  function [HK_CMD_TYPE_W-1:0] type_bits;
    input [HK_CMD_CODES-1:0] types;
    integer code;
    begin
      type_bits = {HK_CMD_TYPE_W{1'b0}};
      for (code = 0; code < HK_CMD_CODES; code = code + 1) begin
        if (types[code]) type_bits = type_bits | code[HK_CMD_TYPE_W-1:0];
      end
    end
  endfunction

  `include "hk_time_order.vh"

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam [LANE_W-1:0] LANE_MASK = LANES[LANE_W-1:0] - 1'b1;
  localparam integer DITH_LEVEL_W = 4;
  localparam [SEQ_TIME_W-1:0] LEAD_AHEAD = time_samples(HK_MIN_LEAD + 2 * LANES);
  localparam [SEQ_TIME_W-1:0] LEAD_PREV = time_samples(HK_MIN_LEAD);
  localparam [SEQ_TIME_W-1:0] POP_AHEAD = time_samples(LANES * (HK_SEQ_POP_AHEAD_CYC + 1));
  localparam [SEQ_TIME_W-1:LANE_SHIFT] CMD_NEXT_BLOCKS = 2;
  localparam [SEQ_TIME_W-1:0] SPACING = time_samples(HK_SPACING);
  localparam [HK_CMD_TYPE_W-1:0] TYPE_BITS = type_bits(SEQ_TYPES);
  localparam [HK_QLEVEL_W-1:0] QUEUE_FULL = SEQ_QDEPTH[HK_QLEVEL_W-1:0];
  localparam [HK_QLEVEL_W-1:0] QUEUE_ONE = 1;
  localparam [HK_CMD_TYPE_W-1:0] TYPE_RETUNE = HK_CMD_RETUNE[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_GAIN = HK_CMD_GAIN[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_SWAP = HK_CMD_SWAP[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_MUTE = HK_CMD_MUTE[HK_CMD_TYPE_W-1:0];
  localparam [HK_CMD_TYPE_W-1:0] TYPE_DITHER = HK_CMD_DITHER[HK_CMD_TYPE_W-1:0];
  localparam [DITH_LEVEL_W-1:0] DITH_LEVEL_MAX = HK_SEQ_DITH_LEVEL_MAX[DITH_LEVEL_W-1:0];
  localparam [HK_SEQ_COUNT_W-1:0] SWAP_FLY_LOAD = HK_SEQ_SWAP_TAP_CYC[HK_SEQ_COUNT_W-1:0] - 2;
  localparam [HK_SEQ_COUNT_W-1:0] SWAP_POST_LOAD = HK_SEQ_SWAP_DONE_CYC[HK_SEQ_COUNT_W-1:0]
      - HK_SEQ_SWAP_TAP_CYC[HK_SEQ_COUNT_W-1:0] - 1;
  localparam [HK_SEQ_COUNT_W-1:0] DITH_FLY_LOAD = HK_SEQ_DITH_TAP_CYC[HK_SEQ_COUNT_W-1:0] - 1;
  localparam [HK_SEQ_COUNT_W-1:0] MUTE_FLY_LOAD = HK_SEQ_MUTE_TAP_CYC[HK_SEQ_COUNT_W-1:0] - 1;
  localparam [HK_SEQ_COUNT_W-1:0] CMD_AFTER_LOAD = HK_D_CMD[HK_SEQ_COUNT_W-1:0] - 2;
  localparam [HK_SEQ_COUNT_W-1:0] DITH_AFTER_LOAD = HK_D_DITH[HK_SEQ_COUNT_W-1:0] - 2;
  localparam [HK_SEQ_COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [HK_SEQ_SWAP_W-1:0] SWAP_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [SEQ_TIME_W-1:0] time_out;
  /* verilator lint_off UNUSEDSIGNAL */  // stage times are multiples of LANES
  input wire [SEQ_TIME_W-1:0] time_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire time_restart_early;
  input wire reg_cmd_push;
  input wire [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  input wire [SEQ_TIME_W-1:0] reg_cmd_time;
  input wire [HK_SEQ_ARG0_W-1:0] reg_cmd_arg0;
  /* verilator lint_off UNUSEDSIGNAL */  // ARG1 bits above the phase reset are reserved
  input wire [HK_SEQ_ARG0_W-1:0] reg_cmd_arg1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_ready;
  output reg seq_push_done;
  output reg seq_push_error;
  output reg seq_rej_late;
  output reg seq_rej_order;
  output reg seq_rej_spacing;
  output reg seq_rej_full;
  output reg [HK_QLEVEL_W-1:0] seq_level;
  output wire seq_swap_pending;
  output wire seq_swap_reject;
  output wire seq_swap_done;
  output wire [HK_QLEVEL_W-1:0] seq_flush_inc;
  output wire seq_rt_valid;
  output reg [LANE_W-1:0] seq_rt_lane;
  output reg [HK_FTW_W-1:0] seq_rt_ftw;
  output reg [HK_PWORD_W-1:0] seq_rt_pword;
  output reg seq_rt_preset;
  output wire seq_gain_valid;
  output reg [LANE_W-1:0] seq_gain_lane;
  output reg [HK_GAIN_W-1:0] seq_gain_value;
  output wire seq_rt_valid_next;
  output wire [LANE_W-1:0] seq_rt_lane_next;
  output wire [HK_FTW_W-1:0] seq_rt_ftw_next;
  output wire [HK_PWORD_W-1:0] seq_rt_pword_next;
  output wire seq_rt_preset_next;
  output wire seq_gain_valid_next;
  output wire [LANE_W-1:0] seq_gain_lane_next;
  output wire [HK_GAIN_W-1:0] seq_gain_value_next;
  output wire seq_swap_valid;
  output reg [LANE_W-1:0] seq_swap_lane;
  output wire seq_dith_valid;
  output reg [LANE_W-1:0] seq_dith_lane;
  output reg seq_dith_enable;
  output reg [DITH_LEVEL_W-1:0] seq_dith_level;
  output wire seq_mute_valid;
  output reg [LANE_W-1:0] seq_mute_lane;
  output reg seq_mute_on;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  integer type_index;

  // Stage times for the next cycle
  // Each register is one add on a time input, and each is wrong for a cycle
  // or two after a load or a reset. The queue and staging are empty then, and
  // pushes take the slow path.
  reg [SEQ_TIME_W-1:0] seq_lead_ahead;
  reg [SEQ_TIME_W-1:0] seq_lead_prev;
  reg [SEQ_TIME_W-1:0] seq_pop_limit;
  reg [SEQ_TIME_W-1:LANE_SHIFT] seq_cmd_next;
  reg seq_load_cycle;
  reg seq_load_cycle_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lead_ahead    <= {SEQ_TIME_W{1'b0}};
      seq_lead_prev     <= {SEQ_TIME_W{1'b0}};
      seq_pop_limit     <= {SEQ_TIME_W{1'b0}};
      seq_cmd_next      <= {(SEQ_TIME_W - LANE_SHIFT) {1'b0}};
      seq_load_cycle    <= 1'b1;
      seq_load_cycle_d1 <= 1'b1;
    end else begin
      seq_lead_ahead    <= time_out + LEAD_AHEAD;
      seq_lead_prev     <= time_out + LEAD_PREV;
      seq_pop_limit     <= time_out + POP_AHEAD;
      seq_cmd_next      <= time_cmd[SEQ_TIME_W-1:LANE_SHIFT] + CMD_NEXT_BLOCKS;
      seq_load_cycle    <= time_restart;
      seq_load_cycle_d1 <= seq_load_cycle;
    end
  end

  // Write-time checks
  // The time and argument fields are stable from the cycle before the push,
  // so the compares run a cycle early and the push cycle only combines flags.
  // That keeps seq_flush_inc short. A push in the two cycles after a load
  // compares against the lead of its own cycle one cycle later instead.
  reg seq_last_valid;
  reg [SEQ_TIME_W-1:0] seq_last_time;
  reg [HK_SEQ_TYPES-1:0] seq_next_valid;
  reg [SEQ_TIME_W-1:0] seq_next_time[0:HK_SEQ_TYPES-1];
  reg pre_late_q;
  reg pre_order_q;
  reg [HK_SEQ_TYPES-1:0] pre_spacing_q;
  reg push_slow_q;
  reg seq_wr_valid_s1;
  reg [HK_CMD_TYPE_W-1:0] seq_wr_type_s1;
  reg [SEQ_TIME_W-1:0] seq_wr_time_s1;
  reg [HK_SEQ_ARG0_W-1:0] seq_wr_arg0_s1;
  reg [HK_SEQ_ARG1_W-1:0] seq_wr_arg1_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_late_q    <= 1'b0;
      pre_order_q   <= 1'b0;
      pre_spacing_q <= {HK_SEQ_TYPES{1'b0}};
    end else begin
      pre_late_q  <= time_before(reg_cmd_time, seq_lead_ahead);
      pre_order_q <= seq_last_valid & time_before(reg_cmd_time, seq_last_time);
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        pre_spacing_q[type_index] <= SEQ_TYPES[type_index] & seq_next_valid[type_index] &
            time_before(reg_cmd_time, seq_next_time[type_index]);
      end
    end
  end

  wire push_fast = reg_cmd_push & ~seq_load_cycle & ~seq_load_cycle_d1;
  wire check_now = push_fast | push_slow_q;
  wire [DITH_LEVEL_W-1:0] check_dith_level = reg_cmd_arg0[7:4];

  reg check_spacing;
  reg check_taken;

  always @(*) begin
    check_spacing = 1'b0;
    check_taken   = 1'b0;
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      if (reg_cmd_type == type_index[HK_CMD_TYPE_W-1:0]) begin
        check_spacing = pre_spacing_q[type_index];
        check_taken   = SEQ_TYPES[type_index];
      end
    end
  end

  wire check_bad = ~check_taken |
                   ((reg_cmd_type == TYPE_DITHER) & (check_dith_level > DITH_LEVEL_MAX));
  wire check_late = push_slow_q ? time_before(reg_cmd_time, seq_lead_prev) : pre_late_q;
  wire check_full = (seq_level == QUEUE_FULL) |
                    (seq_wr_valid_s1 & (seq_level == QUEUE_FULL - QUEUE_ONE));

  wire fail_late = ~check_bad & check_late;
  wire fail_order = ~check_bad & ~check_late & pre_order_q;
  wire fail_spacing = ~check_bad & ~check_late & ~pre_order_q & check_spacing;
  wire fail_full = ~check_bad & ~check_late & ~pre_order_q & ~check_spacing & check_full;
  wire check_pass = ~check_bad & ~check_late & ~pre_order_q & ~check_spacing & ~check_full;
  wire push_accept = check_now & check_pass;
  wire push_keep = push_accept & ~time_restart;

  // A slow push never meets a restart, so the flush count takes the fast one only.
  // Its type checks are formed from registers, and reg_cmd_type only selects
  // one of them, which keeps the path from the write data to seq_flush_inc short.
  reg [HK_SEQ_TYPES-1:0] fast_type_pass;
  reg fast_check_pass;

  always @(*) begin
    fast_check_pass = 1'b0;
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      fast_type_pass[type_index] = SEQ_TYPES[type_index] & ~pre_spacing_q[type_index] &
          ~((type_index[HK_CMD_TYPE_W-1:0] == TYPE_DITHER) & (check_dith_level > DITH_LEVEL_MAX));
      if (reg_cmd_type == type_index[HK_CMD_TYPE_W-1:0]) begin
        fast_check_pass = fast_type_pass[type_index];
      end
    end
  end

  wire push_fast_accept = push_fast & fast_check_pass & ~pre_late_q & ~pre_order_q & ~check_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_slow_q     <= 1'b0;
      seq_push_done   <= 1'b0;
      seq_push_error  <= 1'b0;
      seq_rej_late    <= 1'b0;
      seq_rej_order   <= 1'b0;
      seq_rej_spacing <= 1'b0;
      seq_rej_full    <= 1'b0;
    end else begin
      push_slow_q     <= reg_cmd_push & (seq_load_cycle | seq_load_cycle_d1);
      seq_push_done   <= check_now;
      seq_push_error  <= check_now & ~check_pass;
      seq_rej_late    <= check_now & fail_late;
      seq_rej_order   <= check_now & fail_order;
      seq_rej_spacing <= check_now & fail_spacing;
      seq_rej_full    <= check_now & fail_full;
    end
  end

  // Last accepted times
  // Only the valid bits clear on a restart. A time is read only under its
  // valid bit, so it loads on every accepted push, also in a restart cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_last_valid <= 1'b0;
      seq_next_valid <= {HK_SEQ_TYPES{1'b0}};
    end else if (time_restart) begin
      seq_last_valid <= 1'b0;
      seq_next_valid <= {HK_SEQ_TYPES{1'b0}};
    end else if (push_accept) begin
      seq_last_valid <= 1'b1;
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        if (reg_cmd_type == type_index[HK_CMD_TYPE_W-1:0]) seq_next_valid[type_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_last_time <= {SEQ_TIME_W{1'b0}};
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        seq_next_time[type_index] <= {SEQ_TIME_W{1'b0}};
      end
    end else if (push_accept) begin
      seq_last_time <= reg_cmd_time;
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        if (reg_cmd_type == type_index[HK_CMD_TYPE_W-1:0]) begin
          seq_next_time[type_index] <= reg_cmd_time + SPACING;
        end
      end
    end
  end

  // Write stage
  // We store only the type bits that a taken code can set, so a queue that
  // takes fewer types keeps a narrower type field.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wr_valid_s1 <= 1'b0;
      seq_wr_type_s1  <= {HK_CMD_TYPE_W{1'b0}};
      seq_wr_time_s1  <= {SEQ_TIME_W{1'b0}};
      seq_wr_arg0_s1  <= {HK_SEQ_ARG0_W{1'b0}};
      seq_wr_arg1_s1  <= {HK_SEQ_ARG1_W{1'b0}};
    end else begin
      seq_wr_valid_s1 <= push_keep;
      if (push_accept) begin
        seq_wr_type_s1 <= reg_cmd_type & TYPE_BITS;
        seq_wr_time_s1 <= reg_cmd_time;
        seq_wr_arg0_s1 <= reg_cmd_arg0;
        seq_wr_arg1_s1 <= reg_cmd_arg1[HK_SEQ_ARG1_W-1:0];
      end
    end
  end

  // Queue
  reg [HK_CMD_TYPE_W-1:0] queue_type[0:SEQ_QDEPTH-1];
  reg [SEQ_TIME_W-1:0] queue_time[0:SEQ_QDEPTH-1];
  reg [HK_SEQ_ARG0_W-1:0] queue_arg0[0:SEQ_QDEPTH-1];
  reg [HK_SEQ_ARG1_W-1:0] queue_arg1[0:SEQ_QDEPTH-1];
  reg [HK_SEQ_TYPES-1:0] stage_valid;

  reg head_stage_busy;

  always @(*) begin
    head_stage_busy = 1'b0;
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      if (queue_type[0] == type_index[HK_CMD_TYPE_W-1:0]) head_stage_busy = stage_valid[type_index];
    end
  end

  // The queue entries take no restart. The level and the staging valid bits
  // clear on it, so whatever a restart cycle writes or shifts is never read.
  wire queue_write = seq_wr_valid_s1;
  wire head_due = time_before(queue_time[0], seq_pop_limit);
  wire queue_pop = (seq_level != {HK_QLEVEL_W{1'b0}}) & head_due & ~head_stage_busy;

  genvar entry;
  generate
    for (entry = 0; entry < SEQ_QDEPTH; entry = entry + 1) begin : g_queue
      wire at_tail = seq_level == entry[HK_QLEVEL_W-1:0];
      wire below_tail = seq_level == entry[HK_QLEVEL_W-1:0] + QUEUE_ONE;
      wire write_here = queue_write & (queue_pop ? below_tail : at_tail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_type[entry] <= {HK_CMD_TYPE_W{1'b0}};
          queue_time[entry] <= {SEQ_TIME_W{1'b0}};
          queue_arg0[entry] <= {HK_SEQ_ARG0_W{1'b0}};
          queue_arg1[entry] <= {HK_SEQ_ARG1_W{1'b0}};
        end else if (write_here) begin
          queue_type[entry] <= seq_wr_type_s1;
          queue_time[entry] <= seq_wr_time_s1;
          queue_arg0[entry] <= seq_wr_arg0_s1;
          queue_arg1[entry] <= seq_wr_arg1_s1;
        end else if (queue_pop) begin
          if (entry < SEQ_QDEPTH - 1) begin
            queue_type[entry] <= queue_type[entry+1];
            queue_time[entry] <= queue_time[entry+1];
            queue_arg0[entry] <= queue_arg0[entry+1];
            queue_arg1[entry] <= queue_arg1[entry+1];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_level <= {HK_QLEVEL_W{1'b0}};
    end else if (time_restart) begin
      seq_level <= {HK_QLEVEL_W{1'b0}};
    end else if (queue_write & ~queue_pop) begin
      seq_level <= seq_level + QUEUE_ONE;
    end else if (queue_pop & ~queue_write) begin
      seq_level <= seq_level - QUEUE_ONE;
    end
  end

  // Staging
  // A type the queue does not take keeps its valid bit at zero, so synthesis
  // removes its staging register, its taps and their outputs.
  reg [SEQ_TIME_W-1:0] stage_time[0:HK_SEQ_TYPES-1];
  reg [HK_SEQ_ARG0_W-1:0] stage_arg0[0:HK_SEQ_TYPES-1];
  reg [HK_SEQ_ARG1_W-1:0] stage_arg1[0:HK_SEQ_TYPES-1];
  reg [HK_SEQ_TYPES-1:0] stage_match;

  always @(*) begin
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      stage_match[type_index] = stage_valid[type_index] &
          (stage_time[type_index][SEQ_TIME_W-1:LANE_SHIFT] == seq_cmd_next[SEQ_TIME_W-1:LANE_SHIFT]);
    end
  end

  reg [HK_SEQ_TYPES-1:0] stage_load;

  always @(*) begin
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      stage_load[type_index] = SEQ_TYPES[type_index] & queue_pop &
          (queue_type[0] == type_index[HK_CMD_TYPE_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {HK_SEQ_TYPES{1'b0}};
    end else if (time_restart) begin
      stage_valid <= {HK_SEQ_TYPES{1'b0}};
    end else begin
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        stage_valid[type_index] <= SEQ_TYPES[type_index] &
            (stage_load[type_index] | (stage_valid[type_index] & ~stage_match[type_index]));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        stage_time[type_index] <= {SEQ_TIME_W{1'b0}};
        stage_arg0[type_index] <= {HK_SEQ_ARG0_W{1'b0}};
        stage_arg1[type_index] <= {HK_SEQ_ARG1_W{1'b0}};
      end
    end else begin
      for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
        if (stage_load[type_index]) begin
          stage_time[type_index] <= queue_time[0];
          stage_arg0[type_index] <= queue_arg0[0];
          stage_arg1[type_index] <= queue_arg1[0];
        end
      end
    end
  end

  // Command stage taps
  // The retune and gain taps also go out one cycle early, without the restart
  // of the tap cycle, and hk_nco registers them.
  reg rt_tap_q;
  reg gain_tap_q;
  reg swap_check_q;

  assign seq_rt_valid_next   = stage_match[TYPE_RETUNE] & ~time_restart;
  assign seq_rt_lane_next    = stage_time[TYPE_RETUNE][LANE_W-1:0] & LANE_MASK;
  assign seq_rt_ftw_next     = stage_arg0[TYPE_RETUNE][HK_FTW_W-1:0];
  assign seq_rt_pword_next   = stage_arg1[TYPE_RETUNE][HK_PWORD_W-1:0];
  assign seq_rt_preset_next  = stage_arg1[TYPE_RETUNE][HK_PWORD_W];
  assign seq_gain_valid_next = stage_match[TYPE_GAIN] & ~time_restart;
  assign seq_gain_lane_next  = stage_time[TYPE_GAIN][LANE_W-1:0] & LANE_MASK;
  assign seq_gain_value_next = stage_arg0[TYPE_GAIN][HK_GAIN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_tap_q       <= 1'b0;
      gain_tap_q     <= 1'b0;
      swap_check_q   <= 1'b0;
      seq_rt_lane    <= {LANE_W{1'b0}};
      seq_rt_ftw     <= {HK_FTW_W{1'b0}};
      seq_rt_pword   <= {HK_PWORD_W{1'b0}};
      seq_rt_preset  <= 1'b0;
      seq_gain_lane  <= {LANE_W{1'b0}};
      seq_gain_value <= {HK_GAIN_W{1'b0}};
      seq_swap_lane  <= {LANE_W{1'b0}};
    end else begin
      rt_tap_q     <= seq_rt_valid_next;
      gain_tap_q   <= seq_gain_valid_next;
      swap_check_q <= stage_match[TYPE_SWAP] & ~time_restart;
      if (stage_match[TYPE_RETUNE]) begin
        seq_rt_lane   <= seq_rt_lane_next;
        seq_rt_ftw    <= seq_rt_ftw_next;
        seq_rt_pword  <= seq_rt_pword_next;
        seq_rt_preset <= seq_rt_preset_next;
      end
      if (stage_match[TYPE_GAIN]) begin
        seq_gain_lane  <= seq_gain_lane_next;
        seq_gain_value <= seq_gain_value_next;
      end
      if (stage_match[TYPE_SWAP]) begin
        seq_swap_lane <= stage_time[TYPE_SWAP][LANE_W-1:0] & LANE_MASK;
      end
    end
  end

  // Bank swap travel
  // The swap is checked against reg_ready in its command stage cycle, also
  // in a restart cycle, so a swap refused there is rejected and not flushed.
  // An accepted swap counts down to the x-term tap and on to the lane port.
  reg swap_fly_q;
  reg swap_post_q;
  reg [HK_SEQ_COUNT_W-1:0] swap_count;
  reg swap_tap_q;
  reg swap_done_q;

  assign seq_swap_reject = swap_check_q & ~reg_ready;

  wire swap_start = swap_check_q & reg_ready;
  wire swap_fly_end = swap_fly_q & (swap_count == COUNT_ZERO);
  wire swap_post_end = swap_post_q & (swap_count == COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_fly_q  <= 1'b0;
      swap_post_q <= 1'b0;
      swap_tap_q  <= 1'b0;
      swap_done_q <= 1'b0;
    end else if (time_restart) begin
      swap_fly_q  <= 1'b0;
      swap_post_q <= 1'b0;
      swap_tap_q  <= 1'b0;
      swap_done_q <= 1'b0;
    end else begin
      swap_tap_q  <= swap_fly_end;
      swap_done_q <= swap_post_end;
      if (swap_start) begin
        swap_fly_q <= 1'b1;
      end else if (swap_fly_end) begin
        swap_fly_q  <= 1'b0;
        swap_post_q <= 1'b1;
      end else if (swap_post_end) begin
        swap_post_q <= 1'b0;
      end
    end
  end

  // The countdowns take no restart, because they are read only under their
  // flags. The same holds for mute and dither below.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_count <= COUNT_ZERO;
    end else if (swap_start) begin
      swap_count <= SWAP_FLY_LOAD;
    end else if (swap_fly_end) begin
      swap_count <= SWAP_POST_LOAD;
    end else if ((swap_fly_q | swap_post_q) & ~swap_post_end) begin
      swap_count <= swap_count - 1'b1;
    end
  end

  // Swaps accepted and not yet rejected, flushed or at the lane port
  reg [HK_SEQ_SWAP_W-1:0] swap_live;
  wire swap_enter = SEQ_TYPES[HK_CMD_SWAP] & push_keep & (reg_cmd_type == TYPE_SWAP);
  wire swap_leave = seq_swap_reject | swap_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_live <= {HK_SEQ_SWAP_W{1'b0}};
    end else if (time_restart) begin
      swap_live <= {HK_SEQ_SWAP_W{1'b0}};
    end else if (swap_enter & ~swap_leave) begin
      swap_live <= swap_live + SWAP_ONE;
    end else if (swap_leave & ~swap_enter) begin
      swap_live <= swap_live - SWAP_ONE;
    end
  end

  assign seq_swap_pending = SEQ_TYPES[HK_CMD_SWAP] & (swap_live != {HK_SEQ_SWAP_W{1'b0}});

  // Mute and dither travel
  reg mute_fly_q;
  reg [HK_SEQ_COUNT_W-1:0] mute_count;
  reg mute_tap_q;
  reg dith_fly_q;
  reg [HK_SEQ_COUNT_W-1:0] dith_count;
  reg dith_tap_q;

  // The mute and dither ports still skip a restart cycle, so they hold the
  // last command through a sync.
  wire mute_start = stage_match[TYPE_MUTE];
  wire mute_fly_end = mute_fly_q & (mute_count == COUNT_ZERO);
  wire mute_port_load = mute_start & ~time_restart;
  wire dith_start = stage_match[TYPE_DITHER];
  wire dith_fly_end = dith_fly_q & (dith_count == COUNT_ZERO);
  wire dith_port_load = dith_start & ~time_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mute_fly_q <= 1'b0;
      mute_tap_q <= 1'b0;
      dith_fly_q <= 1'b0;
      dith_tap_q <= 1'b0;
    end else if (time_restart) begin
      mute_fly_q <= 1'b0;
      mute_tap_q <= 1'b0;
      dith_fly_q <= 1'b0;
      dith_tap_q <= 1'b0;
    end else begin
      mute_tap_q <= mute_fly_end;
      if (mute_start) mute_fly_q <= 1'b1;
      else if (mute_fly_end) mute_fly_q <= 1'b0;

      dith_tap_q <= dith_fly_end;
      if (dith_start) dith_fly_q <= 1'b1;
      else if (dith_fly_end) dith_fly_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mute_count <= COUNT_ZERO;
      dith_count <= COUNT_ZERO;
    end else begin
      if (mute_start) mute_count <= MUTE_FLY_LOAD;
      else if (mute_fly_q & ~mute_fly_end) mute_count <= mute_count - 1'b1;

      if (dith_start) dith_count <= DITH_FLY_LOAD;
      else if (dith_fly_q & ~dith_fly_end) dith_count <= dith_count - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_mute_lane   <= {LANE_W{1'b0}};
      seq_mute_on     <= 1'b0;
      seq_dith_lane   <= {LANE_W{1'b0}};
      seq_dith_enable <= 1'b0;
      seq_dith_level  <= {DITH_LEVEL_W{1'b0}};
    end else begin
      if (mute_port_load) begin
        seq_mute_lane <= stage_time[TYPE_MUTE][LANE_W-1:0] & LANE_MASK;
        seq_mute_on   <= stage_arg0[TYPE_MUTE][0];
      end
      if (dith_port_load) begin
        seq_dith_lane   <= stage_time[TYPE_DITHER][LANE_W-1:0] & LANE_MASK;
        seq_dith_enable <= stage_arg0[TYPE_DITHER][0];
        seq_dith_level  <= stage_arg0[TYPE_DITHER][7:4];
      end
    end
  end

  // Applied commands on their way to the lane port
  // A load undoes a retune, gain or dither that has applied at its stage
  // while its sample is still ahead of the lane port, and counts it as
  // flushed. These flags follow each one from its tap until that sample
  // reaches the lane port. Swaps use swap_post_q and mutes apply one cycle
  // ahead of the port, so neither needs one.
  reg rt_after_q;
  reg [HK_SEQ_COUNT_W-1:0] rt_after_count;
  reg gain_after_q;
  reg [HK_SEQ_COUNT_W-1:0] gain_after_count;
  reg dith_after_q;
  reg [HK_SEQ_COUNT_W-1:0] dith_after_count;

  wire rt_after_end = rt_after_q & (rt_after_count == COUNT_ZERO);
  wire gain_after_end = gain_after_q & (gain_after_count == COUNT_ZERO);
  wire dith_after_end = dith_after_q & (dith_after_count == COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_after_q   <= 1'b0;
      gain_after_q <= 1'b0;
      dith_after_q <= 1'b0;
    end else if (time_restart) begin
      rt_after_q   <= 1'b0;
      gain_after_q <= 1'b0;
      dith_after_q <= 1'b0;
    end else begin
      if (rt_tap_q) rt_after_q <= 1'b1;
      else if (rt_after_end) rt_after_q <= 1'b0;

      if (gain_tap_q) gain_after_q <= 1'b1;
      else if (gain_after_end) gain_after_q <= 1'b0;

      if (dith_tap_q) dith_after_q <= 1'b1;
      else if (dith_after_end) dith_after_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_after_count   <= COUNT_ZERO;
      gain_after_count <= COUNT_ZERO;
      dith_after_count <= COUNT_ZERO;
    end else begin
      if (rt_tap_q) rt_after_count <= CMD_AFTER_LOAD;
      else if (rt_after_q & ~rt_after_end) rt_after_count <= rt_after_count - 1'b1;

      if (gain_tap_q) gain_after_count <= CMD_AFTER_LOAD;
      else if (gain_after_q & ~gain_after_end) gain_after_count <= gain_after_count - 1'b1;

      if (dith_tap_q) dith_after_count <= DITH_AFTER_LOAD;
      else if (dith_after_q & ~dith_after_end) dith_after_count <= dith_after_count - 1'b1;
    end
  end

  // Tap outputs
  // A tap that falls in the restart cycle is withheld and counted as flushed,
  // because its sample reaches the lane port only after the load.
  assign seq_rt_valid   = rt_tap_q & ~time_restart;
  assign seq_gain_valid = gain_tap_q & ~time_restart;
  assign seq_swap_valid = swap_tap_q & ~time_restart;
  assign seq_swap_done  = swap_done_q;
  assign seq_dith_valid = dith_tap_q & ~time_restart;
  assign seq_mute_valid = mute_tap_q & ~time_restart;

  // Flush count
  reg [HK_QLEVEL_W-1:0] flush_other;

  always @(*) begin
    flush_other = {{(HK_QLEVEL_W - 1) {1'b0}}, seq_wr_valid_s1} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, rt_tap_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, rt_after_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, gain_tap_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, gain_after_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, swap_fly_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, swap_post_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, mute_fly_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, mute_tap_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, dith_fly_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, dith_tap_q} +
        {{(HK_QLEVEL_W - 1) {1'b0}}, dith_after_q};
    for (type_index = 0; type_index < HK_SEQ_TYPES; type_index = type_index + 1) begin
      flush_other = flush_other + {{(HK_QLEVEL_W - 1) {1'b0}}, stage_valid[type_index]};
    end
  end

  // The push term comes from the APB decode of this cycle and the swap term
  // from reg_ready, so the three possible counts are formed ahead of both and
  // the two terms only select one. That keeps the paths from paddr and from
  // reg_ready into the counters and flush interrupt of hk_reg short.
  wire flush_swap = swap_check_q & reg_ready;
  wire [HK_QLEVEL_W-1:0] flush_held = seq_level + flush_other;
  wire [HK_QLEVEL_W-1:0] flush_held_1 = flush_held + {{(HK_QLEVEL_W - 1) {1'b0}}, 1'b1};
  wire [HK_QLEVEL_W-1:0] flush_held_2 = flush_held + {{(HK_QLEVEL_W - 2) {1'b0}}, 2'd2};
  wire [HK_QLEVEL_W-1:0] flush_count = (push_fast_accept & flush_swap) ? flush_held_2 :
      (push_fast_accept | flush_swap) ? flush_held_1 : flush_held;

  assign seq_flush_inc = time_restart ? flush_count : {HK_QLEVEL_W{1'b0}};

endmodule
