// Restart and constant-set bookkeeping of the loop pipeline. Every depth from
// the x-term input down to the lane port keeps the set in effect before its
// block and the swap that block carries, so a swap toggles the set as it
// passes each stage. We also keep the restart lanes of the blocks at D = 3
// down to D = 1, from which the loop core registers its tree masks.
module hk_lf_seg (
    clk,
    rst_n,
    time_phase,
    time_restart_early,
    seq_swap_valid,
    seq_swap_lane,
    stab_restart,
    seg_set_d7,
    seg_sel_set,
    seg_sel_swap,
    seg_sel_lane,
    seg_sel_odd,
    seg_swap_d3,
    seg_lane_d3,
    seg_rv_d3,
    seg_rv_d2,
    seg_rv_d1,
    seg_set_d2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTHS = HK_D_XT;

  input wire clk;
  input wire rst_n;
  input wire time_phase;
  input wire time_restart_early;
  input wire seq_swap_valid;
  input wire [HK_LANE_W-1:0] seq_swap_lane;
  input wire stab_restart;
  output wire seg_set_d7;
  output wire seg_sel_set;
  output wire seg_sel_swap;
  output wire [HK_LANE_W-1:0] seg_sel_lane;
  output wire seg_sel_odd;
  output wire seg_swap_d3;
  output wire [HK_LANE_W-1:0] seg_lane_d3;
  output wire [HK_LANES-1:0] seg_rv_d3;
  output reg [HK_LANES-1:0] seg_rv_d2;
  output reg [HK_LANES-1:0] seg_rv_d1;
  output wire seg_set_d2;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  // Per depth, index 0 is the lane port
  reg [DEPTHS-1:0] set_pre;
  reg [DEPTHS-1:0] swap;
  // The lane is shifted down to the lane port with the rest, only to keep one shift register
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DEPTHS*HK_LANE_W-1:0] swap_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  reg load_d3;

  wire set_at_port = set_pre[HK_D_OUT] ^ swap[HK_D_OUT];
  wire [DEPTHS-1:0] set_post = set_pre ^ swap;

  // A load reverts every stage to the set at the lane port, undoing swaps in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_pre   <= {DEPTHS{1'b0}};
      swap      <= {DEPTHS{1'b0}};
      swap_lane <= {DEPTHS * HK_LANE_W{1'b0}};
    end else if (time_restart) begin
      set_pre   <= {DEPTHS{set_at_port}};
      swap      <= {DEPTHS{1'b0}};
      swap_lane <= {DEPTHS * HK_LANE_W{1'b0}};
    end else begin
      set_pre   <= {set_post[DEPTHS-1], set_pre[DEPTHS-1:1]};
      swap      <= {seq_swap_valid, swap[DEPTHS-1:1]};
      swap_lane <= {seq_swap_lane, swap_lane[DEPTHS*HK_LANE_W-1:HK_LANE_W]};
    end
  end

  assign seg_set_d7   = set_post[DEPTHS-1];

  // Selection for the next tree cycle (block now at D = 4)
  // The cycle after time_restart is the load cycle, whose tree block is odd
  // and starts from the reverted set without a swap.
  assign seg_sel_set  = time_restart ? set_at_port : set_pre[HK_D_DITH];
  assign seg_sel_swap = ~time_restart & swap[HK_D_DITH];
  assign seg_sel_lane = swap_lane[HK_D_DITH*HK_LANE_W+:HK_LANE_W];
  assign seg_sel_odd  = time_restart | time_phase;

  // Restart lanes of the block at D = 3
  // Reset and a load both restart at lane 0 of the block at D = 3 in the first cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_d3 <= 1'b1;
    else load_d3 <= time_restart;
  end

  wire [HK_LANES-1:0] swap_onehot = {{(HK_LANES - 1) {1'b0}}, 1'b1} << seg_lane_d3;

  assign seg_swap_d3 = swap[HK_D_TREE];
  assign seg_lane_d3 = swap_lane[HK_D_TREE*HK_LANE_W+:HK_LANE_W];
  assign seg_rv_d3 = (seg_swap_d3 ? swap_onehot : {HK_LANES{1'b0}}) |
      {{(HK_LANES - 1) {1'b0}}, stab_restart | load_d3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rv_d2 <= {HK_LANES{1'b0}};
      seg_rv_d1 <= {HK_LANES{1'b0}};
    end else if (time_restart) begin
      seg_rv_d2 <= {HK_LANES{1'b0}};
      seg_rv_d1 <= {HK_LANES{1'b0}};
    end else begin
      seg_rv_d2 <= seg_rv_d3;
      seg_rv_d1 <= seg_rv_d2;
    end
  end

  assign seg_set_d2 = set_pre[HK_D_BASE];

endmodule
