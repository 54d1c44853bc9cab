// Issue registers of a pass and the pass datapath, shared by both expansion engines
module hk_lf_eng_pass (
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

  parameter integer TAG_W = HK_ENG_TAG_W;

  localparam integer W = HK_ENG_W;
  localparam integer SW = HK_ENG_SHIFT_W;
  localparam integer ACC_W = HK_ENG_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire issue_valid;
  input wire [TAG_W-1:0] issue_tag;
  input wire [HK_ENG_SLOTS*W-1:0] issue_src;
  input wire [HK_ENG_SLOTS*SW-1:0] issue_shift;
  input wire [HK_ENG_SLOTS-1:0] issue_neg;
  input wire [HK_ENG_SLOTS-1:0] issue_en;
  input wire [HK_ENG_SLOTS-1:0] issue_dbl;
  input wire [ACC_W-1:0] issue_extra;
  output wire sum_valid;
  output wire [TAG_W-1:0] sum_tag;
  output wire [ACC_W-1:0] sum_value;
  output wire sum_fits_wide;
  output wire sum_fits_const;

  // Issue registers
  reg pass_valid_s0;
  reg [TAG_W-1:0] pass_tag_s0;
  reg [HK_ENG_SLOTS*W-1:0] pass_src_s0;
  reg [HK_ENG_SLOTS*SW-1:0] pass_shift_s0;
  reg [HK_ENG_SLOTS-1:0] pass_neg_s0;
  reg [HK_ENG_SLOTS-1:0] pass_en_s0;
  reg [HK_ENG_SLOTS-1:0] pass_dbl_s0;
  reg [ACC_W-1:0] pass_extra_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s0 <= 1'b0;
      pass_tag_s0 <= {TAG_W{1'b0}};
      pass_src_s0 <= {(HK_ENG_SLOTS * W) {1'b0}};
      pass_shift_s0 <= {(HK_ENG_SLOTS * SW) {1'b0}};
      pass_neg_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_en_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_dbl_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_extra_s0 <= {ACC_W{1'b0}};
    end else begin
      pass_valid_s0 <= issue_valid;
      pass_tag_s0 <= issue_tag;
      pass_src_s0 <= issue_src;
      pass_shift_s0 <= issue_shift;
      pass_neg_s0 <= issue_neg;
      pass_en_s0 <= issue_en & {HK_ENG_SLOTS{issue_valid}};
      pass_dbl_s0 <= issue_dbl;
      pass_extra_s0 <= issue_valid ? issue_extra : {ACC_W{1'b0}};
    end
  end

  hk_lf_eng_sum #(
      .TAG_W(TAG_W)
  ) u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_valid_s0 (pass_valid_s0),
      .pass_tag_s0   (pass_tag_s0),
      .pass_src_s0   (pass_src_s0),
      .pass_shift_s0 (pass_shift_s0),
      .pass_neg_s0   (pass_neg_s0),
      .pass_en_s0    (pass_en_s0),
      .pass_dbl_s0   (pass_dbl_s0),
      .pass_extra_s0 (pass_extra_s0),
      .sum_valid     (sum_valid),
      .sum_tag       (sum_tag),
      .sum_value     (sum_value),
      .sum_fits_wide (sum_fits_wide),
      .sum_fits_const(sum_fits_const)
  );

endmodule
