// Terms of the c' s pass and of the state pass, shared by both expansion engines.
// The c' s pass covers one pair of resonators with the A digits on p and the B
// digits on q. The state pass gives p' = -(K_c + D_i) p - q + rsh(p_(i-1),
// sigma_i - sigma_(i-1)) of one resonator, and the chain term only exists past
// the first resonator. The band bit of the resonator picks its center pair,
// {KC1, KC0} or {KC3, KC2}.
module hk_lf_eng_terms (
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    bank_active,
    bank_sigma,
    state_p,
    state_q,
    out_high,
    res_sel,
    out_src,
    out_shift,
    out_neg,
    out_en,
    state_src,
    state_shift,
    state_neg,
    state_en
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = HK_ENG_W;
  localparam integer SW = HK_ENG_SHIFT_W;
  localparam integer SIGMA_W = HK_ENG_SIGMA_W;

  // Slots of a state pass after the nine digit terms
  localparam integer SLOT_Q = 3 * HK_ENG_DIGITS;
  localparam integer SLOT_CHAIN = SLOT_Q + 1;

  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  input wire [HK_RES-1:0] bank_active;
  input wire [HK_RES*SIGMA_W-1:0] bank_sigma;
  input wire [HK_RES*W-1:0] state_p;
  input wire [HK_RES*W-1:0] state_q;
  input wire out_high;
  input wire [1:0] res_sel;
  output wire [HK_ENG_SLOTS*W-1:0] out_src;
  output wire [HK_ENG_SLOTS*SW-1:0] out_shift;
  output wire [HK_ENG_SLOTS-1:0] out_neg;
  output wire [HK_ENG_SLOTS-1:0] out_en;
  output reg [HK_ENG_SLOTS*W-1:0] state_src;
  output reg [HK_ENG_SLOTS*SW-1:0] state_shift;
  output reg [HK_ENG_SLOTS-1:0] state_neg;
  output reg [HK_ENG_SLOTS-1:0] state_en;

  // Resonator pair of a c' s pass
  wire [2*HK_CSD_W-1:0] out_a;
  wire [2*HK_CSD_W-1:0] out_b;
  wire [2*W-1:0] out_p;
  wire [2*W-1:0] out_q;

  assign out_a = out_high ? reg_prep_a[2*HK_CSD_W+:2*HK_CSD_W] : reg_prep_a[0+:2*HK_CSD_W];
  assign out_b = out_high ? reg_prep_b[2*HK_CSD_W+:2*HK_CSD_W] : reg_prep_b[0+:2*HK_CSD_W];
  assign out_p = out_high ? state_p[2*W+:2*W] : state_p[0+:2*W];
  assign out_q = out_high ? state_q[2*W+:2*W] : state_q[0+:2*W];

  // Center pair of each resonator
  wire [HK_RES*2*HK_CSD_W-1:0] center_words;

  genvar center_res;
  generate
    for (center_res = 0; center_res < HK_RES; center_res = center_res + 1) begin : g_center
      assign center_words[center_res*2*HK_CSD_W+:2*HK_CSD_W] =
          reg_prep_band[center_res] ? reg_prep_kc_b : reg_prep_kc;
    end
  endgenerate

  // Resonator of a state pass and the one before it
  wire [1:0] res_prev;
  wire [2*HK_CSD_W-1:0] res_kc;
  wire [HK_CSD_W-1:0] res_d;
  wire [W-1:0] res_p;
  wire [W-1:0] res_q;
  wire [W-1:0] prev_p;
  wire res_on;
  wire [SW-1:0] chain_shift;

  assign res_prev = res_sel - 2'd1;
  assign res_kc = center_words[res_sel*2*HK_CSD_W+:2*HK_CSD_W];
  assign res_d = reg_prep_d[res_sel*HK_CSD_W+:HK_CSD_W];
  assign res_p = state_p[res_sel*W+:W];
  assign res_q = state_q[res_sel*W+:W];
  assign prev_p = state_p[res_prev*W+:W];
  assign res_on = bank_active[res_sel];
  assign chain_shift = {1'b0, bank_sigma[res_sel*SIGMA_W+:SIGMA_W]} -
      {1'b0, bank_sigma[res_prev*SIGMA_W+:SIGMA_W]};

  // Position p weighs 2^(1-p), so the shift is p - 1 and negative shifts go left
  function [SW-1:0] digit_shift;
    input [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      digit_shift = position - 1'b1;
    end
  endfunction

  // c' s pass, resonator slot / 6 of the pair, A digits on p and B digits on q
  genvar slot;
  generate
    for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin : g_out
      localparam integer RES = slot / (2 * HK_ENG_DIGITS);
      localparam integer SIDE_Q = (slot / HK_ENG_DIGITS) % 2;
      localparam integer DIGIT = slot % HK_ENG_DIGITS;
      localparam integer BIT = RES * HK_CSD_W + DIGIT * HK_ENG_DIGIT_W;

      wire [HK_ENG_DIGIT_W-1:0] digit;

      assign digit = SIDE_Q == 1 ? out_b[BIT+:HK_ENG_DIGIT_W] : out_a[BIT+:HK_ENG_DIGIT_W];
      assign out_src[slot*W+:W] = SIDE_Q == 1 ? out_q[RES*W+:W] : out_p[RES*W+:W];
      assign out_shift[slot*SW+:SW] = digit_shift(digit[HK_ENG_DIGIT_POS_W-1:0]);
      assign out_neg[slot] = digit[HK_ENG_DIGIT_NEG];
      assign out_en[slot] = digit[HK_ENG_DIGIT_NZ];
    end
  endgenerate

  reg [HK_CSD_W-1:0] state_word;
  reg [HK_ENG_DIGIT_W-1:0] state_digit;

  // State pass
  integer term;
  always @(*) begin
    state_src = {(HK_ENG_SLOTS * W) {1'b0}};
    state_shift = {(HK_ENG_SLOTS * SW) {1'b0}};
    state_neg = {HK_ENG_SLOTS{1'b0}};
    state_en = {HK_ENG_SLOTS{1'b0}};
    state_word = {HK_CSD_W{1'b0}};
    state_digit = {HK_ENG_DIGIT_W{1'b0}};
    for (term = 0; term < 3 * HK_ENG_DIGITS; term = term + 1) begin
      case (term / HK_ENG_DIGITS)
        0: state_word = res_kc[0+:HK_CSD_W];
        1: state_word = res_kc[HK_CSD_W+:HK_CSD_W];
        default: state_word = res_d;
      endcase
      state_digit = state_word[(term%HK_ENG_DIGITS)*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W];
      state_src[term*W+:W] = res_p;
      state_shift[term*SW+:SW] = digit_shift(state_digit[HK_ENG_DIGIT_POS_W-1:0]);
      state_neg[term] = ~state_digit[HK_ENG_DIGIT_NEG];
      state_en[term] = state_digit[HK_ENG_DIGIT_NZ] & res_on;
    end
    state_src[SLOT_Q*W+:W] = res_q;
    state_neg[SLOT_Q] = 1'b1;
    state_en[SLOT_Q] = res_on;
    if (res_sel != 2'd0) begin
      state_src[SLOT_CHAIN*W+:W] = prev_p;
      state_shift[SLOT_CHAIN*SW+:SW] = chain_shift;
      state_en[SLOT_CHAIN] = res_on;
    end
  end

endmodule
