// One product slot of the x-term section. The radix-4 digits of the lane's x
// word select multiples of the slot's constant, and a carry-save tree reduces
// the rows to a pair that is registered at D = 5. The pair is resolved only
// after the sums, so no stage has more than one carry-propagate adder.
module hk_lf_xproduct (
    clk,
    rst_n,
    x_digits,
    k_d6,
    p_d5,
    p_carry_d5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer W = LF_ACC_W;

  localparam integer X_DIGITS = HK_X_W / 2;
  localparam integer PP_WORDS = X_DIGITS + 1;

  input wire clk;
  input wire rst_n;
  input wire [X_DIGITS*3-1:0] x_digits;
  input wire [HK_K_W-1:0] k_d6;
  output reg [W-1:0] p_d5;
  output reg [W-1:0] p_carry_d5;

  // Rows at D = 6
  wire [W-1:0] c_word = {{(W - HK_K_W) {k_d6[HK_K_W-1]}}, k_d6};
  wire [PP_WORDS*W-1:0] rows;
  wire [W-1:0] ones;
  wire [W-1:0] sum;
  wire [W-1:0] carry;

  genvar d;
  generate
    for (d = 0; d < X_DIGITS; d = d + 1) begin : row
      wire negative = x_digits[d*3+2];
      wire two = x_digits[d*3+1];
      wire one = x_digits[d*3];
      wire [W-1:0] multiple = two ? {c_word[W-2:0], 1'b0} : (one ? c_word : {W{1'b0}});
      wire [W-1:0] signed_multiple = negative ? ~multiple : multiple;
      assign rows[d*W+:W] = signed_multiple << (2 * d);
      assign ones[2*d] = negative;
      assign ones[2*d+1] = 1'b0;
    end
  endgenerate

  assign ones[W-1:2*X_DIGITS] = {(W - 2 * X_DIGITS) {1'b0}};
  assign rows[X_DIGITS*W+:W]  = ones;

  hk_lf_csa #(
      .N(PP_WORDS),
      .W(W)
  ) u_product (
      .csa_in   (rows),
      .csa_sum  (sum),
      .csa_carry(carry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_d5       <= {W{1'b0}};
      p_carry_d5 <= {W{1'b0}};
    end else begin
      p_d5       <= sum;
      p_carry_d5 <= carry;
    end
  end

endmodule
