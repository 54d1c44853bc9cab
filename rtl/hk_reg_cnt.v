// Saturating event counters
module hk_reg_cnt (
    clk,
    rst_n,
    cnt_clear,
    cnt_inc,
    cnt_value
);

  // Shared tables, most entries are for other units
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // 13 in TX4, 14 in OSC1 and TX4D, 9 for the band B rows of TX4D
  parameter integer COUNTERS = HK_CNT_NUM;

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [COUNTERS*HK_EV_INC_W-1:0] cnt_inc;
  output wire [COUNTERS*HK_CNT_W-1:0] cnt_value;

  // Registered events
  // The clear and the increments are registered so that the APB decode and the
  // flush count end at a flop. The count then runs one cycle behind, and
  // cnt_value gives its next value, which is the count of the current cycle.
  reg clear_q;
  reg [COUNTERS*HK_EV_INC_W-1:0] inc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      inc_q   <= {(COUNTERS * HK_EV_INC_W) {1'b0}};
    end else begin
      clear_q <= cnt_clear;
      inc_q   <= cnt_inc;
    end
  end

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
      reg  [   HK_CNT_W-1:0] count_q;
      reg  [   HK_CNT_W-1:0] count_next;
      wire [HK_EV_INC_W-1:0] step;
      wire [     HK_CNT_W:0] sum;

      assign step = inc_q[index*HK_EV_INC_W+:HK_EV_INC_W];
      assign sum  = {1'b0, count_q} + {{(HK_CNT_W + 1 - HK_EV_INC_W) {1'b0}}, step};

      // Saturate on the carry out, so no wide compare follows the adder
      always @(*) begin
        if (clear_q) count_next = {HK_CNT_W{1'b0}};
        else if (sum[HK_CNT_W]) count_next = {HK_CNT_W{1'b1}};
        else count_next = sum[HK_CNT_W-1:0];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= {HK_CNT_W{1'b0}};
        else count_q <= count_next;
      end

      assign cnt_value[index*HK_CNT_W+:HK_CNT_W] = count_next;
    end
  endgenerate

endmodule
