// Overload detector. Each chain state entry in use is compared with the
// threshold of the bank that computed it, straight from its carry-save pair,
// and each base value of the block at D = 2 is checked after a full add of
// its halves. A flag restarts the loop one cycle later at lane 0 of the block
// then at D = 3. At one lane the oscillator entries of the slot are also
// checked against 2.0.
module hk_stab (
    clk,
    rst_n,
    lf_state_sum,
    lf_state_carry,
    lf_state_valid,
    lf_state_thr,
    lf_state_mask,
    lf_osc_sum,
    lf_osc_carry,
    lf_base_sum,
    lf_base_carry,
    time_restart_early,
    stab_restart,
    stab_overload
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer RES = HK_RES;

  localparam integer STATES = 2 * RES;
  localparam integer BBLOCK_W = LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;

  input wire clk;
  input wire rst_n;
  input wire [SBLOCK_W-1:0] lf_state_sum;
  input wire [SBLOCK_W-1:0] lf_state_carry;
  input wire lf_state_valid;
  input wire [HK_S_W-1:0] lf_state_thr;
  input wire [STATES-1:0] lf_state_mask;
  input wire [OBLOCK_W-1:0] lf_osc_sum;
  input wire [OBLOCK_W-1:0] lf_osc_carry;
  input wire [BBLOCK_W-1:0] lf_base_sum;
  input wire [BBLOCK_W-1:0] lf_base_carry;
  input wire time_restart_early;
  output reg stab_restart;
  output wire stab_overload;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  // State entries against +-THR
  // S > THR is the sign of S - THR - 1 = sum + carry + ~THR, and S < -THR the
  // sign of sum + carry + THR, each a 3:2 level and a carry tree instead of a
  // full add and a compare. Both are taken modulo 2^26. Because THR is below
  // 2^24, one of the two can wrap only when the other one already flags, so
  // the result equals the compare of the resolved value.
  wire [STATES-1:0] state_over;

  genvar i;
  generate
    for (i = 0; i < STATES; i = i + 1) begin : state
      wire above_neg;
      wire below_neg;

      hk_qz_sign #(
          .W(HK_S_W)
      ) u_above (
          .sign_a  (lf_state_sum[i*HK_S_W+:HK_S_W]),
          .sign_b  (lf_state_carry[i*HK_S_W+:HK_S_W]),
          .sign_c  (~lf_state_thr),
          .sign_neg(above_neg)
      );

      hk_qz_sign #(
          .W(HK_S_W)
      ) u_below (
          .sign_a  (lf_state_sum[i*HK_S_W+:HK_S_W]),
          .sign_b  (lf_state_carry[i*HK_S_W+:HK_S_W]),
          .sign_c  (lf_state_thr),
          .sign_neg(below_neg)
      );

      assign state_over[i] = lf_state_mask[i] & (~above_neg | below_neg);
    end
  endgenerate

  // Base values outside [-2^27, 2^27) have their top two bits unequal
  wire [LANES-1:0] base_over;

  generate
    for (i = 0; i < LANES; i = i + 1) begin : base
      wire [HK_B_W-1:0] value = lf_base_sum[i*HK_B_W+:HK_B_W] + lf_base_carry[i*HK_B_W+:HK_B_W];
      assign base_over[i] = value[HK_B_W-1] ^ value[HK_B_W-2];
    end
  endgenerate

  // Oscillator entries against +-2^57, one lane only
  // The pair is added in full here. The carry tree of the state compare is
  // sized for the narrow words, and this add is off the quantizer loop.
  localparam [HK_OSC_W-1:0] OSC_LIMIT = {{(HK_OSC_W - 1) {1'b0}}, 1'b1} << HK_OSC_LIMIT_LOG2;

  wire [HK_OSC_STATES-1:0] osc_over;

  generate
    if (LANES == 1) begin : g_osc
      for (i = 0; i < HK_OSC_STATES; i = i + 1) begin : entry
        wire [HK_OSC_W-1:0] value = lf_osc_sum[i*HK_OSC_W+:HK_OSC_W] +
            lf_osc_carry[i*HK_OSC_W+:HK_OSC_W];
        wire above = $signed(value) > $signed(OSC_LIMIT);
        wire below = $signed(value) < -$signed(OSC_LIMIT);
        assign osc_over[i] = above | below;
      end
    end else begin : g_no_osc
      assign osc_over = {HK_OSC_STATES{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = &{1'b0, lf_osc_sum, lf_osc_carry};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  wire flag = (lf_state_valid && (|state_over || |osc_over)) || |base_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stab_restart <= 1'b0;
    else if (time_restart) stab_restart <= 1'b0;
    else stab_restart <= flag;
  end

  // A restart in the last cycle before a load cycle only tests blocks that the
  // load drops before they reach the lanes, so it is not counted.
  assign stab_overload = stab_restart & ~time_restart;

endmodule
