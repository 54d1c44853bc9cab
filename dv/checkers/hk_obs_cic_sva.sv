// Bound assertions for the CIC of the I and Q components
module hk_obs_cic_sva (
    clk,
    rst_n,
    cic_ratio_log2,
    pick,
    cic_u_i,
    cic_u_q,
    cic_valid
);

  `include "hk_obs_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [HK_OBS_RATIO_W-1:0] cic_ratio_log2;
  input logic pick;
  input logic [HK_OBS_U_W-1:0] cic_u_i;
  input logic [HK_OBS_U_W-1:0] cic_u_q;
  input logic cic_valid;

  localparam integer U_MAX = 32767 * (1 << HK_OBS_NORM_FRAC);

  // The split combs and the squarer need four cycles per decimated sample
  logic [2:0] pick_history;

  always @(posedge clk) begin
    pick_history <= rst_n ? {pick_history[1:0], pick} : 3'b000;
  end

  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_ratio_log2 >= HK_OBS_RATIO_MIN && cic_ratio_log2 <= HK_OBS_RATIO_MAX);
  a_pick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_history == 3'b000);

  // A normalized sample stays inside the gain of the LO table
  a_u_bound_i :
  assert property (@(posedge clk) disable iff (!rst_n) cic_valid |-> $signed(
      cic_u_i
  ) <= U_MAX && $signed(
      cic_u_i
  ) >= -U_MAX);
  a_u_bound_q :
  assert property (@(posedge clk) disable iff (!rst_n) cic_valid |-> $signed(
      cic_u_q
  ) <= U_MAX && $signed(
      cic_u_q
  ) >= -U_MAX);

endmodule
