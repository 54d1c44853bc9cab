// Front end testbench, hk_int feeding hk_nco as in hk_tx4
module tb_hk_fe;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 224;

  logic clk = 1'b0;
  logic rst_n;
  logic [VECTOR_W-1:0] vector;
  logic [VECTOR_W-1:0] vector_next;
  int cycle = 0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  always #5 clk = ~clk;

  // hk_seq gives the retune and gain taps and hk_time the restart one cycle
  // early, so they are taken from the vector of the next cycle
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  assign vector_next = u_vectors.vectors[cycle+2];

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

  // Vector fields: the ingress fields with time_restart, then the NCO command fields
  hk_tb_int_slice u_int (
      .clk         (clk),
      .rst_n       (rst_n),
      .ingress     (vector[33:0]),
      .restart_next(vector_next[1]),
      .int_i       (int_i),
      .int_q       (int_q)
  );

  hk_tb_nco_slice u_nco (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(vector_next[1]),
      .command           (vector[136:34]),
      .command_next      (vector_next[136:34]),
      .int_i             (int_i),
      .int_q             (int_q),
      .nco_x             (nco_x)
  );

endmodule
