// NCO with gain and upconverter for the block at D = 14.
// The retune and gain taps with the lane words and gains are in hk_nco_tap,
// the lane phases in hk_nco_phase and the mixer of each lane in hk_nco_mix.
// Each of them takes its own registered copy of the restart.
module hk_nco (
    clk,
    rst_n,
    int_i,
    int_q,
    seq_rt_valid_next,
    seq_rt_lane_next,
    seq_rt_ftw_next,
    seq_rt_pword_next,
    seq_rt_preset_next,
    seq_gain_valid_next,
    seq_gain_lane_next,
    seq_gain_value_next,
    reg_nco_phase0,
    time_restart_early,
    nco_x
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [HK_LANES*HK_INT_W-1:0] int_i;
  input wire [HK_LANES*HK_INT_W-1:0] int_q;
  input wire seq_rt_valid_next;
  input wire [HK_LANE_W-1:0] seq_rt_lane_next;
  input wire [HK_FTW_W-1:0] seq_rt_ftw_next;
  input wire [HK_PWORD_W-1:0] seq_rt_pword_next;
  input wire seq_rt_preset_next;
  input wire seq_gain_valid_next;
  input wire [HK_LANE_W-1:0] seq_gain_lane_next;
  input wire [HK_GAIN_W-1:0] seq_gain_value_next;
  input wire [HK_PHASE_W-1:0] reg_nco_phase0;
  input wire time_restart_early;
  output wire [HK_LANES*HK_X_W-1:0] nco_x;

  // Restart copies
  // One for the taps, one for the phase and one for each lane
  localparam integer RESTART_COPIES = 2 + HK_LANES;

  wire [RESTART_COPIES-1:0] restart_copy;
  wire [HK_LANES*HK_FTW_W-1:0] lane_word;
  wire [HK_LANES*HK_GAIN_W-1:0] lane_gain;
  wire preset_valid;
  wire [HK_LANE_W-1:0] preset_lane;
  wire [HK_PWORD_W-1:0] preset_pword;
  wire [HK_PHASE_W-1:0] restart_advance;
  wire [HK_LANES*HK_PHASE_W-1:0] lane_phase;

  genvar copy;
  generate
    for (copy = 0; copy < RESTART_COPIES; copy = copy + 1) begin : restart
      hk_copy_reg u_copy (
          .clk   (clk),
          .rst_n (rst_n),
          .copy_d(time_restart_early),
          .copy_q(restart_copy[copy])
      );
    end
  endgenerate

  hk_nco_tap u_tap (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_restart       (restart_copy[0]),
      .seq_rt_valid_next  (seq_rt_valid_next),
      .seq_rt_lane_next   (seq_rt_lane_next),
      .seq_rt_ftw_next    (seq_rt_ftw_next),
      .seq_rt_pword_next  (seq_rt_pword_next),
      .seq_rt_preset_next (seq_rt_preset_next),
      .seq_gain_valid_next(seq_gain_valid_next),
      .seq_gain_lane_next (seq_gain_lane_next),
      .seq_gain_value_next(seq_gain_value_next),
      .lane_word          (lane_word),
      .lane_gain          (lane_gain),
      .preset_valid       (preset_valid),
      .preset_lane        (preset_lane),
      .preset_pword       (preset_pword),
      .restart_advance    (restart_advance)
  );

  hk_nco_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_restart   (restart_copy[1]),
      .lane_word      (lane_word),
      .preset_valid   (preset_valid),
      .preset_lane    (preset_lane),
      .preset_pword   (preset_pword),
      .restart_advance(restart_advance),
      .reg_nco_phase0 (reg_nco_phase0),
      .nco_phase      (lane_phase)
  );

  genvar index;
  generate
    for (index = 0; index < HK_LANES; index = index + 1) begin : g_lane
      hk_nco_mix u_mix (
          .clk         (clk),
          .rst_n       (rst_n),
          .time_restart(restart_copy[2+index]),
          .lane_i      (int_i[index*HK_INT_W+:HK_INT_W]),
          .lane_q      (int_q[index*HK_INT_W+:HK_INT_W]),
          .lane_gain   (lane_gain[index*HK_GAIN_W+:HK_GAIN_W]),
          .lane_phase  (lane_phase[index*HK_PHASE_W+:HK_PHASE_W]),
          .lane_x      (nco_x[index*HK_X_W+:HK_X_W])
      );
    end
  endgenerate

endmodule
