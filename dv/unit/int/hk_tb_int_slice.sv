// hk_int with its ingress inputs taken from the low field of a test vector.
// The restart comes one cycle early, from the next vector's field.
module hk_tb_int_slice (
    clk,
    rst_n,
    ingress,
    restart_next,
    int_i,
    int_q
);

  `include "hk_defs.vh"

  localparam int INGRESS_W = 2 + 2 * HK_IQ_W;

  input wire clk;
  input wire rst_n;
  input wire [INGRESS_W-1:0] ingress;
  input wire restart_next;
  output wire [HK_LANES*HK_INT_W-1:0] int_i;
  output wire [HK_LANES*HK_INT_W-1:0] int_q;

  // Ingress fields
  wire ing_stb = ingress[0];
  wire [HK_IQ_W-1:0] ing_i = ingress[2+:HK_IQ_W];
  wire [HK_IQ_W-1:0] ing_q = ingress[18+:HK_IQ_W];

  hk_int u_int (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_stb           (ing_stb),
      .ing_i             (ing_i),
      .ing_q             (ing_q),
      .time_restart_early(restart_next),
      .int_i             (int_i),
      .int_q             (int_q)
  );

endmodule
