// Bound assertions for hk_out
module hk_out_sva #(
    parameter int LANES = 4
) (
    clk,
    rst_n,
    seq_mute_valid,
    reg_mute_pattern,
    reg_marker_log2,
    time_out_next,
    time_restart,
    time_restart_early,
    mute_q,
    out_lane,
    out_marker,
    out_muted
);

  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_mute_valid;
  input logic [HK_PATTERN_W-1:0] reg_mute_pattern;
  input logic [HK_MARKER_W-1:0] reg_marker_log2;
  input logic [HK_TIME_W-1:0] time_out_next;
  input logic time_restart;
  input logic time_restart_early;
  input logic mute_q;
  input logic [LANES-1:0] out_lane;
  input logic out_marker;
  input logic out_muted;

  // Previous-cycle copies
  logic rst_prev;
  logic mute_prev;
  logic tap_prev;
  logic [2:0] restart_prev;
  logic [HK_PATTERN_W-1:0] pattern_prev;
  logic [HK_MARKER_W-1:0] log2_prev;
  logic [HK_TIME_W-1:0] time_prev;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    mute_prev <= mute_q;
    tap_prev <= seq_mute_valid;
    restart_prev <= rst_n ? {restart_prev[1:0], time_restart} : 3'b000;
    pattern_prev <= reg_mute_pattern;
    log2_prev <= reg_marker_log2;
    time_prev <= time_out_next;
  end

  localparam logic [LANES-1:0] LANE_RESET = HK_MUTE_PATTERN_RESET[LANES-1:0];

  // Muted sample t carries pattern bit t mod 4
  function automatic logic [LANES-1:0] lanes_of(input logic [HK_PATTERN_W-1:0] pattern,
                                                input logic [HK_TIME_W-1:0] first);
    for (int k = 0; k < LANES; k++) lanes_of[k] = pattern[2'(first+64'(k))];
  endfunction

  wire [LANES-1:0] expected_pattern = lanes_of(pattern_prev, time_prev);

  // Reset values. The first edge is skipped because a reset that is already low
  // at time zero gives the flops no negative edge to clear them on.
  bit clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  a_reset_lane :
  assert property (@(posedge clk) clock_seen && !rst_n |-> out_lane == LANE_RESET && !out_marker &&
      out_muted);
  a_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_prev |-> out_lane == LANE_RESET && out_marker && out_muted);

  // Marker period, written as a shift round trip
  a_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> out_marker == (((time_prev >> log2_prev) << log2_prev) == time_prev));

  // Muted lanes carry the pattern
  a_muted_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & mute_prev & !tap_prev |-> out_lane == expected_pattern && out_muted);
  a_muted_last_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & out_muted |-> out_lane[LANES-1] == expected_pattern[LANES-1]);

  // Pattern for three blocks from a load
  a_restart_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & (|restart_prev) |-> out_lane == expected_pattern && out_muted);

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
