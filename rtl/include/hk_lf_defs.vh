// Loop core widths and index constants, included after hk_defs.vh

// Radix-4 digits of a constant word, each {negative, two, one}
localparam integer LF_DIGITS = HK_K_W / 2;
localparam integer LF_DIGIT_W = 3;
localparam integer LF_DSEL_W = LF_DIGITS * LF_DIGIT_W;

// Tree rows per product: one shifted word per digit and one correction word
// per rounded digit. Digits that shift left need no rounding, and their
// negation ones are summed per target a cycle ahead.
localparam integer LF_ROUNDED = HK_V_FRAC / 2;
localparam integer LF_ROWS = LF_DIGITS + LF_ROUNDED;
localparam integer LF_FIXED_W = 6;

// Constant set layout
localparam integer LF_SET_WORDS = HK_STATES * HK_STATES;
localparam integer LF_COMBOS = 1 << HK_LANES;

// x-term products and accumulators
localparam integer LF_PROD_W = HK_X_W + HK_K_W;
localparam integer LF_ACC_W = LF_PROD_W + 2;
localparam integer LF_XSHIFT = HK_X_FRAC;
localparam integer LF_XAHEAD = 4;
