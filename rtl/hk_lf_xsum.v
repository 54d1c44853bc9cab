// One partial sum of the x-term section. The product pairs of the four source
// lanes are added at D = 5 and kept carry-save in the pair register, and the
// pair is resolved with the rounding half at D = 4. The sum wraps at W bits.
module hk_lf_xsum (
    clk,
    rst_n,
    p_d5,
    p_carry_d5,
    rounded
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer W = LF_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire [HK_LANES*W-1:0] p_d5;
  input wire [HK_LANES*W-1:0] p_carry_d5;
  output wire [W-1:0] rounded;

  // Sum at D = 5
  wire [W-1:0] a_next;
  wire [W-1:0] a_carry_next;

  hk_lf_csa #(
      .N(2 * HK_LANES),
      .W(W)
  ) u_sum (
      .csa_in   ({p_carry_d5, p_d5}),
      .csa_sum  (a_next),
      .csa_carry(a_carry_next)
  );

  reg [W-1:0] a_d4;
  reg [W-1:0] a_carry_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_d4       <= {W{1'b0}};
      a_carry_d4 <= {W{1'b0}};
    end else begin
      a_d4       <= a_next;
      a_carry_d4 <= a_carry_next;
    end
  end

  // Rounding at D = 4
  localparam [W-1:0] HALF = {{(W - LF_XSHIFT) {1'b0}}, 1'b1, {(LF_XSHIFT - 1) {1'b0}}};

  assign rounded = a_d4 + a_carry_d4 + HALF;

endmodule
