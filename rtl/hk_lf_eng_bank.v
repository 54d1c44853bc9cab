// Bank fields and bank format check, shared by both expansion engines
module hk_lf_eng_bank (
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    bank_states,
    bank_active,
    bank_mask,
    bank_sigma,
    bank_digit_low,
    bank_step_high
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIGMA_W = HK_ENG_SIGMA_W;

  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output wire [HK_ENG_RUN_W-1:0] bank_states;
  output wire [HK_RES-1:0] bank_active;
  output wire [HK_STATES-1:0] bank_mask;
  output wire [HK_RES*SIGMA_W-1:0] bank_sigma;
  output reg bank_digit_low;
  output reg bank_step_high;

  // Order, active resonators and their scales
  wire [HK_ENG_CFG_ORDER_W-1:0] order_code;

  assign order_code  = reg_prep_cfg[HK_ENG_CFG_ORDER_W-1:0];
  assign bank_states = {{(HK_ENG_RUN_W - HK_ENG_CFG_ORDER_W - 1) {1'b0}}, order_code, 1'b0} + 4'd2;
  assign bank_active = ~({HK_RES{1'b1}} << ({1'b0, order_code} + 3'd1));

  genvar res_index;
  generate
    for (res_index = 0; res_index < HK_RES; res_index = res_index + 1) begin : g_res
      assign bank_mask[2*res_index] = bank_active[res_index];
      assign bank_mask[2*res_index+1] = bank_active[res_index];
      assign bank_sigma[res_index*SIGMA_W+:SIGMA_W] = {
        reg_prep_cfg[HK_ENG_CFG_SIGMA_HIGH+res_index],
        reg_prep_cfg[HK_ENG_CFG_SIGMA_LSB+res_index*HK_SIGMA_W+:HK_SIGMA_W]
      };
    end
  endgenerate

  // Nonzero digit at a position below HK_ENG_POS_MIN
  function word_reserved;
    input [HK_CSD_W-1:0] word;
    integer index;
    reg signed [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      word_reserved = 1'b0;
      for (index = 0; index < HK_ENG_DIGITS; index = index + 1) begin
        position = word[index*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_POS_W];
        word_reserved = word_reserved |
            (word[index*HK_ENG_DIGIT_W+HK_ENG_DIGIT_NZ] && position < HK_ENG_POS_MIN);
      end
    end
  endfunction

  // KC2 and KC3 count only under a used band-1 resonator
  wire band_used;

  assign band_used = |(reg_prep_band & bank_active);

  // Format errors, checked once at the request
  integer check_res;
  always @(*) begin
    bank_digit_low = word_reserved(reg_prep_kc[0+:HK_CSD_W]) |
        word_reserved(reg_prep_kc[HK_CSD_W+:HK_CSD_W]) |
        (band_used & (word_reserved(reg_prep_kc_b[0+:HK_CSD_W]) |
                      word_reserved(reg_prep_kc_b[HK_CSD_W+:HK_CSD_W])));
    for (check_res = 0; check_res < HK_RES; check_res = check_res + 1) begin
      if (bank_active[check_res]) begin
        bank_digit_low = bank_digit_low | word_reserved(reg_prep_d[check_res*HK_CSD_W+:HK_CSD_W]) |
            word_reserved(reg_prep_a[check_res*HK_CSD_W+:HK_CSD_W]) |
            word_reserved(reg_prep_b[check_res*HK_CSD_W+:HK_CSD_W]);
      end
    end
  end

  integer step_res;
  always @(*) begin
    bank_step_high = 1'b0;
    for (step_res = 1; step_res < HK_RES; step_res = step_res + 1) begin
      if (bank_active[step_res]) begin
        bank_step_high = bank_step_high |
            ({1'b0, bank_sigma[(step_res-1)*SIGMA_W+:SIGMA_W]} >
             {1'b0, bank_sigma[step_res*SIGMA_W+:SIGMA_W]} + HK_ENG_STEP_DOWN_MAX);
      end
    end
  end

endmodule
