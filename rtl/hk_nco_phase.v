// NCO phase of the four lanes of a block.
// The first stage adds lane words in pairs and the second adds the previous
// block's last phase, so no cycle holds more than one carry chain. A phase
// reset cuts the running sum at its lane. After a sync load the running phase
// is preloaded so that sample V has NCO_PHASE0.
module hk_nco_phase (
    clk,
    rst_n,
    time_restart,
    lane_word,
    preset_valid,
    preset_lane,
    preset_pword,
    restart_advance,
    reg_nco_phase0,
    nco_phase
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input wire [HK_LANES*HK_FTW_W-1:0] lane_word;
  input wire preset_valid;
  input wire [HK_LANE_W-1:0] preset_lane;
  input wire [HK_PWORD_W-1:0] preset_pword;
  input wire [HK_PHASE_W-1:0] restart_advance;
  input wire [HK_PHASE_W-1:0] reg_nco_phase0;
  output reg [HK_LANES*HK_PHASE_W-1:0] nco_phase;

  localparam [HK_LANE_W-1:0] LANE1 = 1;
  localparam [HK_LANE_W-1:0] LANE2 = 2;
  localparam [HK_LANE_W-1:0] LANE3 = 3;

  reg [HK_FTW_W-1:0] word[0:HK_LANES-1];
  reg [HK_PHASE_W-1:0] pair_s1[0:HK_LANES-1];
  reg preset_s1;
  reg [HK_LANE_W-1:0] lane_s1;
  reg [HK_PHASE_W-1:0] start_s1;
  reg [HK_PHASE_W-1:0] base;
  reg [HK_PHASE_W-1:0] phase0_r;
  reg [HK_PHASE_W-1:0] advance_r;
  reg restart_d1;
  reg [HK_PHASE_W-1:0] origin[0:HK_LANES-1];
  reg [HK_PHASE_W-1:0] link2;
  reg [HK_PHASE_W-1:0] link3;
  wire [HK_PHASE_W-1:0] phase0;
  wire [HK_PHASE_W-1:0] phase1;
  wire [HK_PHASE_W-1:0] phase2;
  wire [HK_PHASE_W-1:0] phase3;
  integer lane;
  integer clear;

  // Lane words, the word of a reset lane is dropped
  always @(*) begin
    for (lane = 0; lane < HK_LANES; lane = lane + 1) begin
      if (preset_valid && preset_lane == lane[HK_LANE_W-1:0]) word[lane] = 0;
      else word[lane] = lane_word[lane*HK_FTW_W+:HK_FTW_W];
    end
  end

  // Pair sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (clear = 0; clear < HK_LANES; clear = clear + 1) pair_s1[clear] <= 0;
      preset_s1 <= 1'b0;
      lane_s1   <= 0;
      start_s1  <= 0;
    end else begin
      pair_s1[0] <= word[0];
      pair_s1[1] <= (preset_valid && preset_lane == LANE1) ? word[1] : word[0] + word[1];
      pair_s1[2] <= word[2];
      pair_s1[3] <= (preset_valid && preset_lane == LANE3) ? word[3] : word[2] + word[3];
      preset_s1 <= preset_valid;
      lane_s1 <= preset_lane;
      start_s1 <= {preset_pword, {(HK_PHASE_W - HK_PWORD_W) {1'b0}}};
    end
  end

  // Lanes at or after a reset start from PW << 16, the others from the
  // last phase of the previous block
  always @(*) begin
    for (lane = 0; lane < HK_LANES; lane = lane + 1) begin
      if (preset_s1 && lane[HK_LANE_W-1:0] >= lane_s1) origin[lane] = start_s1;
      else origin[lane] = base;
    end
    link2 = (preset_s1 && lane_s1 == LANE2) ? 0 : pair_s1[1];
    link3 = (preset_s1 && lane_s1 >= LANE2) ? 0 : pair_s1[1];
  end

  assign phase0 = origin[0] + pair_s1[0];
  assign phase1 = origin[1] + pair_s1[1];
  assign phase2 = origin[2] + link2 + pair_s1[2];
  assign phase3 = origin[3] + link3 + pair_s1[3];

  // Lane phases and the running phase
  // The lane phases are not cleared at a load. Those of the load cycle and the
  // cycle after it meet only samples from before the load, which the mixers drop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= 0;
      base <= 0;
    end else begin
      nco_phase <= {phase3, phase2, phase1, phase0};
      if (restart_d1) base <= phase0_r + advance_r;
      else base <= phase3;
    end
  end

  // Sync preload, phase(V + 55) = NCO_PHASE0 + 55 w
  // Both operands are only registered here, so the add sees no input delay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase0_r   <= 0;
      advance_r  <= 0;
      restart_d1 <= 1'b0;
    end else begin
      restart_d1 <= time_restart;
      if (time_restart) begin
        phase0_r  <= reg_nco_phase0;
        advance_r <= restart_advance;
      end
    end
  end

endmodule
