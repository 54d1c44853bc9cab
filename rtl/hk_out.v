// Output formatter at the lane port.
// The decisions of the block at D = 1 are registered onto out_lane. A muted
// sample t carries bit (t mod 4) of MUTE_PATTERN, which is bit k of lane k when
// four lanes make a block. A mute tap switches the state from its own lane on,
// and the three blocks that start at a sync load carry the pattern. out_marker
// flags every cycle whose t_out is a multiple of 2^MARKER.LOG2.
module hk_out (
    clk,
    rst_n,
    qz_dec,
    seq_mute_valid,
    seq_mute_lane,
    seq_mute_on,
    reg_mute_pattern,
    reg_marker_log2,
    time_out_next,
    time_restart_early,
    out_lane,
    out_marker,
    out_muted
);

  // Shared tables, most entries are for other units
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Samples per cycle, a power of two
  parameter integer LANES = HK_LANES;

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer PHASE_W = 2;
  localparam integer MARK_W = 31;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_BLOCKS = HK_SYNC_MUTE_BLOCKS[HOLD_W-1:0] - 1'b1;
  localparam [LANES-1:0] LANE_RESET = HK_MUTE_PATTERN_RESET[LANES-1:0];

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] qz_dec;
  input wire seq_mute_valid;
  input wire [LANE_W-1:0] seq_mute_lane;
  input wire seq_mute_on;
  input wire [HK_PATTERN_W-1:0] reg_mute_pattern;
  input wire [HK_MARKER_W-1:0] reg_marker_log2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Markers need only the bits below the longest period
  input wire [HK_TIME_W-1:0] time_out_next;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire time_restart_early;
  output reg [LANES-1:0] out_lane;
  output wire out_marker;
  output reg out_muted;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  reg mute_q;
  reg [HOLD_W-1:0] hold_q;

  // Per-lane mute and pattern of the block at D = 1
  reg [LANES-1:0] lane_mute;
  reg [LANES-1:0] lane_pattern;
  reg [PHASE_W-1:0] pattern_bit;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (seq_mute_valid && lane >= seq_mute_lane) begin
        lane_mute[lane] = seq_mute_on;
      end else begin
        lane_mute[lane] = mute_q;
      end
      pattern_bit = time_out_next[PHASE_W-1:0] + lane[PHASE_W-1:0];
      lane_pattern[lane] = reg_mute_pattern[pattern_bit];
    end
  end

  // Restart hold covers the load cycle and the two after it
  wire force_pattern = time_restart | (hold_q != {HOLD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {HOLD_W{1'b0}};
    end else if (time_restart) begin
      hold_q <= HOLD_BLOCKS;
    end else if (hold_q != {HOLD_W{1'b0}}) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // Mute state
  // The tap in the time_restart cycle belongs to a block that never reaches
  // the lane port, so it is dropped and the state at the port is kept.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mute_q <= 1'b1;
    end else if (!time_restart) begin
      mute_q <= lane_mute[LANES-1];
    end
  end

  // Lane port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane  <= LANE_RESET;
      out_muted <= 1'b1;
    end else if (force_pattern) begin
      out_lane  <= lane_pattern;
      out_muted <= 1'b1;
    end else begin
      out_lane  <= (qz_dec & ~lane_mute) | (lane_pattern & lane_mute);
      out_muted <= lane_mute[LANES-1];
    end
  end

  // Frame marker
  // The flop resets high because the first cycle after reset has t_out = 0,
  // and the pin is gated with rst_n to stay low while in reset.
  reg marker_q;
  reg [MARK_W-1:0] mark_mask;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < MARK_W; bit_index = bit_index + 1) begin
      mark_mask[bit_index] = (bit_index < reg_marker_log2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= 1'b1;
    end else begin
      marker_q <= ~|(time_out_next[MARK_W-1:0] & mark_mask);
    end
  end

  assign out_marker = marker_q & rst_n;

endmodule
