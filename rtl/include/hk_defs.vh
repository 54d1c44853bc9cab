// Hakodate-DSM shared widths, formats and pipeline depths

// Build
localparam integer HK_LANES = 4;
localparam integer HK_LANE_W = 2;
localparam integer HK_TIME_W = 64;

// Stream and front end formats
localparam integer HK_IQ_W = 16;
localparam integer HK_INT_W = 18;
localparam integer HK_INT_FRAC = 16;
localparam integer HK_X_W = 20;
localparam integer HK_X_FRAC = 18;
localparam integer HK_FTW_W = 32;
localparam integer HK_PHASE_W = 32;
localparam integer HK_PWORD_W = 16;
localparam integer HK_GAIN_W = 16;
localparam integer HK_GAIN_FRAC = 15;

// Loop formats (all loop words have HK_V_FRAC fraction bits)
localparam integer HK_V_FRAC = 18;
localparam integer HK_S_W = 26;
localparam integer HK_B_W = 29;
localparam integer HK_K_W = 24;
localparam integer HK_DITH_W = 20;
localparam integer HK_RES = 4;
localparam integer HK_STATES = 8;
localparam integer HK_HTAPS = 15;
localparam integer HK_OFFSETS = 14;
localparam integer HK_CSD_W = 24;
localparam integer HK_SIGMA_W = 4;
localparam integer HK_THR_W = 5;

// Pipeline depths in cycles ahead of the lane port
localparam integer HK_D_OUT = 0;
localparam integer HK_D_DEC = 1;
localparam integer HK_D_BASE = 2;
localparam integer HK_D_TREE = 3;
localparam integer HK_D_DITH = 4;
localparam integer HK_D_XT = 7;
localparam integer HK_D_CMD = 14;
localparam integer HK_D_INT = 14;
localparam integer HK_D_ING = 32;

// Timing rules, in output samples unless noted
localparam integer HK_L_TX = 58;
localparam integer HK_SLOT = 16;
localparam integer HK_PREWIN_CYC = 8;
localparam integer HK_MIN_LEAD = 128;
localparam integer HK_SPACING = 64;
localparam integer HK_HORIZON_LOG2 = 22;
localparam integer HK_SYNC_LAT = 4;
localparam integer HK_SYNC_MUTE_BLOCKS = 3;
localparam integer HK_PREP_MAX_CYC = 4096;
localparam integer HK_PREP_CAUSE_W = 3;

// Command queue
localparam integer HK_QDEPTH = 32;
localparam integer HK_QLEVEL_W = 6;
localparam integer HK_CMD_TYPE_W = 3;
localparam integer HK_CMD_RETUNE = 0;
localparam integer HK_CMD_GAIN = 1;
localparam integer HK_CMD_SWAP = 2;
localparam integer HK_CMD_MUTE = 3;
localparam integer HK_CMD_DITHER = 4;
localparam integer HK_CMD_OSC = 5;
// Accepted command types as a mask over the codes above
localparam integer HK_CMD_CODES = 5;
localparam [HK_CMD_CODES-1:0] HK_CMD_TYPES_ALL = 5'b11111;
localparam [HK_CMD_CODES-1:0] HK_CMD_TYPES_BAND_B = 5'b00011;

// Stream bands of a build
localparam integer HK_BANDS_TX4D = 2;

// Ingress memory
localparam integer HK_FIFO_DEPTH = 128;
localparam integer HK_FIFO_AW = 7;
localparam integer HK_FIFO_W = 64;

// Event counters
localparam integer HK_CNT_W = 32;
localparam integer HK_EV_INC_W = 8;
