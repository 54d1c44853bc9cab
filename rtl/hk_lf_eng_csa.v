// Carry-save 3:2 compressor on engine words, carry weighted one bit up
module hk_lf_eng_csa (
    csa_a,
    csa_b,
    csa_c,
    csa_sum,
    csa_carry
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [HK_ENG_ACC_W-1:0] csa_a;
  input wire [HK_ENG_ACC_W-1:0] csa_b;
  input wire [HK_ENG_ACC_W-1:0] csa_c;
  output wire [HK_ENG_ACC_W-1:0] csa_sum;
  output wire [HK_ENG_ACC_W-1:0] csa_carry;

  wire [HK_ENG_ACC_W-2:0] major;

  assign major = (csa_a[HK_ENG_ACC_W-2:0] & csa_b[HK_ENG_ACC_W-2:0]) |
      (csa_a[HK_ENG_ACC_W-2:0] & csa_c[HK_ENG_ACC_W-2:0]) |
      (csa_b[HK_ENG_ACC_W-2:0] & csa_c[HK_ENG_ACC_W-2:0]);

  assign csa_sum = csa_a ^ csa_b ^ csa_c;
  assign csa_carry = {major, 1'b0};

endmodule
