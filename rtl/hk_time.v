// Timebase and sync load
//
// We count t_out in steps of LANES samples and keep the command and ingress
// stage times as their own counters, so no consumer sees an adder in front of
// them. An armed sync pulse captures SYNC_LOAD, and the three cycles before the
// load prepare the three load values in halves so no 64-bit add sits in one
// cycle. Pulses while a load is on its way are reported as unarmed.
module hk_time (
    clk,
    rst_n,
    sync_in,
    reg_sync_arm,
    reg_sync_load,
    time_out,
    time_out_next,
    time_cmd,
    time_ing,
    time_restart_early,
    time_arm_clear,
    time_sync_unarmed
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, most names belong to other units
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Samples per cycle
  parameter integer LANES = HK_LANES;

  localparam integer HALF_W = HK_TIME_W / 2;
  localparam integer PAD_W = HK_TIME_W - 32;
  localparam [HK_TIME_W-1:0] TIME_STEP = {{PAD_W{1'b0}}, LANES};
  localparam [HK_TIME_W-1:0] CMD_AHEAD = {{PAD_W{1'b0}}, LANES * HK_D_CMD};
  localparam [HK_TIME_W-1:0] ING_AHEAD = {{PAD_W{1'b0}}, LANES * HK_D_ING};
  localparam [HALF_W-1:0] CMD_AHEAD_LO = CMD_AHEAD[HALF_W-1:0];
  localparam [HALF_W-1:0] ING_AHEAD_LO = ING_AHEAD[HALF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sync_in;
  input wire reg_sync_arm;
  input wire [HK_TIME_W-1:0] reg_sync_load;
  output reg [HK_TIME_W-1:0] time_out;
  output wire [HK_TIME_W-1:0] time_out_next;
  output reg [HK_TIME_W-1:0] time_cmd;
  output reg [HK_TIME_W-1:0] time_ing;
  output wire time_restart_early;
  output wire time_arm_clear;
  output wire time_sync_unarmed;

  // Sync sampling
  // Both sample flops reset high, so a sync_in that is already high when
  // reset ends is not taken as a pulse. A pulse needs a low sample first.
  reg  sync_sample;
  reg  sync_sample_d1;
  reg  load_s1;
  reg  load_s2;
  reg  load_s3;
  wire time_restart = load_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_sample    <= 1'b1;
      sync_sample_d1 <= 1'b1;
    end else begin
      sync_sample    <= sync_in;
      sync_sample_d1 <= sync_sample;
    end
  end

  wire sync_pulse = sync_sample & ~sync_sample_d1;
  wire load_busy = load_s1 | load_s2 | load_s3;
  wire sync_take = sync_pulse & reg_sync_arm & ~load_busy;

  assign time_arm_clear     = sync_take;
  assign time_sync_unarmed  = sync_pulse & ~sync_take;
  assign time_restart_early = load_s2;

  // Load countdown
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_s1 <= 1'b0;
      load_s2 <= 1'b0;
      load_s3 <= 1'b0;
    end else begin
      load_s1 <= sync_take;
      load_s2 <= load_s1;
      load_s3 <= load_s2;
    end
  end

  // Load values, low halves then high halves
  reg [HK_TIME_W-1:0] load_out_s1;
  reg [HK_TIME_W-1:0] load_out_s2;
  reg [HK_TIME_W-1:0] load_out_s3;
  reg [HALF_W-1:0] load_cmd_lo_s2;
  reg [HALF_W-1:0] load_ing_lo_s2;
  reg load_cmd_carry_s2;
  reg load_ing_carry_s2;
  reg [HK_TIME_W-1:0] load_cmd_s3;
  reg [HK_TIME_W-1:0] load_ing_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_out_s1       <= {HK_TIME_W{1'b0}};
      load_out_s2       <= {HK_TIME_W{1'b0}};
      load_out_s3       <= {HK_TIME_W{1'b0}};
      load_cmd_lo_s2    <= {HALF_W{1'b0}};
      load_ing_lo_s2    <= {HALF_W{1'b0}};
      load_cmd_carry_s2 <= 1'b0;
      load_ing_carry_s2 <= 1'b0;
      load_cmd_s3       <= {HK_TIME_W{1'b0}};
      load_ing_s3       <= {HK_TIME_W{1'b0}};
    end else begin
      if (sync_take) load_out_s1 <= reg_sync_load;
      load_out_s2 <= load_out_s1;
      load_out_s3 <= load_out_s2;
      {load_cmd_carry_s2, load_cmd_lo_s2} <= {1'b0, load_out_s1[HALF_W-1:0]} + {1'b0, CMD_AHEAD_LO};
      {load_ing_carry_s2, load_ing_lo_s2} <= {1'b0, load_out_s1[HALF_W-1:0]} + {1'b0, ING_AHEAD_LO};
      load_cmd_s3 <= {
        load_out_s2[HK_TIME_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, load_cmd_carry_s2}, load_cmd_lo_s2
      };
      load_ing_s3 <= {
        load_out_s2[HK_TIME_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, load_ing_carry_s2}, load_ing_lo_s2
      };
    end
  end

  // Counters
  assign time_out_next = time_restart ? load_out_s3 : time_out + TIME_STEP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_out <= {HK_TIME_W{1'b0}};
      time_cmd <= CMD_AHEAD;
      time_ing <= ING_AHEAD;
    end else begin
      time_out <= time_out_next;
      time_cmd <= time_restart ? load_cmd_s3 : time_cmd + TIME_STEP;
      time_ing <= time_restart ? load_ing_s3 : time_ing + TIME_STEP;
    end
  end

endmodule
