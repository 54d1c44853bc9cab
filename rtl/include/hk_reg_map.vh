// Register map of the TX4 and OSC1 builds, byte addresses and field positions

// Address decode
localparam integer HK_ADDR_W = 12;
localparam integer HK_DATA_W = 32;

// Control and status
localparam [HK_ADDR_W-1:0] HK_REG_ID = 12'h000;
localparam [HK_ADDR_W-1:0] HK_REG_BUILD = 12'h004;
localparam [HK_ADDR_W-1:0] HK_REG_CTRL = 12'h008;
localparam [HK_ADDR_W-1:0] HK_REG_STATUS = 12'h00C;
localparam [HK_ADDR_W-1:0] HK_REG_IRQ_STATUS = 12'h010;
localparam [HK_ADDR_W-1:0] HK_REG_IRQ_ENABLE = 12'h014;
localparam [HK_ADDR_W-1:0] HK_REG_TIME_LO = 12'h018;
localparam [HK_ADDR_W-1:0] HK_REG_TIME_HI = 12'h01C;
localparam [HK_ADDR_W-1:0] HK_REG_SYNC_LOAD_LO = 12'h020;
localparam [HK_ADDR_W-1:0] HK_REG_SYNC_LOAD_HI = 12'h024;
localparam [HK_ADDR_W-1:0] HK_REG_NCO_PHASE0 = 12'h028;
localparam [HK_ADDR_W-1:0] HK_REG_DITHER_SEED = 12'h02C;
localparam [HK_ADDR_W-1:0] HK_REG_MUTE_PATTERN = 12'h030;
localparam [HK_ADDR_W-1:0] HK_REG_MARKER = 12'h034;

// Command build and push
localparam [HK_ADDR_W-1:0] HK_REG_CMD_TIME_LO = 12'h040;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_TIME_HI = 12'h044;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_ARG0 = 12'h048;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_ARG1 = 12'h04C;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_PUSH = 12'h050;

// Event counters
localparam [HK_ADDR_W-1:0] HK_REG_CNT_BASE = 12'h080;
localparam integer HK_CNT_NUM = 13;
localparam integer HK_CNT_CMD_LATE = 0;
localparam integer HK_CNT_CMD_ORDER = 1;
localparam integer HK_CNT_CMD_SPACING = 2;
localparam integer HK_CNT_CMD_FULL = 3;
localparam integer HK_CNT_SWAP_REJECT = 4;
localparam integer HK_CNT_CMD_FLUSH = 5;
localparam integer HK_CNT_ING_FLUSH = 6;
localparam integer HK_CNT_BURST_DROP = 7;
localparam integer HK_CNT_LATE = 8;
localparam integer HK_CNT_UNDERFLOW = 9;
localparam integer HK_CNT_OVERLOAD = 10;
localparam integer HK_CNT_SYNC_UNARMED = 11;
localparam integer HK_CNT_SYNC_LOAD = 12;

// OSC1 adds one counter at 0x0B4
localparam integer HK_CNT_NUM_OSC1 = 14;
localparam integer HK_CNT_OSC_SLOT = 13;

// Coefficient banks, bank 1 sits one stride above bank 0
localparam [HK_ADDR_W-1:0] HK_REG_BANK0 = 12'h100;
localparam [HK_ADDR_W-1:0] HK_REG_BANK1 = 12'h140;
localparam integer HK_BANK_STRIDE = 'h40;
localparam integer HK_BANK_REGS = 15;
localparam integer HK_BANK_CFG = 0;
localparam integer HK_BANK_KC0 = 1;
localparam integer HK_BANK_KC1 = 2;
localparam integer HK_BANK_D0 = 3;
localparam integer HK_BANK_A0 = 7;
localparam integer HK_BANK_B0 = 11;

