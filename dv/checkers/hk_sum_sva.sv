// Bound assertions for hk_sum
module hk_sum_sva #(
    parameter int LANES = 4
) (
    clk,
    rst_n,
    nco_x,
    nco_b_x,
    sum_x,
    sum_clamp_inc
);

  `include "hk_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [LANES*HK_X_W-1:0] nco_x;
  input logic [LANES*HK_X_W-1:0] nco_b_x;
  input logic [LANES*HK_X_W-1:0] sum_x;
  input logic [HK_EV_INC_W-1:0] sum_clamp_inc;

  localparam int X_MAX = 2 ** (HK_X_W - 1) - 1;
  localparam int X_MIN = -(2 ** (HK_X_W - 1));

  // Reference sum, clamp flags and count, written from the definition
  logic [LANES*HK_X_W-1:0] expected_x;
  logic [LANES-1:0] expected_high;
  logic [LANES-1:0] expected_low;
  int expected_count;

  always_comb begin
    expected_count = 0;
    for (int k = 0; k < LANES; k++) begin
      int total;
      total = int'($signed(nco_x[k*HK_X_W+:HK_X_W])) + int'($signed(nco_b_x[k*HK_X_W+:HK_X_W]));
      expected_high[k] = total > X_MAX;
      expected_low[k] = total < X_MIN;
      if (expected_high[k]) total = X_MAX;
      if (expected_low[k]) total = X_MIN;
      expected_x[k*HK_X_W+:HK_X_W] = total[HK_X_W-1:0];
      expected_count += int'(expected_high[k]) + int'(expected_low[k]);
    end
  end

  logic rst_prev;
  int   count_prev;

  always @(posedge clk) begin
    rst_prev   <= rst_n;
    count_prev <= expected_count;
  end

  // The first edge is skipped, because a reset that is already low at time
  // zero gives the flops no negative edge to clear them on
  bit clock_seen = 1'b0;
  always @(posedge clk) clock_seen <= 1'b1;

  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum_x == expected_x);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> int'(sum_clamp_inc) == count_prev);
  a_count_reset :
  assert property (@(posedge clk) clock_seen && !rst_n |-> sum_clamp_inc == '0);
  a_count_first :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev |-> sum_clamp_inc == '0);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sum_x, sum_clamp_inc}));

  c_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) |expected_high);
  c_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) |expected_low);
  c_clamp_all :
  cover property (@(posedge clk) disable iff (!rst_n) &(expected_high | expected_low));

endmodule
