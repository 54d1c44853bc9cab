// Bound assertions for hk_lf
module hk_lf_sva (
    clk,
    rst_n,
    time_phase,
    time_restart_early,
    stab_restart,
    qz_dither,
    seg_rv_d3,
    seg_rv_d2,
    xt_x_d3,
    xt_own_d3,
    lf_base_sum,
    lf_base_carry,
    lf_state,
    lf_state_valid,
    lf_state_mask
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int LANES = HK_LANES;
  parameter int RES = HK_RES;

  localparam int STATES = 2 * RES;

  localparam logic signed [HK_S_W-1:0] STATE_LIMIT = (1 <<< 25) - 55;
  localparam logic signed [HK_B_W-1:0] BASE_LIMIT = (1 <<< 28) - 54;

  input logic clk;
  input logic rst_n;
  input logic time_phase;
  input logic time_restart_early;
  input logic stab_restart;
  input logic [LANES*HK_DITH_W-1:0] qz_dither;
  input logic [LANES-1:0] seg_rv_d3;
  input logic [LANES-1:0] seg_rv_d2;
  input logic [LANES*HK_X_W-1:0] xt_x_d3;
  input logic [LANES*HK_B_W-1:0] xt_own_d3;
  input logic [LANES*HK_B_W-1:0] lf_base_sum;
  input logic [LANES*HK_B_W-1:0] lf_base_carry;
  input logic [STATES*HK_S_W-1:0] lf_state;
  input logic lf_state_valid;
  input logic [STATES-1:0] lf_state_mask;

  // Restart as the sections see it, one cycle after the early restart
  logic time_restart;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) time_restart <= 1'b0;
    else time_restart <= time_restart_early;

  // Values as the quantizer and the stage A compare see them
  logic signed [HK_B_W-1:0] base[LANES];
  logic signed [HK_B_W-1:0] own_only[LANES];
  logic signed [HK_S_W-1:0] state[STATES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      base[k] = lf_base_sum[k*HK_B_W+:HK_B_W] + lf_base_carry[k*HK_B_W+:HK_B_W];
      own_only[k] = xt_own_d3[k*HK_B_W+:HK_B_W] + HK_B_W'($signed(xt_x_d3[k*HK_X_W+:HK_X_W])) +
          HK_B_W'($signed(qz_dither[k*HK_DITH_W+:HK_DITH_W]));
    end
    for (int i = 0; i < STATES; i++) state[i] = lf_state[i*HK_S_W+:HK_S_W];
  end

  function automatic bit bases_match(input logic [LANES*HK_B_W-1:0] expected);
    for (int k = 0; k < LANES; k++) if (base[k] != expected[k*HK_B_W+:HK_B_W]) return 1'b0;
    return 1'b1;
  endfunction

  logic [LANES*HK_B_W-1:0] own_flat;
  always_comb for (int k = 0; k < LANES; k++) own_flat[k*HK_B_W+:HK_B_W] = own_only[k];

  function automatic bit states_within();
    for (int i = 0; i < STATES; i++)
    if (state[i] > STATE_LIMIT || state[i] < -STATE_LIMIT) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit bases_within();
    for (int k = 0; k < LANES; k++) if (base[k] > BASE_LIMIT || base[k] < -BASE_LIMIT) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit unused_zero();
    for (int i = 0; i < STATES; i++) if (!lf_state_mask[i] && state[i] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Four-lane tree parity and restart lanes
  if (LANES > 1) begin : g_four
    // The registered tree parity follows the timebase
    a_parity :
    assert property (@(posedge clk) disable iff (!rst_n) lf_state_valid == !time_phase);

    // An overload restart sits at lane 0 of the block at D = 3
    a_restart_lane0 :
    assert property (@(posedge clk) disable iff (!rst_n) stab_restart |-> seg_rv_d3[0]);

    a_restart_travels :
    assert property (@(posedge clk) disable iff (!rst_n)
        stab_restart && !time_restart |=> seg_rv_d2[0]);

    // A restart at lane 0 leaves only x, dither and the own-block x terms in the base
    a_restart_masks_base :
    assert property (@(posedge clk) disable iff (!rst_n)
        seg_rv_d3[0] && !time_restart |=> bases_match(
        $past(own_flat)
    ));

    // The chain state at a lane-0 restart of an even block is zero
    a_restart_masks_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        seg_rv_d3[0] && time_phase && !time_restart |=> lf_state_valid && lf_state == '0);

    // The blocks at D = 7 to 4 in the restart cycle are flushed, so the
    // x word and the own-block terms read zero for four cycles after it
    logic [3:0] flushed;

    always_ff @(posedge clk or negedge rst_n)
      if (!rst_n) flushed <= '0;
      else flushed <= {flushed[2:0], time_restart};

    a_load_flushes_xterm :
    assert property (@(posedge clk) disable iff (!rst_n)
        |flushed |-> xt_x_d3 == '0 && xt_own_d3 == '0);
  end

  // Ranges the thresholds guarantee
  a_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) lf_state_valid |-> states_within());

  a_base_range :
  assert property (@(posedge clk) disable iff (!rst_n) bases_within());

  a_unused_states_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lf_state_valid |-> unused_zero());

  // Everything reads zero in the load cycle
  a_load_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_restart |=> lf_base_sum == '0 && lf_base_carry == '0 && lf_state == '0);

endmodule
