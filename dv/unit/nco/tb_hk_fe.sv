// Front end testbench, hk_int feeding hk_nco as in hk_tx4
module tb_hk_fe;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 224;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic ing_stb;
  logic [HK_IQ_W-1:0] ing_i;
  logic [HK_IQ_W-1:0] ing_q;
  logic time_restart;
  logic seq_rt_valid;
  logic [HK_LANE_W-1:0] seq_rt_lane;
  logic [HK_FTW_W-1:0] seq_rt_ftw;
  logic [HK_PWORD_W-1:0] seq_rt_pword;
  logic seq_rt_preset;
  logic seq_gain_valid;
  logic [HK_LANE_W-1:0] seq_gain_lane;
  logic [HK_GAIN_W-1:0] seq_gain_value;
  logic [HK_PHASE_W-1:0] reg_nco_phase0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // Vector fields
  assign ing_stb = vector[0];
  assign time_restart = vector[1];
  assign ing_i = vector[2+:HK_IQ_W];
  assign ing_q = vector[18+:HK_IQ_W];
  assign seq_rt_valid = vector[34];
  assign seq_rt_lane = vector[35+:HK_LANE_W];
  assign seq_rt_ftw = vector[37+:HK_FTW_W];
  assign seq_rt_pword = vector[69+:HK_PWORD_W];
  assign seq_rt_preset = vector[85];
  assign seq_gain_valid = vector[86];
  assign seq_gain_lane = vector[87+:HK_LANE_W];
  assign seq_gain_value = vector[89+:HK_GAIN_W];
  assign reg_nco_phase0 = vector[105+:HK_PHASE_W];

  hk_tb_vectors #(
      .VectorW  (VECTOR_W),
      .ExpectLsb(137),
      .CheckW   (HK_LANES * HK_X_W)
  ) u_vectors (
      .clk     (clk),
      .rst_n   (rst_n),
      .vector  (vector),
      .observed(nco_x)
  );

  hk_int u_int (
      .clk         (clk),
      .rst_n       (rst_n),
      .ing_stb     (ing_stb),
      .ing_i       (ing_i),
      .ing_q       (ing_q),
      .time_restart(time_restart),
      .int_i       (int_i),
      .int_q       (int_q)
  );

  hk_nco u_nco (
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
