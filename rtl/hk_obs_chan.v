// One observation channel: LO and mixer, CIC for I and Q, power accumulator.
// A start marks the next block at the decision register, and the mark travels
// with the data so that every stage forgets its history when it passes. The
// end of a measurement is counted from the start, independent of the data
// pipeline, and the result is taken from the accumulator at that cycle. We
// register the start and a copy of the setup once and load the wide state from
// those a cycle later, so software may rewrite the setup from then on.
module hk_obs_chan (
    clk,
    rst_n,
    qz_dec,
    time_restart_early,
    chan_start,
    chan_ftw,
    chan_ratio_log2,
    chan_length,
    chan_busy,
    chan_done,
    chan_aborted,
    chan_end,
    chan_power
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer PRESUM_W = HK_OBS_MIX_W + HK_OBS_ORDER * $clog2(LANES);
  localparam integer LANE_LOG2_INT = $clog2(LANES);
  localparam integer SPAN_EXTRA_INT = HK_OBS_LAT - 2;
  localparam integer BLOCKS_EXTRA_INT = HK_OBS_SKIP + 1;
  localparam [HK_OBS_RATIO_W-1:0] LANE_LOG2 = LANE_LOG2_INT[HK_OBS_RATIO_W-1:0];
  localparam [HK_OBS_COUNT_W-1:0] SPAN_EXTRA = SPAN_EXTRA_INT[HK_OBS_COUNT_W-1:0];
  localparam [HK_OBS_LENGTH_W:0] BLOCKS_EXTRA = BLOCKS_EXTRA_INT[HK_OBS_LENGTH_W:0];

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] qz_dec;
  input wire time_restart_early;
  input wire chan_start;
  input wire [HK_OBS_FTW_W-1:0] chan_ftw;
  input wire [HK_OBS_RATIO_W-1:0] chan_ratio_log2;
  input wire [HK_OBS_LENGTH_W-1:0] chan_length;
  output reg chan_busy;
  output reg chan_done;
  output reg chan_aborted;
  output wire chan_end;
  output wire [HK_OBS_POWER_W-1:0] chan_power;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  // Start and setup one cycle later
  reg start_q;
  reg [HK_OBS_FTW_W-1:0] setup_ftw_q;
  reg [HK_OBS_RATIO_W-1:0] setup_ratio_q;
  reg [HK_OBS_LENGTH_W-1:0] setup_length_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      setup_ftw_q <= {HK_OBS_FTW_W{1'b0}};
      setup_ratio_q <= HK_OBS_RATIO_RESET;
      setup_length_q <= {HK_OBS_LENGTH_W{1'b0}};
    end else begin
      start_q <= chan_start;
      setup_ftw_q <= chan_ftw;
      setup_ratio_q <= chan_ratio_log2;
      setup_length_q <= chan_length;
    end
  end

  // Setup of the running measurement
  reg [HK_OBS_FTW_W-1:0] run_ftw_q;
  reg [HK_OBS_RATIO_W-1:0] run_ratio_q;
  reg [HK_OBS_LENGTH_W-1:0] run_length_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_ftw_q <= {HK_OBS_FTW_W{1'b0}};
      run_ratio_q <= HK_OBS_RATIO_RESET;
      run_length_q <= {HK_OBS_LENGTH_W{1'b0}};
    end else if (start_q) begin
      run_ftw_q <= setup_ftw_q;
      run_ratio_q <= setup_ratio_q;
      run_length_q <= setup_length_q;
    end
  end

  // Mixer
  wire [LANES*HK_OBS_MIX_W-1:0] mix_i;
  wire [LANES*HK_OBS_MIX_W-1:0] mix_q;
  wire mix_first;

  hk_obs_mix #(
      .LANES(LANES)
  ) u_mix (
      .clk        (clk),
      .rst_n      (rst_n),
      .mix_start  (start_q),
      .mix_ftw    (setup_ftw_q),
      .mix_run_ftw(run_ftw_q),
      .qz_dec     (qz_dec),
      .mix_i      (mix_i),
      .mix_q      (mix_q),
      .mix_first  (mix_first)
  );

  // CIC of ratio LANES
  wire [PRESUM_W-1:0] presum_i;
  wire [PRESUM_W-1:0] presum_q;
  wire presum_first;

  hk_obs_presum #(
      .LANES(LANES),
      .IN_W (HK_OBS_MIX_W),
      .OUT_W(PRESUM_W)
  ) u_presum (
      .clk             (clk),
      .rst_n           (rst_n),
      .presum_in_i     (mix_i),
      .presum_in_q     (mix_q),
      .presum_in_first (mix_first),
      .presum_out_i    (presum_i),
      .presum_out_q    (presum_q),
      .presum_out_first(presum_first)
  );

  // Rest of the CIC and normalization
  wire [HK_OBS_U_W-1:0] u_i;
  wire [HK_OBS_U_W-1:0] u_q;
  wire u_valid;
  wire u_first;

  hk_obs_cic #(
      .LANES(LANES),
      .IN_W (PRESUM_W)
  ) u_cic (
      .clk           (clk),
      .rst_n         (rst_n),
      .cic_in_i      (presum_i),
      .cic_in_q      (presum_q),
      .cic_in_first  (presum_first),
      .cic_ratio_log2(run_ratio_q),
      .cic_u_i       (u_i),
      .cic_u_q       (u_q),
      .cic_valid     (u_valid),
      .cic_first     (u_first)
  );

  // Power
  wire [HK_OBS_POWER_W-1:0] power_sum;
  // Read by the bound checker at the end of a measurement
  /* verilator lint_off UNUSEDSIGNAL */
  wire power_settled;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_obs_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_start  (start_q),
      .power_length (run_length_q),
      .power_i      (u_i),
      .power_q      (u_q),
      .power_valid  (u_valid),
      .power_first  (u_first),
      .power_sum    (power_sum),
      .power_settled(power_settled)
  );

  // Span of a measurement in cycles, minus two: (L + 4) R / LANES + LAT - 2
  wire [HK_OBS_LENGTH_W:0] blocks = {1'b0, setup_length_q} + BLOCKS_EXTRA;
  wire [HK_OBS_RATIO_W-1:0] block_shift = setup_ratio_q - LANE_LOG2;
  wire [HK_OBS_COUNT_W-1:0] blocks_wide = {{(HK_OBS_COUNT_W - HK_OBS_LENGTH_W - 1) {1'b0}}, blocks};
  wire [HK_OBS_COUNT_W-1:0] span = (blocks_wide << block_shift) + SPAN_EXTRA;

  // Cycles left, loaded one cycle after the start
  reg [HK_OBS_COUNT_W-1:0] count;
  wire count_zero = (count == {HK_OBS_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {HK_OBS_COUNT_W{1'b0}};
    end else if (start_q) begin
      count <= span;
    end else if (chan_busy & ~count_zero) begin
      count <= count - 1'b1;
    end
  end

  // Busy, done and aborted
  // The start drives only these few flops and the end gate, to keep it off a buffer tree.
  // In the cycle after a start the count still holds the previous measurement, so that
  // cycle never ends one.
  wire end_due = chan_busy & count_zero & ~start_q & ~time_restart;

  assign chan_end = end_due & ~chan_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_busy <= 1'b0;
      chan_done <= 1'b0;
      chan_aborted <= 1'b0;
    end else if (chan_start) begin
      chan_busy <= 1'b1;
      chan_done <= 1'b0;
      chan_aborted <= 1'b0;
    end else if (chan_busy & time_restart) begin
      chan_busy <= 1'b0;
      chan_aborted <= 1'b1;
    end else if (chan_end) begin
      chan_busy <= 1'b0;
      chan_done <= 1'b1;
    end
  end

  // Result in two slots
  // The sum goes into the idle slot whenever an end is due, and only the one-bit select
  // sees the start. A START in the end cycle leaves the select alone, so POWER keeps its
  // old value without the start gating all 64 enables.
  reg [HK_OBS_POWER_W-1:0] result_q[0:1];
  reg result_select;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q[0] <= {HK_OBS_POWER_W{1'b0}};
      result_q[1] <= {HK_OBS_POWER_W{1'b0}};
    end else if (end_due) begin
      result_q[~result_select] <= power_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_select <= 1'b0;
    end else if (chan_end) begin
      result_select <= ~result_select;
    end
  end

  assign chan_power = result_q[result_select];

endmodule
