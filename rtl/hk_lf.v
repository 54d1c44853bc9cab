// Loop filter unit: constant sets, x-term section, restart bookkeeping and loop
// core. The one-lane build (LANES = 1) has the slot core in place of the
// x-term section and the four-lane core.
module hk_lf (
    clk,
    rst_n,
    nco_x,
    time_phase,
    time_restart_early,
    seq_swap_valid,
    seq_swap_lane,
    osc_slot_next,
    osc_round_odd_next,
    osc_running,
    osc_load_valid,
    osc_load_run,
    osc_clear,
    osc_prep_k0,
    osc_prep_k1,
    osc_prep_ic1,
    osc_prep_ic2,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    qz_y,
    qz_dither,
    stab_restart,
    lf_base_sum,
    lf_base_carry,
    lf_offset,
    lf_state,
    lf_state_sum,
    lf_state_carry,
    lf_state_valid,
    lf_state_thr,
    lf_state_mask,
    lf_osc_sum,
    lf_osc_carry,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer RES = HK_RES;

  localparam integer STATES = 2 * RES;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer OFFSETS = (LANES > 1) ? (1 << LANES) - 2 : 1;
  localparam integer XBLOCK_W = LANES * HK_X_W;
  localparam integer BBLOCK_W = LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;
  localparam integer F_BUS_W = STATES * STATES * HK_K_W;
  localparam integer TAP_BUS_W = 2 * HK_LANES * STATES * HK_K_W;
  localparam integer H_BUS_W = HK_HTAPS * HK_K_W;
  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer SLOT_COLS = STATES + HK_OSC_STATES;

  input wire clk;
  input wire rst_n;
  input wire [XBLOCK_W-1:0] nco_x;
  input wire time_phase;
  input wire time_restart_early;
  input wire seq_swap_valid;
  input wire [LANE_W-1:0] seq_swap_lane;
  input wire [HK_OSC_SLOT_W-1:0] osc_slot_next;
  input wire osc_round_odd_next;
  input wire [SLOTS-1:0] osc_running;
  input wire osc_load_valid;
  input wire osc_load_run;
  input wire osc_clear;
  input wire [SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  input wire [SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  input wire [SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  input wire [SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [RES*HK_CSD_W-1:0] reg_prep_b;
  input wire [LANES-1:0] qz_y;
  input wire [LANES*HK_DITH_W-1:0] qz_dither;
  input wire stab_restart;
  output wire [BBLOCK_W-1:0] lf_base_sum;
  output wire [BBLOCK_W-1:0] lf_base_carry;
  output wire [OFFSETS*HK_B_W-1:0] lf_offset;
  output wire [SBLOCK_W-1:0] lf_state;
  output wire [SBLOCK_W-1:0] lf_state_sum;
  output wire [SBLOCK_W-1:0] lf_state_carry;
  output wire lf_state_valid;
  output wire [HK_S_W-1:0] lf_state_thr;
  output wire [STATES-1:0] lf_state_mask;
  output wire [OBLOCK_W-1:0] lf_osc_sum;
  output wire [OBLOCK_W-1:0] lf_osc_carry;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  // Four-lane tree taps, also read by the bound checker. They are zero and
  // have no other reader at one lane.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] seg_rv_d3;
  wire [LANES-1:0] seg_rv_d2;
  wire [XBLOCK_W-1:0] xt_x_d3;
  wire [BBLOCK_W-1:0] xt_own_d3;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (LANES > 1) begin : g_four
      // Constant sets
      wire [2*F_BUS_W-1:0] cset_f;
      wire [2*TAP_BUS_W-1:0] cset_r;
      wire [2*TAP_BUS_W-1:0] cset_g;
      wire [2*H_BUS_W-1:0] cset_h;
      wire [2*HK_S_W-1:0] cset_thr;
      wire [2*STATES-1:0] cset_mask;

      // Slot buses of the one-lane build, one zero word each here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HK_OSC_W-1:0] cset_fo;
      wire [HK_OSC_W-1:0] cset_go;
      wire [HK_K_W-1:0] cset_l;
      wire [HK_OSC_W-1:0] cset_lo;
      wire [HK_K_W-1:0] cset_z;
      wire [HK_OSC_IC_W-1:0] cset_ic;
      /* verilator lint_on UNUSEDSIGNAL */

      hk_lf_cset #(
          .LANES(LANES),
          .RES  (RES)
      ) u_cset (
          .clk           (clk),
          .rst_n         (rst_n),
          .reg_prep_start(reg_prep_start),
          .reg_prep_set  (reg_prep_set),
          .reg_prep_cfg  (reg_prep_cfg),
          .reg_prep_kc   (reg_prep_kc),
          .reg_prep_kc_b (reg_prep_kc_b),
          .reg_prep_d    (reg_prep_d),
          .reg_prep_band (reg_prep_band),
          .reg_prep_a    (reg_prep_a),
          .reg_prep_b    (reg_prep_b),
          .osc_prep_k0   (osc_prep_k0),
          .osc_prep_k1   (osc_prep_k1),
          .osc_prep_ic1  (osc_prep_ic1),
          .osc_prep_ic2  (osc_prep_ic2),
          .lf_prep_busy  (lf_prep_busy),
          .lf_prep_done  (lf_prep_done),
          .lf_prep_error (lf_prep_error),
          .lf_prep_cause (lf_prep_cause),
          .cset_f        (cset_f),
          .cset_r        (cset_r),
          .cset_g        (cset_g),
          .cset_h        (cset_h),
          .cset_fo       (cset_fo),
          .cset_go       (cset_go),
          .cset_l        (cset_l),
          .cset_lo       (cset_lo),
          .cset_z        (cset_z),
          .cset_ic       (cset_ic),
          .cset_thr      (cset_thr),
          .cset_mask     (cset_mask)
      );

      // Segment control
      wire seg_set_d7;
      wire seg_sel_set;
      wire seg_sel_swap;
      wire [HK_LANE_W-1:0] seg_sel_lane;
      wire seg_sel_odd;
      wire seg_swap_d3;
      wire [HK_LANE_W-1:0] seg_lane_d3;
      wire [HK_LANES-1:0] seg_rv_d1;
      wire seg_set_d2;

      hk_lf_seg u_seg (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_phase        (time_phase),
          .time_restart_early(time_restart_early),
          .seq_swap_valid    (seq_swap_valid),
          .seq_swap_lane     (seq_swap_lane),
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

      // x-term section
      wire [BBLOCK_W-1:0] xt_t1_d2;
      wire [BBLOCK_W-1:0] xt_t2_d1;
      wire [BBLOCK_W-1:0] xt_t3_d0;
      wire [SBLOCK_W-1:0] xt_st_d2;
      wire [SBLOCK_W-1:0] xt_st_d1;

      hk_lf_xterm #(
          .RES(RES)
      ) u_xterm (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_phase        (time_phase),
          .time_restart_early(time_restart_early),
          .nco_x             (nco_x),
          .seq_swap_valid    (seq_swap_valid),
          .seq_swap_lane     (seq_swap_lane),
          .seg_set_d7        (seg_set_d7),
          .cset_h            (cset_h),
          .cset_g            (cset_g),
          .xt_x_d3           (xt_x_d3),
          .xt_own_d3         (xt_own_d3),
          .xt_t1_d2          (xt_t1_d2),
          .xt_t2_d1          (xt_t2_d1),
          .xt_t3_d0          (xt_t3_d0),
          .xt_st_d2          (xt_st_d2),
          .xt_st_d1          (xt_st_d1)
      );

      // Trees, offsets and stage A
      hk_lf_core #(
          .RES(RES)
      ) u_core (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_restart_early(time_restart_early),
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
          .xt_x_d3           (xt_x_d3),
          .xt_own_d3         (xt_own_d3),
          .xt_t1_d2          (xt_t1_d2),
          .xt_t2_d1          (xt_t2_d1),
          .xt_t3_d0          (xt_t3_d0),
          .xt_st_d2          (xt_st_d2),
          .xt_st_d1          (xt_st_d1),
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

      // The oscillator ports belong to the one-lane build
      assign lf_osc_sum   = {OBLOCK_W{1'b0}};
      assign lf_osc_carry = {OBLOCK_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = &{1'b0, osc_slot_next, osc_round_odd_next, osc_running, osc_load_valid, osc_load_run,
                      osc_clear};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_one
      // Constant sets, three slot sets per bank set
      wire [HK_OSC_SETS*STATES*SLOT_COLS*HK_K_W-1:0] cset_f;
      wire [HK_OSC_SETS*HK_OSC_FO_WORDS*HK_OSC_W-1:0] cset_fo;
      wire [HK_OSC_SETS*2*SLOT_COLS*HK_K_W-1:0] cset_r;
      wire [HK_OSC_SETS*HK_OSC_VARIANTS*2*STATES*HK_K_W-1:0] cset_g;
      wire [HK_OSC_SETS*HK_OSC_GO_WORDS*HK_OSC_W-1:0] cset_go;
      wire [HK_OSC_SETS*HK_OSC_H_WORDS*HK_K_W-1:0] cset_h;
      wire [HK_OSC_SETS*STATES*HK_K_W-1:0] cset_l;
      wire [HK_OSC_SETS*HK_OSC_LO_WORDS*HK_OSC_W-1:0] cset_lo;
      wire [HK_OSC_SETS*HK_OSC_Z_WORDS*HK_K_W-1:0] cset_z;
      wire [HK_OSC_SETS*HK_OSC_IC_WORDS*HK_OSC_IC_W-1:0] cset_ic;
      wire [HK_OSC_SETS*HK_S_W-1:0] cset_thr;
      wire [HK_OSC_BANKS*STATES-1:0] cset_mask;

      hk_lf_cset #(
          .LANES(LANES),
          .RES  (RES)
      ) u_cset (
          .clk           (clk),
          .rst_n         (rst_n),
          .reg_prep_start(reg_prep_start),
          .reg_prep_set  (reg_prep_set),
          .reg_prep_cfg  (reg_prep_cfg),
          .reg_prep_kc   (reg_prep_kc),
          .reg_prep_kc_b (reg_prep_kc_b),
          .reg_prep_d    (reg_prep_d),
          .reg_prep_band (reg_prep_band),
          .reg_prep_a    (reg_prep_a),
          .reg_prep_b    (reg_prep_b),
          .osc_prep_k0   (osc_prep_k0),
          .osc_prep_k1   (osc_prep_k1),
          .osc_prep_ic1  (osc_prep_ic1),
          .osc_prep_ic2  (osc_prep_ic2),
          .lf_prep_busy  (lf_prep_busy),
          .lf_prep_done  (lf_prep_done),
          .lf_prep_error (lf_prep_error),
          .lf_prep_cause (lf_prep_cause),
          .cset_f        (cset_f),
          .cset_fo       (cset_fo),
          .cset_r        (cset_r),
          .cset_g        (cset_g),
          .cset_go       (cset_go),
          .cset_h        (cset_h),
          .cset_l        (cset_l),
          .cset_lo       (cset_lo),
          .cset_z        (cset_z),
          .cset_ic       (cset_ic),
          .cset_thr      (cset_thr),
          .cset_mask     (cset_mask)
      );

      // Slot core
      hk_lf_slot #(
          .RES(RES)
      ) u_slot (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_restart_early(time_restart_early),
          .seq_swap_valid    (seq_swap_valid),
          .osc_slot_next     (osc_slot_next),
          .osc_round_odd_next(osc_round_odd_next),
          .osc_running       (osc_running),
          .osc_load_valid    (osc_load_valid),
          .osc_clear         (osc_clear),
          .qz_y              (qz_y[0]),
          .qz_dither         (qz_dither),
          .stab_restart      (stab_restart),
          .cset_f            (cset_f),
          .cset_fo           (cset_fo),
          .cset_r            (cset_r),
          .cset_g            (cset_g),
          .cset_go           (cset_go),
          .cset_h            (cset_h),
          .cset_l            (cset_l),
          .cset_lo           (cset_lo),
          .cset_z            (cset_z),
          .cset_ic           (cset_ic),
          .cset_thr          (cset_thr),
          .cset_mask         (cset_mask),
          .lf_base_sum       (lf_base_sum),
          .lf_base_carry     (lf_base_carry),
          .lf_state          (lf_state),
          .lf_state_sum      (lf_state_sum),
          .lf_state_carry    (lf_state_carry),
          .lf_state_valid    (lf_state_valid),
          .lf_state_thr      (lf_state_thr),
          .lf_state_mask     (lf_state_mask),
          .lf_osc_sum        (lf_osc_sum),
          .lf_osc_carry      (lf_osc_carry)
      );

      // No candidates and no x-term section at one lane
      assign lf_offset = {HK_B_W{1'b0}};
      assign seg_rv_d3 = 1'b0;
      assign seg_rv_d2 = 1'b0;
      assign xt_x_d3   = {XBLOCK_W{1'b0}};
      assign xt_own_d3 = {BBLOCK_W{1'b0}};

      // The NCO input, its parity, the swap lane and the start or stop bit
      // have no reader at one lane, since osc_running already carries the start
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = &{1'b0, nco_x, time_phase, seq_swap_lane, osc_load_run};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
