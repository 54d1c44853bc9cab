// Dither generator for the block at D = 4, registered out at D = 3.
// The bit sequence advances one byte per lane each cycle and each lane takes
// its own byte, shifted by the level in effect for that lane. A load reseeds the sequence and
// returns enable and level to what the lane port saw before the load.
module hk_qz_dither (
    clk,
    rst_n,
    seq_dith_valid,
    seq_dith_lane,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    time_restart,
    qz_dither
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer STEP_BITS = LANES * HK_QZ_SAMPLE_BITS;

  input wire clk;
  input wire rst_n;
  input wire seq_dith_valid;
  input wire [LANE_W-1:0] seq_dith_lane;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire time_restart;
  output reg [LANES*HK_DITH_W-1:0] qz_dither;

  // First block of a sequence: the seed bits, then b_31 = b_0 ^ b_3
  function [HK_QZ_BLOCK_BITS-1:0] first_block;
    input [HK_QZ_SEED_W-1:0] seed;
    begin
      first_block = {seed[HK_QZ_SEED_W-HK_QZ_TAP_FAR] ^ seed[HK_QZ_TAP_FAR-HK_QZ_TAP_NEAR], seed};
    end
  endfunction

  // Next window, b_n = b_(n-31) ^ b_(n-28) over STEP_BITS new bits
  function [HK_QZ_BLOCK_BITS-1:0] next_block;
    input [HK_QZ_BLOCK_BITS-1:0] block;
    reg [HK_QZ_BLOCK_BITS+STEP_BITS-1:0] bits;
    integer bit_index;
    begin
      bits = {{STEP_BITS{1'b0}}, block};
      for (
          bit_index = HK_QZ_BLOCK_BITS;
          bit_index < HK_QZ_BLOCK_BITS + STEP_BITS;
          bit_index = bit_index + 1
      ) begin
        bits[bit_index] = bits[bit_index-HK_QZ_TAP_FAR] ^ bits[bit_index-HK_QZ_TAP_NEAR];
      end
      next_block = bits[STEP_BITS+:HK_QZ_BLOCK_BITS];
    end
  endfunction


  // Sequence register, bits of the block at D = 4
  reg [HK_QZ_BLOCK_BITS-1:0] dith_bits_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dith_bits_d4 <= first_block(HK_QZ_SEED_RESET);
    end else if (time_restart) begin
      dith_bits_d4 <= first_block(reg_dither_seed);
    end else begin
      dith_bits_d4 <= next_block(dith_bits_d4);
    end
  end

  // Settings in effect after lane 3 of the previous D = 4 block
  reg dith_enable_q;
  reg [HK_QZ_LEVEL_W-1:0] dith_level_q;
  reg [HK_QZ_HIST-1:0] dith_enable_hist;
  reg [HK_QZ_HIST*HK_QZ_LEVEL_W-1:0] dith_level_hist;

  // Per-lane settings of the D = 4 block
  reg [LANES-1:0] lane_enable;
  reg [LANES*HK_QZ_LEVEL_W-1:0] lane_level;
  reg [LANES*HK_DITH_W-1:0] lane_dither;
  reg signed [HK_DITH_W-1:0] lane_sample;

  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (seq_dith_valid && lane >= seq_dith_lane) begin
        lane_enable[lane] = seq_dith_enable;
        lane_level[lane*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W] = seq_dith_level;
      end else begin
        lane_enable[lane] = dith_enable_q;
        lane_level[lane*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W] = dith_level_q;
      end

      lane_sample = {
        {(HK_DITH_W - HK_QZ_SAMPLE_BITS) {dith_bits_d4[lane*HK_QZ_SAMPLE_BITS+HK_QZ_SAMPLE_BITS-1]}},
        dith_bits_d4[lane*HK_QZ_SAMPLE_BITS+:HK_QZ_SAMPLE_BITS]
      };
      if (lane_enable[lane]) begin
        lane_dither[lane*HK_DITH_W+:HK_DITH_W] =
            lane_sample <<< lane_level[lane*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W];
      end else begin
        lane_dither[lane*HK_DITH_W+:HK_DITH_W] = {HK_DITH_W{1'b0}};
      end
    end
  end

  // Settings update and the undo at a load.
  // The lane port lags the D = 4 stage by four cycles, so at a load we go back
  // to the settings of three cycles ago and drop the taps seen since.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dith_enable_q <= 1'b0;
      dith_level_q <= {HK_QZ_LEVEL_W{1'b0}};
      dith_enable_hist <= {HK_QZ_HIST{1'b0}};
      dith_level_hist <= {(HK_QZ_HIST * HK_QZ_LEVEL_W) {1'b0}};
    end else if (time_restart) begin
      dith_enable_q <= dith_enable_hist[HK_QZ_HIST-1];
      dith_level_q <= dith_level_hist[(HK_QZ_HIST-1)*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W];
      dith_enable_hist <= {HK_QZ_HIST{dith_enable_hist[HK_QZ_HIST-1]}};
      dith_level_hist <= {HK_QZ_HIST{dith_level_hist[(HK_QZ_HIST-1)*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W]}};
    end else begin
      dith_enable_q <= lane_enable[LANES-1];
      dith_level_q <= lane_level[(LANES-1)*HK_QZ_LEVEL_W+:HK_QZ_LEVEL_W];
      dith_enable_hist <= {dith_enable_hist[HK_QZ_HIST-2:0], dith_enable_q};
      dith_level_hist <= {dith_level_hist[(HK_QZ_HIST-1)*HK_QZ_LEVEL_W-1:0], dith_level_q};
    end
  end

  // Dither register, block at D = 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qz_dither <= {(LANES * HK_DITH_W) {1'b0}};
    end else if (time_restart) begin
      qz_dither <= {(LANES * HK_DITH_W) {1'b0}};
    end else begin
      qz_dither <= lane_dither;
    end
  end

endmodule
