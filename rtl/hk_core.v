// Hakodate-DSM core: the units of one build and their wiring, behind the pins of
// hk_tx4, hk_tx4d or hk_osc1. BUILD_TYPE picks what feeds the shared units
// (hk_time, hk_reg, hk_seq, the loop, hk_out and hk_obs), either the stream
// through hk_ing, hk_int and hk_nco on four lanes or the oscillators of hk_osc on
// one lane. In OSC1 hk_osc also screens every push on its way from hk_reg to
// hk_seq. With BANDS = 2 (TX4D) a second stream front end with its own queue
// feeds band B, and hk_sum adds the two NCO outputs in front of the loop.
module hk_core (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_b_tvalid,
    s_axis_b_tready,
    s_axis_b_tdata,
    s_axis_b_tlast,
    s_axis_b_tuser,
    sync_in,
    out_lane,
    out_marker,
    irq
);

  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  `include "hk_osc_defs.vh"
  `include "hk_reg_map.vh"

  parameter integer BUILD_TYPE = HK_BUILD_TX4;
  parameter integer BANDS = 1;

  localparam integer LANES = BUILD_TYPE == HK_BUILD_OSC1 ? 1 : HK_LANES;
  localparam integer LANE_W = LANES > 1 ? $clog2(LANES) : 1;

  input wire clk;
  input wire rst_n;
  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  // There is no stream in OSC1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [31:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire [63:0] s_axis_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  // Band B, only with two bands
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_axis_b_tvalid;
  output wire s_axis_b_tready;
  input wire [31:0] s_axis_b_tdata;
  input wire s_axis_b_tlast;
  input wire [63:0] s_axis_b_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sync_in;
  output wire [LANES-1:0] out_lane;
  output wire out_marker;
  output wire irq;

  // Reset
  wire core_rst_n;

  // Timebase
  wire [HK_TIME_W-1:0] time_out;
  wire [HK_TIME_W-1:0] time_out_next;
  wire [HK_TIME_W-1:0] time_cmd;
  wire time_restart_early;
  wire time_arm_clear;
  wire time_sync_unarmed;
  wire time_phase;

  // Registers
  wire [HK_OBS_CHANNELS-1:0] reg_obs_start;
  wire [HK_OBS_CHANNELS*HK_OBS_FTW_W-1:0] reg_obs_ftw;
  wire [HK_OBS_CHANNELS*HK_OBS_RATIO_W-1:0] reg_obs_ratio_log2;
  wire [HK_OBS_CHANNELS*HK_OBS_LENGTH_W-1:0] reg_obs_length;
  wire reg_sync_arm;
  wire [HK_TIME_W-1:0] reg_sync_load;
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
  wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  wire [HK_RES-1:0] reg_prep_band;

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
  wire seq_swap_valid;
  wire [LANE_W-1:0] seq_swap_lane;
  wire seq_dith_valid;
  wire [LANE_W-1:0] seq_dith_lane;
  wire seq_dith_enable;
  wire [3:0] seq_dith_level;
  wire seq_mute_valid;
  wire [LANE_W-1:0] seq_mute_lane;
  wire seq_mute_on;

  // Signals of one build only. hk_nco takes the retune and gain taps a cycle
  // early, and hk_osc reads the registered retune tap for its own commands.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HK_TIME_W-1:0] time_ing;
  wire [HK_PHASE_W-1:0] reg_nco_phase0;
  wire reg_active;
  wire reg_prep_busy;
  wire reg_osc_sel;
  wire reg_osc_write;
  wire [HK_OSC_ADDR_W-1:0] reg_osc_addr;
  wire [31:0] reg_osc_wdata;
  wire seq_rt_valid;
  wire [LANE_W-1:0] seq_rt_lane;
  wire [HK_FTW_W-1:0] seq_rt_ftw;
  wire [HK_PWORD_W-1:0] seq_rt_pword;
  wire seq_rt_preset;
  wire seq_gain_valid;
  wire [LANE_W-1:0] seq_gain_lane;
  wire [HK_GAIN_W-1:0] seq_gain_value;
  wire seq_rt_valid_next;
  wire [LANE_W-1:0] seq_rt_lane_next;
  wire [HK_FTW_W-1:0] seq_rt_ftw_next;
  wire [HK_PWORD_W-1:0] seq_rt_pword_next;
  wire seq_rt_preset_next;
  wire seq_gain_valid_next;
  wire [LANE_W-1:0] seq_gain_lane_next;
  wire [HK_GAIN_W-1:0] seq_gain_value_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Band B queue and registers. Their outputs have no reader with one band.
  /* verilator lint_off UNUSEDSIGNAL */
  wire reg_b_cmd_push;
  wire [HK_CMD_TYPE_W-1:0] reg_b_cmd_type;
  wire [HK_TIME_W-1:0] reg_b_cmd_time;
  wire [31:0] reg_b_cmd_arg0;
  wire [31:0] reg_b_cmd_arg1;
  wire [HK_PHASE_W-1:0] reg_b_nco_phase0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_b_push_done;
  wire seq_b_push_error;
  wire seq_b_rej_late;
  wire seq_b_rej_order;
  wire seq_b_rej_spacing;
  wire seq_b_rej_full;
  wire [HK_QLEVEL_W-1:0] seq_b_level;
  wire [HK_QLEVEL_W-1:0] seq_b_flush_inc;

  // Stream data path
  wire [HK_EV_INC_W-1:0] ing_late_inc;
  wire [HK_EV_INC_W-1:0] ing_flush_inc;
  wire ing_underflow;
  wire ing_drop;
  wire [LANES*HK_X_W-1:0] nco_x;

  // Band B stream data path and the sum
  wire [HK_EV_INC_W-1:0] ing_b_late_inc;
  wire [HK_EV_INC_W-1:0] ing_b_flush_inc;
  wire ing_b_underflow;
  wire ing_b_drop;
  wire [LANES*HK_X_W-1:0] sum_x;
  wire [HK_EV_INC_W-1:0] sum_clamp_inc;

  // Oscillators
  wire [31:0] osc_rdata;
  wire osc_error;
  wire osc_bank_write;
  wire osc_cmd_push;
  wire [HK_CMD_TYPE_W-1:0] osc_cmd_type;
  wire osc_push_done;
  wire osc_push_error;
  wire osc_rej_slot;
  wire [HK_OSC_SLOT_W-1:0] osc_slot_next;
  wire osc_round_odd_next;
  wire [HK_OSC_SLOTS-1:0] osc_running;
  wire osc_load_valid;
  wire osc_load_run;
  wire osc_clear;
  wire [HK_OSC_SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  wire [HK_OSC_SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;

  // Loop, output and observation
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  wire [LANES-1:0] qz_dec;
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

  hk_time #(
      .LANES(LANES)
  ) u_time (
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

  // In OSC1 the push answer comes from hk_osc, which answers refused
  // oscillator commands itself and passes on the answer of hk_seq for the others
  hk_reg #(
      .BUILD_TYPE(BUILD_TYPE)
  ) u_reg (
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
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_band     (reg_prep_band),
      .seq_push_done     (osc_push_done),
      .seq_push_error    (osc_push_error),
      .seq_rej_late      (seq_rej_late),
      .seq_rej_order     (seq_rej_order),
      .seq_rej_spacing   (seq_rej_spacing),
      .seq_rej_full      (seq_rej_full),
      .seq_level         (seq_level),
      .seq_swap_pending  (seq_swap_pending),
      .seq_swap_reject   (seq_swap_reject),
      .seq_swap_done     (seq_swap_done),
      .seq_flush_inc     (seq_flush_inc),
      .reg_b_cmd_push    (reg_b_cmd_push),
      .reg_b_cmd_type    (reg_b_cmd_type),
      .reg_b_cmd_time    (reg_b_cmd_time),
      .reg_b_cmd_arg0    (reg_b_cmd_arg0),
      .reg_b_cmd_arg1    (reg_b_cmd_arg1),
      .reg_b_nco_phase0  (reg_b_nco_phase0),
      .seq_b_push_done   (seq_b_push_done),
      .seq_b_push_error  (seq_b_push_error),
      .seq_b_rej_late    (seq_b_rej_late),
      .seq_b_rej_order   (seq_b_rej_order),
      .seq_b_rej_spacing (seq_b_rej_spacing),
      .seq_b_rej_full    (seq_b_rej_full),
      .seq_b_level       (seq_b_level),
      .seq_b_flush_inc   (seq_b_flush_inc),
      .osc_rdata         (osc_rdata),
      .osc_error         (osc_error),
      .osc_bank_write    (osc_bank_write),
      .osc_rej_slot      (osc_rej_slot),
      .ing_late_inc      (ing_late_inc),
      .ing_flush_inc     (ing_flush_inc),
      .ing_underflow     (ing_underflow),
      .ing_drop          (ing_drop),
      .ing_b_late_inc    (ing_b_late_inc),
      .ing_b_flush_inc   (ing_b_flush_inc),
      .ing_b_underflow   (ing_b_underflow),
      .ing_b_drop        (ing_b_drop),
      .sum_clamp_inc     (sum_clamp_inc),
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

  // In OSC1 pushes reach hk_seq through the screen of hk_osc, with type 5 given as 0
  hk_seq #(
      .LANES    (LANES),
      .SEQ_TYPES(HK_CMD_TYPES_ALL)
  ) u_seq (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .time_out           (time_out),
      .time_cmd           (time_cmd),
      .time_restart_early (time_restart_early),
      .reg_cmd_push       (osc_cmd_push),
      .reg_cmd_type       (osc_cmd_type),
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

  generate
    if (BUILD_TYPE == HK_BUILD_OSC1) begin : g_osc1
      hk_osc u_osc (
          .clk               (clk),
          .rst_n             (core_rst_n),
          .time_restart_early(time_restart_early),
          .time_arm_clear    (time_arm_clear),
          .reg_sync_load     (reg_sync_load),
          .reg_osc_sel       (reg_osc_sel),
          .reg_osc_write     (reg_osc_write),
          .reg_osc_addr      (reg_osc_addr),
          .reg_osc_wdata     (reg_osc_wdata),
          .reg_active        (reg_active),
          .reg_prep_busy     (reg_prep_busy),
          .seq_swap_pending  (seq_swap_pending),
          .reg_cmd_push      (reg_cmd_push),
          .reg_cmd_type      (reg_cmd_type),
          .reg_cmd_time      (reg_cmd_time),
          .reg_cmd_arg0      (reg_cmd_arg0),
          .seq_push_done     (seq_push_done),
          .seq_push_error    (seq_push_error),
          .seq_rt_valid      (seq_rt_valid),
          .seq_rt_ftw        (seq_rt_ftw),
          .osc_rdata         (osc_rdata),
          .osc_error         (osc_error),
          .osc_bank_write    (osc_bank_write),
          .osc_cmd_push      (osc_cmd_push),
          .osc_cmd_type      (osc_cmd_type),
          .osc_push_done     (osc_push_done),
          .osc_push_error    (osc_push_error),
          .osc_rej_slot      (osc_rej_slot),
          .osc_slot_next     (osc_slot_next),
          .osc_round_odd_next(osc_round_odd_next),
          .osc_running       (osc_running),
          .osc_load_valid    (osc_load_valid),
          .osc_load_run      (osc_load_run),
          .osc_clear         (osc_clear),
          .osc_prep_k0       (osc_prep_k0),
          .osc_prep_k1       (osc_prep_k1),
          .osc_prep_ic1      (osc_prep_ic1),
          .osc_prep_ic2      (osc_prep_ic2)
      );

      // No stream, and no x-term section at one lane, so the NCO input and
      // the block parity are tied off
      assign s_axis_tready = 1'b0;
      assign ing_late_inc = {HK_EV_INC_W{1'b0}};
      assign ing_flush_inc = {HK_EV_INC_W{1'b0}};
      assign ing_underflow = 1'b0;
      assign ing_drop = 1'b0;
      assign nco_x = {(LANES * HK_X_W) {1'b0}};
      assign time_phase = 1'b0;
    end else begin : g_tx4
      wire ing_stb;
      wire [HK_IQ_W-1:0] ing_i;
      wire [HK_IQ_W-1:0] ing_q;
      wire [LANES*HK_INT_W-1:0] int_i;
      wire [LANES*HK_INT_W-1:0] int_q;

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

      // Pushes and their answers pass straight between hk_reg and hk_seq
      assign osc_cmd_push = reg_cmd_push;
      assign osc_cmd_type = reg_cmd_type;
      assign osc_push_done = seq_push_done;
      assign osc_push_error = seq_push_error;

      // No oscillators
      assign osc_rdata = 32'd0;
      assign osc_error = 1'b0;
      assign osc_bank_write = 1'b0;
      assign osc_rej_slot = 1'b0;
      assign osc_slot_next = {HK_OSC_SLOT_W{1'b0}};
      assign osc_round_odd_next = 1'b0;
      assign osc_running = {HK_OSC_SLOTS{1'b0}};
      assign osc_load_valid = 1'b0;
      assign osc_load_run = 1'b0;
      assign osc_clear = 1'b0;
      assign osc_prep_k0 = {(HK_OSC_SLOTS * HK_OSC_K0_W) {1'b0}};
      assign osc_prep_k1 = {(HK_OSC_SLOTS * HK_OSC_K1_W) {1'b0}};
      assign osc_prep_ic1 = {(HK_OSC_SLOTS * HK_OSC_IC_W) {1'b0}};
      assign osc_prep_ic2 = {(HK_OSC_SLOTS * HK_OSC_IC_W) {1'b0}};
      assign time_phase = time_out[2];
    end
  endgenerate

  // Band B front end and queue. Band B shares the stage times and the restart
  // of hk_time with band A. Its queue takes only retune and gain, so the swap,
  // mute and dither taps and the swap flags of u_seq_b stay zero and are left
  // unread.
  generate
    if (BANDS == 2) begin : g_band_b
      wire ing_b_stb;
      wire [HK_IQ_W-1:0] ing_b_i;
      wire [HK_IQ_W-1:0] ing_b_q;
      wire [LANES*HK_INT_W-1:0] int_b_i;
      wire [LANES*HK_INT_W-1:0] int_b_q;
      wire [LANES*HK_X_W-1:0] nco_b_x;

      /* verilator lint_off UNUSEDSIGNAL */
      wire seq_b_swap_pending;
      wire seq_b_swap_reject;
      wire seq_b_swap_done;
      wire seq_b_rt_valid;
      wire [LANE_W-1:0] seq_b_rt_lane;
      wire [HK_FTW_W-1:0] seq_b_rt_ftw;
      wire [HK_PWORD_W-1:0] seq_b_rt_pword;
      wire seq_b_rt_preset;
      wire seq_b_gain_valid;
      wire [LANE_W-1:0] seq_b_gain_lane;
      wire [HK_GAIN_W-1:0] seq_b_gain_value;
      wire seq_b_swap_valid;
      wire [LANE_W-1:0] seq_b_swap_lane;
      wire seq_b_dith_valid;
      wire [LANE_W-1:0] seq_b_dith_lane;
      wire seq_b_dith_enable;
      wire [3:0] seq_b_dith_level;
      wire seq_b_mute_valid;
      wire [LANE_W-1:0] seq_b_mute_lane;
      wire seq_b_mute_on;
      /* verilator lint_on UNUSEDSIGNAL */
      wire seq_b_rt_valid_next;
      wire [LANE_W-1:0] seq_b_rt_lane_next;
      wire [HK_FTW_W-1:0] seq_b_rt_ftw_next;
      wire [HK_PWORD_W-1:0] seq_b_rt_pword_next;
      wire seq_b_rt_preset_next;
      wire seq_b_gain_valid_next;
      wire [LANE_W-1:0] seq_b_gain_lane_next;
      wire [HK_GAIN_W-1:0] seq_b_gain_value_next;

      hk_seq #(
          .LANES    (LANES),
          .SEQ_TYPES(HK_CMD_TYPES_BAND_B)
      ) u_seq_b (
          .clk                (clk),
          .rst_n              (core_rst_n),
          .time_out           (time_out),
          .time_cmd           (time_cmd),
          .time_restart_early (time_restart_early),
          .reg_cmd_push       (reg_b_cmd_push),
          .reg_cmd_type       (reg_b_cmd_type),
          .reg_cmd_time       (reg_b_cmd_time),
          .reg_cmd_arg0       (reg_b_cmd_arg0),
          .reg_cmd_arg1       (reg_b_cmd_arg1),
          .reg_ready          (reg_ready),
          .seq_push_done      (seq_b_push_done),
          .seq_push_error     (seq_b_push_error),
          .seq_rej_late       (seq_b_rej_late),
          .seq_rej_order      (seq_b_rej_order),
          .seq_rej_spacing    (seq_b_rej_spacing),
          .seq_rej_full       (seq_b_rej_full),
          .seq_level          (seq_b_level),
          .seq_swap_pending   (seq_b_swap_pending),
          .seq_swap_reject    (seq_b_swap_reject),
          .seq_swap_done      (seq_b_swap_done),
          .seq_flush_inc      (seq_b_flush_inc),
          .seq_rt_valid       (seq_b_rt_valid),
          .seq_rt_lane        (seq_b_rt_lane),
          .seq_rt_ftw         (seq_b_rt_ftw),
          .seq_rt_pword       (seq_b_rt_pword),
          .seq_rt_preset      (seq_b_rt_preset),
          .seq_gain_valid     (seq_b_gain_valid),
          .seq_gain_lane      (seq_b_gain_lane),
          .seq_gain_value     (seq_b_gain_value),
          .seq_rt_valid_next  (seq_b_rt_valid_next),
          .seq_rt_lane_next   (seq_b_rt_lane_next),
          .seq_rt_ftw_next    (seq_b_rt_ftw_next),
          .seq_rt_pword_next  (seq_b_rt_pword_next),
          .seq_rt_preset_next (seq_b_rt_preset_next),
          .seq_gain_valid_next(seq_b_gain_valid_next),
          .seq_gain_lane_next (seq_b_gain_lane_next),
          .seq_gain_value_next(seq_b_gain_value_next),
          .seq_swap_valid     (seq_b_swap_valid),
          .seq_swap_lane      (seq_b_swap_lane),
          .seq_dith_valid     (seq_b_dith_valid),
          .seq_dith_lane      (seq_b_dith_lane),
          .seq_dith_enable    (seq_b_dith_enable),
          .seq_dith_level     (seq_b_dith_level),
          .seq_mute_valid     (seq_b_mute_valid),
          .seq_mute_lane      (seq_b_mute_lane),
          .seq_mute_on        (seq_b_mute_on)
      );

      hk_ing u_ing_b (
          .clk               (clk),
          .rst_n             (core_rst_n),
          .s_axis_tvalid     (s_axis_b_tvalid),
          .s_axis_tready     (s_axis_b_tready),
          .s_axis_tdata      (s_axis_b_tdata),
          .s_axis_tlast      (s_axis_b_tlast),
          .s_axis_tuser      (s_axis_b_tuser),
          .time_ing          (time_ing),
          .time_restart_early(time_restart_early),
          .ing_stb           (ing_b_stb),
          .ing_i             (ing_b_i),
          .ing_q             (ing_b_q),
          .ing_late_inc      (ing_b_late_inc),
          .ing_flush_inc     (ing_b_flush_inc),
          .ing_underflow     (ing_b_underflow),
          .ing_drop          (ing_b_drop)
      );

      hk_int u_int_b (
          .clk               (clk),
          .rst_n             (core_rst_n),
          .ing_stb           (ing_b_stb),
          .ing_i             (ing_b_i),
          .ing_q             (ing_b_q),
          .time_restart_early(time_restart_early),
          .int_i             (int_b_i),
          .int_q             (int_b_q)
      );

      hk_nco u_nco_b (
          .clk                (clk),
          .rst_n              (core_rst_n),
          .int_i              (int_b_i),
          .int_q              (int_b_q),
          .seq_rt_valid_next  (seq_b_rt_valid_next),
          .seq_rt_lane_next   (seq_b_rt_lane_next),
          .seq_rt_ftw_next    (seq_b_rt_ftw_next),
          .seq_rt_pword_next  (seq_b_rt_pword_next),
          .seq_rt_preset_next (seq_b_rt_preset_next),
          .seq_gain_valid_next(seq_b_gain_valid_next),
          .seq_gain_lane_next (seq_b_gain_lane_next),
          .seq_gain_value_next(seq_b_gain_value_next),
          .reg_nco_phase0     (reg_b_nco_phase0),
          .time_restart_early (time_restart_early),
          .nco_x              (nco_b_x)
      );

      hk_sum #(
          .LANES(LANES)
      ) u_sum (
          .clk          (clk),
          .rst_n        (core_rst_n),
          .nco_x        (nco_x),
          .nco_b_x      (nco_b_x),
          .sum_x        (sum_x),
          .sum_clamp_inc(sum_clamp_inc)
      );
    end else begin : g_one_band
      assign s_axis_b_tready = 1'b0;
      assign seq_b_push_done = 1'b0;
      assign seq_b_push_error = 1'b0;
      assign seq_b_rej_late = 1'b0;
      assign seq_b_rej_order = 1'b0;
      assign seq_b_rej_spacing = 1'b0;
      assign seq_b_rej_full = 1'b0;
      assign seq_b_level = {HK_QLEVEL_W{1'b0}};
      assign seq_b_flush_inc = {HK_QLEVEL_W{1'b0}};
      assign ing_b_late_inc = {HK_EV_INC_W{1'b0}};
      assign ing_b_flush_inc = {HK_EV_INC_W{1'b0}};
      assign ing_b_underflow = 1'b0;
      assign ing_b_drop = 1'b0;
      assign sum_x = nco_x;
      assign sum_clamp_inc = {HK_EV_INC_W{1'b0}};
    end
  endgenerate

  hk_loop #(
      .LANES(LANES)
  ) u_loop (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .nco_x             (sum_x),
      .time_phase        (time_phase),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (seq_swap_lane),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (seq_dith_lane),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_band     (reg_prep_band),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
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
      .qz_dec            (qz_dec),
      .stab_overload     (stab_overload),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  hk_out #(
      .LANES(LANES)
  ) u_out (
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
      .LANES(LANES)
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
