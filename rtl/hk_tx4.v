// Hakodate-DSM TX4 build: four-lane bandpass delta-sigma transmitter.
// Stream samples wait in hk_ing for their slot, are interpolated to four
// samples per cycle, upconverted by the NCO and noise-shaped by the block loop
// (hk_lf, hk_qz, hk_stab) into four bits per cycle. hk_time keeps the sample
// timebase, hk_seq applies timed commands on their exact sample, hk_obs
// measures the decisions in two bands, and hk_reg holds the APB registers,
// banks and counters.
module hk_tx4 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire [63:0] s_axis_tuser,
    input  wire        sync_in,
    output wire [ 3:0] out_lane,
    output wire        out_marker,
    output wire        irq
);

  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  `include "hk_osc_defs.vh"

  // Reset
  wire core_rst_n;

  // Timebase
  wire [HK_TIME_W-1:0] time_out;
  wire [HK_TIME_W-1:0] time_out_next;
  wire [HK_TIME_W-1:0] time_cmd;
  wire [HK_TIME_W-1:0] time_ing;
  wire time_restart_early;
  wire time_arm_clear;
  wire time_sync_unarmed;

  // Registers
  wire [HK_OBS_CHANNELS-1:0] reg_obs_start;
  wire [HK_OBS_CHANNELS*HK_OBS_FTW_W-1:0] reg_obs_ftw;
  wire [HK_OBS_CHANNELS*HK_OBS_RATIO_W-1:0] reg_obs_ratio_log2;
  wire [HK_OBS_CHANNELS*HK_OBS_LENGTH_W-1:0] reg_obs_length;
  wire reg_sync_arm;
  wire [HK_TIME_W-1:0] reg_sync_load;
  wire [HK_PHASE_W-1:0] reg_nco_phase0;
  wire [30:0] reg_dither_seed;
  wire [HK_LANES-1:0] reg_mute_pattern;
  wire [4:0] reg_marker_log2;
  wire reg_cmd_push;
  wire [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  wire [HK_TIME_W-1:0] reg_cmd_time;
  wire [31:0] reg_cmd_arg0;
  wire [31:0] reg_cmd_arg1;
  wire reg_ready;
  wire reg_prep_start;
  wire reg_prep_set;
  wire [31:0] reg_prep_cfg;
  wire [2*HK_CSD_W-1:0] reg_prep_kc;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;

  // Oscillator side of hk_reg, read only by hk_osc in OSC1
  /* verilator lint_off UNUSEDSIGNAL */
  wire reg_active;
  wire reg_prep_busy;
  wire reg_osc_sel;
  wire reg_osc_write;
  wire [5:0] reg_osc_addr;
  wire [31:0] reg_osc_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  wire seq_push_done;
  wire seq_push_error;
  wire seq_rej_late;
  wire seq_rej_order;
  wire seq_rej_spacing;
  wire seq_rej_full;
  wire [HK_QLEVEL_W-1:0] seq_level;
  wire seq_swap_pending;
  wire seq_swap_reject;
  wire seq_swap_done;
  wire [HK_QLEVEL_W-1:0] seq_flush_inc;
  // The registered retune and gain taps serve OSC1, hk_nco takes them a cycle early
  /* verilator lint_off UNUSEDSIGNAL */
  wire seq_rt_valid;
  wire [HK_LANE_W-1:0] seq_rt_lane;
  wire [HK_FTW_W-1:0] seq_rt_ftw;
  wire [HK_PWORD_W-1:0] seq_rt_pword;
  wire seq_rt_preset;
  wire seq_gain_valid;
  wire [HK_LANE_W-1:0] seq_gain_lane;
  wire [HK_GAIN_W-1:0] seq_gain_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_rt_valid_next;
  wire [HK_LANE_W-1:0] seq_rt_lane_next;
  wire [HK_FTW_W-1:0] seq_rt_ftw_next;
  wire [HK_PWORD_W-1:0] seq_rt_pword_next;
  wire seq_rt_preset_next;
  wire seq_gain_valid_next;
  wire [HK_LANE_W-1:0] seq_gain_lane_next;
  wire [HK_GAIN_W-1:0] seq_gain_value_next;
  wire seq_swap_valid;
  wire [HK_LANE_W-1:0] seq_swap_lane;
  wire seq_dith_valid;
  wire [HK_LANE_W-1:0] seq_dith_lane;
  wire seq_dith_enable;
  wire [3:0] seq_dith_level;
  wire seq_mute_valid;
  wire [HK_LANE_W-1:0] seq_mute_lane;
  wire seq_mute_on;

  // Data path
  wire ing_stb;
  wire [HK_IQ_W-1:0] ing_i;
  wire [HK_IQ_W-1:0] ing_q;
  wire [HK_EV_INC_W-1:0] ing_late_inc;
  wire [HK_EV_INC_W-1:0] ing_flush_inc;
  wire ing_underflow;
  wire ing_drop;
  wire [HK_LANES*HK_INT_W-1:0] int_i;
  wire [HK_LANES*HK_INT_W-1:0] int_q;
  wire [HK_LANES*HK_X_W-1:0] nco_x;

  // Loop
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  wire [HK_LANES-1:0] qz_dec;
  wire stab_overload;
  wire out_muted;
  wire [HK_OBS_CHANNELS-1:0] obs_busy;
  wire [HK_OBS_CHANNELS-1:0] obs_done;
  wire [HK_OBS_CHANNELS-1:0] obs_aborted;
  wire [HK_OBS_CHANNELS-1:0] obs_end;
  wire [HK_OBS_CHANNELS*HK_OBS_POWER_W-1:0] obs_power;

  hk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  hk_time u_time (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .sync_in           (sync_in),
      .reg_sync_arm      (reg_sync_arm),
      .reg_sync_load     (reg_sync_load),
      .time_out          (time_out),
      .time_out_next     (time_out_next),
      .time_cmd          (time_cmd),
      .time_ing          (time_ing),
      .time_restart_early(time_restart_early),
      .time_arm_clear    (time_arm_clear),
      .time_sync_unarmed (time_sync_unarmed)
  );

  hk_reg u_reg (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .time_out          (time_out),
      .time_restart_early(time_restart_early),
      .time_arm_clear    (time_arm_clear),
      .time_sync_unarmed (time_sync_unarmed),
      .reg_sync_arm      (reg_sync_arm),
      .reg_sync_load     (reg_sync_load),
      .reg_nco_phase0    (reg_nco_phase0),
      .reg_dither_seed   (reg_dither_seed),
      .reg_mute_pattern  (reg_mute_pattern),
      .reg_marker_log2   (reg_marker_log2),
      .reg_cmd_push      (reg_cmd_push),
      .reg_cmd_type      (reg_cmd_type),
      .reg_cmd_time      (reg_cmd_time),
      .reg_cmd_arg0      (reg_cmd_arg0),
      .reg_cmd_arg1      (reg_cmd_arg1),
      .reg_ready         (reg_ready),
      .reg_active        (reg_active),
      .reg_prep_busy     (reg_prep_busy),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .seq_push_done     (seq_push_done),
      .seq_push_error    (seq_push_error),
      .seq_rej_late      (seq_rej_late),
      .seq_rej_order     (seq_rej_order),
      .seq_rej_spacing   (seq_rej_spacing),
      .seq_rej_full      (seq_rej_full),
      .seq_level         (seq_level),
      .seq_swap_pending  (seq_swap_pending),
      .seq_swap_reject   (seq_swap_reject),
      .seq_swap_done     (seq_swap_done),
      .seq_flush_inc     (seq_flush_inc),
      .osc_rdata         (32'd0),
      .osc_error         (1'b0),
      .osc_bank_write    (1'b0),
      .osc_rej_slot      (1'b0),
      .osc_flush         (1'b0),
      .ing_late_inc      (ing_late_inc),
      .ing_flush_inc     (ing_flush_inc),
      .ing_underflow     (ing_underflow),
      .ing_drop          (ing_drop),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause),
      .stab_overload     (stab_overload),
      .out_muted         (out_muted),
      .obs_busy          (obs_busy),
      .obs_done          (obs_done),
      .obs_aborted       (obs_aborted),
      .obs_end           (obs_end),
      .obs_power         (obs_power),
      .reg_obs_start     (reg_obs_start),
      .reg_obs_ftw       (reg_obs_ftw),
      .reg_obs_ratio_log2(reg_obs_ratio_log2),
      .reg_obs_length    (reg_obs_length),
      .reg_osc_sel       (reg_osc_sel),
      .reg_osc_write     (reg_osc_write),
      .reg_osc_addr      (reg_osc_addr),
      .reg_osc_wdata     (reg_osc_wdata)
  );

  hk_seq u_seq (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .time_out           (time_out),
      .time_cmd           (time_cmd),
      .time_restart_early (time_restart_early),
      .reg_cmd_push       (reg_cmd_push),
      .reg_cmd_type       (reg_cmd_type),
      .reg_cmd_time       (reg_cmd_time),
      .reg_cmd_arg0       (reg_cmd_arg0),
      .reg_cmd_arg1       (reg_cmd_arg1),
      .reg_ready          (reg_ready),
      .seq_push_done      (seq_push_done),
      .seq_push_error     (seq_push_error),
      .seq_rej_late       (seq_rej_late),
      .seq_rej_order      (seq_rej_order),
      .seq_rej_spacing    (seq_rej_spacing),
      .seq_rej_full       (seq_rej_full),
      .seq_level          (seq_level),
      .seq_swap_pending   (seq_swap_pending),
      .seq_swap_reject    (seq_swap_reject),
      .seq_swap_done      (seq_swap_done),
      .seq_flush_inc      (seq_flush_inc),
      .seq_rt_valid       (seq_rt_valid),
      .seq_rt_lane        (seq_rt_lane),
      .seq_rt_ftw         (seq_rt_ftw),
      .seq_rt_pword       (seq_rt_pword),
      .seq_rt_preset      (seq_rt_preset),
      .seq_gain_valid     (seq_gain_valid),
      .seq_gain_lane      (seq_gain_lane),
      .seq_gain_value     (seq_gain_value),
      .seq_rt_valid_next  (seq_rt_valid_next),
      .seq_rt_lane_next   (seq_rt_lane_next),
      .seq_rt_ftw_next    (seq_rt_ftw_next),
      .seq_rt_pword_next  (seq_rt_pword_next),
      .seq_rt_preset_next (seq_rt_preset_next),
      .seq_gain_valid_next(seq_gain_valid_next),
      .seq_gain_lane_next (seq_gain_lane_next),
      .seq_gain_value_next(seq_gain_value_next),
      .seq_swap_valid     (seq_swap_valid),
      .seq_swap_lane      (seq_swap_lane),
      .seq_dith_valid     (seq_dith_valid),
      .seq_dith_lane      (seq_dith_lane),
      .seq_dith_enable    (seq_dith_enable),
      .seq_dith_level     (seq_dith_level),
      .seq_mute_valid     (seq_mute_valid),
      .seq_mute_lane      (seq_mute_lane),
      .seq_mute_on        (seq_mute_on)
  );

  hk_ing u_ing (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .time_ing          (time_ing),
      .time_restart_early(time_restart_early),
      .ing_stb           (ing_stb),
      .ing_i             (ing_i),
      .ing_q             (ing_q),
      .ing_late_inc      (ing_late_inc),
      .ing_flush_inc     (ing_flush_inc),
      .ing_underflow     (ing_underflow),
      .ing_drop          (ing_drop)
  );

  hk_int u_int (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ing_stb           (ing_stb),
      .ing_i             (ing_i),
      .ing_q             (ing_q),
      .time_restart_early(time_restart_early),
      .int_i             (int_i),
      .int_q             (int_q)
  );

  hk_nco u_nco (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .int_i              (int_i),
      .int_q              (int_q),
      .seq_rt_valid_next  (seq_rt_valid_next),
      .seq_rt_lane_next   (seq_rt_lane_next),
      .seq_rt_ftw_next    (seq_rt_ftw_next),
      .seq_rt_pword_next  (seq_rt_pword_next),
      .seq_rt_preset_next (seq_rt_preset_next),
      .seq_gain_valid_next(seq_gain_valid_next),
      .seq_gain_lane_next (seq_gain_lane_next),
      .seq_gain_value_next(seq_gain_value_next),
      .reg_nco_phase0     (reg_nco_phase0),
      .time_restart_early (time_restart_early),
      .nco_x              (nco_x)
  );

  hk_loop u_loop (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .nco_x             (nco_x),
      .time_phase        (time_out[2]),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (seq_swap_lane),
      .osc_slot_next     ({HK_OSC_SLOT_W{1'b0}}),
      .osc_round_odd_next(1'b0),
      .osc_running       ({HK_OSC_SLOTS{1'b0}}),
      .osc_load_valid    (1'b0),
      .osc_load_run      (1'b0),
      .osc_clear         (1'b0),
      .osc_prep_k0       ({(HK_OSC_SLOTS * HK_OSC_K0_W) {1'b0}}),
      .osc_prep_k1       ({(HK_OSC_SLOTS * HK_OSC_K1_W) {1'b0}}),
      .osc_prep_ic1      ({(HK_OSC_SLOTS * HK_OSC_IC_W) {1'b0}}),
      .osc_prep_ic2      ({(HK_OSC_SLOTS * HK_OSC_IC_W) {1'b0}}),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (seq_dith_lane),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .qz_dec            (qz_dec),
      .stab_overload     (stab_overload),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  hk_out u_out (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .qz_dec            (qz_dec),
      .seq_mute_valid    (seq_mute_valid),
      .seq_mute_lane     (seq_mute_lane),
      .seq_mute_on       (seq_mute_on),
      .reg_mute_pattern  (reg_mute_pattern),
      .reg_marker_log2   (reg_marker_log2),
      .time_out_next     (time_out_next),
      .time_restart_early(time_restart_early),
      .out_lane          (out_lane),
      .out_marker        (out_marker),
      .out_muted         (out_muted)
  );

  hk_obs #(
      .LANES(HK_LANES)
  ) u_obs (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .qz_dec            (qz_dec),
      .time_restart_early(time_restart_early),
      .reg_obs_start     (reg_obs_start),
      .reg_obs_ftw       (reg_obs_ftw),
      .reg_obs_ratio_log2(reg_obs_ratio_log2),
      .reg_obs_length    (reg_obs_length),
      .obs_busy          (obs_busy),
      .obs_done          (obs_done),
      .obs_aborted       (obs_aborted),
      .obs_end           (obs_end),
      .obs_power         (obs_power)
  );

endmodule
