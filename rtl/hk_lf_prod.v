// Tree rows of one product prod(c, s) from the radix-4 digits of c
module hk_lf_prod (
    clk,
    rst_n,
    prod_load,
    prod_digits,
    prod_state,
    prod_rows
);

  parameter integer W = 28;

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire prod_load;
  input wire [LF_DSEL_W-1:0] prod_digits;
  input wire [HK_S_W-1:0] prod_state;
  output wire [LF_ROWS*W-1:0] prod_rows;

  // Own copy of the resolved state word
  // Stage A loads a copy into every product. A single resolved register
  // would drive each bit into all twelve trees across the core. A tree reads
  // each state word in one product only, which makes this as many flops as
  // one copy per tree. The copy is a kept module, because the copies of one
  // word have the same inputs and a flat synthesis would merge them back
  // into one register. A load needs no clear here. The digits of the load
  // cycle are all zero, and stage A reloads the copy from the cleared state
  // pair in that cycle.
  wire [HK_S_W-1:0] state_res;

  hk_copy_en #(
      .WIDTH(HK_S_W)
  ) u_state (
      .clk      (clk),
      .rst_n    (rst_n),
      .copy_load(prod_load),
      .copy_d   (prod_state),
      .copy_q   (state_res)
  );

  wire signed [W-1:0] state_ext;

  generate
    if (W > HK_S_W) begin : extend
      assign state_ext = {{(W - HK_S_W) {state_res[HK_S_W-1]}}, state_res};
    end else begin : same
      assign state_ext = state_res;
    end
  endgenerate

  // One word per digit, and a correction for each rounded digit
  // We form rsh(s, 18 - 2d) as the truncated shift plus the bit just below it.
  // A negative digit inverts the word, and since -(t + r) = ~t + !r the
  // two's-complement one lands in the same correction bit. Digits that shift
  // left have no rounding bit, so their ones are counted outside this module.
  genvar d;
  generate
    for (d = 0; d < LF_DIGITS; d = d + 1) begin : digit
      localparam integer SHIFT = HK_V_FRAC - 2 * d;
      wire negative = prod_digits[LF_DIGIT_W*d+2];
      wire two = prod_digits[LF_DIGIT_W*d+1];
      wire one = prod_digits[LF_DIGIT_W*d];
      wire [W-1:0] truncated;

      if (SHIFT > 0) begin : right
        assign truncated = state_ext >>> SHIFT;
      end else begin : left
        assign truncated = state_ext <<< (-SHIFT);
      end

      wire [W-1:0] flipped = negative ? ~truncated : truncated;
      assign prod_rows[d*W+:W] = two ? {flipped[W-2:0], 1'b0} : (one ? flipped : {W{1'b0}});

      if (SHIFT > 0) begin : rounded
        wire correction = negative ? ~state_res[SHIFT-1] : state_res[SHIFT-1];
        assign prod_rows[(LF_DIGITS+d)*W+:W] = {
          {(W - 2) {1'b0}}, two & correction, one & correction
        };
      end
    end
  endgenerate

endmodule
