// Timing slice of the modulator loop: hk_lf, hk_qz and hk_stab as in hk_tx4
module hk_loop_slice (
    input wire clk,
    input wire rst_n,
    input wire [4*18-1:0] nco_x,
    input wire time_phase,
    input wire time_restart,
    input wire seq_swap_valid,
    input wire [1:0] seq_swap_lane,
    input wire seq_dith_valid,
    input wire [1:0] seq_dith_lane,
    input wire seq_dith_enable,
    input wire [3:0] seq_dith_level,
    input wire [30:0] reg_dither_seed,
    input wire reg_prep_start,
    input wire reg_prep_set,
    input wire [31:0] reg_prep_cfg,
    input wire [2*24-1:0] reg_prep_kc,
    input wire [4*24-1:0] reg_prep_d,
    input wire [4*24-1:0] reg_prep_a,
    input wire [4*24-1:0] reg_prep_b,
    output wire [3:0] qz_dec,
    output wire lf_prep_busy,
    output wire lf_prep_done,
    output wire lf_prep_error,
    output wire stab_overload
);

  `include "hk_defs.vh"

  wire [HK_LANES*HK_B_W-1:0] lf_base_sum;
  wire [HK_LANES*HK_B_W-1:0] lf_base_carry;
  wire [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  wire [HK_STATES*HK_S_W-1:0] lf_state;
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
      .lf_state      (lf_state),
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
