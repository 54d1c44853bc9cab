// Look-ahead quantizer and dither.
// Every candidate base + offset of the block at D = 2 gets its sign in parallel,
// then a mux chain resolves the lanes in order, each later lane picking the
// candidate that matches the decisions before it. At one lane there are no
// candidates and the decision is the sign of the base alone. qz_y leaves
// without a register because the loop core needs it in the same cycle.
module hk_qz (
    clk,
    rst_n,
    lf_base_sum,
    lf_base_carry,
    lf_offset,
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    time_restart_early,
    qz_y,
    qz_dec,
    qz_dither
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer OFFSETS = (LANES > 1) ? (1 << LANES) - 2 : 1;

  input wire clk;
  input wire rst_n;
  input wire [LANES*HK_B_W-1:0] lf_base_sum;
  input wire [LANES*HK_B_W-1:0] lf_base_carry;
  input wire [OFFSETS*HK_B_W-1:0] lf_offset;
  input wire seq_dith_valid;
  input wire [LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire time_restart_early;
  output wire [LANES-1:0] qz_y;
  output reg [LANES-1:0] qz_dec;
  output wire [LANES*HK_DITH_W-1:0] qz_dither;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  genvar lane;
  genvar choice;
  generate
    if (LANES > 1) begin : g_look
      // Candidate signs, lane k at 2^k - 1 + c
      wire [HK_QZ_CANDS-1:0] cand_neg;
      wire [HK_QZ_CANDS-1:0] cand_pos;

      for (lane = 0; lane < HK_LANES; lane = lane + 1) begin : g_lane
        for (choice = 0; choice < (1 << lane); choice = choice + 1) begin : g_cand
          localparam integer CAND = (1 << lane) - 1 + choice;
          wire [HK_B_W-1:0] cand_offset;

          if (lane == 0) begin : g_plain
            assign cand_offset = {HK_B_W{1'b0}};
          end else begin : g_offset
            assign cand_offset = lf_offset[(CAND-1)*HK_B_W+:HK_B_W];
          end

          hk_qz_sign u_sign (
              .sign_a  (lf_base_sum[lane*HK_B_W+:HK_B_W]),
              .sign_b  (lf_base_carry[lane*HK_B_W+:HK_B_W]),
              .sign_c  (cand_offset),
              .sign_neg(cand_neg[CAND])
          );
        end
      end

      assign cand_pos = ~cand_neg;

      // Decision chain, the earlier decisions resolved innermost
      wire y_0;
      wire y_1;
      wire y_2;
      wire y_3;

      assign y_0 = cand_pos[0];
      assign y_1 = y_0 ? cand_pos[2] : cand_pos[1];
      assign y_2 = y_1 ? (y_0 ? cand_pos[6] : cand_pos[5]) : (y_0 ? cand_pos[4] : cand_pos[3]);
      assign y_3 = y_2 ?
        (y_1 ? (y_0 ? cand_pos[14] : cand_pos[13]) : (y_0 ? cand_pos[12] : cand_pos[11])) :
        (y_1 ? (y_0 ? cand_pos[10] : cand_pos[9]) : (y_0 ? cand_pos[8] : cand_pos[7]));

      assign qz_y = {y_3, y_2, y_1, y_0};
    end else begin : g_one
      wire base_neg;

      hk_qz_sign u_sign (
          .sign_a  (lf_base_sum),
          .sign_b  (lf_base_carry),
          .sign_c  ({HK_B_W{1'b0}}),
          .sign_neg(base_neg)
      );

      assign qz_y = ~base_neg;

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = &{1'b0, lf_offset};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Decision register, block at D = 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qz_dec <= {LANES{1'b0}};
    end else if (time_restart) begin
      qz_dec <= {LANES{1'b0}};
    end else begin
      qz_dec <= qz_y;
    end
  end

  hk_qz_dither #(
      .LANES(LANES)
  ) u_dither (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_dith_valid (seq_dith_valid),
      .seq_dith_lane  (seq_dith_lane),
      .seq_dith_enable(seq_dith_enable),
      .seq_dith_level (seq_dith_level),
      .reg_dither_seed(reg_dither_seed),
      .time_restart   (time_restart),
      .qz_dither      (qz_dither)
  );

endmodule
