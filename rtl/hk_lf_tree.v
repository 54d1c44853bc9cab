// Loop tree for one target word: products, plain words and the rows of the
// decisions already registered, reduced to a carry-save pair. The decision
// word of the block at D = 2 is added after the pair register (hk_lf_late).
// Every product holds its own copy of the resolved state, loaded by stage A.
module hk_lf_tree (
    clk,
    rst_n,
    tree_load,
    tree_digits,
    tree_state,
    tree_words,
    tree_dec_const,
    tree_dec_y,
    tree_dec_inc,
    tree_sum,
    tree_carry
);

  parameter integer W = 28;
  parameter integer PRODUCTS = 8;
  parameter integer WORDS = 6;
  parameter integer DECISIONS = 8;

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROD_ROWS = PRODUCTS * LF_ROWS;
  localparam integer OPERANDS = PROD_ROWS + WORDS + 2 * DECISIONS;

  input wire clk;
  input wire rst_n;
  input wire tree_load;
  input wire [PRODUCTS*LF_DSEL_W-1:0] tree_digits;
  input wire [PRODUCTS*HK_S_W-1:0] tree_state;
  input wire [WORDS*W-1:0] tree_words;
  input wire [DECISIONS*HK_K_W-1:0] tree_dec_const;
  input wire [DECISIONS-1:0] tree_dec_y;
  input wire [DECISIONS-1:0] tree_dec_inc;
  output wire [W-1:0] tree_sum;
  output wire [W-1:0] tree_carry;

  wire [OPERANDS*W-1:0] operands;

  // Product rows
  genvar p;
  generate
    for (p = 0; p < PRODUCTS; p = p + 1) begin : product
      hk_lf_prod #(
          .W(W)
      ) u_prod (
          .clk        (clk),
          .rst_n      (rst_n),
          .prod_load  (tree_load),
          .prod_digits(tree_digits[p*LF_DSEL_W+:LF_DSEL_W]),
          .prod_state (tree_state[p*HK_S_W+:HK_S_W]),
          .prod_rows  (operands[p*LF_ROWS*W+:LF_ROWS*W])
      );
    end
  endgenerate

  assign operands[PROD_ROWS*W+:WORDS*W] = tree_words;

  // Decisions already registered, -h y as ~h + 1 for y = +1
  genvar j;
  generate
    for (j = 0; j < DECISIONS; j = j + 1) begin : decision
      wire [HK_K_W-1:0] constant = tree_dec_const[j*HK_K_W+:HK_K_W];
      wire [W-1:0] extended = {{(W - HK_K_W) {constant[HK_K_W-1]}}, constant};
      wire [W-1:0] row = tree_dec_y[j] ? ~extended : extended;
      assign operands[(PROD_ROWS+WORDS+2*j)*W+:W] = tree_dec_inc[j] ? row : {W{1'b0}};
      assign operands[(PROD_ROWS+WORDS+2*j+1)*W+:W] = {
        {(W - 1) {1'b0}}, tree_dec_inc[j] & tree_dec_y[j]
      };
    end
  endgenerate

  hk_lf_csa #(
      .N(OPERANDS),
      .W(W)
  ) u_early (
      .csa_in   (operands),
      .csa_sum  (tree_sum),
      .csa_carry(tree_carry)
  );

endmodule
