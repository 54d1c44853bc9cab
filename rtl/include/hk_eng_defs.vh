// Expansion engine constants

// Wide word and internal sum
localparam integer HK_ENG_W = 48;
localparam integer HK_ENG_FRAC = 32;
localparam integer HK_ENG_ACC_W = 64;
localparam integer HK_ENG_HALF_W = 32;
localparam integer HK_ENG_SHIFT_W = 6;
localparam integer HK_ENG_CORR_W = 5;

// Digit field of a three-digit coefficient word. The position is a signed
// 6-bit number, and positions below HK_ENG_POS_MIN end preparation with an error.
localparam integer HK_ENG_DIGITS = 3;
localparam integer HK_ENG_DIGIT_W = 8;
localparam integer HK_ENG_DIGIT_NZ = 7;
localparam integer HK_ENG_DIGIT_NEG = 6;
localparam integer HK_ENG_DIGIT_POS_W = 6;
localparam signed [HK_ENG_DIGIT_POS_W-1:0] HK_ENG_POS_MIN = -6'sd8;

// Bank configuration word: order code, low four bits of each scale from bit 8,
// and the fifth bit of scale i at bit 24 + i
localparam integer HK_ENG_CFG_ORDER_W = 2;
localparam integer HK_ENG_CFG_SIGMA_LSB = 8;
localparam integer HK_ENG_CFG_SIGMA_HIGH = 24;
localparam integer HK_ENG_SIGMA_W = 5;
localparam [HK_ENG_SIGMA_W:0] HK_ENG_STEP_DOWN_MAX = 6'd15;

// Pass datapath: term slots, pipeline latency from decision to result
localparam integer HK_ENG_SLOTS = 12;
localparam [3:0] HK_ENG_LAT = 4'd7;

// Pass kinds carried in the tag. A conversion kind has its top bit set and the
// constant family in its low bits, which the write port passes on as is.
localparam integer HK_ENG_KIND_W = 3;
localparam integer HK_ENG_INDEX_W = 6;
localparam integer HK_ENG_TAG_W = HK_ENG_KIND_W + HK_ENG_INDEX_W;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_NONE = 3'd0;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_STATE = 3'd1;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_OUT_LOW = 3'd2;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_OUT_HIGH = 3'd3;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_CONV_F = 3'd4;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_CONV_R = 3'd5;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_CONV_G = 3'd6;
localparam [HK_ENG_KIND_W-1:0] HK_ENG_KIND_CONV_H = 3'd7;

// Constant families on the write port
localparam integer HK_ENG_FAM_W = 2;
localparam [HK_ENG_FAM_W-1:0] HK_ENG_FAM_F = 2'd0;
localparam [HK_ENG_FAM_W-1:0] HK_ENG_FAM_R = 2'd1;
localparam [HK_ENG_FAM_W-1:0] HK_ENG_FAM_G = 2'd2;
localparam [HK_ENG_FAM_W-1:0] HK_ENG_FAM_H = 2'd3;

// Run schedule
localparam integer HK_ENG_PHASE_W = 4;
localparam integer HK_ENG_STEP_W = 4;
localparam integer HK_ENG_RUN_W = 4;
localparam [HK_ENG_PHASE_W-1:0] HK_ENG_PHASE_LAST = 4'd14;
localparam [HK_ENG_STEP_W-1:0] HK_ENG_STATE_STEP_LAST = 4'd15;
localparam [HK_ENG_STEP_W-1:0] HK_ENG_INPUT_STEP_LAST = 4'd14;
localparam [HK_ENG_STEP_W-1:0] HK_ENG_F_STEP = 4'd8;
localparam [HK_ENG_SHIFT_W-1:0] HK_ENG_CONST_SHIFT = 6'd14;

// Threshold search, with s = e + 8 running 0 to 13 and THR = 2^(s + 10). Both
// sides of the rule are scaled by 2^8. The limits are the state bound 2^25 and
// the base bound 2^28 less the input and rounding terms (2^20 and 2^7 before
// scaling).
localparam integer HK_ENG_ABS_W = 28;
localparam integer HK_ENG_CMP_W = 44;
localparam integer HK_ENG_S_W = 4;
localparam [HK_ENG_S_W-1:0] HK_ENG_S_MAX = 4'd13;
localparam [HK_ENG_S_W-1:0] HK_ENG_THR_LSB = 4'd10;
localparam integer HK_ENG_SUM_SHIFT = 8;
localparam [HK_ENG_CMP_W-1:0] HK_ENG_LIMIT_F = (44'd1 << 33) - (44'd1 << 15);
localparam [HK_ENG_CMP_W-1:0] HK_ENG_LIMIT_R = (44'd1 << 36) - (44'd1 << 28) - (44'd1 << 15);

// Preparation error causes, in the order of the error list
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_NONE = 3'd0;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_STATE_RANGE = 3'd1;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_DIGIT_LOW = 3'd2;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_SCALE_STEP = 3'd3;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_CONST_RANGE = 3'd4;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_NO_EXPONENT = 3'd5;
localparam [HK_PREP_CAUSE_W-1:0] HK_ENG_CAUSE_INPUT_SUM = 3'd6;

// Reset set
localparam [HK_S_W-1:0] HK_ENG_THR_RESET = 26'h0800000;

// Write port of the one-lane engine: family, row and column of each word. Rows
// and columns from HK_ENG_OSC_COL up are oscillator entries, and column bit
// HK_ENG_COL_STOP of a G word marks the stopped variant.
localparam integer HK_ENG_SFAM_W = 3;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_F = 3'd0;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_R = 3'd1;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_G = 3'd2;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_H = 3'd3;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_L = 3'd4;
localparam [HK_ENG_SFAM_W-1:0] HK_ENG_SFAM_Z = 3'd5;
localparam integer HK_ENG_FIELD_W = 4;
localparam [HK_ENG_FIELD_W-1:0] HK_ENG_OSC_COL = 4'd8;
localparam integer HK_ENG_COL_STOP = 1;

// One-lane step: 19 phases, and K1 as a 32-bit word of 16 radix-4 digits
localparam integer HK_ENG_SPHASE_W = 5;
localparam [HK_ENG_SPHASE_W-1:0] HK_ENG_SPHASE_LAST = 5'd18;
localparam integer HK_ENG_K1_DIGITS = 16;
localparam integer HK_ENG_K1_FRAC = 28;
localparam integer HK_ENG_IC_SHIFT = 14;
localparam integer HK_ENG_K0_SHIFT = 4;

// One-lane pass kinds; a write kind has its top bit set and the family in its low bits
localparam integer HK_ENG_SKIND_W = 4;
localparam [HK_ENG_SKIND_W-1:0] HK_ENG_SKIND_NONE = 4'd0;
localparam [HK_ENG_SKIND_W-1:0] HK_ENG_SKIND_STATE = 4'd1;
localparam [HK_ENG_SKIND_W-1:0] HK_ENG_SKIND_OUT = 4'd2;
localparam [HK_ENG_SKIND_W-1:0] HK_ENG_SKIND_PART = 4'd3;
