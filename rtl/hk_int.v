// Interpolator, 150 MS/s to four samples per cycle.
// I and Q each run through two halfbands and a four-phase stage. Every step of
// the halfband schedule is timed from a delayed copy of ing_stb, so the slot
// grid follows the ingress and restarts with it after a sync load. The block
// leaves exactly 18 cycles after its first slot was released.
module hk_int (
    clk,
    rst_n,
    ing_stb,
    ing_i,
    ing_q,
    time_restart_early,
    int_i,
    int_q
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ing_stb;
  input wire [HK_IQ_W-1:0] ing_i;
  input wire [HK_IQ_W-1:0] ing_q;
  input wire time_restart_early;
  output wire [HK_LANES*HK_INT_W-1:0] int_i;
  output wire [HK_LANES*HK_INT_W-1:0] int_q;

  // Restart copies, one for the schedule and one for each filter
  localparam integer RESTART_COPIES = 7;

  wire [RESTART_COPIES-1:0] restart_copy;
  wire time_restart = restart_copy[0];

  genvar copy;
  generate
    for (copy = 0; copy < RESTART_COPIES; copy = copy + 1) begin : restart
      hk_copy_reg u_copy (
          .clk   (clk),
          .rst_n (rst_n),
          .copy_d(time_restart_early),
          .copy_q(restart_copy[copy])
      );
    end
  endgenerate

  reg [HK_INT_STB_DEPTH:1] strobe_d;
  wire signed [HK_INT_A_W-1:0] i_sum;
  wire signed [HK_INT_A_W-1:0] i_center;
  wire signed [HK_INT_A_W-1:0] q_sum;
  wire signed [HK_INT_A_W-1:0] q_center;
  wire signed [HK_INT_B_W-1:0] i_hb2;
  wire signed [HK_INT_B_W-1:0] q_hb2;

  // Schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) strobe_d <= 0;
    else if (time_restart) strobe_d <= 0;
    else strobe_d <= {strobe_d[HK_INT_STB_DEPTH-1:1], ing_stb};
  end

  // I channel
  hk_int_hb1 u_hb1_i (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[1]),
      .ing_stb     (ing_stb),
      .ing_data    (ing_i),
      .strobe_d    (strobe_d),
      .hb1_sum     (i_sum),
      .hb1_center  (i_center)
  );

  hk_int_hb2 u_hb2_i (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[2]),
      .strobe_d    (strobe_d),
      .hb1_sum     (i_sum),
      .hb1_center  (i_center),
      .hb2_out     (i_hb2)
  );

  hk_int_poly u_poly_i (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[3]),
      .hb2_out     (i_hb2),
      .int_lanes   (int_i)
  );

  // Q channel
  hk_int_hb1 u_hb1_q (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[4]),
      .ing_stb     (ing_stb),
      .ing_data    (ing_q),
      .strobe_d    (strobe_d),
      .hb1_sum     (q_sum),
      .hb1_center  (q_center)
  );

  hk_int_hb2 u_hb2_q (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[5]),
      .strobe_d    (strobe_d),
      .hb1_sum     (q_sum),
      .hb1_center  (q_center),
      .hb2_out     (q_hb2)
  );

  hk_int_poly u_poly_q (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_restart(restart_copy[6]),
      .hb2_out     (q_hb2),
      .int_lanes   (int_q)
  );

endmodule
