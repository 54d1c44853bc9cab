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

  // TX4 has 13 counters, OSC1 adds CNT_OSC_SLOT
  parameter integer COUNTERS = HK_CNT_NUM;

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [COUNTERS*HK_EV_INC_W-1:0] cnt_inc;
  output wire [COUNTERS*HK_CNT_W-1:0] cnt_value;

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
      reg  [   HK_CNT_W-1:0] count_q;
      wire [HK_EV_INC_W-1:0] step;
      wire [     HK_CNT_W:0] sum;

      assign step = cnt_inc[index*HK_EV_INC_W+:HK_EV_INC_W];
      assign sum  = {1'b0, count_q} + {{(HK_CNT_W + 1 - HK_EV_INC_W) {1'b0}}, step};

      // Saturate on the carry out, so no wide compare follows the adder
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {HK_CNT_W{1'b0}};
        end else if (cnt_clear) begin
          count_q <= {HK_CNT_W{1'b0}};
        end else if (sum[HK_CNT_W]) begin
          count_q <= {HK_CNT_W{1'b1}};
        end else begin
          count_q <= sum[HK_CNT_W-1:0];
        end
      end

      assign cnt_value[index*HK_CNT_W+:HK_CNT_W] = count_q;
    end
  endgenerate

endmodule
