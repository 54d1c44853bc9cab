// Four-lane loop closure at reduced order, for a layout: segment control, loop
// core, quantizer and overload detector as in hk_loop, with RES resonators.
// The x-term words enter through registers, as they leave flops of hk_lf_xterm
// in the build. The constant sets are one register chain loaded a word at a
// time, which stands in for the word registers of hk_lf_cset and its engine.
module hk_loop_closure (
    clk,
    rst_n,
    time_phase,
    time_restart_early,
    seq_swap_valid,
    seq_swap_lane,
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    const_shift,
    const_word,
    xt_x_d3,
    xt_own_d3,
    xt_t1_d2,
    xt_t2_d1,
    xt_t3_d0,
    xt_st_d2,
    xt_st_d1,
    qz_dec,
    stab_overload
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = 1;

  localparam integer STATES = 2 * RES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer BBLOCK_W = HK_LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;
  localparam integer F_BUS_W = STATES * STATES * HK_K_W;
  localparam integer TAP_BUS_W = 2 * HK_LANES * STATES * HK_K_W;
  localparam integer H_BUS_W = HK_HTAPS * HK_K_W;

  // Constant chain, both sets: F, R, G, H, thresholds and masks
  localparam integer F_LSB = 0;
  localparam integer R_LSB = F_LSB + 2 * F_BUS_W;
  localparam integer G_LSB = R_LSB + 2 * TAP_BUS_W;
  localparam integer H_LSB = G_LSB + 2 * TAP_BUS_W;
  localparam integer THR_LSB = H_LSB + 2 * H_BUS_W;
  localparam integer MASK_LSB = THR_LSB + 2 * HK_S_W;
  localparam integer CONST_W = MASK_LSB + 2 * STATES;

  input wire clk;
  input wire rst_n;
  input wire time_phase;
  input wire time_restart_early;
  input wire seq_swap_valid;
  input wire [HK_LANE_W-1:0] seq_swap_lane;
  input wire seq_dith_valid;
  input wire [HK_LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire const_shift;
  input wire [HK_K_W-1:0] const_word;
  input wire [XBLOCK_W-1:0] xt_x_d3;
  input wire [BBLOCK_W-1:0] xt_own_d3;
  input wire [BBLOCK_W-1:0] xt_t1_d2;
  input wire [BBLOCK_W-1:0] xt_t2_d1;
  input wire [BBLOCK_W-1:0] xt_t3_d0;
  input wire [SBLOCK_W-1:0] xt_st_d2;
  input wire [SBLOCK_W-1:0] xt_st_d1;
  output wire [HK_LANES-1:0] qz_dec;
  output wire stab_overload;

  // Input registers
  reg time_phase_q;
  reg time_restart_early_q;
  reg seq_swap_valid_q;
  reg [HK_LANE_W-1:0] seq_swap_lane_q;
  reg seq_dith_valid_q;
  reg [HK_LANE_W-1:0] seq_dith_lane_q;
  reg seq_dith_enable_q;
  reg [HK_QZ_LEVEL_W-1:0] seq_dith_level_q;
  reg [HK_QZ_SEED_W-1:0] reg_dither_seed_q;
  reg [XBLOCK_W-1:0] xt_x_d3_q;
  reg [BBLOCK_W-1:0] xt_own_d3_q;
  reg [BBLOCK_W-1:0] xt_t1_d2_q;
  reg [BBLOCK_W-1:0] xt_t2_d1_q;
  reg [BBLOCK_W-1:0] xt_t3_d0_q;
  reg [SBLOCK_W-1:0] xt_st_d2_q;
  reg [SBLOCK_W-1:0] xt_st_d1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_phase_q         <= 1'b0;
      time_restart_early_q <= 1'b0;
      seq_swap_valid_q     <= 1'b0;
      seq_swap_lane_q      <= {HK_LANE_W{1'b0}};
      seq_dith_valid_q     <= 1'b0;
      seq_dith_lane_q      <= {HK_LANE_W{1'b0}};
      seq_dith_enable_q    <= 1'b0;
      seq_dith_level_q     <= {HK_QZ_LEVEL_W{1'b0}};
      reg_dither_seed_q    <= HK_QZ_SEED_RESET;
      xt_x_d3_q            <= {XBLOCK_W{1'b0}};
      xt_own_d3_q          <= {BBLOCK_W{1'b0}};
      xt_t1_d2_q           <= {BBLOCK_W{1'b0}};
      xt_t2_d1_q           <= {BBLOCK_W{1'b0}};
      xt_t3_d0_q           <= {BBLOCK_W{1'b0}};
      xt_st_d2_q           <= {SBLOCK_W{1'b0}};
      xt_st_d1_q           <= {SBLOCK_W{1'b0}};
    end else begin
      time_phase_q         <= time_phase;
      time_restart_early_q <= time_restart_early;
      seq_swap_valid_q     <= seq_swap_valid;
      seq_swap_lane_q      <= seq_swap_lane;
      seq_dith_valid_q     <= seq_dith_valid;
      seq_dith_lane_q      <= seq_dith_lane;
      seq_dith_enable_q    <= seq_dith_enable;
      seq_dith_level_q     <= seq_dith_level;
      reg_dither_seed_q    <= reg_dither_seed;
      xt_x_d3_q            <= xt_x_d3;
      xt_own_d3_q          <= xt_own_d3;
      xt_t1_d2_q           <= xt_t1_d2;
      xt_t2_d1_q           <= xt_t2_d1;
      xt_t3_d0_q           <= xt_t3_d0;
      xt_st_d2_q           <= xt_st_d2;
      xt_st_d1_q           <= xt_st_d1;
    end
  end

  // Constant sets
  reg [CONST_W-1:0] const_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_q <= {CONST_W{1'b0}};
    end else if (const_shift) begin
      const_q <= {const_q[CONST_W-HK_K_W-1:0], const_word};
    end
  end

  wire [2*F_BUS_W-1:0] cset_f = const_q[F_LSB+:2*F_BUS_W];
  wire [2*TAP_BUS_W-1:0] cset_r = const_q[R_LSB+:2*TAP_BUS_W];
  wire [2*TAP_BUS_W-1:0] cset_g = const_q[G_LSB+:2*TAP_BUS_W];
  wire [2*H_BUS_W-1:0] cset_h = const_q[H_LSB+:2*H_BUS_W];
  wire [2*HK_S_W-1:0] cset_thr = const_q[THR_LSB+:2*HK_S_W];
  wire [2*STATES-1:0] cset_mask = const_q[MASK_LSB+:2*STATES];

  // Segment control
  wire stab_restart;
  /* verilator lint_off UNUSEDSIGNAL */
  wire seg_set_d7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seg_sel_set;
  wire seg_sel_swap;
  wire [HK_LANE_W-1:0] seg_sel_lane;
  wire seg_sel_odd;
  wire seg_swap_d3;
  wire [HK_LANE_W-1:0] seg_lane_d3;
  wire [HK_LANES-1:0] seg_rv_d3;
  wire [HK_LANES-1:0] seg_rv_d2;
  wire [HK_LANES-1:0] seg_rv_d1;
  wire seg_set_d2;

  hk_lf_seg u_seg (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_phase        (time_phase_q),
      .time_restart_early(time_restart_early_q),
      .seq_swap_valid    (seq_swap_valid_q),
      .seq_swap_lane     (seq_swap_lane_q),
      .stab_restart      (stab_restart),
      .seg_set_d7        (seg_set_d7),
      .seg_sel_set       (seg_sel_set),
      .seg_sel_swap      (seg_sel_swap),
      .seg_sel_lane      (seg_sel_lane),
      .seg_sel_odd       (seg_sel_odd),
      .seg_swap_d3       (seg_swap_d3),
      .seg_lane_d3       (seg_lane_d3),
      .seg_rv_d3         (seg_rv_d3),
      .seg_rv_d2         (seg_rv_d2),
      .seg_rv_d1         (seg_rv_d1),
      .seg_set_d2        (seg_set_d2)
  );

  // Loop core
  wire [BBLOCK_W-1:0] lf_base_sum;
  wire [BBLOCK_W-1:0] lf_base_carry;
  wire [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBLOCK_W-1:0] lf_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SBLOCK_W-1:0] lf_state_sum;
  wire [SBLOCK_W-1:0] lf_state_carry;
  wire lf_state_valid;
  wire [HK_S_W-1:0] lf_state_thr;
  wire [STATES-1:0] lf_state_mask;
  wire [HK_LANES-1:0] qz_y;
  wire [HK_LANES*HK_DITH_W-1:0] qz_dither;

  hk_lf_core #(
      .RES(RES)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(time_restart_early_q),
      .stab_restart      (stab_restart),
      .qz_y              (qz_y),
      .qz_dither         (qz_dither),
      .cset_f            (cset_f),
      .cset_r            (cset_r),
      .cset_g            (cset_g),
      .cset_h            (cset_h),
      .cset_thr          (cset_thr),
      .cset_mask         (cset_mask),
      .seg_sel_set       (seg_sel_set),
      .seg_sel_swap      (seg_sel_swap),
      .seg_sel_lane      (seg_sel_lane),
      .seg_sel_odd       (seg_sel_odd),
      .seg_swap_d3       (seg_swap_d3),
      .seg_lane_d3       (seg_lane_d3),
      .seg_rv_d3         (seg_rv_d3),
      .seg_rv_d2         (seg_rv_d2),
      .seg_rv_d1         (seg_rv_d1),
      .seg_set_d2        (seg_set_d2),
      .xt_x_d3           (xt_x_d3_q),
      .xt_own_d3         (xt_own_d3_q),
      .xt_t1_d2          (xt_t1_d2_q),
      .xt_t2_d1          (xt_t2_d1_q),
      .xt_t3_d0          (xt_t3_d0_q),
      .xt_st_d2          (xt_st_d2_q),
      .xt_st_d1          (xt_st_d1_q),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .lf_state          (lf_state),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask)
  );

  // Quantizer
  hk_qz #(
      .LANES(HK_LANES)
  ) u_qz (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .seq_dith_valid    (seq_dith_valid_q),
      .seq_dith_lane     (seq_dith_lane_q),
      .seq_dith_enable   (seq_dith_enable_q),
      .seq_dith_level    (seq_dith_level_q),
      .reg_dither_seed   (reg_dither_seed_q),
      .time_restart_early(time_restart_early_q),
      .qz_y              (qz_y),
      .qz_dec            (qz_dec),
      .qz_dither         (qz_dither)
  );

  // Overload detector
  hk_stab #(
      .LANES(HK_LANES),
      .RES  (RES)
  ) u_stab (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_osc_sum        ({OBLOCK_W{1'b0}}),
      .lf_osc_carry      ({OBLOCK_W{1'b0}}),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .time_restart_early(time_restart_early_q),
      .stab_restart      (stab_restart),
      .stab_overload     (stab_overload)
  );

endmodule
