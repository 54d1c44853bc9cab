// Interpolator unit testbench, replays cycle vectors from gen_int_vectors.py
module tb_hk_int;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 192;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic ing_stb;
  logic [HK_IQ_W-1:0] ing_i;
  logic [HK_IQ_W-1:0] ing_q;
  logic time_restart;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;

  always #5 clk = ~clk;

  // Vector fields
  assign ing_stb = vector[0];
  assign time_restart = vector[1];
  assign ing_i = vector[2+:HK_IQ_W];
  assign ing_q = vector[18+:HK_IQ_W];

  hk_tb_vectors #(
      .VectorW  (VECTOR_W),
      .ExpectLsb(34),
      .CheckW   (2 * HK_LANES * HK_INT_W),
      .CheckName("int_q, int_i")
  ) u_vectors (
      .clk     (clk),
      .rst_n   (rst_n),
      .vector  (vector),
      .observed({int_q, int_i})
  );

  hk_int dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ing_stb     (ing_stb),
      .ing_i       (ing_i),
      .ing_q       (ing_q),
      .time_restart(time_restart),
      .int_i       (int_i),
      .int_q       (int_q)
  );

endmodule
