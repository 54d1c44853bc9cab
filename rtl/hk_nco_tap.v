// Retune and gain taps of the NCO, with the lane words and gains of the block.
// A tap changes its lane and the later lanes of the block, and every later
// block. A copy of each setting follows the samples to the lane port, so a sync
// load can return to the settings in effect there and undo a command whose
// sample had not yet left. The taps arrive one cycle early and the lane words
// and gains are registered, so the mixer and the phase adders start at a flop.
module hk_nco_tap (
    clk,
    rst_n,
    time_restart,
    seq_rt_valid_next,
    seq_rt_lane_next,
    seq_rt_ftw_next,
    seq_rt_pword_next,
    seq_rt_preset_next,
    seq_gain_valid_next,
    seq_gain_lane_next,
    seq_gain_value_next,
    lane_word,
    lane_gain,
    preset_valid,
    preset_lane,
    preset_pword,
    restart_advance
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input wire seq_rt_valid_next;
  input wire [HK_LANE_W-1:0] seq_rt_lane_next;
  input wire [HK_FTW_W-1:0] seq_rt_ftw_next;
  input wire [HK_PWORD_W-1:0] seq_rt_pword_next;
  input wire seq_rt_preset_next;
  input wire seq_gain_valid_next;
  input wire [HK_LANE_W-1:0] seq_gain_lane_next;
  input wire [HK_GAIN_W-1:0] seq_gain_value_next;
  output reg [HK_LANES*HK_FTW_W-1:0] lane_word;
  output reg [HK_LANES*HK_GAIN_W-1:0] lane_gain;
  output wire preset_valid;
  output wire [HK_LANE_W-1:0] preset_lane;
  output wire [HK_PWORD_W-1:0] preset_pword;
  output wire [HK_PHASE_W-1:0] restart_advance;

  localparam integer COUNT_W = 4;
  localparam integer PORT_COUNT_INT = HK_NCO_PORT_DELAY - 2;
  localparam [COUNT_W-1:0] PORT_COUNT = PORT_COUNT_INT[COUNT_W-1:0];

  reg rt_valid_q;
  reg [HK_LANE_W-1:0] rt_lane_q;
  reg [HK_FTW_W-1:0] rt_ftw_q;
  reg [HK_PWORD_W-1:0] rt_pword_q;
  reg rt_preset_q;
  reg gain_valid_q;
  reg [HK_GAIN_W-1:0] gain_value_q;
  reg [HK_FTW_W-1:0] word_cmd;
  reg [HK_FTW_W-1:0] word_cmd_next;
  reg [HK_FTW_W-1:0] word_port;
  reg [HK_FTW_W-1:0] word_pending;
  reg [HK_PHASE_W-1:0] pending_times56;
  reg [HK_PHASE_W-1:0] pending_advance;
  reg [HK_PHASE_W-1:0] port_advance;
  reg word_pending_valid;
  reg [COUNT_W-1:0] word_count;
  reg [HK_GAIN_W-1:0] gain_cmd;
  reg [HK_GAIN_W-1:0] gain_cmd_next;
  reg [HK_GAIN_W-1:0] gain_port;
  reg [HK_GAIN_W-1:0] gain_pending;
  reg gain_pending_valid;
  reg [COUNT_W-1:0] gain_count;
  reg [HK_LANES*HK_FTW_W-1:0] lane_word_next;
  reg [HK_LANES*HK_GAIN_W-1:0] lane_gain_next;
  integer lane;

  // Taps of this cycle
  // The restart of this cycle is not applied to them. The settings they reach
  // are loaded by time_restart first, and the phase stages they reach only
  // meet samples that the mixers drop after a load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q   <= 1'b0;
      rt_lane_q    <= 0;
      rt_ftw_q     <= 0;
      rt_pword_q   <= 0;
      rt_preset_q  <= 1'b0;
      gain_valid_q <= 1'b0;
      gain_value_q <= 0;
    end else begin
      rt_valid_q   <= seq_rt_valid_next;
      rt_lane_q    <= seq_rt_lane_next;
      rt_ftw_q     <= seq_rt_ftw_next;
      rt_pword_q   <= seq_rt_pword_next;
      rt_preset_q  <= seq_rt_preset_next;
      gain_valid_q <= seq_gain_valid_next;
      gain_value_q <= seq_gain_value_next;
    end
  end

  // Phase reset of the retune tap
  assign preset_valid = rt_valid_q & rt_preset_q;
  assign preset_lane  = rt_lane_q;
  assign preset_pword = rt_pword_q;

  // Settings of the next block at the command stage
  always @(*) begin
    if (time_restart) word_cmd_next = word_port;
    else if (rt_valid_q) word_cmd_next = rt_ftw_q;
    else word_cmd_next = word_cmd;
    if (time_restart) gain_cmd_next = gain_port;
    else if (gain_valid_q) gain_cmd_next = gain_value_q;
    else gain_cmd_next = gain_cmd;

    for (lane = 0; lane < HK_LANES; lane = lane + 1) begin
      if (seq_rt_valid_next && lane[HK_LANE_W-1:0] >= seq_rt_lane_next)
        lane_word_next[lane*HK_FTW_W+:HK_FTW_W] = seq_rt_ftw_next;
      else lane_word_next[lane*HK_FTW_W+:HK_FTW_W] = word_cmd_next;
      if (seq_gain_valid_next && lane[HK_LANE_W-1:0] >= seq_gain_lane_next)
        lane_gain_next[lane*HK_GAIN_W+:HK_GAIN_W] = seq_gain_value_next;
      else lane_gain_next[lane*HK_GAIN_W+:HK_GAIN_W] = gain_cmd_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_word <= 0;
      lane_gain <= 0;
    end else begin
      lane_word <= lane_word_next;
      lane_gain <= lane_gain_next;
    end
  end

  // Word, with its copy at the lane port
  // A command reaches the lane port HK_NCO_PORT_DELAY cycles after its tap. A
  // load drops a pending copy, because its sample has not left yet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_cmd <= 0;
      word_port <= 0;
      word_pending <= 0;
      word_pending_valid <= 1'b0;
      word_count <= 0;
    end else if (time_restart) begin
      word_cmd <= word_port;
      word_pending_valid <= 1'b0;
      word_count <= 0;
    end else if (rt_valid_q) begin
      word_cmd <= rt_ftw_q;
      word_pending <= rt_ftw_q;
      word_pending_valid <= 1'b1;
      word_count <= PORT_COUNT;
    end else if (word_pending_valid) begin
      if (word_count == 0) begin
        word_port <= word_pending;
        word_pending_valid <= 1'b0;
      end else begin
        word_count <= word_count - 1'b1;
      end
    end
  end

  // 55 times the pending word, ready long before the copy is committed, so
  // that the preload after a load is a single add
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_times56 <= 0;
      pending_advance <= 0;
      port_advance <= 0;
    end else begin
      pending_times56 <= (word_pending << HK_NCO_PRELOAD_LOG2_HI)
          - (word_pending << HK_NCO_PRELOAD_LOG2_LO);
      pending_advance <= pending_times56 - word_pending;
      if (!time_restart && !rt_valid_q && word_pending_valid && word_count == 0)
        port_advance <= pending_advance;
    end
  end

  assign restart_advance = port_advance;

  // Gain, the same way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_cmd <= 0;
      gain_port <= 0;
      gain_pending <= 0;
      gain_pending_valid <= 1'b0;
      gain_count <= 0;
    end else if (time_restart) begin
      gain_cmd <= gain_port;
      gain_pending_valid <= 1'b0;
      gain_count <= 0;
    end else if (gain_valid_q) begin
      gain_cmd <= gain_value_q;
      gain_pending <= gain_value_q;
      gain_pending_valid <= 1'b1;
      gain_count <= PORT_COUNT;
    end else if (gain_pending_valid) begin
      if (gain_count == 0) begin
        gain_port <= gain_pending;
        gain_pending_valid <= 1'b0;
      end else begin
        gain_count <= gain_count - 1'b1;
      end
    end
  end

endmodule
