// Timing slice of the modulator loop, with the input registers that hk_tx4 has ahead of it
module hk_loop_slice (
    clk,
    rst_n,
    nco_x,
    time_phase,
    time_restart_early,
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
  /* verilator lint_on UNUSEDPARAM */

  localparam integer XBLOCK_W = HK_LANES * HK_X_W;

  input wire clk;
  input wire rst_n;
  input wire [XBLOCK_W-1:0] nco_x;
  input wire time_phase;
  input wire time_restart_early;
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
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output wire [HK_LANES-1:0] qz_dec;
  output wire stab_overload;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  // Input registers
  // In hk_tx4 these come from flops of hk_nco, hk_time, hk_seq and hk_reg, so
  // the slice starts every loop path at a flop as well. The sideband flops of
  // hk_seq are gated by the restart there, which changes no loop path.
  reg [XBLOCK_W-1:0] nco_x_q;
  reg time_phase_q;
  reg time_restart_early_q;
  reg seq_swap_valid_q;
  reg [HK_LANE_W-1:0] seq_swap_lane_q;
  reg seq_dith_valid_q;
  reg [HK_LANE_W-1:0] seq_dith_lane_q;
  reg seq_dith_enable_q;
  reg [HK_QZ_LEVEL_W-1:0] seq_dith_level_q;
  reg [HK_QZ_SEED_W-1:0] reg_dither_seed_q;
  reg reg_prep_start_q;
  reg reg_prep_set_q;
  reg [31:0] reg_prep_cfg_q;
  reg [2*HK_CSD_W-1:0] reg_prep_kc_q;
  reg [2*HK_CSD_W-1:0] reg_prep_kc_b_q;
  reg [HK_RES*HK_CSD_W-1:0] reg_prep_d_q;
  reg [HK_RES-1:0] reg_prep_band_q;
  reg [HK_RES*HK_CSD_W-1:0] reg_prep_a_q;
  reg [HK_RES*HK_CSD_W-1:0] reg_prep_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_x_q              <= {XBLOCK_W{1'b0}};
      time_phase_q         <= 1'b0;
      time_restart_early_q <= 1'b0;
      seq_swap_valid_q     <= 1'b0;
      seq_swap_lane_q      <= {HK_LANE_W{1'b0}};
      seq_dith_valid_q     <= 1'b0;
      seq_dith_lane_q      <= {HK_LANE_W{1'b0}};
      seq_dith_enable_q    <= 1'b0;
      seq_dith_level_q     <= {HK_QZ_LEVEL_W{1'b0}};
      reg_dither_seed_q    <= HK_QZ_SEED_RESET;
      reg_prep_start_q     <= 1'b0;
      reg_prep_set_q       <= 1'b0;
      reg_prep_cfg_q       <= 32'd0;
      reg_prep_kc_q        <= {2 * HK_CSD_W{1'b0}};
      reg_prep_kc_b_q      <= {2 * HK_CSD_W{1'b0}};
      reg_prep_d_q         <= {HK_RES * HK_CSD_W{1'b0}};
      reg_prep_band_q      <= {HK_RES{1'b0}};
      reg_prep_a_q         <= {HK_RES * HK_CSD_W{1'b0}};
      reg_prep_b_q         <= {HK_RES * HK_CSD_W{1'b0}};
    end else begin
      nco_x_q              <= nco_x;
      time_phase_q         <= time_phase;
      time_restart_early_q <= time_restart_early;
      seq_swap_valid_q     <= seq_swap_valid;
      seq_swap_lane_q      <= seq_swap_lane;
      seq_dith_valid_q     <= seq_dith_valid;
      seq_dith_lane_q      <= seq_dith_lane;
      seq_dith_enable_q    <= seq_dith_enable;
      seq_dith_level_q     <= seq_dith_level;
      reg_dither_seed_q    <= reg_dither_seed;
      reg_prep_start_q     <= reg_prep_start;
      reg_prep_set_q       <= reg_prep_set;
      reg_prep_cfg_q       <= reg_prep_cfg;
      reg_prep_kc_q        <= reg_prep_kc;
      reg_prep_kc_b_q      <= reg_prep_kc_b;
      reg_prep_d_q         <= reg_prep_d;
      reg_prep_band_q      <= reg_prep_band;
      reg_prep_a_q         <= reg_prep_a;
      reg_prep_b_q         <= reg_prep_b;
    end
  end

  hk_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .nco_x             (nco_x_q),
      .time_phase        (time_phase_q),
      .time_restart_early(time_restart_early_q),
      .seq_swap_valid    (seq_swap_valid_q),
      .seq_swap_lane     (seq_swap_lane_q),
      .seq_dith_valid    (seq_dith_valid_q),
      .seq_dith_lane     (seq_dith_lane_q),
      .seq_dith_enable   (seq_dith_enable_q),
      .seq_dith_level    (seq_dith_level_q),
      .reg_dither_seed   (reg_dither_seed_q),
      .reg_prep_start    (reg_prep_start_q),
      .reg_prep_set      (reg_prep_set_q),
      .reg_prep_cfg      (reg_prep_cfg_q),
      .reg_prep_kc       (reg_prep_kc_q),
      .reg_prep_kc_b     (reg_prep_kc_b_q),
      .reg_prep_d        (reg_prep_d_q),
      .reg_prep_band     (reg_prep_band_q),
      .reg_prep_a        (reg_prep_a_q),
      .reg_prep_b        (reg_prep_b_q),
      .qz_dec            (qz_dec),
      .stab_overload     (stab_overload),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

endmodule
