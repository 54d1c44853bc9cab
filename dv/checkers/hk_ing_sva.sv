// Ingress assertions, bound into hk_ing
module hk_ing_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [31:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic [63:0] s_axis_tuser,
    input logic [63:0] time_ing,
    input logic        time_restart,
    input logic        time_restart_early,
    input logic        ing_stb,
    input logic        ing_load,
    input logic        ing_underflow,
    input logic        ing_head_next,
    input logic [ 7:0] ing_level,
    input logic [ 7:0] ing_rows_s1,
    input logic [ 7:0] ing_wr_ptr,
    input logic [ 7:0] ing_rd_ptr,
    input logic [ 7:0] ing_held,
    input logic [ 7:0] ing_live_count,
    input logic        ing_decide,
    input logic        ing_found_p1,
    input logic        ing_hit,
    input logic [22:0] ing_row_tag,
    input logic [59:0] ing_release_idx,
    input logic        ing_valid_s1,
    input logic        ing_head_s1,
    input logic        ing_drop_s1,
    input logic [ 1:0] ing_mode,
    input logic        ing_silent_s1,
    input logic        ing_match_s1,
    input logic        ing_underflow_now,
    input logic [59:0] ing_next_slot,
    input logic [59:0] ing_expect_slot,
    input logic        ing_hit_p3,
    input logic [ 7:0] ing_late_inc,
    input logic [ 7:0] ing_flush_inc
);

  // Stream master holds a beat until it is taken
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  wire [8:0] fill = {1'b0, ing_level} + {1'b0, ing_rows_s1};

  // Occupancy
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) ing_level <= 8'd128 && fill <= 9'd128);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) ing_wr_ptr - ing_rd_ptr == ing_level);

  a_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_held <= 8'd128 && ing_live_count <= ing_held && ing_held <= ing_level);

  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tready == !((fill == 9'd128) || (fill == 9'd127 && ing_head_next)));

  // One release every fourth cycle, a load restarts the grid
  a_release_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_stb |=> (!ing_stb || ing_load) ##1 (!ing_stb || ing_load) ##1 (!ing_stb || ing_load));

  a_release_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_stb && !time_restart ##1 !time_restart [*3] |=> ing_stb);

  // A live row is never behind the release, and leaves on its own slot
  a_live_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_decide && ing_found_p1 |-> !(ing_row_tag - ing_release_idx[22:0] >= 23'h40_0000));

  a_release_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_decide && ing_hit |=> ing_stb && (time_ing[26:4] == $past(
      ing_row_tag
  )));

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

  // Sample conservation
  // Every beat of a burst that is not dropped is held, released, counted late,
  // counted flushed, or discarded as the beat of a counted underflow. We follow
  // the one underflow between its find phase and its release ourselves. A load
  // in that span cancels it, and the beat it has discarded must then come out
  // of ing_flush_inc. A beat taken in the restart cycle reaches the writer in
  // the load cycle but still takes the old rules, so the owed beat of a
  // counted underflow is discarded there without a count. A cancelled
  // underflow owes nothing and its beat is flushed.
  localparam logic [1:0] MODE_OPEN = 2'd1;
  localparam logic [1:0] MODE_DROP = 2'd2;

  logic [31:0] taken_total;
  logic [31:0] released_total;
  logic [31:0] late_total;
  logic [31:0] flush_total;
  logic [31:0] owed_total;
  logic found;
  logic [59:0] found_slot;
  logic found_beat;
  logic load_open;
  logic cancel_wait;
  logic [59:0] cancel_slot;

  wire taken = ing_valid_s1 && (ing_head_s1 ? !ing_drop_s1 : (ing_mode != MODE_DROP));
  wire found_beat_now = ing_silent_s1 &&
      (ing_underflow_now ? ing_match_s1 : (found && (ing_next_slot == found_slot)));
  wire owed_now = ing_silent_s1 && !found_beat_now;
  wire [59:0] owed_gap = ing_next_slot - ing_expect_slot;
  wire owed_at_load = ing_load && load_open && ing_valid_s1 && !ing_head_s1 && owed_gap[59] &&
      !(cancel_wait && (ing_next_slot == cancel_slot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total    <= '0;
      released_total <= '0;
      late_total     <= '0;
      flush_total    <= '0;
      owed_total     <= '0;
      found          <= 1'b0;
      found_slot     <= '0;
      found_beat     <= 1'b0;
      load_open      <= 1'b0;
      cancel_wait    <= 1'b0;
      cancel_slot    <= '0;
    end else begin
      taken_total    <= taken_total + 32'(taken);
      released_total <= released_total + 32'(ing_stb && ing_hit_p3);
      late_total     <= late_total + 32'(ing_late_inc);
      flush_total    <= flush_total + 32'(ing_flush_inc);

      if (ing_underflow_now) begin
        found      <= 1'b1;
        found_slot <= ing_expect_slot;
        found_beat <= found_beat_now;
      end else if (found && (ing_underflow || time_restart)) begin
        found      <= 1'b0;
        found_beat <= 1'b0;
      end else if (found_beat_now) begin
        found_beat <= 1'b1;
      end

      // Only a burst that is open at the restart can owe a beat in the load
      // cycle. A burst that an earlier load flushed keeps its old slot gap,
      // because the writer stops advancing its slots.
      load_open <= time_restart && (ing_mode == MODE_OPEN);
      cancel_wait <= time_restart && found && !ing_underflow && !found_beat && !found_beat_now;
      cancel_slot <= found_slot;

      // Owed beats of counted underflows
      owed_total <= owed_total + 32'(owed_now) + 32'(owed_at_load) +
          32'(found && ing_underflow && (found_beat || found_beat_now));
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken_total == 32'(ing_held) + released_total + late_total + flush_total + 32'(ing_flush_inc) +
        owed_total + 32'(found_beat));

  // Cover points
  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) ing_underflow);
  c_full_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);
  c_underflow_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n)
    found && !ing_underflow && time_restart && (found_beat || found_beat_now));
  c_owed_at_load :
  cover property (@(posedge clk) disable iff (!rst_n) owed_at_load);
  c_cancelled_at_load :
  cover property (@(posedge clk) disable iff (!rst_n)
    ing_load && cancel_wait && ing_valid_s1 && !ing_head_s1 && (ing_next_slot == cancel_slot));

endmodule
