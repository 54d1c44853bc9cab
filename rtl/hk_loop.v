// Modulator loop: loop filter, look-ahead quantizer and overload detector
module hk_loop (
    clk,
    rst_n,
    nco_x,
    time_phase,
    time_restart,
    seq_swap_valid,
    seq_swap_lane,
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_d,
    reg_prep_a,
    reg_prep_b,
    qz_dec,
    stab_overload,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [HK_LANES*HK_X_W-1:0] nco_x;
  input wire time_phase;
  input wire time_restart;
  input wire seq_swap_valid;
  input wire [HK_LANE_W-1:0] seq_swap_lane;
  input wire seq_dith_valid;
  input wire [HK_LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output wire [HK_LANES-1:0] qz_dec;
  output wire stab_overload;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;

  wire [HK_LANES*HK_B_W-1:0] lf_base_sum;
  wire [HK_LANES*HK_B_W-1:0] lf_base_carry;
  wire [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  // The resolved state is read only by the checkers and testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HK_STATES*HK_S_W-1:0] lf_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HK_STATES*HK_S_W-1:0] lf_state_sum;
  wire [HK_STATES*HK_S_W-1:0] lf_state_carry;
  wire lf_state_valid;
  wire [HK_S_W-1:0] lf_state_thr;
  wire [HK_STATES-1:0] lf_state_mask;
  wire [HK_LANES-1:0] qz_y;
  wire [HK_LANES*HK_DITH_W-1:0] qz_dither;
  wire stab_restart;

  hk_lf u_lf (
      .clk           (clk),
      .rst_n         (rst_n),
      .nco_x         (nco_x),
      .time_phase    (time_phase),
      .time_restart  (time_restart),
      .seq_swap_valid(seq_swap_valid),
      .seq_swap_lane (seq_swap_lane),
      .reg_prep_start(reg_prep_start),
      .reg_prep_set  (reg_prep_set),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .qz_y          (qz_y),
      .qz_dither     (qz_dither),
      .stab_restart  (stab_restart),
      .lf_base_sum   (lf_base_sum),
      .lf_base_carry (lf_base_carry),
      .lf_offset     (lf_offset),
      .lf_state      (lf_state),
      .lf_state_sum  (lf_state_sum),
      .lf_state_carry(lf_state_carry),
      .lf_state_valid(lf_state_valid),
      .lf_state_thr  (lf_state_thr),
      .lf_state_mask (lf_state_mask),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error)
  );

  hk_qz u_qz (
      .clk            (clk),
      .rst_n          (rst_n),
      .lf_base_sum    (lf_base_sum),
      .lf_base_carry  (lf_base_carry),
      .lf_offset      (lf_offset),
      .seq_dith_valid (seq_dith_valid),
      .seq_dith_lane  (seq_dith_lane),
      .seq_dith_enable(seq_dith_enable),
      .seq_dith_level (seq_dith_level),
      .reg_dither_seed(reg_dither_seed),
      .time_restart   (time_restart),
      .qz_y           (qz_y),
      .qz_dec         (qz_dec),
      .qz_dither      (qz_dither)
  );

  hk_stab u_stab (
      .clk           (clk),
      .rst_n         (rst_n),
      .lf_state_sum  (lf_state_sum),
      .lf_state_carry(lf_state_carry),
      .lf_state_valid(lf_state_valid),
      .lf_state_thr  (lf_state_thr),
      .lf_state_mask (lf_state_mask),
      .lf_base_sum   (lf_base_sum),
      .lf_base_carry (lf_base_carry),
      .time_restart  (time_restart),
      .stab_restart  (stab_restart),
      .stab_overload (stab_overload)
  );

endmodule
