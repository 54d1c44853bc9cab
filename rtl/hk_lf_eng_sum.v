// Pass datapath of the expansion engine, shared by both engines.
// A pass sums up to twelve terms +/- rsh(src, k) or +/- 2 rsh(src, k) plus one wide
// extra word, exactly. The issue is registered first, then each term is split into a
// shifted word and a rounding bit, the words go through a carry-save tree and the
// final 64-bit add is done in two halves.
module hk_lf_eng_sum (
    clk,
    rst_n,
    issue_valid,
    issue_tag,
    issue_src,
    issue_shift,
    issue_neg,
    issue_en,
    issue_dbl,
    issue_extra,
    sum_valid,
    sum_tag,
    sum_value,
    sum_fits_wide,
    sum_fits_const
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The one-lane engine carries a wider tag
  parameter integer TAG_W = HK_ENG_TAG_W;

  localparam integer OPS = HK_ENG_SLOTS + 2;
  localparam integer HIGH_W = HK_ENG_ACC_W - HK_ENG_HALF_W;

  input wire clk;
  input wire rst_n;
  input wire issue_valid;
  input wire [TAG_W-1:0] issue_tag;
  input wire [HK_ENG_SLOTS*HK_ENG_W-1:0] issue_src;
  input wire [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] issue_shift;
  input wire [HK_ENG_SLOTS-1:0] issue_neg;
  input wire [HK_ENG_SLOTS-1:0] issue_en;
  input wire [HK_ENG_SLOTS-1:0] issue_dbl;
  input wire [HK_ENG_ACC_W-1:0] issue_extra;
  output reg sum_valid;
  output reg [TAG_W-1:0] sum_tag;
  output reg [HK_ENG_ACC_W-1:0] sum_value;
  output reg sum_fits_wide;
  output reg sum_fits_const;

  // Stage 0: issue registers
  reg pass_valid_s0;
  reg [TAG_W-1:0] pass_tag_s0;
  reg [HK_ENG_SLOTS*HK_ENG_W-1:0] pass_src_s0;
  reg [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] pass_shift_s0;
  reg [HK_ENG_SLOTS-1:0] pass_neg_s0;
  reg [HK_ENG_SLOTS-1:0] pass_en_s0;
  reg [HK_ENG_SLOTS-1:0] pass_dbl_s0;
  reg [HK_ENG_ACC_W-1:0] pass_extra_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s0 <= 1'b0;
      pass_tag_s0 <= {TAG_W{1'b0}};
      pass_src_s0 <= {(HK_ENG_SLOTS * HK_ENG_W) {1'b0}};
      pass_shift_s0 <= {(HK_ENG_SLOTS * HK_ENG_SHIFT_W) {1'b0}};
      pass_neg_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_en_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_dbl_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_extra_s0 <= {HK_ENG_ACC_W{1'b0}};
    end else begin
      pass_valid_s0 <= issue_valid;
      pass_tag_s0 <= issue_tag;
      pass_src_s0 <= issue_src;
      pass_shift_s0 <= issue_shift;
      pass_neg_s0 <= issue_neg;
      pass_en_s0 <= issue_en & {HK_ENG_SLOTS{issue_valid}};
      pass_dbl_s0 <= issue_dbl;
      pass_extra_s0 <= issue_valid ? issue_extra : {HK_ENG_ACC_W{1'b0}};
    end
  end

  // Shifted word of one term; k <= 0 shifts left, k > 0 keeps bit k-1 for rounding
  function [HK_ENG_ACC_W:0] shift_term;
    input [HK_ENG_W-1:0] src;
    input [HK_ENG_SHIFT_W-1:0] shift;
    reg signed [HK_ENG_ACC_W-1:0] wide;
    reg signed [HK_ENG_ACC_W-1:0] partial;
    begin
      wide = {{(HK_ENG_ACC_W - HK_ENG_W) {src[HK_ENG_W-1]}}, src};
      if (shift[HK_ENG_SHIFT_W-1] || shift == {HK_ENG_SHIFT_W{1'b0}}) begin
        shift_term = {wide <<< (-shift), 1'b0};
      end else begin
        partial = wide >>> (shift - 1'b1);
        shift_term = {partial >>> 1, partial[0]};
      end
    end
  endfunction

  // Stage 1: terms and the count of correction bits
  reg [HK_ENG_SLOTS*HK_ENG_ACC_W-1:0] term_word;
  reg [HK_ENG_SLOTS-1:0] term_bit;
  reg [HK_ENG_ACC_W:0] term_shifted;
  reg [HK_ENG_ACC_W-1:0] term_flipped;
  reg [HK_ENG_CORR_W-1:0] term_count;

  integer slot;
  always @(*) begin
    term_count = {HK_ENG_CORR_W{1'b0}};
    for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin
      term_shifted = shift_term(pass_src_s0[slot*HK_ENG_W+:HK_ENG_W],
                                pass_shift_s0[slot*HK_ENG_SHIFT_W+:HK_ENG_SHIFT_W]);
      term_flipped = term_shifted[HK_ENG_ACC_W:1] ^ {HK_ENG_ACC_W{pass_neg_s0[slot]}};
      if (pass_en_s0[slot]) begin
        term_word[slot*HK_ENG_ACC_W+:HK_ENG_ACC_W] = pass_dbl_s0[slot] ?
            {term_flipped[HK_ENG_ACC_W-2:0], 1'b0} : term_flipped;
        term_bit[slot] = term_shifted[0] ^ pass_neg_s0[slot];
      end else begin
        term_word[slot*HK_ENG_ACC_W+:HK_ENG_ACC_W] = {HK_ENG_ACC_W{1'b0}};
        term_bit[slot] = 1'b0;
      end

      // A doubled term is 2 (~w) + 2 (1 - bit) when negated, so its bit counts twice
      term_count = term_count + ({{(HK_ENG_CORR_W - 1) {1'b0}}, term_bit[slot]} <<
          pass_dbl_s0[slot]);
    end
  end

  reg valid_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [OPS*HK_ENG_ACC_W-1:0] ops_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      tag_s1   <= {TAG_W{1'b0}};
      ops_s1   <= {(OPS * HK_ENG_ACC_W) {1'b0}};
    end else begin
      valid_s1 <= pass_valid_s0;
      tag_s1   <= pass_tag_s0;
      ops_s1   <= {{{(HK_ENG_ACC_W - HK_ENG_CORR_W) {1'b0}}, term_count}, pass_extra_s0, term_word};
    end
  end

  // Stage 2: 14 operands down to 5
  wire [10*HK_ENG_ACC_W-1:0] tree_l1;
  wire [ 7*HK_ENG_ACC_W-1:0] tree_l2;
  wire [ 5*HK_ENG_ACC_W-1:0] tree_l3;

  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_l1
      hk_lf_eng_csa u_csa (
          .csa_a    (ops_s1[(3*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_b    (ops_s1[(3*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_c    (ops_s1[(3*group+2)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_sum  (tree_l1[(2*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_carry(tree_l1[(2*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W])
      );
    end
    assign tree_l1[8*HK_ENG_ACC_W+:2*HK_ENG_ACC_W] = ops_s1[12*HK_ENG_ACC_W+:2*HK_ENG_ACC_W];

    for (group = 0; group < 3; group = group + 1) begin : g_l2
      hk_lf_eng_csa u_csa (
          .csa_a    (tree_l1[(3*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_b    (tree_l1[(3*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_c    (tree_l1[(3*group+2)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_sum  (tree_l2[(2*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_carry(tree_l2[(2*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W])
      );
    end
    assign tree_l2[6*HK_ENG_ACC_W+:HK_ENG_ACC_W] = tree_l1[9*HK_ENG_ACC_W+:HK_ENG_ACC_W];

    for (group = 0; group < 2; group = group + 1) begin : g_l3
      hk_lf_eng_csa u_csa (
          .csa_a    (tree_l2[(3*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_b    (tree_l2[(3*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_c    (tree_l2[(3*group+2)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_sum  (tree_l3[(2*group)*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
          .csa_carry(tree_l3[(2*group+1)*HK_ENG_ACC_W+:HK_ENG_ACC_W])
      );
    end
    assign tree_l3[4*HK_ENG_ACC_W+:HK_ENG_ACC_W] = tree_l2[6*HK_ENG_ACC_W+:HK_ENG_ACC_W];
  endgenerate

  reg valid_s2;
  reg [TAG_W-1:0] tag_s2;
  reg [5*HK_ENG_ACC_W-1:0] ops_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      tag_s2   <= {TAG_W{1'b0}};
      ops_s2   <= {(5 * HK_ENG_ACC_W) {1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      tag_s2   <= tag_s1;
      ops_s2   <= tree_l3;
    end
  end

  // Stage 3: 5 operands down to 2
  wire [4*HK_ENG_ACC_W-1:0] tree_l4;
  wire [3*HK_ENG_ACC_W-1:0] tree_l5;
  wire [2*HK_ENG_ACC_W-1:0] tree_l6;

  hk_lf_eng_csa u_csa_l4 (
      .csa_a    (ops_s2[0+:HK_ENG_ACC_W]),
      .csa_b    (ops_s2[HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_c    (ops_s2[2*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_sum  (tree_l4[0+:HK_ENG_ACC_W]),
      .csa_carry(tree_l4[HK_ENG_ACC_W+:HK_ENG_ACC_W])
  );
  assign tree_l4[2*HK_ENG_ACC_W+:2*HK_ENG_ACC_W] = ops_s2[3*HK_ENG_ACC_W+:2*HK_ENG_ACC_W];

  hk_lf_eng_csa u_csa_l5 (
      .csa_a    (tree_l4[0+:HK_ENG_ACC_W]),
      .csa_b    (tree_l4[HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_c    (tree_l4[2*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_sum  (tree_l5[0+:HK_ENG_ACC_W]),
      .csa_carry(tree_l5[HK_ENG_ACC_W+:HK_ENG_ACC_W])
  );
  assign tree_l5[2*HK_ENG_ACC_W+:HK_ENG_ACC_W] = tree_l4[3*HK_ENG_ACC_W+:HK_ENG_ACC_W];

  hk_lf_eng_csa u_csa_l6 (
      .csa_a    (tree_l5[0+:HK_ENG_ACC_W]),
      .csa_b    (tree_l5[HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_c    (tree_l5[2*HK_ENG_ACC_W+:HK_ENG_ACC_W]),
      .csa_sum  (tree_l6[0+:HK_ENG_ACC_W]),
      .csa_carry(tree_l6[HK_ENG_ACC_W+:HK_ENG_ACC_W])
  );

  reg valid_s3;
  reg [TAG_W-1:0] tag_s3;
  reg [2*HK_ENG_ACC_W-1:0] ops_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      tag_s3   <= {TAG_W{1'b0}};
      ops_s3   <= {(2 * HK_ENG_ACC_W) {1'b0}};
    end else begin
      valid_s3 <= valid_s2;
      tag_s3   <= tag_s2;
      ops_s3   <= tree_l6;
    end
  end

  // Stage 4: low half of the final add
  wire [HK_ENG_HALF_W:0] low_sum;

  assign low_sum = {1'b0, ops_s3[0+:HK_ENG_HALF_W]} + {1'b0, ops_s3[HK_ENG_ACC_W+:HK_ENG_HALF_W]};

  reg valid_s4;
  reg [TAG_W-1:0] tag_s4;
  reg [HK_ENG_HALF_W:0] low_s4;
  reg [HIGH_W-1:0] high_a_s4;
  reg [HIGH_W-1:0] high_b_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      tag_s4 <= {TAG_W{1'b0}};
      low_s4 <= {(HK_ENG_HALF_W + 1) {1'b0}};
      high_a_s4 <= {HIGH_W{1'b0}};
      high_b_s4 <= {HIGH_W{1'b0}};
    end else begin
      valid_s4 <= valid_s3;
      tag_s4 <= tag_s3;
      low_s4 <= low_sum;
      high_a_s4 <= ops_s3[HK_ENG_HALF_W+:HIGH_W];
      high_b_s4 <= ops_s3[HK_ENG_ACC_W+HK_ENG_HALF_W+:HIGH_W];
    end
  end

  // Stage 5: high half with the carry
  reg valid_s5;
  reg [TAG_W-1:0] tag_s5;
  reg [HK_ENG_ACC_W-1:0] value_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      tag_s5   <= {TAG_W{1'b0}};
      value_s5 <= {HK_ENG_ACC_W{1'b0}};
    end else begin
      valid_s5 <= valid_s4;
      tag_s5 <= tag_s4;
      value_s5 <= {
        high_a_s4 + high_b_s4 + {{(HIGH_W - 1) {1'b0}}, low_s4[HK_ENG_HALF_W]},
        low_s4[HK_ENG_HALF_W-1:0]
      };
    end
  end

  // Stage 6: range checks against the wide word and the constant word
  wire fits_wide;
  wire fits_const;

  assign fits_wide = (&value_s5[HK_ENG_ACC_W-1:HK_ENG_W-1]) |
      ~(|value_s5[HK_ENG_ACC_W-1:HK_ENG_W-1]);
  assign fits_const = (&value_s5[HK_ENG_ACC_W-1:HK_K_W-1]) | ~(|value_s5[HK_ENG_ACC_W-1:HK_K_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_tag <= {TAG_W{1'b0}};
      sum_value <= {HK_ENG_ACC_W{1'b0}};
      sum_fits_wide <= 1'b0;
      sum_fits_const <= 1'b0;
    end else begin
      sum_valid <= valid_s5;
      sum_tag <= tag_s5;
      sum_value <= value_s5;
      sum_fits_wide <= fits_wide;
      sum_fits_const <= fits_const;
    end
  end

endmodule
