// Sign of a + b + c for three W-bit words, modulo 2^W (1 means negative)
module hk_qz_sign (
    sign_a,
    sign_b,
    sign_c,
    sign_neg
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer W = HK_B_W;

  localparam integer LOW_W = W - 1;

  input wire [W-1:0] sign_a;
  input wire [W-1:0] sign_b;
  input wire [W-1:0] sign_c;
  output wire sign_neg;

  // 3:2 level
  wire [W-1:0] csa_sum;
  wire [LOW_W-1:0] csa_major;
  wire [W-1:0] csa_carry;

  assign csa_sum = sign_a ^ sign_b ^ sign_c;
  assign csa_major = (sign_a[LOW_W-1:0] & sign_b[LOW_W-1:0]) |
      (sign_a[LOW_W-1:0] & sign_c[LOW_W-1:0]) | (sign_b[LOW_W-1:0] & sign_c[LOW_W-1:0]);
  assign csa_carry = {csa_major, 1'b0};

  // Bit generate and propagate, padded with pass-through bits above LOW_W
  wire [HK_QZ_TREE_W-1:0] gen_0;
  wire [HK_QZ_TREE_W-1:0] prop_0;

  assign gen_0  = {{(HK_QZ_TREE_W - LOW_W) {1'b0}}, csa_sum[LOW_W-1:0] & csa_carry[LOW_W-1:0]};
  assign prop_0 = {{(HK_QZ_TREE_W - LOW_W) {1'b1}}, csa_sum[LOW_W-1:0] ^ csa_carry[LOW_W-1:0]};

  // Carry tree, one group per level
  wire [15:0] gen_1;
  wire [15:0] prop_1;
  wire [ 7:0] gen_2;
  wire [ 7:0] prop_2;
  wire [ 3:0] gen_3;
  // The lowest group propagate of level 3 has no reader, synthesis trims it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 3:0] prop_3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 1:0] gen_4;
  wire        prop_4;
  wire        carry_top;

  genvar pair;
  generate
    for (pair = 0; pair < 16; pair = pair + 1) begin : g_level_1
      assign gen_1[pair]  = gen_0[2*pair+1] | (prop_0[2*pair+1] & gen_0[2*pair]);
      assign prop_1[pair] = prop_0[2*pair+1] & prop_0[2*pair];
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_level_2
      assign gen_2[pair]  = gen_1[2*pair+1] | (prop_1[2*pair+1] & gen_1[2*pair]);
      assign prop_2[pair] = prop_1[2*pair+1] & prop_1[2*pair];
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_level_3
      assign gen_3[pair]  = gen_2[2*pair+1] | (prop_2[2*pair+1] & gen_2[2*pair]);
      assign prop_3[pair] = prop_2[2*pair+1] & prop_2[2*pair];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_level_4
      assign gen_4[pair] = gen_3[2*pair+1] | (prop_3[2*pair+1] & gen_3[2*pair]);
    end
  endgenerate

  // Only the upper group propagate is needed for the last merge
  assign prop_4 = prop_3[3] & prop_3[2];
  assign carry_top = gen_4[1] | (prop_4 & gen_4[0]);

  // Top bit of the sum
  assign sign_neg = csa_sum[LOW_W] ^ csa_carry[LOW_W] ^ carry_top;

endmodule
