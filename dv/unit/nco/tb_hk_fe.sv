// Front end testbench, hk_int feeding hk_nco as in hk_tx4
module tb_hk_fe;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 224;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  int cycle = 0;
  logic ing_stb;
  logic [HK_IQ_W-1:0] ing_i;
  logic [HK_IQ_W-1:0] ing_q;
  logic time_restart;
  logic seq_rt_valid_next;
  logic [HK_LANE_W-1:0] seq_rt_lane_next;
  logic [HK_FTW_W-1:0] seq_rt_ftw_next;
  logic [HK_PWORD_W-1:0] seq_rt_pword_next;
  logic seq_rt_preset_next;
  logic seq_gain_valid_next;
  logic [HK_LANE_W-1:0] seq_gain_lane_next;
  logic [HK_GAIN_W-1:0] seq_gain_value_next;
  logic [HK_PHASE_W-1:0] reg_nco_phase0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // hk_seq gives the retune and gain taps one cycle early, so they are taken
  // from the vector of the next cycle
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  assign vector_next = u_vectors.vectors[cycle+2];

  // Vector fields
  assign ing_stb = vector[0];
  assign time_restart = vector[1];
  assign ing_i = vector[2+:HK_IQ_W];
  assign ing_q = vector[18+:HK_IQ_W];
  assign seq_rt_valid_next = vector_next[34];
  assign seq_rt_lane_next = vector_next[35+:HK_LANE_W];
  assign seq_rt_ftw_next = vector_next[37+:HK_FTW_W];
  assign seq_rt_pword_next = vector_next[69+:HK_PWORD_W];
  assign seq_rt_preset_next = vector_next[85];
  assign seq_gain_valid_next = vector_next[86];
  assign seq_gain_lane_next = vector_next[87+:HK_LANE_W];
  assign seq_gain_value_next = vector_next[89+:HK_GAIN_W];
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
