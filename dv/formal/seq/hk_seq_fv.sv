// Formal harness of the command sequencer against a reference queue and one watched command
`include "hk_defs.vh"
`include "hk_seq_defs.vh"

module hk_seq_fv #(
    parameter int LANES = 4,
    parameter int QDEPTH = 4,
    parameter int TIME_W = 10,
    parameter logic [HK_CMD_CODES-1:0] SEQ_TYPES = HK_CMD_TYPES_ALL
) (
    input logic clk,
    input logic restart_request,
    input logic [TIME_W-1:0] load_value,
    input logic push_request,
    input logic field_request,
    input logic [2:0] type_in,
    input logic [TIME_W-1:0] time_in,
    input logic [31:0] arg0_in,
    input logic [31:0] arg1_in,
    input logic reg_ready,
    input logic watch_request
);

  localparam int TYPES = 5;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int COUNT_W = 4;
  localparam int LEVEL_W = 6;
  localparam int ARG1_W = HK_PWORD_W + 1;
  localparam int POP_LIMIT = LANES * (HK_D_CMD + HK_PREWIN_CYC);
  localparam int STAGE_LOW = LANES * (HK_D_CMD + 1);
  localparam int STAGE_HIGH = POP_LIMIT - LANES - 1;
  localparam int SWAP_LIST = TYPES;

  // Taken types over every 3-bit code
  localparam logic [7:0] TAKEN = 8'(SEQ_TYPES);

  // Signed distances with two bits to spare, so sums of a distance and a
  // small constant never wrap
  typedef logic signed [TIME_W+1:0] ahead_t;

  // Tap depth of each type
  function automatic int depth_of(logic [2:0] kind);
    case (kind)
      3'(HK_CMD_RETUNE), 3'(HK_CMD_GAIN): return HK_D_CMD;
      3'(HK_CMD_SWAP): return HK_D_XT;
      3'(HK_CMD_MUTE): return HK_D_DEC;
      default: return HK_D_DITH;
    endcase
  endfunction

  // Time order
  function automatic logic time_before(logic [TIME_W-1:0] time_a, logic [TIME_W-1:0] time_b);
    logic [TIME_W-1:0] difference = time_a - time_b;
    return difference[TIME_W-1];
  endfunction

  // Reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Timebase
  // Loads are at least four cycles apart, as the sync countdown of hk_time
  // makes them, and the loaded value is a multiple of LANES. The restart is
  // announced a cycle early, as hk_time gives it, and the load cycle is the
  // cycle after, when the sequencer's own copy of the restart is high.
  logic [TIME_W-1:0] time_out;
  logic [1:0] load_gap;
  logic time_restart;
  wire time_restart_early = restart_request && load_gap == 2'd3;
  wire [TIME_W-1:0] time_cmd = time_out + TIME_W'(LANES * HK_D_CMD);
  wire [TIME_W-1:0] load_aligned = load_value & ~TIME_W'(LANES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_out     <= '0;
      load_gap     <= 2'd0;
      time_restart <= 1'b0;
    end else begin
      time_out     <= time_restart ? load_aligned : time_out + TIME_W'(LANES);
      load_gap     <= time_restart_early ? 2'd0 : (load_gap == 2'd3 ? 2'd3 : load_gap + 2'd1);
      time_restart <= time_restart_early;
    end
  end

  // Samples from t_out to a time, in the time order
  function automatic ahead_t ahead(logic [TIME_W-1:0] cmd_time);
    logic [TIME_W-1:0] difference = cmd_time - time_out;
    return ahead_t'($signed(difference));
  endfunction

  // Time a at least gap samples after time b, both read from t_out
  function automatic logic spaced(logic [TIME_W-1:0] time_a, logic [TIME_W-1:0] time_b, int gap);
    return ahead(time_a) >= ahead(time_b) + ahead_t'(gap);
  endfunction

  // Command fields, written like the register block does
  logic [2:0] reg_cmd_type;
  logic [TIME_W-1:0] reg_cmd_time;
  logic [31:0] reg_cmd_arg0;
  logic [31:0] reg_cmd_arg1;
  logic fields_changed;
  logic push_busy;
  logic done_last;
  wire seq_push_done;

  wire push_allowed = !push_busy && !done_last && !fields_changed;
  wire reg_cmd_push = push_request && push_allowed && rst_n;
  wire field_write = field_request && !push_busy && !reg_cmd_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cmd_type   <= 3'd0;
      reg_cmd_time   <= '0;
      reg_cmd_arg0   <= 32'd0;
      reg_cmd_arg1   <= 32'd0;
      fields_changed <= 1'b0;
      push_busy      <= 1'b0;
      done_last      <= 1'b0;
    end else begin
      fields_changed <= field_write;
      if (field_write) begin
        reg_cmd_type <= type_in;
        reg_cmd_time <= time_in;
        reg_cmd_arg0 <= arg0_in;
        reg_cmd_arg1 <= arg1_in;
      end
      push_busy <= reg_cmd_push || (push_busy && !seq_push_done);
      done_last <= seq_push_done;
    end
  end

  // Sequencer
  wire seq_push_error;
  wire seq_rej_late;
  wire seq_rej_order;
  wire seq_rej_spacing;
  wire seq_rej_full;
  wire [LEVEL_W-1:0] seq_level;
  wire seq_swap_pending;
  wire seq_swap_reject;
  wire seq_swap_done;
  wire [LEVEL_W-1:0] seq_flush_inc;
  wire seq_rt_valid;
  wire [LANE_W-1:0] seq_rt_lane;
  wire [HK_FTW_W-1:0] seq_rt_ftw;
  wire [HK_PWORD_W-1:0] seq_rt_pword;
  wire seq_rt_preset;
  wire seq_gain_valid;
  wire [LANE_W-1:0] seq_gain_lane;
  wire [HK_GAIN_W-1:0] seq_gain_value;
  wire seq_swap_valid;
  wire [LANE_W-1:0] seq_swap_lane;
  wire seq_dith_valid;
  wire [LANE_W-1:0] seq_dith_lane;
  wire seq_dith_enable;
  wire [3:0] seq_dith_level;
  wire seq_mute_valid;
  wire [LANE_W-1:0] seq_mute_lane;
  wire seq_mute_on;

  hk_seq #(
      .LANES(LANES),
      .SEQ_QDEPTH(QDEPTH),
      .SEQ_TIME_W(TIME_W),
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
      .seq_rt_valid_next(),
      .seq_rt_lane_next(),
      .seq_rt_ftw_next(),
      .seq_rt_pword_next(),
      .seq_rt_preset_next(),
      .seq_gain_valid_next(),
      .seq_gain_lane_next(),
      .seq_gain_value_next(),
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

  // No command time in the wrapped lead band
  // A time between 2^(TIME_W-1) and 2^(TIME_W-1) + 127 samples after t_out
  // passes the lead check and still reads as before t_out. The head check
  // can then move it to staging at once, where it waits half a wrap for its
  // sample, so the invariants below do not hold for it and we leave it out.
  wire time_past = ahead(reg_cmd_time) < ahead_t'(0);
  wire time_lead_met = !time_before(reg_cmd_time, time_out + TIME_W'(HK_MIN_LEAD));

  always_comb begin
    if (reg_cmd_push) assume (!(time_past && time_lead_met));
  end

  // Write-time checks as the specification orders them
  logic last_valid;
  logic [TIME_W-1:0] last_time;
  logic [TYPES-1:0] kind_valid;
  logic [TIME_W-1:0] kind_time[TYPES];
  logic [TIME_W-1:0] fifo_time[QDEPTH];
  logic [2:0] fifo_type[QDEPTH];
  logic [LEVEL_W-1:0] fifo_count;

  wire type_legal = reg_cmd_type < 3'(TYPES);
  wire expect_untaken = !TAKEN[reg_cmd_type];
  wire expect_bad = expect_untaken ||
      (reg_cmd_type == 3'(HK_CMD_DITHER) && reg_cmd_arg0[7:4] > 4'd11);
  wire expect_late = time_before(reg_cmd_time, time_out + TIME_W'(HK_MIN_LEAD));
  wire expect_order = last_valid && time_before(reg_cmd_time, last_time);
  wire expect_spacing = type_legal && kind_valid[reg_cmd_type] && time_before(
      reg_cmd_time, kind_time[reg_cmd_type] + TIME_W'(HK_SPACING)
  );
  wire expect_full = fifo_count >= LEVEL_W'(QDEPTH);

  logic [4:0] expect_now;

  always_comb begin
    expect_now = 5'b00000;
    if (expect_bad) expect_now = 5'b00001;
    else if (expect_late) expect_now = 5'b00011;
    else if (expect_order) expect_now = 5'b00101;
    else if (expect_spacing) expect_now = 5'b01001;
    else if (expect_full) expect_now = 5'b10001;
  end

  // A push in the two cycles after a load is decided one cycle later, on
  // the outcome of its own cycle.
  logic [1:0] recent_load;
  logic slow_q;
  logic [4:0] slow_expect_q;
  logic slow_untaken_q;
  logic decided_q;
  logic [4:0] decided_expect_q;
  logic decided_untaken_q;

  wire push_slow = reg_cmd_push && recent_load != 2'b00;
  wire decide = (reg_cmd_push && !push_slow) || slow_q;
  wire [4:0] decide_expect = slow_q ? slow_expect_q : expect_now;
  wire accept = decide && decide_expect == 5'b00000;
  wire keep = accept && !time_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_load       <= 2'b11;
      slow_q            <= 1'b0;
      slow_expect_q     <= 5'b00000;
      slow_untaken_q    <= 1'b0;
      decided_q         <= 1'b0;
      decided_expect_q  <= 5'b00000;
      decided_untaken_q <= 1'b0;
    end else begin
      recent_load       <= {recent_load[0], time_restart};
      slow_q            <= push_slow;
      slow_expect_q     <= expect_now;
      slow_untaken_q    <= expect_untaken;
      decided_q         <= decide;
      decided_expect_q  <= decide_expect;
      decided_untaken_q <= slow_q ? slow_untaken_q : expect_untaken;
    end
  end

  // Reference queue and last accepted times
  wire fifo_pop = fifo_count != '0 && time_before(fifo_time[0], time_out + TIME_W'(POP_LIMIT));
  wire [LEVEL_W-1:0] fifo_after_pop = fifo_count - LEVEL_W'(fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_time  <= '0;
      kind_valid <= '0;
      for (int kind = 0; kind < TYPES; kind++) kind_time[kind] <= '0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        fifo_time[entry] <= '0;
        fifo_type[entry] <= 3'd0;
      end
      fifo_count <= '0;
    end else if (time_restart) begin
      last_valid <= 1'b0;
      kind_valid <= '0;
      fifo_count <= '0;
    end else begin
      if (fifo_pop) begin
        for (int entry = 0; entry + 1 < QDEPTH; entry++) begin
          fifo_time[entry] <= fifo_time[entry+1];
          fifo_type[entry] <= fifo_type[entry+1];
        end
      end
      if (keep) begin
        last_valid <= 1'b1;
        last_time <= reg_cmd_time;
        kind_valid[reg_cmd_type] <= 1'b1;
        kind_time[reg_cmd_type] <= reg_cmd_time;
        for (int entry = 0; entry < QDEPTH; entry++) begin
          if (LEVEL_W'(entry) == fifo_after_pop) begin
            fifo_time[entry] <= reg_cmd_time;
            fifo_type[entry] <= reg_cmd_type;
          end
        end
      end
      fifo_count <= fifo_after_pop + LEVEL_W'(keep);
    end
  end

  // Accepted commands past the reference queue, per type, until their sample
  // has been on the lane port. One is staged and one is at or past its command
  // stage. A swap leaves at the command stage when reg_ready is low there.
  logic [ TYPES-1:0] staged_valid;
  logic [TIME_W-1:0] staged_time  [TYPES];
  logic [ TYPES-1:0] passed_valid;
  logic [TIME_W-1:0] passed_time  [TYPES];

  function automatic logic at_block(logic [TIME_W-1:0] cmd_time, int depth);
    return ahead(cmd_time) >= ahead_t'(LANES * depth) &&
        ahead(cmd_time) < ahead_t'(LANES * (depth + 1));
  endfunction

  // A passed command is ahead while its sample is not yet on the lane port
  wire swap_at_check = at_block(passed_time[HK_CMD_SWAP], HK_D_CMD);
  wire swap_refused = passed_valid[HK_CMD_SWAP] && swap_at_check && !reg_ready;
  logic [TYPES-1:0] passed_on_port;
  logic [TYPES-1:0] passed_ahead;

  always_comb begin
    for (int kind = 0; kind < TYPES; kind++) begin
      passed_on_port[kind] = ahead(passed_time[kind]) < ahead_t'(LANES);
      passed_ahead[kind]   = passed_valid[kind] && !passed_on_port[kind];
    end
    if (swap_refused) passed_ahead[HK_CMD_SWAP] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid <= '0;
      passed_valid <= '0;
      for (int kind = 0; kind < TYPES; kind++) begin
        staged_time[kind] <= '0;
        passed_time[kind] <= '0;
      end
    end else if (time_restart) begin
      staged_valid <= '0;
      passed_valid <= '0;
    end else begin
      for (int kind = 0; kind < TYPES; kind++) begin
        if (!passed_ahead[kind]) passed_valid[kind] <= 1'b0;
        if (staged_valid[kind] && ahead(staged_time[kind]) < ahead_t'(LANES * (HK_D_CMD + 2))) begin
          staged_valid[kind] <= 1'b0;
          passed_valid[kind] <= 1'b1;
          passed_time[kind]  <= staged_time[kind];
        end
        if (fifo_pop && fifo_type[0] == 3'(kind)) begin
          staged_valid[kind] <= 1'b1;
          staged_time[kind]  <= fifo_time[0];
        end
      end
    end
  end

  // Accepted commands with T >= t_out + LANES, so in a restart cycle those
  // whose sample comes in or after the load cycle. A swap refused in this
  // cycle is rejected, not flushed.
  logic [LEVEL_W-1:0] ahead_total;

  always_comb begin
    ahead_total = fifo_count;
    for (int kind = 0; kind < TYPES; kind++) begin
      ahead_total += LEVEL_W'(staged_valid[kind]) + LEVEL_W'(passed_ahead[kind]);
    end
  end

  // Some command has applied at its stage and its sample is still ahead
  logic applied_ahead;

  always_comb begin
    applied_ahead = 1'b0;
    for (int kind = 0; kind < TYPES; kind++) begin
      if (passed_ahead[kind] && ahead(passed_time[kind]) < ahead_t'(LANES * depth_of(3'(kind))))
        applied_ahead = 1'b1;
    end
  end

  // Commands owed a tap, per type, and swaps between their tap and the lane port
  logic [COUNT_W-1:0] owed[TYPES+1];
  logic [TYPES:0] fired;

  assign fired[HK_CMD_RETUNE] = seq_rt_valid;
  assign fired[HK_CMD_GAIN] = seq_gain_valid;
  assign fired[HK_CMD_SWAP] = seq_swap_valid || seq_swap_reject;
  assign fired[HK_CMD_MUTE] = seq_mute_valid;
  assign fired[HK_CMD_DITHER] = seq_dith_valid;
  assign fired[SWAP_LIST] = seq_swap_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int list = 0; list <= TYPES; list++) owed[list] <= '0;
    end else if (time_restart) begin
      for (int list = 0; list <= TYPES; list++) owed[list] <= '0;
    end else begin
      for (int list = 0; list < TYPES; list++) begin
        owed[list] <= owed[list] + COUNT_W'(keep && reg_cmd_type == 3'(list)) -
            COUNT_W'(fired[list]);
      end
      owed[SWAP_LIST] <= owed[SWAP_LIST] + COUNT_W'(seq_swap_valid) - COUNT_W'(seq_swap_done);
    end
  end

  // Watched command, picked by a free input among the accepted ones
  logic watch_valid;
  logic watch_passed;
  logic [2:0] watch_type;
  logic [TIME_W-1:0] watch_time;
  logic [31:0] watch_arg0;
  logic [31:0] watch_arg1;
  logic [TIME_W-1:0] watch_origin;

  ahead_t watch_ahead;
  ahead_t watch_block;

  assign watch_ahead = ahead(watch_time);
  assign watch_block = watch_ahead >>> $clog2(LANES);
  wire [LANE_W-1:0] watch_lane = LANE_W'(watch_time & TIME_W'(LANES - 1));

  function automatic logic in_window(int depth);
    return watch_block == ahead_t'(depth) && watch_ahead >= ahead_t'(0);
  endfunction

  wire watch_swap = watch_type == 3'(HK_CMD_SWAP);
  wire watch_check = watch_valid && watch_swap && !watch_passed && in_window(HK_D_CMD);
  wire watch_tap = watch_valid && !(watch_swap && !watch_passed) && in_window(depth_of(watch_type));
  wire watch_done = watch_valid && watch_swap && watch_passed && in_window(HK_D_OUT);
  wire watch_end = watch_done || (watch_check && !reg_ready) || (watch_tap && !watch_swap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid  <= 1'b0;
      watch_passed <= 1'b0;
      watch_type   <= 3'd0;
      watch_time   <= '0;
      watch_arg0   <= 32'd0;
      watch_arg1   <= 32'd0;
      watch_origin <= '0;
    end else if (time_restart || watch_end) begin
      watch_valid <= 1'b0;
    end else if (watch_valid) begin
      if (watch_check) watch_passed <= 1'b1;
    end else if (keep && watch_request) begin
      watch_valid  <= 1'b1;
      watch_passed <= 1'b0;
      watch_type   <= reg_cmd_type;
      watch_time   <= reg_cmd_time;
      watch_arg0   <= reg_cmd_arg0;
      watch_arg1   <= reg_cmd_arg1;
      watch_origin <= time_out;
    end
  end

  // Sequencer state, counted per type
  logic [COUNT_W-1:0] held[TYPES+1];

  always_comb begin
    for (int list = 0; list <= TYPES; list++) held[list] = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (LEVEL_W'(entry) < seq_level) held[dut.queue_type[entry]] += COUNT_W'(1);
    end
    if (dut.seq_wr_valid_s1) held[dut.seq_wr_type_s1] += COUNT_W'(1);
    for (int list = 0; list < TYPES; list++) held[list] += COUNT_W'(dut.stage_valid[list]);
    held[HK_CMD_RETUNE] += COUNT_W'(dut.rt_tap_q);
    held[HK_CMD_GAIN] += COUNT_W'(dut.gain_tap_q);
    held[HK_CMD_SWAP] += COUNT_W'(dut.swap_check_q) + COUNT_W'(dut.swap_fly_q) +
        COUNT_W'(dut.swap_tap_q);
    held[HK_CMD_MUTE] += COUNT_W'(dut.mute_fly_q) + COUNT_W'(dut.mute_tap_q);
    held[HK_CMD_DITHER] += COUNT_W'(dut.dith_fly_q) + COUNT_W'(dut.dith_tap_q);
    held[SWAP_LIST] = COUNT_W'(dut.swap_post_q) + COUNT_W'(dut.swap_done_q) -
        COUNT_W'(dut.swap_tap_q);
  end

  // Time of the command of each type past its command stage, from the countdowns
  logic [ TYPES-1:0] flight_valid;
  logic [TIME_W-1:0] flight_time  [TYPES];

  function automatic logic [TIME_W-1:0] block_time(logic [TIME_W-1:0] block,
                                                   logic [LANE_W-1:0] lane);
    return time_out + block * TIME_W'(LANES) + TIME_W'(lane);
  endfunction

  always_comb begin
    flight_valid[HK_CMD_RETUNE] = dut.rt_tap_q || dut.rt_after_q;
    flight_time[HK_CMD_RETUNE] = dut.rt_tap_q ? block_time(TIME_W'(HK_D_CMD), seq_rt_lane) :
        block_time(TIME_W'(dut.rt_after_count) + TIME_W'(HK_D_OUT + 1), seq_rt_lane);
    flight_valid[HK_CMD_GAIN] = dut.gain_tap_q || dut.gain_after_q;
    flight_time[HK_CMD_GAIN] = dut.gain_tap_q ? block_time(TIME_W'(HK_D_CMD), seq_gain_lane) :
        block_time(TIME_W'(dut.gain_after_count) + TIME_W'(HK_D_OUT + 1), seq_gain_lane);
    flight_valid[HK_CMD_MUTE] = dut.mute_fly_q || dut.mute_tap_q;
    flight_time[HK_CMD_MUTE] = dut.mute_tap_q ? block_time(TIME_W'(HK_D_DEC), seq_mute_lane) :
        block_time(TIME_W'(dut.mute_count) + TIME_W'(HK_D_DEC + 1), seq_mute_lane);
    flight_valid[HK_CMD_DITHER] = dut.dith_fly_q || dut.dith_tap_q || dut.dith_after_q;
    if (dut.dith_tap_q) flight_time[HK_CMD_DITHER] = block_time(TIME_W'(HK_D_DITH), seq_dith_lane);
    else if (dut.dith_after_q)
      flight_time[HK_CMD_DITHER] = block_time(
        TIME_W'(dut.dith_after_count) + TIME_W'(HK_D_OUT + 1), seq_dith_lane
      );
    else
      flight_time[HK_CMD_DITHER] = block_time(
        TIME_W'(dut.dith_count) + TIME_W'(HK_D_DITH + 1), seq_dith_lane
      );
    flight_valid[HK_CMD_SWAP] = dut.swap_check_q || dut.swap_fly_q || dut.swap_post_q ||
        dut.swap_done_q;
    if (dut.swap_check_q) flight_time[HK_CMD_SWAP] = block_time(TIME_W'(HK_D_CMD), seq_swap_lane);
    else if (dut.swap_fly_q)
      flight_time[HK_CMD_SWAP] = block_time(
        TIME_W'(dut.swap_count) + TIME_W'(HK_D_XT + 1), seq_swap_lane
      );
    else if (dut.swap_post_q)
      flight_time[HK_CMD_SWAP] = block_time(
        TIME_W'(dut.swap_count) + TIME_W'(HK_D_OUT + 1), seq_swap_lane
      );
    else flight_time[HK_CMD_SWAP] = block_time(TIME_W'(HK_D_OUT), seq_swap_lane);
  end

  // Where the watched command sits before its command stage
  logic watch_queued;

  always_comb begin
    watch_queued = dut.seq_wr_valid_s1 && dut.seq_wr_time_s1 == watch_time &&
        dut.seq_wr_type_s1 == watch_type && dut.seq_wr_arg0_s1 == watch_arg0 &&
        dut.seq_wr_arg1_s1 == watch_arg1[ARG1_W-1:0];
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (LEVEL_W'(entry) < seq_level && dut.queue_time[entry] == watch_time &&
          dut.queue_type[entry] == watch_type && dut.queue_arg0[entry] == watch_arg0 &&
          dut.queue_arg1[entry] == watch_arg1[ARG1_W-1:0])
        watch_queued = 1'b1;
    end
  end

  wire watch_staged = dut.stage_valid[watch_type] && dut.stage_time[watch_type] == watch_time &&
      dut.stage_arg0[watch_type] == watch_arg0 &&
      dut.stage_arg1[watch_type] == watch_arg1[ARG1_W-1:0];

  // Outputs of the types the queue does not take stay at zero
  logic untaken_quiet;

  always_comb begin
    untaken_quiet = 1'b1;
    if (!SEQ_TYPES[HK_CMD_RETUNE]) begin
      untaken_quiet &= !seq_rt_valid && seq_rt_lane == '0 && seq_rt_ftw == '0 &&
          seq_rt_pword == '0 && !seq_rt_preset;
    end
    if (!SEQ_TYPES[HK_CMD_GAIN]) begin
      untaken_quiet &= !seq_gain_valid && seq_gain_lane == '0 && seq_gain_value == '0;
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

  // Properties
  always_comb begin
    if (rst_n) begin
      // push outcomes
      a_push_done : assert (seq_push_done == decided_q);
      if (decided_q) begin
        a_push_outcome :
        assert ({seq_rej_full, seq_rej_spacing, seq_rej_order, seq_rej_late, seq_push_error} ==
                decided_expect_q);
      end

      // the queue holds exactly the accepted commands not yet due, in order
      a_level_ref : assert (fifo_count == seq_level + LEVEL_W'(dut.seq_wr_valid_s1));
      a_level_bound : assert (seq_level <= LEVEL_W'(QDEPTH));

      // every tap belongs to an owed command
      a_rt_owed : assert (!seq_rt_valid || owed[HK_CMD_RETUNE] != '0);
      a_gain_owed : assert (!seq_gain_valid || owed[HK_CMD_GAIN] != '0);
      a_swap_owed : assert (!(seq_swap_valid || seq_swap_reject) || owed[HK_CMD_SWAP] != '0);
      a_mute_owed : assert (!seq_mute_valid || owed[HK_CMD_MUTE] != '0);
      a_dith_owed : assert (!seq_dith_valid || owed[HK_CMD_DITHER] != '0);
      a_done_owed : assert (!seq_swap_done || owed[SWAP_LIST] != '0);
      a_swap_once : assert (!(seq_swap_valid && seq_swap_reject));

      // flush and pending swaps
      a_flush_count :
      assert (seq_flush_inc == (time_restart ? ahead_total + LEVEL_W'(accept) : '0));
      a_pending : assert (seq_swap_pending == (owed[HK_CMD_SWAP] != '0 || owed[SWAP_LIST] != '0));
      a_taps_quiet_in_restart :
      assert (!time_restart ||
              !(seq_rt_valid || seq_gain_valid || seq_swap_valid || seq_mute_valid || seq_dith_valid));

      // the watched command at exactly its sample
      if (watch_tap && !time_restart) begin
        case (watch_type)
          3'(HK_CMD_RETUNE): begin
            a_watch_rt : assert (seq_rt_valid && seq_rt_lane == watch_lane);
            a_watch_rt_args :
            assert (seq_rt_ftw == watch_arg0[HK_FTW_W-1:0] &&
                    seq_rt_pword == watch_arg1[HK_PWORD_W-1:0] &&
                    seq_rt_preset == watch_arg1[HK_PWORD_W]);
          end
          3'(HK_CMD_GAIN):
          a_watch_gain :
          assert (seq_gain_valid && seq_gain_lane == watch_lane &&
                  seq_gain_value == watch_arg0[HK_GAIN_W-1:0]);
          3'(HK_CMD_SWAP): a_watch_swap : assert (seq_swap_valid && seq_swap_lane == watch_lane);
          3'(HK_CMD_MUTE):
          a_watch_mute :
          assert (seq_mute_valid && seq_mute_lane == watch_lane && seq_mute_on == watch_arg0[0]);
          default:
          a_watch_dith :
          assert (seq_dith_valid && seq_dith_lane == watch_lane &&
                  seq_dith_enable == watch_arg0[0] && seq_dith_level == watch_arg0[7:4]);
        endcase
      end
      if (watch_check) a_watch_check : assert (dut.swap_check_q && seq_swap_reject == !reg_ready);
      if (watch_done) a_watch_done : assert (seq_swap_done);

      // a type the queue does not take is refused and never staged
      if (decided_q && decided_untaken_q) begin
        a_untaken_refused :
        assert (seq_push_error &&
                !(seq_rej_late || seq_rej_order || seq_rej_spacing || seq_rej_full));
      end
      a_untaken_never_staged : assert ((dut.stage_valid & ~SEQ_TYPES) == '0);
      a_untaken_quiet : assert (untaken_quiet);
    end
  end

  // Helper invariants for the induction
  always_comb begin
    if (rst_n) begin
      assert ((time_out & TIME_W'(LANES - 1)) == '0);
      assert (dut.seq_load_cycle == recent_load[0] && dut.seq_load_cycle_d1 == recent_load[1]);
      assert (dut.push_slow_q == slow_q);
      if (recent_load != 2'b00) begin
        assert (fifo_count == '0 && seq_level == '0 && !dut.seq_wr_valid_s1);
        assert (!last_valid && kind_valid == '0 && !watch_valid);
        for (int list = 0; list <= TYPES; list++) assert (owed[list] == '0);
        assert (staged_valid == '0 && passed_valid == '0);
      end
      if (recent_load == 2'b11) assert (!slow_q);
      assert (dut.time_restart == time_restart);
      if (time_restart) assert (load_gap == 2'd0);
      if (recent_load[0]) assert (load_gap <= 2'd1);
      if (recent_load[1]) assert (load_gap <= 2'd2);
      assert (fifo_count <= LEVEL_W'(QDEPTH));
      for (int list = 0; list <= TYPES; list++) assert (owed[list] == held[list]);
      assert (dut.swap_live == HK_SEQ_SWAP_W'(owed[HK_CMD_SWAP]) + HK_SEQ_SWAP_W'(owed[SWAP_LIST]));

      // last accepted times
      assert (dut.seq_last_valid == last_valid);
      assert (!last_valid || dut.seq_last_time == last_time);
      for (int kind = 0; kind < TYPES; kind++) begin
        assert (dut.seq_next_valid[kind] == kind_valid[kind]);
        assert (!kind_valid[kind] || dut.seq_next_time[kind] == kind_time[kind] + TIME_W'(HK_SPACING));
      end
      assert (fifo_count == '0 || (last_valid && last_time == fifo_time[fifo_count-1]));

      // reference and sequencer queues agree, in time order and not yet late
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (LEVEL_W'(entry) < seq_level) begin
          assert (dut.queue_time[entry] == fifo_time[entry]);
          assert (dut.queue_type[entry] < 3'(TYPES) && TAKEN[dut.queue_type[entry]]);
          assert (kind_valid[dut.queue_type[entry]]);
          assert (spaced(kind_time[dut.queue_type[entry]], dut.queue_time[entry], 0));
          for (int later = entry + 1; later < QDEPTH; later++) begin
            if (LEVEL_W'(later) < seq_level && dut.queue_type[later] == dut.queue_type[entry])
              assert (spaced(dut.queue_time[later], dut.queue_time[entry], HK_SPACING));
          end
          if (dut.seq_wr_valid_s1 && dut.seq_wr_type_s1 == dut.queue_type[entry])
            assert (spaced(dut.seq_wr_time_s1, dut.queue_time[entry], HK_SPACING));
          if (dut.stage_valid[dut.queue_type[entry]])
            assert (spaced(
                dut.queue_time[entry], dut.stage_time[dut.queue_type[entry]], HK_SPACING
            ));
        end
      end
      if (dut.seq_wr_valid_s1 && seq_level < LEVEL_W'(QDEPTH)) begin
        assert (dut.seq_wr_time_s1 == fifo_time[seq_level]);
        assert (dut.seq_wr_type_s1 < 3'(TYPES) && TAKEN[dut.seq_wr_type_s1]);
        assert (kind_valid[dut.seq_wr_type_s1] && kind_time[dut.seq_wr_type_s1] == dut.seq_wr_time_s1);
        assert (ahead(dut.seq_wr_time_s1) >= ahead_t'(HK_MIN_LEAD - 2 * LANES));
        if (dut.stage_valid[dut.seq_wr_type_s1])
          assert (spaced(dut.seq_wr_time_s1, dut.stage_time[dut.seq_wr_type_s1], HK_SPACING));
      end
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (LEVEL_W'(entry) < fifo_count) begin
          assert (ahead(fifo_time[entry]) >= ahead_t'(POP_LIMIT - LANES * (QDEPTH - entry)));
          if (LEVEL_W'(entry + 1) < fifo_count)
            assert (spaced(fifo_time[entry+1], fifo_time[entry], 0));
        end
      end

      // nothing of a type the queue does not take is held or remembered
      for (int kind = 0; kind < TYPES; kind++) begin
        if (!SEQ_TYPES[kind]) begin
          assert (owed[kind] == '0 && !kind_valid[kind]);
          assert (!staged_valid[kind] && !passed_valid[kind]);
        end
      end
      if (!SEQ_TYPES[HK_CMD_SWAP]) assert (owed[SWAP_LIST] == '0);

      // staged commands wait for their command stage
      for (int kind = 0; kind < TYPES; kind++) begin
        if (dut.stage_valid[kind]) begin
          assert (ahead(dut.stage_time[kind]) >= ahead_t'(STAGE_LOW));
          assert (ahead(dut.stage_time[kind]) <= ahead_t'(STAGE_HIGH));
          assert (kind_valid[kind] && spaced(kind_time[kind], dut.stage_time[kind], 0));
        end
      end

      // one command per type past its command stage, spaced from the later ones
      assert (!(dut.mute_fly_q && dut.mute_tap_q));
      assert ($countones({dut.dith_fly_q, dut.dith_tap_q, dut.dith_after_q}) <= 1);
      assert (!(dut.rt_tap_q && dut.rt_after_q));
      assert (!(dut.gain_tap_q && dut.gain_after_q));
      if (dut.rt_after_q)
        assert (ahead_t'(dut.rt_after_count) <= ahead_t'(HK_D_CMD - HK_D_OUT - 2));
      if (dut.gain_after_q)
        assert (ahead_t'(dut.gain_after_count) <= ahead_t'(HK_D_CMD - HK_D_OUT - 2));
      if (dut.dith_after_q)
        assert (ahead_t'(dut.dith_after_count) <= ahead_t'(HK_D_DITH - HK_D_OUT - 2));
      assert ($countones(
          {dut.swap_check_q, dut.swap_fly_q, dut.swap_post_q, dut.swap_done_q}
      ) <= 1);
      assert (!dut.swap_tap_q || (dut.swap_post_q && ahead_t'(dut.swap_count) == ahead_t'(HK_D_XT - HK_D_OUT - 1)));
      if (dut.mute_fly_q) assert (ahead_t'(dut.mute_count) <= ahead_t'(HK_D_CMD - HK_D_DEC - 1));
      if (dut.dith_fly_q) assert (ahead_t'(dut.dith_count) <= ahead_t'(HK_D_CMD - HK_D_DITH - 1));
      if (dut.swap_fly_q) assert (ahead_t'(dut.swap_count) <= ahead_t'(HK_D_CMD - HK_D_XT - 2));
      if (dut.swap_post_q) assert (ahead_t'(dut.swap_count) <= ahead_t'(HK_D_XT - HK_D_OUT - 1));
      for (int kind = 0; kind < TYPES; kind++) begin
        if (flight_valid[kind]) begin
          assert (kind_valid[kind] && spaced(kind_time[kind], flight_time[kind], 0));
          if (dut.stage_valid[kind])
            assert (spaced(dut.stage_time[kind], flight_time[kind], HK_SPACING));
        end
      end
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (LEVEL_W'(entry) < seq_level && flight_valid[dut.queue_type[entry]])
          assert (spaced(dut.queue_time[entry], flight_time[dut.queue_type[entry]], HK_SPACING));
      end
      if (dut.seq_wr_valid_s1 && flight_valid[dut.seq_wr_type_s1])
        assert (spaced(dut.seq_wr_time_s1, flight_time[dut.seq_wr_type_s1], HK_SPACING));

      // at one lane every lane field is zero
      if (LANES == 1) begin
        assert (seq_rt_lane == '0 && seq_gain_lane == '0 && seq_swap_lane == '0);
        assert (seq_mute_lane == '0 && seq_dith_lane == '0);
      end

      // the reference past the queue is the staging and the travel of hk_seq
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (LEVEL_W'(entry) < seq_level) assert (dut.queue_type[entry] == fifo_type[entry]);
      end
      if (dut.seq_wr_valid_s1 && seq_level < LEVEL_W'(QDEPTH))
        assert (dut.seq_wr_type_s1 == fifo_type[seq_level]);
      for (int kind = 0; kind < TYPES; kind++) begin
        assert (staged_valid[kind] == dut.stage_valid[kind]);
        if (staged_valid[kind]) assert (staged_time[kind] == dut.stage_time[kind]);
        if (passed_valid[kind]) begin
          assert (ahead(passed_time[kind]) >= ahead_t'(0));
          assert (ahead(passed_time[kind]) < ahead_t'(LANES * (HK_D_CMD + 1)));
          assert (kind_valid[kind] && spaced(kind_time[kind], passed_time[kind], 0));
          if (staged_valid[kind]) assert (spaced(staged_time[kind], passed_time[kind], HK_SPACING));
          assert (flight_valid[kind] == (kind == HK_CMD_SWAP || !passed_on_port[kind]));
          if (flight_valid[kind]) assert (flight_time[kind] == passed_time[kind]);
        end else begin
          assert (!flight_valid[kind]);
        end
      end

      // the watched command is held exactly once until its command stage
      if (watch_valid) begin
        assert (watch_type < 3'(TYPES));
        assert (watch_ahead >= ahead_t'(0));
        if (!watch_swap) assert (watch_block >= ahead_t'(depth_of(watch_type)));
        if (watch_swap && !watch_passed) assert (watch_block >= ahead_t'(HK_D_CMD));
        if (watch_ahead >= ahead_t'(STAGE_LOW)) begin
          assert (watch_queued != watch_staged);
          assert (!watch_passed);
        end
      end

      // and travels on from there
      if (watch_valid && watch_type == 3'(HK_CMD_MUTE) && watch_ahead >= ahead_t'(0) &&
          watch_block > ahead_t'(HK_D_DEC) && watch_block <= ahead_t'(HK_D_CMD)) begin
        assert (dut.mute_fly_q && ahead_t'(dut.mute_count) == watch_block - ahead_t'(HK_D_DEC + 1));
        assert (seq_mute_lane == watch_lane && seq_mute_on == watch_arg0[0]);
      end
      if (watch_valid && watch_type == 3'(HK_CMD_DITHER) && watch_ahead >= ahead_t'(0) &&
          watch_block > ahead_t'(HK_D_DITH) && watch_block <= ahead_t'(HK_D_CMD)) begin
        assert (dut.dith_fly_q && ahead_t'(dut.dith_count) == watch_block - ahead_t'(HK_D_DITH + 1));
        assert (seq_dith_lane == watch_lane && seq_dith_enable == watch_arg0[0] &&
                seq_dith_level == watch_arg0[7:4]);
      end
      if (watch_valid && watch_swap && watch_passed) begin
        assert (watch_ahead >= ahead_t'(0) && watch_block < ahead_t'(HK_D_CMD));
        if (watch_block > ahead_t'(HK_D_XT))
          assert (dut.swap_fly_q && ahead_t'(dut.swap_count) == watch_block - ahead_t'(HK_D_XT + 1));
          else if (watch_block > ahead_t'(HK_D_OUT))
            assert (dut.swap_post_q && ahead_t'(dut.swap_count) == watch_block - ahead_t'(HK_D_OUT + 1));
        assert (seq_swap_lane == watch_lane);
      end
    end
  end

  // Reachability, so that no assumption hides a case
  always_comb begin
    if (rst_n) begin
      c_accept_wrapped : cover (keep && reg_cmd_time < time_out);
      c_applied_wrapped : cover (watch_tap && !time_restart && watch_time < watch_origin);
      if (SEQ_TYPES[HK_CMD_SWAP]) begin
        c_swap_done : cover (watch_done);
        c_swap_reject : cover (watch_check && !reg_ready);
      end
      c_late : cover (seq_rej_late);
      c_order : cover (seq_rej_order);
      c_spacing : cover (seq_rej_spacing);
      c_full : cover (seq_rej_full);
      c_flush : cover (seq_flush_inc >= LEVEL_W'(2));
      c_flush_applied : cover (time_restart && applied_ahead);
      c_slow_accept : cover (slow_q && accept);
      if (SEQ_TYPES != HK_CMD_TYPES_ALL) c_untaken_refused : cover (decided_q && decided_untaken_q);
    end
  end

endmodule
