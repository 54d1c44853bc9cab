// Quantizer and dither constants

// Candidates of one block (lane k has 2^k of them)
localparam integer HK_QZ_CANDS = 15;

// Sign tree over the low B_W-1 bits, padded to a power of two
localparam integer HK_QZ_TREE_W = 32;

// Dither bit sequence
localparam integer HK_QZ_SEED_W = 31;
localparam [HK_QZ_SEED_W-1:0] HK_QZ_SEED_RESET = 31'd1;
localparam integer HK_QZ_TAP_FAR = 31;
localparam integer HK_QZ_TAP_NEAR = 28;
localparam integer HK_QZ_SAMPLE_BITS = 8;
localparam integer HK_QZ_BLOCK_BITS = 32;
localparam integer HK_QZ_LEVEL_W = 4;

// Settings history back to the lane port
localparam integer HK_QZ_HIST = 3;
