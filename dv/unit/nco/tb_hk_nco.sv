// NCO unit testbench, replays cycle vectors from gen_nco_vectors.py
module tb_hk_nco;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 328;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  int cycle = 0;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // hk_seq gives the retune and gain taps and hk_time the restart one cycle
  // early, so they are taken from the vector of the next cycle
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  assign vector_next = u_vectors.vectors[cycle+2];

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

  // Vector fields: time_restart, the NCO command fields, then int_i and int_q
  hk_tb_nco_slice u_nco (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(vector_next[0]),
      .command           (vector[103:1]),
      .command_next      (vector_next[103:1]),
      .int_i             (vector[104+:HK_LANES*HK_INT_W]),
      .int_q             (vector[176+:HK_LANES*HK_INT_W]),
      .nco_x             (nco_x)
  );

endmodule
