// Front end word formats and pipeline constants

// Interpolator words
localparam integer HK_INT_A_W = 20;
localparam integer HK_INT_B_W = 20;
localparam integer HK_INT_PRE1_W = 17;
localparam integer HK_INT_ACC1_W = 34;
localparam integer HK_INT_PRE2_W = 21;
localparam integer HK_INT_SUM2_W = 40;
localparam integer HK_INT_SUM3_W = 28;
localparam integer HK_INT_HB1_SHIFT = 13;
localparam integer HK_INT_HB2_SHIFT = 16;
localparam integer HK_INT_POLY_SHIFT = 8;
localparam integer HK_INT_CENTER_SHIFT = 3;
localparam integer HK_INT_TAP_SPLIT = 8;
localparam integer HK_INT_HB1_DEPTH = 6;
localparam integer HK_INT_HB2_DEPTH = 5;
localparam integer HK_INT_POLY_DEPTH = 6;
localparam integer HK_INT_STB_DEPTH = 14;

// Halfband 1 schedule, cycles after ing_stb
localparam integer HK_INT_T_SHIFT = 4;
localparam integer HK_INT_T_PAIR0 = 5;
localparam integer HK_INT_T_ACC0 = 7;
localparam integer HK_INT_T_CAPTURE = 10;
localparam integer HK_INT_T_HB2 = 11;

// NCO words
localparam integer HK_NCO_GAIN_IQ_W = 19;
localparam integer HK_NCO_ROT_W = 19;
localparam integer HK_NCO_TAB_W = 18;
localparam integer HK_NCO_ADDR_W = 9;
localparam integer HK_NCO_RES_W = 12;
localparam integer HK_NCO_DELTA_W = 15;
localparam integer HK_NCO_ERR_W = 15;
localparam integer HK_NCO_ACC_W = 44;
localparam integer HK_NCO_XFULL_W = 24;
localparam integer HK_NCO_DELTA_GAIN = 25736;
localparam integer HK_NCO_DELTA_SHIFT = 14;
localparam integer HK_NCO_ERR_SHIFT = 18;
localparam integer HK_NCO_GAIN_SHIFT = 15;
localparam integer HK_NCO_X_SHIFT = 20;
localparam integer HK_NCO_ROT_SCALE = 4;
localparam integer HK_NCO_SPLIT = 9;

// Samples from the command stage to the lane port, in cycles
localparam integer HK_NCO_PORT_DELAY = 14;

// Sync preload, 56 w = (w << 6) - (w << 3)
localparam integer HK_NCO_PRELOAD_LOG2_HI = 6;
localparam integer HK_NCO_PRELOAD_LOG2_LO = 3;
