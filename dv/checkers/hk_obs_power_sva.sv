// Bound assertions for the power accumulator
module hk_obs_power_sva (
    clk,
    rst_n,
    high_pending,
    high_load,
    sum_high,
    term_high,
    sum_carry,
    power_sum,
    power_settled
);

  `include "hk_obs_defs.vh"

  localparam integer WORD_W = HK_OBS_POWER_W / 2;

  input logic clk;
  input logic rst_n;
  input logic high_pending;
  input logic high_load;
  input logic [WORD_W-1:0] sum_high;
  input logic [HK_OBS_TERM_W-WORD_W-1:0] term_high;
  input logic sum_carry;
  input logic [HK_OBS_POWER_W-1:0] power_sum;
  input logic power_settled;

  // Previous-cycle copies
  logic rst_prev;
  logic settled_prev;
  logic [HK_OBS_POWER_W-1:0] sum_prev;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    settled_prev <= power_settled;
    sum_prev <= power_sum;
  end

  // The sum stays below 2^63, so the high half never carries out or reaches bit 63
  wire [WORD_W:0] next_high = {1'b0, high_load ? {WORD_W{1'b0}} : sum_high} + {1'b0, term_high} +
      {{WORD_W{1'b0}}, sum_carry};

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) high_pending |-> !next_high[WORD_W:WORD_W-1]);
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) !sum_high[WORD_W-1]);

  // Settled means final, the sum holds for as long as the flag stays up
  a_settled_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev && settled_prev && power_settled |-> power_sum == sum_prev);

endmodule
