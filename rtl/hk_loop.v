// Modulator loop: loop filter, look-ahead quantizer and overload detector, for
// four lanes (TX4) or one lane with the oscillator slots (OSC1)
module hk_loop (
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
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    qz_dec,
    stab_overload,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer RES = HK_RES;

  localparam integer STATES = 2 * RES;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer OFFSETS = (LANES > 1) ? (1 << LANES) - 2 : 1;
  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;

  input wire clk;
  input wire rst_n;
  input wire [LANES*HK_X_W-1:0] nco_x;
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
  input wire seq_dith_valid;
  input wire [LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [RES*HK_CSD_W-1:0] reg_prep_b;
  output wire [LANES-1:0] qz_dec;
  output wire stab_overload;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  wire [LANES*HK_B_W-1:0] lf_base_sum;
  wire [LANES*HK_B_W-1:0] lf_base_carry;
  wire [OFFSETS*HK_B_W-1:0] lf_offset;
  // The resolved state is read only by the checkers and testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATES*HK_S_W-1:0] lf_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STATES*HK_S_W-1:0] lf_state_sum;
  wire [STATES*HK_S_W-1:0] lf_state_carry;
  wire lf_state_valid;
  wire [HK_S_W-1:0] lf_state_thr;
  wire [STATES-1:0] lf_state_mask;
  wire [OBLOCK_W-1:0] lf_osc_sum;
  wire [OBLOCK_W-1:0] lf_osc_carry;
  wire [LANES-1:0] qz_y;
  wire [LANES*HK_DITH_W-1:0] qz_dither;
  wire stab_restart;

  hk_lf #(
      .LANES(LANES),
      .RES  (RES)
  ) u_lf (
      .clk               (clk),
      .rst_n             (rst_n),
      .nco_x             (nco_x),
      .time_phase        (time_phase),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (seq_swap_lane),
      .osc_slot_next     (osc_slot_next),
      .osc_round_odd_next(osc_round_odd_next),
      .osc_running       (osc_running),
      .osc_load_valid    (osc_load_valid),
      .osc_load_run      (osc_load_run),
      .osc_clear         (osc_clear),
      .osc_prep_k0       (osc_prep_k0),
      .osc_prep_k1       (osc_prep_k1),
      .osc_prep_ic1      (osc_prep_ic1),
      .osc_prep_ic2      (osc_prep_ic2),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_band     (reg_prep_band),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .qz_y              (qz_y),
      .qz_dither         (qz_dither),
      .stab_restart      (stab_restart),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .lf_state          (lf_state),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_osc_sum        (lf_osc_sum),
      .lf_osc_carry      (lf_osc_carry),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  hk_qz #(
      .LANES(LANES)
  ) u_qz (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (seq_dith_lane),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .time_restart_early(time_restart_early),
      .qz_y              (qz_y),
      .qz_dec            (qz_dec),
      .qz_dither         (qz_dither)
  );

  hk_stab #(
      .LANES(LANES),
      .RES  (RES)
  ) u_stab (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_osc_sum        (lf_osc_sum),
      .lf_osc_carry      (lf_osc_carry),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .time_restart_early(time_restart_early),
      .stab_restart      (stab_restart),
      .stab_overload     (stab_overload)
  );

endmodule
