// Timebase checker
module hk_time_sva #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic sync_in,
    input logic reg_sync_arm,
    input logic [63:0] reg_sync_load,
    input logic [63:0] time_out,
    input logic [63:0] time_out_next,
    input logic [63:0] time_cmd,
    input logic [63:0] time_ing,
    input logic time_restart,
    input logic time_restart_early,
    input logic time_arm_clear,
    input logic time_sync_unarmed
);

  `include "hk_defs.vh"

  localparam logic [63:0] STEP = 64'(LANES);
  localparam logic [63:0] CMD_AHEAD = 64'(LANES * HK_D_CMD);
  localparam logic [63:0] ING_AHEAD = 64'(LANES * HK_D_ING);

  logic [1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 2'd0;
    else if (settled != 2'd3) settled <= settled + 2'd1;
  end

  // Counting
  a_next_step :
  assert property (@(posedge clk) disable iff (!rst_n) !time_restart |-> time_out_next == time_out + STEP);
  a_next_taken :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> time_out == $past(time_out_next));
  a_cmd_time :
  assert property (@(posedge clk) disable iff (!rst_n) time_cmd == time_out + CMD_AHEAD);
  a_ing_time :
  assert property (@(posedge clk) disable iff (!rst_n) time_ing == time_out + ING_AHEAD);

  // Pulses
  a_arm_needs_reg :
  assert property (@(posedge clk) disable iff (!rst_n) time_arm_clear |-> reg_sync_arm);
  a_arm_or_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n) !(time_arm_clear && time_sync_unarmed));
  a_pulse_is_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (time_arm_clear || time_sync_unarmed) |-> $past(
      sync_in
  ) && !$past(
      sync_in, 2
  ));
  a_edge_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) settled == 2'd3 && $past(
      sync_in
  ) && !$past(
      sync_in, 2
  ) |-> time_arm_clear || time_sync_unarmed);

  // Load
  a_arm_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) time_arm_clear |=> !time_arm_clear [* 3]);
  a_restart_follows :
  assert property (@(posedge clk) disable iff (!rst_n) time_arm_clear |-> ##3 time_restart);
  a_restart_cause :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |-> $past(time_arm_clear, 3));
  a_restart_copy :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));
  a_load_value :
  assert property (@(posedge clk) disable iff (!rst_n) time_arm_clear |-> ##4 time_out == $past(
      reg_sync_load, 4
  ));

endmodule
