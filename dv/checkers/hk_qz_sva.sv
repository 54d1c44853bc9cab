// Assertions for hk_qz
module hk_qz_sva #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic seq_dith_valid,
    input logic [3:0] seq_dith_level,
    input logic [30:0] reg_dither_seed,
    input logic time_restart,
    input logic time_restart_early,
    input logic [LANES-1:0] qz_y,
    input logic [LANES-1:0] qz_dec,
    input logic [LANES*20-1:0] qz_dither
);

  // Decision register follows the quantizer
  a_dec_follow :
  assert property (@(posedge clk) disable iff (!rst_n) !time_restart |=> qz_dec == $past(qz_y));

  a_dec_load :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> qz_dec == '0);

  a_y_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(qz_y));

  // Dither reads zero in the load cycle
  a_dither_load :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> qz_dither == '0);

  // Tap level in range, seed nonzero when it is taken
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dith_valid |-> seq_dith_level <= 4'd11);

  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |-> reg_dither_seed != '0);

  // Every lane stays within r << 11
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_dither_range :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        qz_dither[lane*20+:20]
    ) >= -20'sd262144 && $signed(
        qz_dither[lane*20+:20]
    ) <= 20'sd260096);
  end

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
