// Late decision term of one base lane or state entry. In the tree cycle the
// eight decision words of the block at D = 2 that have y_3 = -1 are formed
// from the pair words and registered. In the next cycle the registered
// decisions pick one (the other eight are their negations, ~w + 1, with the
// +1 in the free low bit of the carry word), and one 3:2 level adds it to the
// registered tree pair.
module hk_lf_late (
    clk,
    rst_n,
    late_clear,
    late_pair,
    late_y,
    late_tree_sum,
    late_tree_carry,
    late_sum,
    late_carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer W = HK_B_W;

  localparam integer PAIRS = 4;
  localparam integer HALF_COMBOS = LF_COMBOS / 2;
  localparam integer EARLY_LANES = HK_LANES - 1;

  input wire clk;
  input wire rst_n;
  input wire late_clear;
  input wire [PAIRS*W-1:0] late_pair;
  input wire [HK_LANES-1:0] late_y;
  input wire [W-1:0] late_tree_sum;
  input wire [W-1:0] late_tree_carry;
  output wire [W-1:0] late_sum;
  output wire [W-1:0] late_carry;

  // Half words of the tree cycle
  wire [HALF_COMBOS*W-1:0] half_next;

  genvar c;
  generate
    for (c = 0; c < HALF_COMBOS; c = c + 1) begin : combo
      localparam integer NEG_0 = c & 1;
      localparam integer NEG_1 = (c >> 1) & 1;
      localparam integer NEG_2 = (c >> 2) & 1;
      wire [W-1:0] low = late_pair[((NEG_0==NEG_1)?0 : 1)*W+:W];
      wire [W-1:0] high = late_pair[((NEG_2!=0)?3 : 2)*W+:W];
      wire [W-1:0] low_word = (NEG_0 != 0) ? ~low : low;
      assign half_next[c*W+:W] = low_word + high + {{(W - 1) {1'b0}}, NEG_0 != 0};
    end
  endgenerate

  // Half word registers
  // A cleared set also drops the negation, so both words of the term are
  // zero whatever the decisions hold. The load checkers compare the pair
  // words with zero, not only their sum.
  reg [HALF_COMBOS*W-1:0] half_word;
  reg half_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_word <= {HALF_COMBOS * W{1'b0}};
      half_kept <= 1'b0;
    end else if (late_clear) begin
      half_word <= {HALF_COMBOS * W{1'b0}};
      half_kept <= 1'b0;
    end else begin
      half_word <= half_next;
      half_kept <= 1'b1;
    end
  end

  // Select and negation
  wire negate = late_y[HK_LANES-1] & half_kept;
  wire [EARLY_LANES-1:0] y_low = late_y[EARLY_LANES-1:0];
  wire [EARLY_LANES-1:0] y_flip = ~late_y[EARLY_LANES-1:0];
  wire [W-1:0] word = negate ? ~half_word[y_flip*W+:W] : half_word[y_low*W+:W];

  // 3:2 level
  wire [W-2:0] majority = (late_tree_sum[W-2:0] & late_tree_carry[W-2:0]) |
      (late_tree_sum[W-2:0] & word[W-2:0]) | (late_tree_carry[W-2:0] & word[W-2:0]);

  assign late_sum   = late_tree_sum ^ late_tree_carry ^ word;
  assign late_carry = {majority, negate};

endmodule
