// Four-phase stage of one channel, 600 MS/s to 2.4 GS/s
module hk_int_poly (
    clk,
    rst_n,
    time_restart,
    hb2_out,
    int_lanes
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input signed [HK_INT_B_W-1:0] hb2_out;
  output reg [HK_LANES*HK_INT_W-1:0] int_lanes;

  localparam integer DEPTH = HK_INT_POLY_DEPTH;
  localparam signed [HK_INT_SUM3_W-1:0] ROUND = 1 <<< (HK_INT_POLY_SHIFT - 1);
  localparam signed [HK_INT_SUM3_W-1:0] G4 = 4;
  localparam signed [HK_INT_SUM3_W-1:0] G10 = 10;
  localparam signed [HK_INT_SUM3_W-1:0] G20 = 20;
  localparam signed [HK_INT_SUM3_W-1:0] G31 = 31;
  localparam signed [HK_INT_SUM3_W-1:0] G40 = 40;
  localparam signed [HK_INT_SUM3_W-1:0] G44 = 44;
  localparam integer FLUSH = 10;

  // bl[0] and bl[1] only pad the latency, bl[2] is the newest b of the block
  reg signed [HK_INT_B_W-1:0] bl[0:DEPTH-1];
  // The low bits are rounded away and the top bits are guard bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HK_INT_SUM3_W-1:0] sum0;
  wire signed [HK_INT_SUM3_W-1:0] sum1;
  wire signed [HK_INT_SUM3_W-1:0] sum2;
  wire signed [HK_INT_SUM3_W-1:0] sum3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [HK_INT_SUM3_W-1:0] b0;
  wire signed [HK_INT_SUM3_W-1:0] b1;
  wire signed [HK_INT_SUM3_W-1:0] b2;
  wire signed [HK_INT_SUM3_W-1:0] b3;
  reg [FLUSH-1:1] restart_d;
  wire flush;
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < DEPTH; index = index + 1) bl[index] <= 0;
    end else begin
      bl[0] <= hb2_out;
      for (index = 1; index < DEPTH; index = index + 1) bl[index] <= bl[index-1];
    end
  end

  // Taps 1 4 10 20 31 40 44 40 31 20 10 4 1 by phase
  assign b0   = {{(HK_INT_SUM3_W - HK_INT_B_W) {bl[2][HK_INT_B_W-1]}}, bl[2]};
  assign b1   = {{(HK_INT_SUM3_W - HK_INT_B_W) {bl[3][HK_INT_B_W-1]}}, bl[3]};
  assign b2   = {{(HK_INT_SUM3_W - HK_INT_B_W) {bl[4][HK_INT_B_W-1]}}, bl[4]};
  assign b3   = {{(HK_INT_SUM3_W - HK_INT_B_W) {bl[5][HK_INT_B_W-1]}}, bl[5]};
  assign sum0 = b0 + G31 * b1 + G31 * b2 + b3 + ROUND;
  assign sum1 = G4 * b0 + G40 * b1 + G20 * b2 + ROUND;
  assign sum2 = G10 * b0 + G44 * b1 + G10 * b2 + ROUND;
  assign sum3 = G20 * b0 + G40 * b1 + G4 * b2 + ROUND;

  // Restart flush
  // Halfband 2 and bl are not cleared at a load. Words from before it take ten
  // cycles to drain through the three halfband 2 stages and bl, and int_lanes
  // is held at zero until they are gone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_d <= 0;
    else restart_d <= {restart_d[FLUSH-2:1], time_restart};
  end

  assign flush = time_restart | (|restart_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) int_lanes <= 0;
    else if (flush) int_lanes <= 0;
    else
      int_lanes <= {
        sum3[HK_INT_POLY_SHIFT+HK_INT_W-1:HK_INT_POLY_SHIFT],
        sum2[HK_INT_POLY_SHIFT+HK_INT_W-1:HK_INT_POLY_SHIFT],
        sum1[HK_INT_POLY_SHIFT+HK_INT_W-1:HK_INT_POLY_SHIFT],
        sum0[HK_INT_POLY_SHIFT+HK_INT_W-1:HK_INT_POLY_SHIFT]
      };
  end

endmodule
