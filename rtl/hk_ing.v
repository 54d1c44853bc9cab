// Timestamped AXI4-Stream ingress. Every beat is classified as it is written:
// a sample whose slot is behind the first release it can reach, or behind the
// last slot of an earlier burst, is doomed and will be counted late. Live
// samples then leave in slot order, so every fourth cycle the scheduler picks
// the first live row from a bitmap and drops all doomed rows ahead of it at once.
module hk_ing (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    s_axis_tuser,
    time_ing,
    time_restart_early,
    ing_stb,
    ing_i,
    ing_q,
    ing_late_inc,
    ing_flush_inc,
    ing_underflow,
    ing_drop
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "hk_ing_defs.vh"

  localparam integer TIME_ORDER_W = HK_TIME_W;

  `include "hk_time_order.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [ING_DATA_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire [HK_TIME_W-1:0] s_axis_tuser;

  input wire [HK_TIME_W-1:0] time_ing;
  input wire time_restart_early;

  output wire ing_stb;
  output reg [HK_IQ_W-1:0] ing_i;
  output reg [HK_IQ_W-1:0] ing_q;
  output reg [HK_EV_INC_W-1:0] ing_late_inc;
  output reg [HK_EV_INC_W-1:0] ing_flush_inc;
  output reg ing_underflow;
  output reg ing_drop;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  localparam [ING_PTR_W-1:0] ING_ONE_ROW = 1;
  localparam [ING_PTR_W-1:0] ING_TWO_ROWS = 2;
  localparam [ING_IDX_W-1:0] ING_REACH = {{(ING_IDX_W - 2) {1'b0}}, ING_REACH_SLOTS};
  localparam [ING_PTR_W:0] ING_CAPACITY = HK_FIFO_DEPTH[ING_PTR_W:0];
  localparam [ING_SLOT_LOG2-1:0] ING_SLOT_START = {ING_SLOT_LOG2{1'b0}};

  // Slot order, taken as the order of the first sample time of each slot
  function automatic slot_before;
    input [ING_IDX_W-1:0] slot_a;
    input [ING_IDX_W-1:0] slot_b;
    begin
      slot_before = time_before({slot_a, ING_SLOT_START}, {slot_b, ING_SLOT_START});
    end
  endfunction

  // Input stage
  reg                        ing_head_next;
  reg                        ing_valid_s1;
  reg                        ing_head_s1;
  reg                        ing_last_s1;
  reg  [     ING_DATA_W-1:0] ing_data_s1;
  reg  [      HK_TIME_W-1:0] ing_start_s1;
  reg  [      ING_IDX_W-1:0] ing_earliest_s1;
  reg  [  ING_HORIZON_W-1:0] ing_horizon_s1;
  reg  [HK_HORIZON_LOG2-1:0] ing_time_low_s1;
  reg                        ing_load;

  wire                       ing_accept = s_axis_tvalid && s_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_head_next   <= 1'b1;
      ing_valid_s1    <= 1'b0;
      ing_head_s1     <= 1'b0;
      ing_last_s1     <= 1'b0;
      ing_data_s1     <= {ING_DATA_W{1'b0}};
      ing_start_s1    <= {HK_TIME_W{1'b0}};
      ing_earliest_s1 <= {ING_IDX_W{1'b0}};
      ing_horizon_s1  <= {ING_HORIZON_W{1'b0}};
      ing_time_low_s1 <= {HK_HORIZON_LOG2{1'b0}};
      ing_load        <= 1'b0;
    end else begin
      ing_valid_s1 <= ing_accept;
      ing_load     <= time_restart;
      if (ing_accept) begin
        ing_head_next   <= s_axis_tlast;
        ing_head_s1     <= ing_head_next;
        ing_last_s1     <= s_axis_tlast;
        ing_data_s1     <= s_axis_tdata;
        ing_start_s1    <= s_axis_tuser;
        ing_earliest_s1 <= time_ing[HK_TIME_W-1:ING_SLOT_LOG2] + ING_REACH;
        ing_horizon_s1  <= time_ing[HK_TIME_W-1:HK_HORIZON_LOG2] + 1'b1;
        ing_time_low_s1 <= time_ing[HK_HORIZON_LOG2-1:0];
      end
    end
  end

  // Scheduler phase
  wire [1:0] ing_phase = time_ing[ING_SLOT_LOG2-1:2];
  wire       ing_release = (ing_phase == ING_PH_RELEASE) && !ing_load;

  assign ing_stb = (time_ing[ING_SLOT_LOG2-1:0] == 0);

  // Writer state
  reg [1:0] ing_mode;
  reg [ING_IDX_W-1:0] ing_next_slot;
  reg [ING_IDX_W-1:0] ing_expect_slot;
  reg [ING_IDX_W-1:0] ing_mark;
  reg ing_mark_valid;
  reg [ING_IDX_W-1:0] ing_burst_mark;
  reg ing_burst_mark_valid;
  reg [ING_PTR_W-1:0] ing_wr_ptr;
  reg [ING_PTR_W-1:0] ing_level;
  reg [ING_PTR_W-1:0] ing_live_count;
  reg [ING_DOOM_W-1:0] ing_doom_count;
  reg [ING_PTR_W-1:0] ing_held;
  reg [ING_IDX_W-1:0] ing_release_idx;
  reg [HK_FIFO_DEPTH-1:0] ing_live;

  // Scheduler state
  reg [ING_PTR_W-1:0] ing_rd_ptr;
  reg [HK_FIFO_DEPTH-1:0] ing_rd_mask;
  reg [ING_DOOM_W-1:0] ing_late_mark;
  reg ing_found_p1;
  reg [HK_FIFO_AW-1:0] ing_addr_p1;
  reg [ING_PTR_W-1:0] ing_wr_p1;
  reg [ING_DOOM_W-1:0] ing_doom_p1;
  reg ing_underflow_p1;
  reg ing_hit_p3;
  reg [ING_PTR_W-1:0] ing_freed_p3;
  reg [ING_DOOM_W-1:0] ing_late_mark_p3;

  // Underflow, decided at the memory state of the find phase
  wire ing_underflow_now = (ing_phase == ING_PH_FIND) && !time_restart &&
      (ing_mode == ING_MODE_OPEN) && (ing_live_count == 0) &&
      (ing_expect_slot == ing_release_idx);

  // Beat classification
  wire [ING_IDX_W-1:0] ing_start_idx_s1 = ing_start_s1[HK_TIME_W-1:ING_SLOT_LOG2];
  wire ing_misaligned_s1 = |ing_start_s1[ING_SLOT_LOG2-1:0];
  wire ing_beyond_s1 = !time_before(ing_start_s1, {ing_horizon_s1, ing_time_low_s1});
  wire ing_new_s1 = ing_valid_s1 && ing_head_s1;
  wire ing_drop_s1 = ing_new_s1 && (ing_misaligned_s1 || ing_beyond_s1);
  wire ing_continue_s1 = ing_valid_s1 && !ing_head_s1 && (ing_mode == ING_MODE_OPEN);
  wire [ING_IDX_W-1:0] ing_slot_s1 = ing_head_s1 ? ing_start_idx_s1 : ing_next_slot;
  wire ing_owed_s1 = slot_before(ing_next_slot, ing_expect_slot);
  wire ing_match_s1 = ing_next_slot == ing_expect_slot;
  wire ing_silent_s1 = ing_continue_s1 && (ing_owed_s1 || (ing_match_s1 && ing_underflow_now));
  wire ing_keep_s1 = (ing_new_s1 && !ing_drop_s1) || (ing_continue_s1 && !ing_silent_s1);
  wire ing_store_s1 = ing_keep_s1 && !ing_load;
  wire ing_behind_mark_s1 = ing_mark_valid && !slot_before(ing_mark, ing_start_idx_s1);
  wire ing_behind_burst_s1 = ing_burst_mark_valid && !slot_before(ing_burst_mark, ing_next_slot);
  wire ing_behind_s1 = ing_head_s1 ? ing_behind_mark_s1 : ing_behind_burst_s1;
  wire ing_doomed_s1 = slot_before(ing_slot_s1, ing_earliest_s1) || ing_behind_s1;

  // Underflow found and not yet counted
  // The find phase drops the beat of an underflowed slot as it arrives, while
  // the underflow counts only in the decide phase. A load that falls between
  // the two cancels the count, so that beat is counted as flushed instead.
  reg ing_uf_open;
  reg [ING_IDX_W-1:0] ing_uf_slot;
  reg ing_uf_dropped;
  reg ing_uf_cancel;
  reg ing_load_open;

  wire ing_uf_slot_s1 = (ing_next_slot == ing_uf_slot);
  wire ing_uf_beat_s1 = ing_silent_s1 &&
      (ing_underflow_now ? ing_match_s1 : (ing_uf_open && ing_uf_slot_s1));
  wire ing_uf_flush = time_restart && ing_uf_open && (ing_uf_dropped || ing_uf_beat_s1);

  // Flushed beats
  // A beat taken in the last cycle before the load still belongs to the old
  // timebase, so the owed beat of a counted underflow is dropped silently in
  // the load cycle too. Only the beat of a cancelled underflow counts there.
  // A burst that was already flushing keeps counting every beat, because its
  // slot registers stopped at the earlier load.
  wire ing_owed_load_s1 = ing_load && ing_load_open && ing_owed_s1 &&
      !(ing_uf_cancel && ing_uf_slot_s1);
  wire ing_flush_beat_s1 = ing_valid_s1 &&
      ((ing_keep_s1 && ing_load) ||
       (!ing_head_s1 && (ing_mode == ING_MODE_FLUSH) && !ing_owed_load_s1));

  wire [ING_PTR_W-1:0] ing_rows_s1 = !ing_store_s1 ? {ING_PTR_W{1'b0}} :
      ing_head_s1 ? ING_TWO_ROWS : ING_ONE_ROW;
  wire [ING_IDX_W-1:0] ing_slot_inc_s1 = ing_slot_s1 + 1'b1;

  // Ready
  // A head beat needs its header row too. Room is compared against the level
  // alone, so only the beat in flight adds depth to this output path.
  wire [ING_PTR_W:0] ing_room = ING_CAPACITY - {1'b0, ing_level};
  wire ing_room_1 = (ing_room >= 1);
  wire ing_room_2 = (ing_room >= 2);
  wire ing_room_3 = (ing_room >= 3);
  wire ing_room_4 = (ing_room >= 4);
  wire ing_room_after_s1 = (ing_rows_s1 == 0) ? (ing_head_next ? ing_room_2 : ing_room_1) :
      (ing_rows_s1 == ING_ONE_ROW) ? (ing_head_next ? ing_room_3 : ing_room_2) :
      (ing_head_next ? ing_room_4 : ing_room_3);
  assign s_axis_tready = rst_n && ing_room_after_s1;

  // Release bookkeeping
  wire [ING_PTR_W-1:0] ing_release_hit = (ing_release && ing_hit_p3) ? ING_ONE_ROW : {ING_PTR_W{1'b0}};
  wire [ING_PTR_W-1:0] ing_release_late = ing_release ? ing_late_inc : {ING_PTR_W{1'b0}};
  wire [ING_PTR_W-1:0] ing_release_freed = ing_release ? ing_freed_p3 : {ING_PTR_W{1'b0}};
  wire [ING_PTR_W-1:0] ing_store_sample = ing_store_s1 ? ING_ONE_ROW : {ING_PTR_W{1'b0}};
  wire [ING_PTR_W-1:0] ing_store_live = (ing_store_s1 && !ing_doomed_s1) ? ING_ONE_ROW : {ING_PTR_W{1'b0}};
  wire [ING_DOOM_W-1:0] ing_store_doomed = {
    {(ING_DOOM_W - 1) {1'b0}}, ing_store_s1 && ing_doomed_s1
  };
  wire [ING_PTR_W-1:0] ing_held_next = ing_held + ing_store_sample - ing_release_hit - ing_release_late;
  wire [ING_PTR_W-1:0] ing_rd_next = ing_rd_ptr + ing_freed_p3;

  // Memory
  // The head sample shares the header row and the row after it stays unwritten.
  // A burst of n beats still takes n + 1 rows, with one write per beat.
  wire [HK_FIFO_W-1:0] ing_row_wr = {
    ing_doom_count, ing_head_s1, ing_slot_s1[ING_TAG_W-1:0], ing_data_s1
  };
  wire [HK_FIFO_W-1:0] ing_row_rd;
  wire ing_row_rd_en = (ing_phase == ING_PH_READ);

  hk_ram_1r1w #(
      .DEPTH (HK_FIFO_DEPTH),
      .ADDR_W(HK_FIFO_AW),
      .WIDTH (HK_FIFO_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ing_store_s1),
      .wr_addr(ing_wr_ptr[HK_FIFO_AW-1:0]),
      .wr_data(ing_row_wr),
      .rd_en  (ing_row_rd_en),
      .rd_addr(ing_addr_p1),
      .rd_data(ing_row_rd)
  );

  // Live row bitmap
  wire [HK_FIFO_DEPTH-1:0] ing_live_set = (ing_store_live != 0) ?
      ({{(HK_FIFO_DEPTH - 1) {1'b0}}, 1'b1} << ing_wr_ptr[HK_FIFO_AW-1:0]) : {HK_FIFO_DEPTH{1'b0}};
  wire [HK_FIFO_DEPTH-1:0] ing_live_clear = (ing_release && ing_hit_p3) ?
      ({{(HK_FIFO_DEPTH - 1) {1'b0}}, 1'b1} << ing_addr_p1) : {HK_FIFO_DEPTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_mode             <= ING_MODE_IDLE;
      ing_next_slot        <= {ING_IDX_W{1'b0}};
      ing_expect_slot      <= {ING_IDX_W{1'b0}};
      ing_mark             <= {ING_IDX_W{1'b0}};
      ing_mark_valid       <= 1'b0;
      ing_burst_mark       <= {ING_IDX_W{1'b0}};
      ing_burst_mark_valid <= 1'b0;
    end else begin
      // Burst mode
      if (ing_valid_s1 && ing_last_s1) begin
        ing_mode <= ING_MODE_IDLE;
      end else if (ing_new_s1) begin
        if (ing_drop_s1) ing_mode <= ING_MODE_DROP;
        else if (ing_load || time_restart) ing_mode <= ING_MODE_FLUSH;
        else ing_mode <= ING_MODE_OPEN;
      end else if (time_restart && (ing_mode == ING_MODE_OPEN)) begin
        ing_mode <= ING_MODE_FLUSH;
      end

      // Next arriving and next expected slot
      if (ing_new_s1 && !ing_drop_s1) begin
        ing_next_slot   <= ing_slot_inc_s1;
        ing_expect_slot <= ing_slot_inc_s1;
      end else if (ing_continue_s1) begin
        ing_next_slot <= ing_slot_inc_s1;
        if (ing_match_s1 || ing_underflow_now) ing_expect_slot <= ing_expect_slot + 1'b1;
      end else if (ing_underflow_now) begin
        ing_expect_slot <= ing_expect_slot + 1'b1;
      end

      // Last slot of earlier bursts
      if (time_restart) begin
        ing_mark_valid       <= 1'b0;
        ing_burst_mark_valid <= 1'b0;
      end else if (ing_new_s1 && !ing_drop_s1 && !ing_load) begin
        ing_burst_mark       <= ing_mark;
        ing_burst_mark_valid <= ing_mark_valid;
        if (!ing_behind_s1) begin
          ing_mark       <= ing_slot_s1;
          ing_mark_valid <= 1'b1;
        end
      end else if (ing_continue_s1 && !ing_behind_s1) begin
        ing_mark       <= ing_slot_s1;
        ing_mark_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_uf_open    <= 1'b0;
      ing_uf_slot    <= {ING_IDX_W{1'b0}};
      ing_uf_dropped <= 1'b0;
    end else if (ing_underflow_now) begin
      ing_uf_open    <= 1'b1;
      ing_uf_slot    <= ing_expect_slot;
      ing_uf_dropped <= ing_uf_beat_s1;
    end else if (time_restart || (ing_phase == ING_PH_DECIDE)) begin
      ing_uf_open    <= 1'b0;
      ing_uf_dropped <= 1'b0;
    end else if (ing_uf_beat_s1) begin
      ing_uf_dropped <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_uf_cancel <= 1'b0;
      ing_load_open <= 1'b0;
    end else begin
      ing_uf_cancel <= time_restart && ing_uf_open && !ing_uf_dropped && !ing_uf_beat_s1;
      ing_load_open <= time_restart && (ing_mode == ING_MODE_OPEN);
    end
  end

  // Occupancy and read pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wr_ptr      <= {ING_PTR_W{1'b0}};
      ing_level       <= {ING_PTR_W{1'b0}};
      ing_live_count  <= {ING_PTR_W{1'b0}};
      ing_doom_count  <= {ING_DOOM_W{1'b0}};
      ing_held        <= {ING_PTR_W{1'b0}};
      ing_live        <= {HK_FIFO_DEPTH{1'b0}};
      ing_rd_ptr      <= {ING_PTR_W{1'b0}};
      ing_rd_mask     <= {HK_FIFO_DEPTH{1'b1}};
      ing_late_mark   <= {ING_DOOM_W{1'b0}};
      ing_release_idx <= {ING_IDX_W{1'b0}};
    end else begin
      if (ing_phase == ING_PH_RELEASE) begin
        ing_release_idx <= time_ing[HK_TIME_W-1:ING_SLOT_LOG2] + 1'b1;
      end

      if (time_restart) begin
        ing_wr_ptr     <= {ING_PTR_W{1'b0}};
        ing_level      <= {ING_PTR_W{1'b0}};
        ing_live_count <= {ING_PTR_W{1'b0}};
        ing_doom_count <= {ING_DOOM_W{1'b0}};
        ing_held       <= {ING_PTR_W{1'b0}};
        ing_live       <= {HK_FIFO_DEPTH{1'b0}};
        ing_rd_ptr     <= {ING_PTR_W{1'b0}};
        ing_rd_mask    <= {HK_FIFO_DEPTH{1'b1}};
        ing_late_mark  <= {ING_DOOM_W{1'b0}};
      end else begin
        ing_wr_ptr <= ing_wr_ptr + ing_rows_s1;
        ing_level <= ing_level + ing_rows_s1 - ing_release_freed;
        ing_live_count <= ing_live_count + ing_store_live - ing_release_hit;
        ing_doom_count <= ing_doom_count + ing_store_doomed;
        ing_held <= ing_held_next;
        ing_live <= (ing_live | ing_live_set) & ~ing_live_clear;
        if (ing_release) begin
          ing_rd_ptr    <= ing_rd_next;
          ing_rd_mask   <= {HK_FIFO_DEPTH{1'b1}} << ing_rd_next[HK_FIFO_AW-1:0];
          ing_late_mark <= ing_late_mark_p3;
        end
      end
    end
  end

  // Find the first live row at or after the read pointer
  function automatic [HK_FIFO_DEPTH-1:0] lowest_one;
    input [HK_FIFO_DEPTH-1:0] bits;
    reg [HK_FIFO_DEPTH-1:0] prefix;
    integer shift;
    begin
      prefix = bits;
      for (shift = 1; shift < HK_FIFO_DEPTH; shift = shift * 2) begin
        prefix = prefix | (prefix << shift);
      end
      lowest_one = bits & ~(prefix << 1);
    end
  endfunction

  function automatic [HK_FIFO_AW-1:0] encode;
    input [HK_FIFO_DEPTH-1:0] onehot;
    integer row;
    begin
      encode = {HK_FIFO_AW{1'b0}};
      for (row = 0; row < HK_FIFO_DEPTH; row = row + 1) begin
        if (onehot[row]) encode = encode | row[HK_FIFO_AW-1:0];
      end
    end
  endfunction

  wire [HK_FIFO_DEPTH-1:0] ing_ahead = ing_live & ing_rd_mask;
  wire [HK_FIFO_AW-1:0] ing_first_ahead = encode(lowest_one(ing_ahead));
  wire [HK_FIFO_AW-1:0] ing_first_wrapped = encode(lowest_one(ing_live));
  wire [HK_FIFO_AW-1:0] ing_first = (|ing_ahead) ? ing_first_ahead : ing_first_wrapped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_found_p1     <= 1'b0;
      ing_addr_p1      <= {HK_FIFO_AW{1'b0}};
      ing_wr_p1        <= {ING_PTR_W{1'b0}};
      ing_doom_p1      <= {ING_DOOM_W{1'b0}};
      ing_underflow_p1 <= 1'b0;
    end else if (ing_phase == ING_PH_FIND) begin
      ing_found_p1     <= (ing_live_count != 0);
      ing_addr_p1      <= ing_first;
      ing_wr_p1        <= ing_wr_ptr;
      ing_doom_p1      <= ing_doom_count;
      ing_underflow_p1 <= ing_underflow_now;
    end
  end

  // Decide from the row read in the previous cycle
  wire [ING_TAG_W-1:0] ing_row_tag = ing_row_rd[ING_TAG_LSB+:ING_TAG_W];
  wire ing_row_head = ing_row_rd[ING_HEAD_BIT];
  wire [ING_DOOM_W-1:0] ing_row_doomed = ing_row_rd[ING_DOOM_LSB+:ING_DOOM_W];
  wire ing_hit = ing_found_p1 && (ing_row_tag == ing_release_idx[ING_TAG_W-1:0]);
  wire [HK_FIFO_AW-1:0] ing_distance = ing_addr_p1 - ing_rd_ptr[HK_FIFO_AW-1:0];
  wire [ING_PTR_W-1:0] ing_step = !ing_hit ? {ING_PTR_W{1'b0}} :
      ing_row_head ? ING_TWO_ROWS : ING_ONE_ROW;
  wire [ING_PTR_W-1:0] ing_freed = ing_found_p1 ? {1'b0, ing_distance} + ing_step :
      ing_wr_p1 - ing_rd_ptr;
  wire [ING_DOOM_W-1:0] ing_late_target = ing_found_p1 ? ing_row_doomed : ing_doom_p1;
  wire ing_decide = (ing_phase == ING_PH_DECIDE) && !time_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_hit_p3       <= 1'b0;
      ing_freed_p3     <= {ING_PTR_W{1'b0}};
      ing_late_mark_p3 <= {ING_DOOM_W{1'b0}};
      ing_i            <= {HK_IQ_W{1'b0}};
      ing_q            <= {HK_IQ_W{1'b0}};
      ing_late_inc     <= {HK_EV_INC_W{1'b0}};
      ing_underflow    <= 1'b0;
      ing_drop         <= 1'b0;
      ing_flush_inc    <= {HK_EV_INC_W{1'b0}};
    end else begin
      if (ing_decide) begin
        ing_hit_p3       <= ing_hit;
        ing_freed_p3     <= ing_freed;
        ing_late_mark_p3 <= ing_late_target;
        ing_i            <= ing_hit ? ing_row_rd[HK_IQ_W-1:0] : {HK_IQ_W{1'b0}};
        ing_q            <= ing_hit ? ing_row_rd[ING_DATA_W-1:HK_IQ_W] : {HK_IQ_W{1'b0}};
        ing_late_inc     <= ing_late_target - ing_late_mark;
        ing_underflow    <= ing_underflow_p1;
      end else begin
        ing_hit_p3    <= 1'b0;
        ing_freed_p3  <= {ING_PTR_W{1'b0}};
        ing_i         <= {HK_IQ_W{1'b0}};
        ing_q         <= {HK_IQ_W{1'b0}};
        ing_late_inc  <= {HK_EV_INC_W{1'b0}};
        ing_underflow <= 1'b0;
      end

      ing_drop <= ing_drop_s1;
      ing_flush_inc <= (time_restart ? ing_held_next : {ING_PTR_W{1'b0}}) +
          {{(HK_EV_INC_W - 1) {1'b0}}, ing_flush_beat_s1} +
          {{(HK_EV_INC_W - 1) {1'b0}}, ing_uf_flush};
    end
  end

endmodule
