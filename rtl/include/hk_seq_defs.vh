// Command sequencer constants, included after hk_defs.vh

localparam integer HK_SEQ_TYPES = HK_CMD_CODES;
localparam integer HK_SEQ_DITH_LEVEL_MAX = 11;
localparam integer HK_SEQ_ARG0_W = 32;
localparam integer HK_SEQ_ARG1_W = HK_PWORD_W + 1;
localparam integer HK_SEQ_SWAP_W = 6;
localparam integer HK_SEQ_COUNT_W = 4;

// Cycles from the lane port to the end of the pre-window
localparam integer HK_SEQ_POP_AHEAD_CYC = HK_D_CMD + HK_PREWIN_CYC;

// Cycles from the command stage to each later event
localparam integer HK_SEQ_SWAP_TAP_CYC = HK_D_CMD - HK_D_XT;
localparam integer HK_SEQ_SWAP_DONE_CYC = HK_D_CMD - HK_D_OUT;
localparam integer HK_SEQ_DITH_TAP_CYC = HK_D_CMD - HK_D_DITH;
localparam integer HK_SEQ_MUTE_TAP_CYC = HK_D_CMD - HK_D_DEC;
