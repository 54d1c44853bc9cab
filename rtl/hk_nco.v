// NCO with gain and upconverter for the block at D = 14.
// Retune and gain taps change their lane and the later lanes of the block, and
// every later block. A copy of each setting follows the samples to the lane
// port, so a sync load can return to the settings in effect there and undo a
// command whose sample had not yet left.
module hk_nco (
    clk,
    rst_n,
    int_i,
    int_q,
    seq_rt_valid,
    seq_rt_lane,
    seq_rt_ftw,
    seq_rt_pword,
    seq_rt_preset,
    seq_gain_valid,
    seq_gain_lane,
    seq_gain_value,
    reg_nco_phase0,
    time_restart,
    nco_x
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [HK_LANES*HK_INT_W-1:0] int_i;
  input wire [HK_LANES*HK_INT_W-1:0] int_q;
  input wire seq_rt_valid;
  input wire [HK_LANE_W-1:0] seq_rt_lane;
  input wire [HK_FTW_W-1:0] seq_rt_ftw;
  input wire [HK_PWORD_W-1:0] seq_rt_pword;
  input wire seq_rt_preset;
  input wire seq_gain_valid;
  input wire [HK_LANE_W-1:0] seq_gain_lane;
  input wire [HK_GAIN_W-1:0] seq_gain_value;
  input wire [HK_PHASE_W-1:0] reg_nco_phase0;
  input wire time_restart;
  output wire [HK_LANES*HK_X_W-1:0] nco_x;

  localparam integer COUNT_W = 4;
  localparam integer PORT_COUNT_INT = HK_NCO_PORT_DELAY - 2;
  localparam [COUNT_W-1:0] PORT_COUNT = PORT_COUNT_INT[COUNT_W-1:0];

  reg [HK_FTW_W-1:0] word_cmd;
  reg [HK_FTW_W-1:0] word_port;
  reg [HK_FTW_W-1:0] word_pending;
  reg [HK_PHASE_W-1:0] pending_times56;
  reg [HK_PHASE_W-1:0] pending_advance;
  reg [HK_PHASE_W-1:0] port_advance;
  reg word_pending_valid;
  reg [COUNT_W-1:0] word_count;
  reg [HK_GAIN_W-1:0] gain_cmd;
  reg [HK_GAIN_W-1:0] gain_port;
  reg [HK_GAIN_W-1:0] gain_pending;
  reg gain_pending_valid;
  reg [COUNT_W-1:0] gain_count;
  reg [HK_LANES*HK_FTW_W-1:0] lane_word;
  reg [HK_LANES*HK_GAIN_W-1:0] lane_gain;
  wire [HK_LANES*HK_PHASE_W-1:0] lane_phase;
  integer lane;

  // Settings of the block at the command stage
  always @(*) begin
    for (lane = 0; lane < HK_LANES; lane = lane + 1) begin
      if (seq_rt_valid && lane[HK_LANE_W-1:0] >= seq_rt_lane)
        lane_word[lane*HK_FTW_W+:HK_FTW_W] = seq_rt_ftw;
      else lane_word[lane*HK_FTW_W+:HK_FTW_W] = word_cmd;
      if (seq_gain_valid && lane[HK_LANE_W-1:0] >= seq_gain_lane)
        lane_gain[lane*HK_GAIN_W+:HK_GAIN_W] = seq_gain_value;
      else lane_gain[lane*HK_GAIN_W+:HK_GAIN_W] = gain_cmd;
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
    end else if (seq_rt_valid) begin
      word_cmd <= seq_rt_ftw;
      word_pending <= seq_rt_ftw;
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
      if (!time_restart && !seq_rt_valid && word_pending_valid && word_count == 0)
        port_advance <= pending_advance;
    end
  end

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
    end else if (seq_gain_valid) begin
      gain_cmd <= seq_gain_value;
      gain_pending <= seq_gain_value;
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

  hk_nco_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_restart   (time_restart),
      .lane_word      (lane_word),
      .preset_valid   (seq_rt_valid & seq_rt_preset),
      .preset_lane    (seq_rt_lane),
      .preset_pword   (seq_rt_pword),
      .restart_advance(port_advance),
      .reg_nco_phase0 (reg_nco_phase0),
      .nco_phase      (lane_phase)
  );

  genvar index;
  generate
    for (index = 0; index < HK_LANES; index = index + 1) begin : g_lane
      hk_nco_mix u_mix (
          .clk         (clk),
          .rst_n       (rst_n),
          .time_restart(time_restart),
          .lane_i      (int_i[index*HK_INT_W+:HK_INT_W]),
          .lane_q      (int_q[index*HK_INT_W+:HK_INT_W]),
          .lane_gain   (lane_gain[index*HK_GAIN_W+:HK_GAIN_W]),
          .lane_phase  (lane_phase[index*HK_PHASE_W+:HK_PHASE_W]),
          .lane_x      (nco_x[index*HK_X_W+:HK_X_W])
      );
    end
  endgenerate

endmodule
