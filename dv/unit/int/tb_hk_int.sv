// Interpolator unit testbench, replays cycle vectors from gen_int_vectors.py
module tb_hk_int;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 192;

  logic clk;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;

  // hk_time gives the restart one cycle early, so it is taken from the vector
  // of the next cycle
  hk_tb_vectors #(
      .VectorW  (VECTOR_W),
      .ExpectLsb(34),
      .CheckW   (2 * HK_LANES * HK_INT_W),
      .CheckName("int_q, int_i")
  ) u_vectors (
      .clk        (clk),
      .rst_n      (rst_n),
      .vector     (vector),
      .vector_next(vector_next),
      .observed   ({int_q, int_i})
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
