// Ingress scheduler fields and timing

// Slot arithmetic, times are kept as slot indices (time >> 4)
localparam integer ING_SLOT_LOG2 = 4;
localparam integer ING_IDX_W = HK_TIME_W - ING_SLOT_LOG2;
localparam integer ING_HORIZON_W = HK_TIME_W - HK_HORIZON_LOG2;
localparam integer ING_PTR_W = HK_FIFO_AW + 1;

// A beat accepted in cycle c can first be released at slot index
// floor(time_ing / 16) + ING_REACH_SLOTS, five cycles or more later
localparam [1:0] ING_REACH_SLOTS = 2'd2;

// Memory row layout
localparam integer ING_DATA_W = 2 * HK_IQ_W;
localparam integer ING_TAG_LSB = ING_DATA_W;
localparam integer ING_TAG_W = 23;
localparam integer ING_HEAD_BIT = ING_TAG_LSB + ING_TAG_W;
localparam integer ING_DOOM_LSB = ING_HEAD_BIT + 1;
localparam integer ING_DOOM_W = HK_FIFO_W - ING_DOOM_LSB;

// Scheduler phase, time_ing[3:2]
localparam [1:0] ING_PH_RELEASE = 2'd0;
localparam [1:0] ING_PH_FIND = 2'd1;
localparam [1:0] ING_PH_READ = 2'd2;
localparam [1:0] ING_PH_DECIDE = 2'd3;

// Mode of the last burst seen by the writer
localparam [1:0] ING_MODE_IDLE = 2'd0;
localparam [1:0] ING_MODE_OPEN = 2'd1;
localparam [1:0] ING_MODE_DROP = 2'd2;
localparam [1:0] ING_MODE_FLUSH = 2'd3;
