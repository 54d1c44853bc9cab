// Oscillator words of the slot being prepared, and the radix-4 digits of its K1
module hk_lf_eng_slot_osc (
    eng_slot,
    osc_prep_k0,
    osc_prep_k1,
    osc_prep_ic1,
    osc_prep_ic2,
    slot_k0_word,
    slot_k1_word,
    slot_ic1_word,
    slot_ic2_word,
    slot_k1_digits
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = HK_ENG_W;

  input wire [HK_OSC_SLOT_W-1:0] eng_slot;
  input wire [HK_OSC_SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  input wire [HK_OSC_SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;
  output wire [W-1:0] slot_k0_word;
  output wire [W-1:0] slot_k1_word;
  output wire [W-1:0] slot_ic1_word;
  output wire [W-1:0] slot_ic2_word;
  output wire [3*HK_ENG_K1_DIGITS-1:0] slot_k1_digits;

  // Words of the slot
  reg [HK_OSC_K0_W-1:0] slot_k0;
  reg [HK_OSC_K1_W-1:0] slot_k1;
  reg [HK_OSC_IC_W-1:0] slot_ic1;
  reg [HK_OSC_IC_W-1:0] slot_ic2;

  always @(*) begin
    case (eng_slot)
      2'd1: begin
        slot_k0  = osc_prep_k0[HK_OSC_K0_W+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[HK_OSC_K1_W+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[HK_OSC_IC_W+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[HK_OSC_IC_W+:HK_OSC_IC_W];
      end
      2'd2: begin
        slot_k0  = osc_prep_k0[2*HK_OSC_K0_W+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[2*HK_OSC_K1_W+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[2*HK_OSC_IC_W+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[2*HK_OSC_IC_W+:HK_OSC_IC_W];
      end
      default: begin
        slot_k0  = osc_prep_k0[0+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[0+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[0+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[0+:HK_OSC_IC_W];
      end
    endcase
  end

  // Sign-extended to the engine word, K1 unsigned
  assign slot_k1_word  = {{(W - HK_OSC_K1_W) {1'b0}}, slot_k1};
  assign slot_k0_word  = {{(W - HK_OSC_K0_W) {slot_k0[HK_OSC_K0_W-1]}}, slot_k0};
  assign slot_ic1_word = {{(W - HK_OSC_IC_W) {slot_ic1[HK_OSC_IC_W-1]}}, slot_ic1};
  assign slot_ic2_word = {{(W - HK_OSC_IC_W) {slot_ic2[HK_OSC_IC_W-1]}}, slot_ic2};

  // Radix-4 digits of K1 as {nonzero, negative, magnitude 2}, with K1 taken as 32 bits
  wire [HK_OSC_K1_W+2:0] k1_padded;

  assign k1_padded = {2'b00, slot_k1, 1'b0};

  genvar digit_index;
  generate
    for (
        digit_index = 0; digit_index < HK_ENG_K1_DIGITS; digit_index = digit_index + 1
    ) begin : g_k1
      wire [2:0] bits;

      assign bits = k1_padded[2*digit_index+:3];
      assign slot_k1_digits[3*digit_index+:3] = bits[2] ?
          {~(bits[1] & bits[0]), 1'b1, ~(bits[1] | bits[0])} :
          {bits[1] | bits[0], 1'b0, bits[1] & bits[0]};
    end
  endgenerate

endmodule
