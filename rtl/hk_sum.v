// Band sum of TX4D. Each lane adds the band A and band B NCO words and
// saturates the 21-bit result to the 20-bit loop input. The sum is left
// unregistered, because the first register of the loop's x-term section takes
// it, and only the count of clamped lanes of the block is registered here.
module hk_sum (
    clk,
    rst_n,
    nco_x,
    nco_b_x,
    sum_x,
    sum_clamp_inc
);

  `include "hk_defs.vh"

  parameter integer LANES = HK_LANES;

  localparam integer SUM_W = HK_X_W + 1;
  localparam integer COUNT_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire [LANES*HK_X_W-1:0] nco_x;
  input wire [LANES*HK_X_W-1:0] nco_b_x;
  output wire [LANES*HK_X_W-1:0] sum_x;
  output wire [HK_EV_INC_W-1:0] sum_clamp_inc;

  wire [LANES-1:0] clamped;

  // Add and saturate per lane
  // A 21-bit sum is out of range exactly when its top two bits differ, and
  // then its sign picks the limit.
  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire [HK_X_W-1:0] band_a = nco_x[k*HK_X_W+:HK_X_W];
      wire [HK_X_W-1:0] band_b = nco_b_x[k*HK_X_W+:HK_X_W];
      wire [SUM_W-1:0] total = {band_a[HK_X_W-1], band_a} + {band_b[HK_X_W-1], band_b};
      wire sign = total[SUM_W-1];

      assign clamped[k] = sign ^ total[SUM_W-2];
      assign sum_x[k*HK_X_W+:HK_X_W] = clamped[k] ? {sign, {(HK_X_W - 1) {~sign}}}
                                                  : total[HK_X_W-1:0];
    end
  endgenerate

  // Clamp count
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] count_q;
  integer lane;

  always @(*) begin
    count_next = {COUNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      count_next = count_next + {{(COUNT_W - 1) {1'b0}}, clamped[lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= {COUNT_W{1'b0}};
    else count_q <= count_next;
  end

  assign sum_clamp_inc = {{(HK_EV_INC_W - COUNT_W) {1'b0}}, count_q};

endmodule
