// NCO tap checks
module hk_nco_tap_sva (
    clk,
    rst_n,
    rt_valid_q,
    gain_valid_q,
    time_restart,
    word_pending_valid,
    gain_pending_valid
);
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rt_valid_q;
  input logic gain_valid_q;
  input logic time_restart;
  input logic word_pending_valid;
  input logic gain_pending_valid;

  // Commands of one type are at least 16 cycles apart, so one copy is enough
  a_one_retune_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_valid_q && !time_restart |=> !rt_valid_q [* 15]);
  a_one_gain_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_valid_q && !time_restart |=> !gain_valid_q [* 15]);

  // The lane-port copy is committed before the next command can arrive
  a_retune_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_valid_q ##1 !time_restart [* HK_NCO_PORT_DELAY] |-> !word_pending_valid);
  a_gain_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_valid_q ##1 !time_restart [* HK_NCO_PORT_DELAY] |-> !gain_pending_valid);

endmodule
