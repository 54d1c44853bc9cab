// Cover points of the loop restart and swap bookkeeping
module hk_lf_seg_sva (
    input logic clk,
    input logic rst_n,
    input logic stab_restart,
    input logic seg_swap_d3,
    input logic [1:0] seg_lane_d3
);

  wire swap_in_restart = stab_restart && seg_swap_d3;

  // Bank swap in the block of an overload restart, per lane. Verilator merges
  // the points of a generate loop, so each lane has its own statement.
  c_swap_restart_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) swap_in_restart && seg_lane_d3 == 2'd0);
  c_swap_restart_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) swap_in_restart && seg_lane_d3 == 2'd1);
  c_swap_restart_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) swap_in_restart && seg_lane_d3 == 2'd2);
  c_swap_restart_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) swap_in_restart && seg_lane_d3 == 2'd3);

endmodule
