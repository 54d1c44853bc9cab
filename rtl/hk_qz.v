// Look-ahead quantizer and dither.
// Every candidate base + offset of the block at D = 2 gets its sign in parallel,
// then a mux chain resolves the lanes in order, each later lane picking the
// candidate that matches the decisions before it. qz_y leaves without a
// register because the loop core needs it in the same cycle.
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
    time_restart,
    qz_y,
    qz_dec,
    qz_dither
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [HK_LANES*HK_B_W-1:0] lf_base_sum;
  input wire [HK_LANES*HK_B_W-1:0] lf_base_carry;
  input wire [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  input wire seq_dith_valid;
  input wire [HK_LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire time_restart;
  output wire [HK_LANES-1:0] qz_y;
  output reg [HK_LANES-1:0] qz_dec;
  output wire [HK_LANES*HK_DITH_W-1:0] qz_dither;

  // Candidate signs, lane k at 2^k - 1 + c
  wire [HK_QZ_CANDS-1:0] cand_neg;
  wire [HK_QZ_CANDS-1:0] cand_pos;

  genvar lane;
  genvar choice;
  generate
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
  endgenerate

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

  // Decision register, block at D = 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qz_dec <= {HK_LANES{1'b0}};
    end else if (time_restart) begin
      qz_dec <= {HK_LANES{1'b0}};
    end else begin
      qz_dec <= qz_y;
    end
  end

  hk_qz_dither u_dither (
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
