// NCO unit testbench, replays cycle vectors from gen_nco_vectors.py
module tb_hk_nco;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 328;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  int cycle = 0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;
  logic seq_rt_valid_next;
  logic [HK_LANE_W-1:0] seq_rt_lane_next;
  logic [HK_FTW_W-1:0] seq_rt_ftw_next;
  logic [HK_PWORD_W-1:0] seq_rt_pword_next;
  logic seq_rt_preset_next;
  logic seq_gain_valid_next;
  logic [HK_LANE_W-1:0] seq_gain_lane_next;
  logic [HK_GAIN_W-1:0] seq_gain_value_next;
  logic [HK_PHASE_W-1:0] reg_nco_phase0;
  logic time_restart;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // hk_seq gives the retune and gain taps one cycle early, so they are taken
  // from the vector of the next cycle
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  assign vector_next = u_vectors.vectors[cycle+2];

  // Vector fields
  assign time_restart = vector[0];
  assign seq_rt_valid_next = vector_next[1];
  assign seq_rt_lane_next = vector_next[2+:HK_LANE_W];
  assign seq_rt_ftw_next = vector_next[4+:HK_FTW_W];
  assign seq_rt_pword_next = vector_next[36+:HK_PWORD_W];
  assign seq_rt_preset_next = vector_next[52];
  assign seq_gain_valid_next = vector_next[53];
  assign seq_gain_lane_next = vector_next[54+:HK_LANE_W];
  assign seq_gain_value_next = vector_next[56+:HK_GAIN_W];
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
      .time_restart       (time_restart),
      .nco_x              (nco_x)
  );

endmodule
