// NCO unit testbench, replays cycle vectors from gen_nco_vectors.py
module tb_hk_nco;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 328;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;
  logic seq_rt_valid;
  logic [HK_LANE_W-1:0] seq_rt_lane;
  logic [HK_FTW_W-1:0] seq_rt_ftw;
  logic [HK_PWORD_W-1:0] seq_rt_pword;
  logic seq_rt_preset;
  logic seq_gain_valid;
  logic [HK_LANE_W-1:0] seq_gain_lane;
  logic [HK_GAIN_W-1:0] seq_gain_value;
  logic [HK_PHASE_W-1:0] reg_nco_phase0;
  logic time_restart;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // Vector fields
  assign time_restart = vector[0];
  assign seq_rt_valid = vector[1];
  assign seq_rt_lane = vector[2+:HK_LANE_W];
  assign seq_rt_ftw = vector[4+:HK_FTW_W];
  assign seq_rt_pword = vector[36+:HK_PWORD_W];
  assign seq_rt_preset = vector[52];
  assign seq_gain_valid = vector[53];
  assign seq_gain_lane = vector[54+:HK_LANE_W];
  assign seq_gain_value = vector[56+:HK_GAIN_W];
  assign reg_nco_phase0 = vector[72+:HK_PHASE_W];
  assign int_i = vector[104+:HK_LANES*HK_INT_W];
  assign int_q = vector[176+:HK_LANES*HK_INT_W];

  hk_tb_vectors #(
      .VectorW  (VECTOR_W),
      .ExpectLsb(248),
      .CheckW   (HK_LANES * HK_X_W)
  ) u_vectors (
      .clk     (clk),
      .rst_n   (rst_n),
      .vector  (vector),
      .observed(nco_x)
  );

  hk_nco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .int_i         (int_i),
      .int_q         (int_q),
      .seq_rt_valid  (seq_rt_valid),
      .seq_rt_lane   (seq_rt_lane),
      .seq_rt_ftw    (seq_rt_ftw),
      .seq_rt_pword  (seq_rt_pword),
      .seq_rt_preset (seq_rt_preset),
      .seq_gain_valid(seq_gain_valid),
      .seq_gain_lane (seq_gain_lane),
      .seq_gain_value(seq_gain_value),
      .reg_nco_phase0(reg_nco_phase0),
      .time_restart  (time_restart),
      .nco_x         (nco_x)
  );

endmodule
