// Observation path formats, ranges and timing

// Channels and setup fields
localparam integer HK_OBS_CHANNELS = 2;
localparam integer HK_OBS_FTW_W = 32;
localparam integer HK_OBS_RATIO_W = 4;
localparam integer HK_OBS_RATIO_MIN = 4;
localparam integer HK_OBS_RATIO_MAX = 10;
localparam integer HK_OBS_LENGTH_W = 16;
localparam [HK_OBS_RATIO_W-1:0] HK_OBS_RATIO_RESET = 4'd4;

// LO table, ten phase bits fold into a quarter wave of 256 entries
localparam integer HK_OBS_PHASE_BITS = 10;
localparam integer HK_OBS_TAB_AW = 8;
localparam integer HK_OBS_TAB_W = 15;
localparam integer HK_OBS_MIX_W = 16;

// CIC and normalization
localparam integer HK_OBS_ORDER = 5;
localparam integer HK_OBS_CIC_W = 66;
localparam integer HK_OBS_HALF_W = 33;
localparam integer HK_OBS_NORM_FRAC = 8;
localparam integer HK_OBS_U_W = 24;
localparam integer HK_OBS_SKIP = 4;

// Power accumulator
localparam integer HK_OBS_MAG_W = 23;
localparam integer HK_OBS_SQUARE_W = 46;
localparam integer HK_OBS_TERM_W = 47;
localparam integer HK_OBS_POWER_W = 64;

// Cycles from the last sample at D = 1 to the end of a measurement
localparam integer HK_OBS_LAT = 48;
localparam integer HK_OBS_COUNT_W = 25;
