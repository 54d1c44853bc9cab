// Bound assertions for hk_stab
module hk_stab_sva (
    clk,
    rst_n,
    lf_state_sum,
    lf_state_carry,
    lf_state_valid,
    lf_state_thr,
    lf_state_mask,
    lf_osc_sum,
    lf_osc_carry,
    lf_base_sum,
    lf_base_carry,
    time_restart,
    time_restart_early,
    stab_restart,
    stab_overload
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int LANES = HK_LANES;
  parameter int RES = HK_RES;

  localparam int STATES = 2 * RES;

  input logic clk;
  input logic rst_n;
  input logic [STATES*HK_S_W-1:0] lf_state_sum;
  input logic [STATES*HK_S_W-1:0] lf_state_carry;
  input logic lf_state_valid;
  input logic [HK_S_W-1:0] lf_state_thr;
  input logic [STATES-1:0] lf_state_mask;
  input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_sum;
  input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_carry;
  input logic [LANES*HK_B_W-1:0] lf_base_sum;
  input logic [LANES*HK_B_W-1:0] lf_base_carry;
  input logic time_restart;
  input logic time_restart_early;
  input logic stab_restart;
  input logic stab_overload;

  // Reference flags from whole values, in wide integers
  function automatic bit base_flag();
    for (int k = 0; k < LANES; k++) begin
      longint value;
      value = longint'($signed(lf_base_sum[k*HK_B_W+:HK_B_W])) +
          longint'($signed(lf_base_carry[k*HK_B_W+:HK_B_W]));
      value = longint'($signed(HK_B_W'(value)));
      if (value >= (64'sd1 <<< (HK_B_W - 2)) || value < -(64'sd1 <<< (HK_B_W - 2))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit state_flag();
    longint thr;
    thr = longint'(lf_state_thr);
    for (int i = 0; i < STATES; i++) begin
      longint value;
      logic [HK_S_W-1:0] resolved;
      resolved = lf_state_sum[i*HK_S_W+:HK_S_W] + lf_state_carry[i*HK_S_W+:HK_S_W];
      value = longint'($signed(resolved));
      if (lf_state_mask[i] && (value > thr || value < -thr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Oscillator entries of the one-lane loop against 2.0
  function automatic bit osc_flag();
    for (int i = 0; i < HK_OSC_STATES && LANES == 1; i++) begin
      logic signed [HK_OSC_W-1:0] wide;
      wide = lf_osc_sum[i*HK_OSC_W+:HK_OSC_W] + lf_osc_carry[i*HK_OSC_W+:HK_OSC_W];
      if (wide > (64'sd1 <<< 57) || wide < -(64'sd1 <<< 57)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit flag_model();
    return base_flag() || (lf_state_valid && (state_flag() || osc_flag()));
  endfunction

  // The carry-save compare is exact only for thresholds below 2^24
  a_thr_range :
  assert property (@(posedge clk) disable iff (!rst_n) lf_state_thr < (HK_S_W'(1) << 24));

  // The restart lands exactly one cycle after the flag
  a_restart_after_flag :
  assert property (@(posedge clk) disable iff (!rst_n) !time_restart |=> stab_restart == $past(
      flag_model()
  ));

  // Thresholds are 2^(18+e) with e from -8 to 5 while the state is valid
  // The one-lane loop leaves THR at its reset value of zero in cycles without a
  // valid state, so the check waits for lf_state_valid.
  a_thr_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lf_state_valid |-> $onehot(
      lf_state_thr
  ) && lf_state_thr >= (HK_S_W'(1) << 10) && lf_state_thr <= (HK_S_W'(1) << 23));

  a_restart_source :
  assert property (@(posedge clk) disable iff (!rst_n) stab_restart |-> $past(
      flag_model() && !time_restart
  ));

  // States count only while valid and only where the mask is set
  a_invalid_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) !lf_state_valid && !base_flag() |=> !stab_restart);

  a_masked_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) !base_flag() && !state_flag() && !osc_flag() |=>
      !stab_restart);

  a_restart_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> !stab_restart);

  // One count per restart
  a_overload_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stab_overload == (stab_restart && !time_restart));

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
