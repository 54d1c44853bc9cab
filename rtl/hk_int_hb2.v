// Halfband 2 of one channel, 300 to 600 MS/s
module hk_int_hb2 (
    clk,
    rst_n,
    time_restart,
    strobe_d,
    hb1_sum,
    hb1_center,
    hb2_out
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
  input wire [HK_INT_STB_DEPTH:1] strobe_d;
  input signed [HK_INT_A_W-1:0] hb1_sum;
  input signed [HK_INT_A_W-1:0] hb1_center;
  output reg signed [HK_INT_B_W-1:0] hb2_out;

  localparam integer TAPS = HK_INT_HB2_DEPTH;
  localparam integer PART_W = HK_INT_PRE2_W + HK_INT_TAP_LOG2 + 2 - HK_INT_TAP_SPLIT;
  localparam integer PAD_PART = HK_INT_SUM2_W - PART_W;
  localparam integer TAP_W = PART_W - HK_INT_PRE2_W;
  localparam integer C0_HI = HK_INT_HB2_C0 >>> HK_INT_TAP_SPLIT;
  localparam integer C1_HI = HK_INT_HB2_C1 >>> HK_INT_TAP_SPLIT;
  localparam integer C0_LO = HK_INT_HB2_C0 - (C0_HI << HK_INT_TAP_SPLIT);
  localparam integer C1_LO = HK_INT_HB2_C1 - (C1_HI << HK_INT_TAP_SPLIT);
  localparam signed [TAP_W-1:0] TAP0_HI = C0_HI[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP0_LO = C0_LO[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP1_HI = C1_HI[TAP_W-1:0];
  localparam signed [TAP_W-1:0] TAP1_LO = C1_LO[TAP_W-1:0];
  localparam signed [HK_INT_SUM2_W-1:0] ROUND = 1 <<< (HK_INT_HB2_SHIFT - 1);
  localparam integer CAPTURES = (TAPS + 1) / 2;

  // ak[0] is a(T + 8), ak[1] is a(T) and so on back to a(T - 24)
  reg signed [HK_INT_A_W-1:0] ak[0:TAPS-1];
  // ak_valid[k] covers ak[2k] and ak[2k + 1]
  reg [CAPTURES-1:0] ak_valid;
  reg signed [HK_INT_A_W-1:0] outer_new;
  reg signed [HK_INT_A_W-1:0] outer_old;
  reg signed [HK_INT_A_W-1:0] inner_new;
  reg signed [HK_INT_A_W-1:0] inner_old;
  reg signed [HK_INT_A_W-1:0] copy;
  reg signed [HK_INT_PRE2_W-1:0] outer_s1;
  reg signed [HK_INT_PRE2_W-1:0] inner_s1;
  reg signed [HK_INT_A_W-1:0] copy_s1;
  reg filter_s1;
  reg signed [PART_W-1:0] outer_hi_s2;
  reg signed [PART_W-1:0] outer_lo_s2;
  reg signed [PART_W-1:0] inner_hi_s2;
  reg signed [PART_W-1:0] inner_lo_s2;
  reg signed [HK_INT_A_W-1:0] copy_s2;
  reg filter_s2;
  // The low bits are rounded away and the top bits are guard bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HK_INT_SUM2_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  integer index;

  function signed [HK_INT_PRE2_W-1:0] widen;
    input signed [HK_INT_A_W-1:0] value;
    widen = {value[HK_INT_A_W-1], value};
  endfunction

  function signed [HK_INT_SUM2_W-1:0] extend;
    input signed [PART_W-1:0] value;
    extend = {{PAD_PART{value[PART_W-1]}}, value};
  endfunction

  // Halfband 1 history, two outputs per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < TAPS; index = index + 1) ak[index] <= 0;
    end else if (strobe_d[HK_INT_T_CAPTURE]) begin
      ak[0] <= hb1_center;
      ak[1] <= hb1_sum;
      for (index = 2; index < TAPS; index = index + 1) ak[index] <= ak[index-2];
    end
  end

  // Captures since the last load
  // The history is not cleared at a load. Words captured before it are
  // selected away below until they have shifted out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ak_valid <= 0;
    else if (time_restart) ak_valid <= 0;
    else if (strobe_d[HK_INT_T_CAPTURE]) ak_valid <= {ak_valid[CAPTURES-2:0], 1'b1};
  end

  // Four outputs per slot: b(T), b(T + 4), b(T + 8), b(T + 12)
  // ak[0] and ak[1] were captured by the slot of the outputs, so they are
  // always valid.
  always @(*) begin
    outer_new = 0;
    outer_old = 0;
    inner_new = 0;
    inner_old = 0;
    copy = 0;
    if (strobe_d[HK_INT_T_HB2]) begin
      outer_new = ak[1];
      if (ak_valid[2]) outer_old = ak[4];
      if (ak_valid[1]) begin
        inner_new = ak[2];
        inner_old = ak[3];
      end
    end
    if (strobe_d[HK_INT_T_HB2+1] && ak_valid[1]) copy = ak[2];
    if (strobe_d[HK_INT_T_HB2+2]) begin
      outer_new = ak[0];
      if (ak_valid[1]) outer_old = ak[3];
      inner_new = ak[1];
      if (ak_valid[1]) inner_old = ak[2];
    end
    if (strobe_d[HK_INT_T_HB2+3]) copy = ak[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outer_s1  <= 0;
      inner_s1  <= 0;
      copy_s1   <= 0;
      filter_s1 <= 1'b0;
    end else begin
      outer_s1  <= widen(outer_new) + widen(outer_old);
      inner_s1  <= widen(inner_new) + widen(inner_old);
      copy_s1   <= copy;
      filter_s1 <= strobe_d[HK_INT_T_HB2] | strobe_d[HK_INT_T_HB2+2];
    end
  end

  // Split products
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outer_hi_s2 <= 0;
      outer_lo_s2 <= 0;
      inner_hi_s2 <= 0;
      inner_lo_s2 <= 0;
      copy_s2 <= 0;
      filter_s2 <= 1'b0;
    end else begin
      outer_hi_s2 <= outer_s1 * TAP0_HI;
      outer_lo_s2 <= outer_s1 * TAP0_LO;
      inner_hi_s2 <= inner_s1 * TAP1_HI;
      inner_lo_s2 <= inner_s1 * TAP1_LO;
      copy_s2 <= copy_s1;
      filter_s2 <= filter_s1;
    end
  end

  assign total = (extend(
      outer_hi_s2
  ) <<< HK_INT_TAP_SPLIT) + extend(
      outer_lo_s2
  ) + (extend(
      inner_hi_s2
  ) <<< HK_INT_TAP_SPLIT) + extend(
      inner_lo_s2
  ) + ROUND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hb2_out <= 0;
    else if (filter_s2) hb2_out <= total[HK_INT_HB2_SHIFT+HK_INT_B_W-1:HK_INT_HB2_SHIFT];
    else hb2_out <= copy_s2;
  end

endmodule
