// hk_nco with its sequencer and register inputs taken from one field of a test vector.
// The retune and gain taps and the restart come one cycle early, from the next vector's field.
module hk_tb_nco_slice (
    clk,
    rst_n,
    time_restart_early,
    command,
    command_next,
    int_i,
    int_q,
    nco_x
);

  `include "hk_defs.vh"

  localparam int COMMAND_W = 3 + 2 * HK_LANE_W + HK_FTW_W + HK_PWORD_W + HK_GAIN_W + HK_PHASE_W;

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire [COMMAND_W-1:0] command;
  input wire [COMMAND_W-1:0] command_next;
  input wire [HK_LANES*HK_INT_W-1:0] int_i;
  input wire [HK_LANES*HK_INT_W-1:0] int_q;
  output wire [HK_LANES*HK_X_W-1:0] nco_x;

  // Command fields
  wire seq_rt_valid_next = command_next[0];
  wire [HK_LANE_W-1:0] seq_rt_lane_next = command_next[1+:HK_LANE_W];
  wire [HK_FTW_W-1:0] seq_rt_ftw_next = command_next[3+:HK_FTW_W];
  wire [HK_PWORD_W-1:0] seq_rt_pword_next = command_next[35+:HK_PWORD_W];
  wire seq_rt_preset_next = command_next[51];
  wire seq_gain_valid_next = command_next[52];
  wire [HK_LANE_W-1:0] seq_gain_lane_next = command_next[53+:HK_LANE_W];
  wire [HK_GAIN_W-1:0] seq_gain_value_next = command_next[55+:HK_GAIN_W];
  wire [HK_PHASE_W-1:0] reg_nco_phase0 = command[71+:HK_PHASE_W];

  hk_nco u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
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

endmodule
