// Load cycle of the loop core trees
module hk_lf_core_sva (
    clk,
    rst_n,
    time_restart,
    r_digits_d3,
    f_digits_d3,
    lf_state_valid,
    lf_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int RES = HK_RES;

  localparam int STATES = 2 * RES;

  input logic clk;
  input logic rst_n;
  input logic time_restart;
  input logic [HK_LANES*STATES*LF_DSEL_W-1:0] r_digits_d3;
  input logic [STATES*STATES*LF_DSEL_W-1:0] f_digits_d3;
  input logic lf_state_valid;
  input logic [HK_OFFSETS*HK_B_W-1:0] lf_offset;

  // The resolved state copies in the products have no clear. Every digit is
  // zero in the load cycle, and stage A reloads the copies at its end.
  a_load_digits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_restart |=> r_digits_d3 == '0 && f_digits_d3 == '0);

  a_load_reloads_state :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> lf_state_valid);

  // The offsets reach zero through their dropped terms
  a_load_offsets_zero :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> lf_offset == '0);

endmodule
