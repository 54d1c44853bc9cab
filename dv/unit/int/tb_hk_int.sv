// Interpolator unit testbench, replays cycle vectors from gen_int_vectors.py
module tb_hk_int;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 192;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  int cycle = 0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;

  always #5 clk = ~clk;

  // hk_time gives the restart one cycle early, so it is taken from the vector
  // of the next cycle
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  assign vector_next = u_vectors.vectors[cycle+2];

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

  hk_tb_int_slice u_int (
      .clk         (clk),
      .rst_n       (rst_n),
      .ingress     (vector[33:0]),
      .restart_next(vector_next[1]),
      .int_i       (int_i),
      .int_q       (int_q)
  );

endmodule
