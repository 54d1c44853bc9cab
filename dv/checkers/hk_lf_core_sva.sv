// Load cycle of the loop core trees, and the clear of the late decision terms
module hk_lf_core_sva (
    clk,
    rst_n,
    time_restart,
    stab_restart,
    r_digits_d3,
    f_digits_d3,
    lf_state_valid,
    lf_offset,
    base_sum,
    base_carry,
    state_sum,
    state_carry,
    lf_base_sum,
    lf_base_carry,
    lf_state_sum,
    lf_state_carry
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
  input logic stab_restart;
  input logic [HK_LANES*STATES*LF_DSEL_W-1:0] r_digits_d3;
  input logic [STATES*STATES*LF_DSEL_W-1:0] f_digits_d3;
  input logic lf_state_valid;
  input logic [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  input logic [HK_LANES*HK_B_W-1:0] base_sum;
  input logic [HK_LANES*HK_B_W-1:0] base_carry;
  input logic [STATES*HK_S_W-1:0] state_sum;
  input logic [STATES*HK_S_W-1:0] state_carry;
  input logic [HK_LANES*HK_B_W-1:0] lf_base_sum;
  input logic [HK_LANES*HK_B_W-1:0] lf_base_carry;
  input logic [STATES*HK_S_W-1:0] lf_state_sum;
  input logic [STATES*HK_S_W-1:0] lf_state_carry;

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

  // A 3:2 level with a zero third word, per lane or entry
  function automatic bit base_term_zero();
    for (int k = 0; k < HK_LANES; k++) begin
      logic [HK_B_W-1:0] s, c;
      s = base_sum[k*HK_B_W+:HK_B_W];
      c = base_carry[k*HK_B_W+:HK_B_W];
      if (lf_base_sum[k*HK_B_W+:HK_B_W] != (s ^ c)) return 1'b0;
      if (lf_base_carry[k*HK_B_W+:HK_B_W] != {s[HK_B_W-2:0] & c[HK_B_W-2:0], 1'b0}) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit state_term_zero();
    for (int i = 0; i < STATES; i++) begin
      logic [HK_S_W-1:0] s, c;
      s = state_sum[i*HK_S_W+:HK_S_W];
      c = state_carry[i*HK_S_W+:HK_S_W];
      if (lf_state_sum[i*HK_S_W+:HK_S_W] != (s ^ c)) return 1'b0;
      if (lf_state_carry[i*HK_S_W+:HK_S_W] != {s[HK_S_W-2:0] & c[HK_S_W-2:0], 1'b0}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The late terms are cleared with their pairs, and a cleared term adds
  // zero in both words whatever the decision copies hold
  a_late_cleared_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_restart || stab_restart |=> base_term_zero());

  a_late_cleared_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_restart || stab_restart |=> state_term_zero());

endmodule