// Observation channels, channel 1 one stride above channel 0
localparam [HK_ADDR_W-1:0] HK_REG_OBS_BASE = 12'h200;
localparam integer HK_OBS_STRIDE = 'h40;
localparam integer HK_OBS_REGS = 6;
localparam integer HK_OBS_CTRL = 0;
localparam integer HK_OBS_STATUS = 1;
localparam integer HK_OBS_FTW = 2;
localparam integer HK_OBS_SETUP = 3;
localparam integer HK_OBS_POWER_LO = 4;
localparam integer HK_OBS_POWER_HI = 5;

// Oscillator range, handed to hk_osc in OSC1 and reserved in TX4
localparam [HK_ADDR_W-1:0] HK_REG_OSC_BASE = 12'h300;

// Second center words of each bank, bank 1 one stride above bank 0 (TX4, TX4D)
localparam [HK_ADDR_W-1:0] HK_REG_BANK0_KC2 = 12'h180;
localparam [HK_ADDR_W-1:0] HK_REG_BANK1_KC2 = 12'h1C0;
localparam integer HK_BANK_KC_B_REGS = 2;
localparam integer HK_BANK_D_BAND = 24;

// TX4D band B rows, 0x400 above the band A rows they mirror
localparam [HK_ADDR_W-1:0] HK_REG_BAND_B = 12'h400;
localparam [HK_ADDR_W-1:0] HK_REG_STATUS_B = 12'h40C;
localparam [HK_ADDR_W-1:0] HK_REG_NCO_PHASE0_B = 12'h428;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_B_TIME_LO = 12'h440;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_B_TIME_HI = 12'h444;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_B_ARG0 = 12'h448;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_B_ARG1 = 12'h44C;
localparam [HK_ADDR_W-1:0] HK_REG_CMD_B_PUSH = 12'h450;
localparam [HK_ADDR_W-1:0] HK_REG_CNT_B_BASE = 12'h480;
// Band B counters by their index from HK_REG_CNT_B_BASE, index 4 is unmapped
localparam integer HK_CNT_B_END = 10;
localparam integer HK_CNT_B_HOLE = 4;

// TX4D adds the clamp counter at 0x0B4
localparam integer HK_CNT_NUM_TX4D = 14;
localparam integer HK_CNT_CLAMP = 13;

// Constant and reset values
localparam [HK_DATA_W-1:0] HK_ID_VALUE = 32'h484B_4453;
// BUILD fields: release major and minor, build, lanes
localparam [7:0] HK_RELEASE_MAJOR = 8'd1;
localparam [7:0] HK_RELEASE_MINOR = 8'd0;
localparam [HK_DATA_W-1:0] HK_BUILD_VALUE = {HK_RELEASE_MAJOR, HK_RELEASE_MINOR, 8'd0, 8'd4};
localparam [HK_DATA_W-1:0] HK_BUILD_OSC1_VALUE = {HK_RELEASE_MAJOR, HK_RELEASE_MINOR, 8'd1, 8'd1};
localparam [HK_DATA_W-1:0] HK_BUILD_TX4D_VALUE = {HK_RELEASE_MAJOR, HK_RELEASE_MINOR, 8'd2, 8'd4};
localparam [HK_DATA_W-1:0] HK_DITHER_SEED_RESET = 32'h0000_0001;
localparam [HK_DATA_W-1:0] HK_MUTE_PATTERN_RESET = 32'h0000_0005;
localparam [HK_DATA_W-1:0] HK_MARKER_RESET = 32'h0000_0008;
localparam integer HK_MARKER_MIN = 2;
localparam [HK_DATA_W-1:0] HK_OBS_SETUP_RESET = 32'h0000_0004;

// Builds, as in BUILD[15:8]
localparam integer HK_BUILD_TX4 = 0;
localparam integer HK_BUILD_OSC1 = 1;
localparam integer HK_BUILD_TX4D = 2;

// CTRL fields
localparam integer HK_CTRL_SYNC_ARM = 0;
localparam integer HK_CTRL_PREPARE = 1;
localparam integer HK_CTRL_CLEAR_COUNTERS = 2;

