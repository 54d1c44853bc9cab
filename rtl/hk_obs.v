// Observation path, two independent channels on the decisions before the mute
module hk_obs (
    clk,
    rst_n,
    qz_dec,
    time_restart_early,
    reg_obs_start,
    reg_obs_ftw,
    reg_obs_ratio_log2,
    reg_obs_length,
    obs_busy,
    obs_done,
    obs_aborted,
    obs_end,
    obs_power
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer CH = HK_OBS_CHANNELS;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] qz_dec;
  input wire time_restart_early;
  input wire [CH-1:0] reg_obs_start;
  input wire [CH*HK_OBS_FTW_W-1:0] reg_obs_ftw;
  input wire [CH*HK_OBS_RATIO_W-1:0] reg_obs_ratio_log2;
  input wire [CH*HK_OBS_LENGTH_W-1:0] reg_obs_length;
  output wire [CH-1:0] obs_busy;
  output wire [CH-1:0] obs_done;
  output wire [CH-1:0] obs_aborted;
  output wire [CH-1:0] obs_end;
  output wire [CH*HK_OBS_POWER_W-1:0] obs_power;

  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_chan
      hk_obs_chan #(
          .LANES(LANES)
      ) u_chan (
          .clk               (clk),
          .rst_n             (rst_n),
          .qz_dec            (qz_dec),
          .time_restart_early(time_restart_early),
          .chan_start        (reg_obs_start[channel]),
          .chan_ftw          (reg_obs_ftw[channel*HK_OBS_FTW_W+:HK_OBS_FTW_W]),
          .chan_ratio_log2   (reg_obs_ratio_log2[channel*HK_OBS_RATIO_W+:HK_OBS_RATIO_W]),
          .chan_length       (reg_obs_length[channel*HK_OBS_LENGTH_W+:HK_OBS_LENGTH_W]),
          .chan_busy         (obs_busy[channel]),
          .chan_done         (obs_done[channel]),
          .chan_aborted      (obs_aborted[channel]),
          .chan_end          (obs_end[channel]),
          .chan_power        (obs_power[channel*HK_OBS_POWER_W+:HK_OBS_POWER_W])
      );
    end
  endgenerate

endmodule
