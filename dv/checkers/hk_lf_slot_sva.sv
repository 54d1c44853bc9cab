// Bound assertions for the one-lane slot core
module hk_lf_slot_sva #(
    parameter integer RESTART_COPIES = 1,
    parameter integer RES = 4
) (
    clk,
    rst_n,
    time_restart,
    time_restart_early,
    restart_copy,
    stab_restart,
    qz_y,
    ctl_slot_d4,
    ctl_even_d4,
    ctl_keep_d4,
    ctl_copy_d4,
    ctl_slot_d3,
    ctl_even_d3,
    ctl_restart_d3,
    ctl_same_d3,
    ctl_slot_d2,
    ctl_valid_d2,
    tree_slot_hot,
    tree_odd_hot,
    sel_f_digits,
    sel_fo_digits,
    sel_r0_digits,
    sel_r1_digits,
    lf_state,
    lf_osc_sum,
    lf_osc_carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int STATES = 2 * RES;
  localparam int SLOTS = HK_OSC_SLOTS;
  localparam int ROW_DIGITS_W = (STATES + HK_OSC_STATES) * LF_DSEL_W;
  localparam int OSC_DSEL_W = HK_OSC_DIGITS * LF_DIGIT_W;
  localparam logic signed [HK_OSC_W-1:0] OSC_RANGE = HK_OSC_W'(1) <<< (HK_OSC_W - 2);

  input logic clk;
  input logic rst_n;
  input logic time_restart;
  input logic time_restart_early;
  input logic [RESTART_COPIES-1:0] restart_copy;
  input logic stab_restart;
  input logic qz_y;
  input logic [HK_OSC_SLOT_W-1:0] ctl_slot_d4;
  input logic ctl_even_d4;
  input logic ctl_keep_d4;
  input logic ctl_copy_d4;
  input logic [HK_OSC_SLOT_W-1:0] ctl_slot_d3;
  input logic ctl_even_d3;
  input logic ctl_restart_d3;
  input logic ctl_same_d3;
  input logic [HK_OSC_SLOT_W-1:0] ctl_slot_d2;
  input logic ctl_valid_d2;
  input logic [HK_OSC_SLOTS-1:0] tree_slot_hot;
  input logic [HK_OSC_SLOTS-1:0] tree_odd_hot;
  input logic [STATES*ROW_DIGITS_W-1:0] sel_f_digits;
  input logic [HK_OSC_FO_WORDS*OSC_DSEL_W-1:0] sel_fo_digits;
  input logic [ROW_DIGITS_W-1:0] sel_r0_digits;
  input logic [ROW_DIGITS_W-1:0] sel_r1_digits;
  input logic [STATES*HK_S_W-1:0] lf_state;
  input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_sum;
  input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_carry;

  logic signed [HK_OSC_W-1:0] osc[HK_OSC_STATES];
  always_comb
    for (int i = 0; i < HK_OSC_STATES; i++)
      osc[i] = lf_osc_sum[i*HK_OSC_W+:HK_OSC_W] + lf_osc_carry[i*HK_OSC_W+:HK_OSC_W];

  // Round parity of each slot's last sample in the tree
  logic [SLOTS-1:0] last_even;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) last_even <= '0;
    else if (!time_restart) last_even[ctl_slot_d3] <= ctl_even_d3;

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_slot_d4 < SLOTS && ctl_slot_d3 < SLOTS && ctl_slot_d2 < SLOTS);

  a_y_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(qz_y));

  // A slot's rounds alternate in parity between restarts
  a_parity_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_restart_d3 |-> ctl_even_d3 != last_even[ctl_slot_d3]);

  // An overload flag restarts the sample that enters the tree next
  a_overload_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) stab_restart |-> ctl_restart_d3);

  // With N = 1 the sample in the tree follows its own slot's previous round
  a_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !time_restart && !$past(
      time_restart
  ) && ctl_same_d3 |-> ctl_slot_d3 == ctl_slot_d2);

  // An even restart round holds zero loop states and the initial oscillator states
  a_restart_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_restart_d3 && ctl_even_d3 && !time_restart |=> ctl_valid_d2 && lf_state == '0);

  // Oscillator entries stay within a quarter of their range, far from a wrap
  a_osc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid_d2 |-> osc[0] <= OSC_RANGE && osc[0] >= -OSC_RANGE &&
      osc[1] <= OSC_RANGE && osc[1] >= -OSC_RANGE);

  // The slot selects of the trees, registered a cycle ahead, match the tree
  // stage in every cycle but the load cycle
  logic load_cycle;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) load_cycle <= 1'b1;
    else load_cycle <= time_restart;

  a_tree_selects :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load_cycle |-> tree_slot_hot == SLOTS'(1) << ctl_slot_d3 &&
      tree_odd_hot == (ctl_even_d3 ? '0 : SLOTS'(1) << ctl_slot_d3));

  // State copies
  // The copies load on ctl_copy_d4, which matches ctl_even_d4 outside the
  // load cycle. A copy is read only behind nonzero digits, and those need
  // ctl_keep_d4 in the cycle of the load. So a sample that keeps its state
  // products either loads its copies or restarts in the tree, and every
  // other sample has zero digits whatever its copies hold.
  a_copy_load :
  assert property (@(posedge clk) disable iff (!rst_n) !load_cycle |-> ctl_copy_d4 == ctl_even_d4);

  a_copy_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_keep_d4 && !ctl_copy_d4 |=> ctl_restart_d3);

  a_copy_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_keep_d4 |=> sel_f_digits == '0 && sel_fo_digits == '0 &&
      sel_r0_digits == '0 && sel_r1_digits == '0);

  // Every slot restarts after a load
  a_load_pending :
  assert property (@(posedge clk) disable iff (!rst_n) time_restart |=> ctl_restart_d3);

  // Restart copies
  assert property (@(posedge clk) disable iff (!rst_n) restart_copy == {RESTART_COPIES{$past(
      time_restart_early
  )}});

endmodule
