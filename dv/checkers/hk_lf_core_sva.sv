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

  // A 3:2 level with a zero third word: sum and carry of the pair alone, at
  // the width of a base lane or a state entry
  localparam int TERM_W = (HK_B_W > HK_S_W) ? HK_B_W : HK_S_W;

  function automatic bit term_zero(
      input logic [TERM_W-1:0] pair_sum, input logic [TERM_W-1:0] pair_carry,
      input logic [TERM_W-1:0] out_sum, input logic [TERM_W-1:0] out_carry, input int width);
    logic [TERM_W-1:0] mask;
    mask = (TERM_W'(1) << width) - 1'b1;
    return out_sum == ((pair_sum ^ pair_carry) & mask)
        && out_carry == ({pair_sum[TERM_W-2:0] & pair_carry[TERM_W-2:0], 1'b0} & mask);
  endfunction

  // The late terms are cleared with their pairs, and a cleared term adds
  // zero in both words whatever the decision copies hold
  for (genvar k = 0; k < HK_LANES; k++) begin : g_base
    a_late_cleared_base :
    assert property (@(posedge clk) disable iff (!rst_n) time_restart || stab_restart |=> term_zero(
        base_sum[k*HK_B_W+:HK_B_W],
        base_carry[k*HK_B_W+:HK_B_W],
        lf_base_sum[k*HK_B_W+:HK_B_W],
        lf_base_carry[k*HK_B_W+:HK_B_W],
        HK_B_W
    ));
  end

  for (genvar i = 0; i < STATES; i++) begin : g_state
    a_late_cleared_state :
    assert property (@(posedge clk) disable iff (!rst_n) time_restart || stab_restart |=> term_zero(
        state_sum[i*HK_S_W+:HK_S_W],
        state_carry[i*HK_S_W+:HK_S_W],
        lf_state_sum[i*HK_S_W+:HK_S_W],
        lf_state_carry[i*HK_S_W+:HK_S_W],
        HK_S_W
    ));
  end

endmodule