// STATUS fields
localparam integer HK_STATUS_ACTIVE = 0;
localparam integer HK_STATUS_PREP_BUSY = 1;
localparam integer HK_STATUS_READY = 2;
localparam integer HK_STATUS_PREP_ERROR = 3;
localparam integer HK_STATUS_SWAP_PENDING = 4;
localparam integer HK_STATUS_MUTED = 5;
localparam integer HK_STATUS_LEVEL_LSB = 8;
localparam integer HK_STATUS_CAUSE_LSB = 16;

// Observation fields
localparam integer HK_OBS_CTRL_START = 0;
localparam integer HK_OBS_STATUS_BUSY = 0;
localparam integer HK_OBS_STATUS_DONE = 1;
localparam integer HK_OBS_STATUS_ABORTED = 2;
localparam integer HK_OBS_SETUP_RATIO_LSB = 0;
localparam integer HK_OBS_SETUP_LENGTH_LSB = 16;

// IRQ bits
localparam integer HK_IRQ_NUM = 11;
localparam integer HK_IRQ_CMD_REJECT = 0;
localparam integer HK_IRQ_SWAP_REJECT = 1;
localparam integer HK_IRQ_SYNC_LOAD = 2;
localparam integer HK_IRQ_SYNC_UNARMED = 3;
localparam integer HK_IRQ_SYNC_FLUSH = 4;
localparam integer HK_IRQ_BURST_DROP = 5;
localparam integer HK_IRQ_LATE = 6;
localparam integer HK_IRQ_UNDERFLOW = 7;
localparam integer HK_IRQ_OVERLOAD = 8;
localparam integer HK_IRQ_PREP_DONE = 9;
localparam integer HK_IRQ_OBS_DONE = 10;

// TX4D adds band B and the clamp
localparam integer HK_IRQ_NUM_TX4D = 17;
localparam integer HK_IRQ_B_CMD_REJECT = 11;
localparam integer HK_IRQ_B_SYNC_FLUSH = 12;
localparam integer HK_IRQ_B_BURST_DROP = 13;
localparam integer HK_IRQ_B_LATE = 14;
localparam integer HK_IRQ_B_UNDERFLOW = 15;
localparam integer HK_IRQ_CLAMP = 16;
// Band B bits, from B_CMD_REJECT up to the clamp bit
localparam integer HK_IRQ_B_NUM = HK_IRQ_CLAMP - HK_IRQ_B_CMD_REJECT;

// Field widths and masks
localparam integer HK_SYNC_LOAD_ALIGN = 4;
localparam integer HK_SEED_W = 31;
localparam integer HK_PATTERN_W = 4;
localparam integer HK_MARKER_W = 5;
localparam [HK_DATA_W-1:0] HK_BANK_CFG_MASK = 32'h0FFF_FF03;

// Second center words stored after the 15 words of each bank, address bit 7
// set and word index 0 or 1 (TX4, TX4D)
localparam integer HK_BANK_KC2 = 15;
localparam integer HK_BANK_KC3 = 16;
localparam integer HK_BANK_WORDS_DUAL = 17;
localparam [HK_DATA_W-1:0] HK_BANK_WORD_MASK = 32'h00FF_FFFF;
localparam [HK_DATA_W-1:0] HK_BANK_D_MASK_DUAL = 32'h01FF_FFFF;

// Band B counters by their index from HK_REG_CNT_B_BASE
localparam integer HK_CNT_B_NUM = 9;
localparam integer HK_CNT_B_CMD_LATE = 0;
localparam integer HK_CNT_B_CMD_ORDER = 1;
localparam integer HK_CNT_B_CMD_SPACING = 2;
localparam integer HK_CNT_B_CMD_FULL = 3;
localparam integer HK_CNT_B_CMD_FLUSH = 5;
localparam integer HK_CNT_B_ING_FLUSH = 6;
localparam integer HK_CNT_B_BURST_DROP = 7;
localparam integer HK_CNT_B_LATE = 8;
localparam integer HK_CNT_B_UNDERFLOW = 9;
