// One observation channel: LO and mixer, CIC for I and Q, power accumulator.
// A start marks the next block at the decision register, and the mark travels
// with the data so that every stage forgets its history when it passes. The
// end of a measurement is counted from the start, independent of the data
// pipeline, and the result is taken from the accumulator at that cycle. The
// setup is held from the start, so software may rewrite it meanwhile.
module hk_obs_chan (
    clk,
    rst_n,
    qz_dec,
    time_restart,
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
  localparam integer SPAN_EXTRA_INT = HK_OBS_LAT - 1;
  localparam integer BLOCKS_EXTRA_INT = HK_OBS_SKIP + 1;
  localparam [HK_OBS_RATIO_W-1:0] LANE_LOG2 = LANE_LOG2_INT[HK_OBS_RATIO_W-1:0];
  localparam [HK_OBS_COUNT_W-1:0] SPAN_EXTRA = SPAN_EXTRA_INT[HK_OBS_COUNT_W-1:0];
  localparam [HK_OBS_LENGTH_W:0] BLOCKS_EXTRA = BLOCKS_EXTRA_INT[HK_OBS_LENGTH_W:0];

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] qz_dec;
  input wire time_restart;
  input wire chan_start;
  input wire [HK_OBS_FTW_W-1:0] chan_ftw;
  input wire [HK_OBS_RATIO_W-1:0] chan_ratio_log2;
  input wire [HK_OBS_LENGTH_W-1:0] chan_length;
  output reg chan_busy;
  output reg chan_done;
  output reg chan_aborted;
  output wire chan_end;
  output reg [HK_OBS_POWER_W-1:0] chan_power;

  // Setup of the running measurement
  reg [HK_OBS_FTW_W-1:0] run_ftw_q;
  reg [HK_OBS_RATIO_W-1:0] run_ratio_q;
  reg [HK_OBS_LENGTH_W-1:0] run_length_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_ftw_q <= {HK_OBS_FTW_W{1'b0}};
      run_ratio_q <= HK_OBS_RATIO_RESET;
      run_length_q <= {HK_OBS_LENGTH_W{1'b0}};
    end else if (chan_start) begin
      run_ftw_q <= chan_ftw;
      run_ratio_q <= chan_ratio_log2;
      run_length_q <= chan_length;
    end
  end

  // Straight from the registers in the start cycle
  wire [HK_OBS_FTW_W-1:0] run_ftw = chan_start ? chan_ftw : run_ftw_q;
  wire [HK_OBS_RATIO_W-1:0] run_ratio = chan_start ? chan_ratio_log2 : run_ratio_q;
  wire [HK_OBS_LENGTH_W-1:0] run_length = chan_start ? chan_length : run_length_q;

  // Mixer
  wire [LANES*HK_OBS_MIX_W-1:0] mix_i;
  wire [LANES*HK_OBS_MIX_W-1:0] mix_q;
  wire mix_first;

  hk_obs_mix #(
      .LANES(LANES)
  ) u_mix (
      .clk      (clk),
      .rst_n    (rst_n),
      .mix_start(chan_start),
      .mix_ftw  (run_ftw),
      .qz_dec   (qz_dec),
      .mix_i    (mix_i),
      .mix_q    (mix_q),
      .mix_first(mix_first)
  );

  // CIC of ratio LANES
  wire [PRESUM_W-1:0] presum_i;
  wire [PRESUM_W-1:0] presum_q;
  wire presum_first;
  // The Q marks run in step with the I marks, which drive the control
  /* verilator lint_off UNUSEDSIGNAL */
  wire presum_first_q;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_obs_presum #(
      .LANES(LANES),
      .IN_W (HK_OBS_MIX_W),
      .OUT_W(PRESUM_W)
  ) u_presum_i (
      .clk             (clk),
      .rst_n           (rst_n),
      .presum_in       (mix_i),
      .presum_in_first (mix_first),
      .presum_out      (presum_i),
      .presum_out_first(presum_first)
  );

  hk_obs_presum #(
      .LANES(LANES),
      .IN_W (HK_OBS_MIX_W),
      .OUT_W(PRESUM_W)
  ) u_presum_q (
      .clk             (clk),
      .rst_n           (rst_n),
      .presum_in       (mix_q),
      .presum_in_first (mix_first),
      .presum_out      (presum_q),
      .presum_out_first(presum_first_q)
  );

  // Rest of the CIC and normalization
  wire [HK_OBS_U_W-1:0] u_i;
  wire [HK_OBS_U_W-1:0] u_q;
  wire u_valid;
  wire u_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire u_valid_q;
  wire u_first_q;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_obs_cic #(
      .LANES(LANES),
      .IN_W (PRESUM_W)
  ) u_cic_i (
      .clk           (clk),
      .rst_n         (rst_n),
      .cic_in        (presum_i),
      .cic_in_first  (presum_first),
      .cic_ratio_log2(run_ratio),
      .cic_u         (u_i),
      .cic_valid     (u_valid),
      .cic_first     (u_first)
  );

  hk_obs_cic #(
      .LANES(LANES),
      .IN_W (PRESUM_W)
  ) u_cic_q (
      .clk           (clk),
      .rst_n         (rst_n),
      .cic_in        (presum_q),
      .cic_in_first  (presum_first_q),
      .cic_ratio_log2(run_ratio),
      .cic_u         (u_q),
      .cic_valid     (u_valid_q),
      .cic_first     (u_first_q)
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
      .power_start  (chan_start),
      .power_length (run_length),
      .power_i      (u_i),
      .power_q      (u_q),
      .power_valid  (u_valid),
      .power_first  (u_first),
      .power_sum    (power_sum),
      .power_settled(power_settled)
  );

  // Span of a measurement in cycles, minus one: (L + 4) R / LANES + LAT - 1
  wire [HK_OBS_LENGTH_W:0] blocks = {1'b0, chan_length} + BLOCKS_EXTRA;
  wire [HK_OBS_RATIO_W-1:0] block_shift = chan_ratio_log2 - LANE_LOG2;
  wire [HK_OBS_COUNT_W-1:0] blocks_wide = {{(HK_OBS_COUNT_W - HK_OBS_LENGTH_W - 1) {1'b0}}, blocks};
  wire [HK_OBS_COUNT_W-1:0] span = (blocks_wide << block_shift) + SPAN_EXTRA;

  // Busy, done and aborted
  reg [HK_OBS_COUNT_W-1:0] count;
  wire count_zero = (count == {HK_OBS_COUNT_W{1'b0}});

  assign chan_end = chan_busy & count_zero & ~chan_start & ~time_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_busy <= 1'b0;
      chan_done <= 1'b0;
      chan_aborted <= 1'b0;
      count <= {HK_OBS_COUNT_W{1'b0}};
      chan_power <= {HK_OBS_POWER_W{1'b0}};
    end else if (chan_start) begin
      chan_busy <= 1'b1;
      chan_done <= 1'b0;
      chan_aborted <= 1'b0;
      count <= span;
    end else if (chan_busy & time_restart) begin
      chan_busy <= 1'b0;
      chan_aborted <= 1'b1;
    end else if (chan_end) begin
      chan_busy  <= 1'b0;
      chan_done  <= 1'b1;
      chan_power <= power_sum;
    end else if (chan_busy) begin
      count <= count - 1'b1;
    end
  end

endmodule
