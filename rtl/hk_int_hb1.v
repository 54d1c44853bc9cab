// Halfband 1 of one channel, 150 to 300 MS/s.
// The three symmetric tap pairs share one split multiplier, one pair per
// cycle, and the accumulator holds a(T) for two cycles before it restarts.
module hk_int_hb1 (
    clk,
    rst_n,
    time_restart,
    ing_stb,
    ing_data,
    strobe_d,
    hb1_sum,
    hb1_center
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  `include "hk_int_taps.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input wire ing_stb;
  input signed [HK_IQ_W-1:0] ing_data;
  input wire [HK_INT_STB_DEPTH:1] strobe_d;
  output signed [HK_INT_A_W-1:0] hb1_sum;
  output signed [HK_INT_A_W-1:0] hb1_center;

  localparam integer SLOTS = HK_INT_HB1_DEPTH;
  localparam integer PART_W = HK_INT_PRE1_W + HK_INT_TAP_LOG2 + 2 - HK_INT_TAP_SPLIT;
  localparam integer PAD_PART = HK_INT_ACC1_W - PART_W;
  localparam integer TAP_W = PART_W - HK_INT_PRE1_W;
  localparam integer C0_HI = HK_INT_HB1_C0 >>> HK_INT_TAP_SPLIT;
  localparam integer C1_HI = HK_INT_HB1_C1 >>> HK_INT_TAP_SPLIT;
  localparam integer C2_HI = HK_INT_HB1_C2 >>> HK_INT_TAP_SPLIT;
  localparam integer C0_LO = HK_INT_HB1_C0 - (C0_HI << HK_INT_TAP_SPLIT);
  localparam integer C1_LO = HK_INT_HB1_C1 - (C1_HI << HK_INT_TAP_SPLIT);
  localparam integer C2_LO = HK_INT_HB1_C2 - (C2_HI << HK_INT_TAP_SPLIT);
  localparam signed [TAP_W-1:0] TAP0_HI = C0_HI[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP0_LO = C0_LO[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP1_HI = C1_HI[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP1_LO = C1_LO[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP2_HI = C2_HI[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP2_LO = C2_LO[TAP_W-1:0];
  localparam signed [HK_INT_ACC1_W-1:0] ROUND = 1 <<< (HK_INT_HB1_SHIFT - 1);

  reg signed [HK_IQ_W-1:0] hold;
  reg signed [HK_IQ_W-1:0] slot_d[0:SLOTS-1];
  reg [SLOTS-1:0] slot_valid;
  reg signed [HK_INT_PRE1_W-1:0] pre_s1;
  reg signed [PART_W-1:0] part_hi_s2;
  reg signed [PART_W-1:0] part_lo_s2;
  reg signed [HK_INT_ACC1_W-1:0] acc_s3;
  reg signed [HK_IQ_W-1:0] pair_new;
  reg signed [HK_IQ_W-1:0] pair_old;
  reg signed [HK_INT_PRE1_W-1:0] pair;
  reg signed [TAP_W-1:0] tap_hi;
  reg signed [TAP_W-1:0] tap_lo;
  wire signed [HK_INT_ACC1_W-1:0] part_hi_wide;
  wire signed [HK_INT_ACC1_W-1:0] part_lo_wide;
  wire signed [HK_INT_ACC1_W-1:0] product;
  wire signed [HK_IQ_W-1:0] center;
  integer index;

  // Slot history
  // The newest slot waits one slot period in hold, which pads the latency
  // without a wide delay line.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= 0;
      for (index = 0; index < SLOTS; index = index + 1) slot_d[index] <= 0;
    end else begin
      if (ing_stb) hold <= ing_data;
      if (strobe_d[HK_INT_T_SHIFT]) begin
        slot_d[0] <= hold;
        for (index = 1; index < SLOTS; index = index + 1) slot_d[index] <= slot_d[index-1];
      end
    end
  end

  // Slots released since the last load
  // The history is not cleared at a load. A slot that came before it stays in
  // the delay line and is selected away below until it has shifted out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_valid <= 0;
    else if (time_restart) slot_valid <= 0;
    else if (strobe_d[HK_INT_T_SHIFT]) slot_valid <= {slot_valid[SLOTS-2:0], 1'b1};
  end

  function signed [HK_INT_PRE1_W-1:0] widen;
    input signed [HK_IQ_W-1:0] value;
    widen = {value[HK_IQ_W-1], value};
  endfunction

  // Symmetric pairs
  // slot_d[0] was shifted in by the slot of the pairs, so it is always valid.
  always @(*) begin
    pair_new = 0;
    pair_old = 0;
    if (strobe_d[HK_INT_T_PAIR0]) begin
      pair_new = slot_d[0];
      if (slot_valid[5]) pair_old = slot_d[5];
    end else if (strobe_d[HK_INT_T_PAIR0+1]) begin
      if (slot_valid[1]) pair_new = slot_d[1];
      if (slot_valid[4]) pair_old = slot_d[4];
    end else if (strobe_d[HK_INT_T_PAIR0+2]) begin
      if (slot_valid[2]) pair_new = slot_d[2];
      if (slot_valid[3]) pair_old = slot_d[3];
    end
    pair = widen(pair_new) + widen(pair_old);
  end

  // Tap of the pair in pre_s1
  always @(*) begin
    if (strobe_d[HK_INT_T_PAIR0+1]) begin
      tap_hi = TAP0_HI;
      tap_lo = TAP0_LO;
    end else if (strobe_d[HK_INT_T_PAIR0+2]) begin
      tap_hi = TAP1_HI;
      tap_lo = TAP1_LO;
    end else if (strobe_d[HK_INT_T_PAIR0+3]) begin
      tap_hi = TAP2_HI;
      tap_lo = TAP2_LO;
    end else begin
      tap_hi = 0;
      tap_lo = 0;
    end
  end

  assign part_hi_wide = {{PAD_PART{part_hi_s2[PART_W-1]}}, part_hi_s2};
  assign part_lo_wide = {{PAD_PART{part_lo_s2[PART_W-1]}}, part_lo_s2};
  assign product = (part_hi_wide <<< HK_INT_TAP_SPLIT) + part_lo_wide;

  // Shared multiplier, one pair per cycle
  // A load empties the schedule, so the next accumulation starts from a pair
  // formed after the load and nothing here needs a clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_s1 <= 0;
      part_hi_s2 <= 0;
      part_lo_s2 <= 0;
      acc_s3 <= 0;
    end else begin
      pre_s1 <= pair;
      part_hi_s2 <= pre_s1 * tap_hi;
      part_lo_s2 <= pre_s1 * tap_lo;
      if (strobe_d[HK_INT_T_ACC0]) acc_s3 <= product + ROUND;
      else if (strobe_d[HK_INT_T_ACC0+1] || strobe_d[HK_INT_T_ACC0+2]) acc_s3 <= acc_s3 + product;
    end
  end

  // Both outputs are read at HK_INT_T_CAPTURE
  assign hb1_sum = acc_s3[HK_INT_HB1_SHIFT+HK_INT_A_W-1:HK_INT_HB1_SHIFT];
  assign center = slot_valid[3] ? slot_d[3] : 0;
  assign hb1_center = {
    {(HK_INT_A_W - HK_IQ_W - HK_INT_CENTER_SHIFT) {center[HK_IQ_W-1]}},
    center,
    {HK_INT_CENTER_SHIFT{1'b0}}
  };

endmodule
