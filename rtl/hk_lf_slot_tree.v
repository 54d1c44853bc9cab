// Carry-save tree of one slot-loop word: every operand in the early levels,
// and the decision word of the slot's previous round in the last 3:2 level.
// The +1 of a negated decision word takes the free low bit of the carry word.
module hk_lf_slot_tree (
    tree_operands,
    tree_last,
    tree_last_one,
    tree_sum,
    tree_carry
);

  parameter integer W = 26;
  parameter integer N = 3;

  input wire [N*W-1:0] tree_operands;
  input wire [W-1:0] tree_last;
  input wire tree_last_one;
  output wire [W-1:0] tree_sum;
  output wire [W-1:0] tree_carry;

  wire [W-1:0] early_sum;
  wire [W-1:0] early_carry;

  hk_lf_csa #(
      .N(N),
      .W(W)
  ) u_early (
      .csa_in   (tree_operands),
      .csa_sum  (early_sum),
      .csa_carry(early_carry)
  );

  // Last level
  wire [W-2:0] majority = (early_sum[W-2:0] & early_carry[W-2:0]) |
      (early_sum[W-2:0] & tree_last[W-2:0]) | (early_carry[W-2:0] & tree_last[W-2:0]);

  assign tree_sum   = early_sum ^ early_carry ^ tree_last;
  assign tree_carry = {majority, tree_last_one};

endmodule
