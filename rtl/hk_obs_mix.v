// LO and sign mixer of one observation channel.
// Every lane keeps a phase of its own, which the start loads with the lane's
// multiple of the word and which then steps by LANES words a block. The top phase bits fold into the
// quarter-wave table for the cosine and the sine, and the decision only picks
// the sign of each, so the mixed lanes come out three cycles after the block.
module hk_obs_mix (
    clk,
    rst_n,
    mix_start,
    mix_ftw,
    mix_run_ftw,
    qz_dec,
    mix_i,
    mix_q,
    mix_first
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer ADDR_LSB = HK_OBS_FTW_W - HK_OBS_PHASE_BITS;

  input wire clk;
  input wire rst_n;
  input wire mix_start;
  input wire [HK_OBS_FTW_W-1:0] mix_ftw;
  input wire [HK_OBS_FTW_W-1:0] mix_run_ftw;
  input wire [LANES-1:0] qz_dec;
  output reg [LANES*HK_OBS_MIX_W-1:0] mix_i;
  output reg [LANES*HK_OBS_MIX_W-1:0] mix_q;
  output reg mix_first;

  // Lane phases, loaded at the start with the phase of each lane's first sample
  reg [HK_OBS_FTW_W-1:0] lane_phase[0:LANES-1];
  wire [HK_OBS_FTW_W-1:0] block_step = mix_run_ftw << LANE_SHIFT;
  reg [LANES-1:0] dec_s1;
  reg first_s1;
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) lane_phase[lane] <= {HK_OBS_FTW_W{1'b0}};
      dec_s1   <= {LANES{1'b0}};
      first_s1 <= 1'b0;
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_phase[lane] <= mix_start ? mix_ftw * lane[HK_OBS_FTW_W-1:0] :
            lane_phase[lane] + block_step;
      end
      dec_s1   <= qz_dec;
      first_s1 <= mix_start;
    end
  end

  reg [HK_OBS_PHASE_BITS-1:0] phase_s1[0:LANES-1];

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      phase_s1[lane] = lane_phase[lane][HK_OBS_FTW_W-1:ADDR_LSB];
    end
  end

  wire [HK_OBS_TAB_W-1:0] cos_value[0:LANES-1];
  wire [HK_OBS_TAB_W-1:0] sin_value[0:LANES-1];
  reg [HK_OBS_TAB_W-1:0] cos_s2[0:LANES-1];
  reg [HK_OBS_TAB_W-1:0] sin_s2[0:LANES-1];
  reg [LANES-1:0] neg_i_s2;
  reg [LANES-1:0] neg_q_s2;
  reg first_s2;

  genvar index;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_lane
      wire odd_quadrant = phase_s1[index][HK_OBS_TAB_AW];
      wire [HK_OBS_TAB_AW-1:0] step = phase_s1[index][HK_OBS_TAB_AW-1:0];

      hk_obs_table u_cos (
          .table_addr (odd_quadrant ? ~step : step),
          .table_value(cos_value[index])
      );

      hk_obs_table u_sin (
          .table_addr (odd_quadrant ? step : ~step),
          .table_value(sin_value[index])
      );
    end
  endgenerate

  // vI = y C, vQ = -y S, with C negative in quadrants 1 and 2 and S in 2 and 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        cos_s2[lane] <= {HK_OBS_TAB_W{1'b0}};
        sin_s2[lane] <= {HK_OBS_TAB_W{1'b0}};
      end
      neg_i_s2 <= {LANES{1'b0}};
      neg_q_s2 <= {LANES{1'b0}};
      first_s2 <= 1'b0;
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        cos_s2[lane] <= cos_value[lane];
        sin_s2[lane] <= sin_value[lane];
        neg_i_s2[lane] <= (phase_s1[lane][HK_OBS_PHASE_BITS-1] ^
                           phase_s1[lane][HK_OBS_PHASE_BITS-2]) ^ ~dec_s1[lane];
        neg_q_s2[lane] <= phase_s1[lane][HK_OBS_PHASE_BITS-1] ^ dec_s1[lane];
      end
      first_s2 <= first_s1;
    end
  end

  // Signed mixer output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_i <= {LANES * HK_OBS_MIX_W{1'b0}};
      mix_q <= {LANES * HK_OBS_MIX_W{1'b0}};
      mix_first <= 1'b0;
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        mix_i[lane*HK_OBS_MIX_W+:HK_OBS_MIX_W] <= neg_i_s2[lane] ?
            -{1'b0, cos_s2[lane]} : {1'b0, cos_s2[lane]};
        mix_q[lane*HK_OBS_MIX_W+:HK_OBS_MIX_W] <= neg_q_s2[lane] ?
            -{1'b0, sin_s2[lane]} : {1'b0, sin_s2[lane]};
      end
      mix_first <= first_s2;
    end
  end

endmodule
