// Oscillator constants of the OSC1 build, included after hk_defs.vh

// Slots and word formats
localparam integer HK_OSC_SLOTS = 3;
localparam integer HK_OSC_SLOT_W = 2;
localparam integer HK_OSC_BANKS = 2;
localparam integer HK_OSC_K0_W = 32;
localparam integer HK_OSC_K1_W = 30;
localparam integer HK_OSC_IC_W = 20;
localparam integer HK_OSC_PENDING_W = 6;

// Depths in cycles: the command stage hands starts and stops to the loop input
localparam integer HK_OSC_D_LOOP = HK_D_XT;
localparam integer HK_OSC_LOOP_CYC = HK_D_CMD - HK_D_XT;
localparam integer HK_OSC_PORT_CYC = HK_D_CMD - HK_D_OUT;

// A slot-count write takes effect this many samples after its cycle
localparam integer HK_OSC_SLOTS_DELAY = 16;

// Word index within 0x300 to 0x3FC
localparam integer HK_OSC_ADDR_W = 6;
localparam integer HK_OSC_REG_SLOTS = 0;
localparam integer HK_OSC_REG_STATUS = 1;
localparam integer HK_OSC_REG_BANK0 = 16;
localparam integer HK_OSC_REG_BANK1 = 32;
localparam integer HK_OSC_WORD_K0 = 0;
localparam integer HK_OSC_WORD_K1 = 1;
localparam integer HK_OSC_WORD_IC1 = 2;
localparam integer HK_OSC_WORD_IC2 = 3;

// OSC_STATUS fields
localparam integer HK_OSC_STATUS_PENDING_LSB = 8;

// Command arguments
localparam integer HK_OSC_ARG_START = 0;
localparam integer HK_OSC_ARG_SLOT_LSB = 4;

// Oscillator entries of the one-lane loop and the constants that write them
localparam integer HK_OSC_W = 62;
localparam integer HK_OSC_FRAC = 56;
localparam integer HK_OSC_STATES = 2;
localparam integer HK_OSC_SETS = HK_OSC_BANKS * HK_OSC_SLOTS;

// Slot loop of the one-lane build
localparam integer HK_OSC_DIGITS = HK_OSC_W / 2;
localparam integer HK_OSC_IC_SHIFT = HK_OSC_FRAC - HK_V_FRAC;
localparam integer HK_OSC_LIMIT_LOG2 = HK_OSC_FRAC + 1;
localparam integer HK_OSC_COLS = HK_STATES + HK_OSC_STATES;
localparam integer HK_OSC_VARIANTS = 2;
localparam integer HK_OSC_SET_W = 3;

// Words per slot set on the constant buses
localparam integer HK_OSC_F_WORDS = HK_STATES * HK_OSC_COLS;
localparam integer HK_OSC_FO_WORDS = HK_OSC_STATES * HK_OSC_STATES;
localparam integer HK_OSC_R_WORDS = 2 * HK_OSC_COLS;
localparam integer HK_OSC_G_WORDS = HK_OSC_VARIANTS * 2 * HK_STATES;
localparam integer HK_OSC_GO_WORDS = 2 * HK_OSC_STATES;
localparam integer HK_OSC_H_WORDS = HK_OSC_VARIANTS * 3;
localparam integer HK_OSC_L_WORDS = HK_STATES;
localparam integer HK_OSC_LO_WORDS = HK_OSC_STATES;
localparam integer HK_OSC_Z_WORDS = 2;
localparam integer HK_OSC_IC_WORDS = 2;
