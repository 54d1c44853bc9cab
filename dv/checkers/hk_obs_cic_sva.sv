// Bound assertions for the CIC of the I and Q components of one channel
module hk_obs_cic_sva #(
    parameter int LANES = 4
) (
    clk,
    rst_n,
    chan_start,
    chan_ratio_log2,
    chan_length,
    chan_busy,
    time_restart,
    cic_ratio_log2,
    last_first,
    pick,
    pick_first,
    window_valid,
    cic_u_i,
    cic_u_q,
    cic_valid
);

  `include "hk_obs_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic chan_start;
  input logic [HK_OBS_RATIO_W-1:0] chan_ratio_log2;
  input logic [HK_OBS_LENGTH_W-1:0] chan_length;
  input logic chan_busy;
  input logic time_restart;
  input logic [HK_OBS_RATIO_W-1:0] cic_ratio_log2;
  input logic last_first;
  input logic pick;
  input logic pick_first;
  input logic window_valid;
  input logic [HK_OBS_U_W-1:0] cic_u_i;
  input logic [HK_OBS_U_W-1:0] cic_u_q;
  input logic cic_valid;

  localparam int U_MAX = 32767 * (1 << HK_OBS_NORM_FRAC);
  localparam logic [HK_OBS_RATIO_W-1:0] LANE_LOG2 = HK_OBS_RATIO_W'($clog2(LANES));
  localparam int STARTS = 32;
  localparam int START_W = $clog2(STARTS);
  localparam int SAMPLES = 4;
  localparam int SAMPLE_W = $clog2(SAMPLES);

  // The split combs and the squarer need four cycles per decimated sample
  logic [2:0] pick_history;

  always @(posedge clk) begin
    pick_history <= rst_n ? {pick_history[1:0], pick} : 3'b000;
  end

  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_ratio_log2 >= HK_OBS_RATIO_MIN && cic_ratio_log2 <= HK_OBS_RATIO_MAX);
  a_pick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_history == 3'b000);

  // Measurements in start order. A START or a load ends the latest one early,
  // and its mark leaves the queue when it reaches the decimator.
  logic [63:0] cycle;
  logic [63:0] start_cycle[STARTS];
  logic [63:0] stop_cycle[STARTS];
  logic stopped[STARTS];
  logic [HK_OBS_RATIO_W-1:0] run_ratio[STARTS];
  logic [HK_OBS_LENGTH_W-1:0] run_length[STARTS];
  logic [START_W-1:0] start_wr;
  logic [START_W-1:0] start_rd;
  logic [START_W-1:0] marked;
  logic marked_valid;
  logic held;
  logic [31:0] index;

  wire [START_W-1:0] latest = start_wr - 1'b1;
  wire [START_W-1:0] starts_waiting = start_wr - start_rd;
  wire stop_latest = chan_start || (chan_busy && time_restart);

  // Measurement and index of a pick in this cycle
  wire [START_W-1:0] measurement = last_first ? start_rd : marked;
  wire measurement_valid = last_first || marked_valid;
  wire ratio_held = (last_first || held) && cic_ratio_log2 == run_ratio[measurement];
  wire [31:0] pick_index = pick_first ? 32'd0 : index + 1'b1;
  wire [63:0] pick_blocks = 64'(pick_index + 1'b1) << (run_ratio[measurement] - LANE_LOG2);
  wire [63:0] run_blocks = stop_cycle[measurement] - start_cycle[measurement];

  // Decimated sample k = 0 to L + 3 of the measurement. After an early end only
  // the samples whose last block was in the decision register by then count.
  wire pick_member = measurement_valid && pick_index <= 32'(run_length[measurement]) + 32'd4 &&
      (!stopped[measurement] || pick_blocks <= run_blocks);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      for (int entry = 0; entry < STARTS; entry++) begin
        start_cycle[entry] <= '0;
        stop_cycle[entry] <= '0;
        stopped[entry] <= 1'b1;
        run_ratio[entry] <= HK_OBS_RATIO_RESET;
        run_length[entry] <= '0;
      end
      start_wr <= '0;
      start_rd <= '0;
      marked <= '0;
      marked_valid <= 1'b0;
      held <= 1'b0;
      index <= '0;
    end else begin
      cycle <= cycle + 1'b1;

      if (stop_latest && !stopped[latest]) begin
        stopped[latest] <= 1'b1;
        stop_cycle[latest] <= cycle;
      end

      if (chan_start) begin
        start_cycle[start_wr] <= cycle;
        stopped[start_wr] <= 1'b0;
        run_ratio[start_wr] <= chan_ratio_log2;
        run_length[start_wr] <= chan_length;
        start_wr <= start_wr + 1'b1;
      end

      if (last_first) begin
        marked <= start_rd;
        marked_valid <= 1'b1;
        start_rd <= start_rd + 1'b1;
      end

      held <= ratio_held;
      if (pick) index <= pick_index;
    end
  end

  // Picked samples up to their normalization
  logic sample_member[SAMPLES];
  logic [HK_OBS_RATIO_W-1:0] sample_ratio[SAMPLES];
  logic [SAMPLE_W-1:0] sample_wr;
  logic [SAMPLE_W-1:0] sample_rd;
  logic [HK_OBS_RATIO_W-1:0] ratio_prev;
  logic sample_checked;

  wire [SAMPLE_W-1:0] samples_waiting = sample_wr - sample_rd;
  wire sample_dropped = window_valid && sample_member[sample_rd] &&
      sample_ratio[sample_rd] != ratio_prev;

  // A START that changes the ratio reaches the normalization of samples that
  // were decimated at the old ratio, so those are left out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < SAMPLES; entry++) begin
        sample_member[entry] <= 1'b0;
        sample_ratio[entry]  <= HK_OBS_RATIO_RESET;
      end
      sample_wr <= '0;
      sample_rd <= '0;
      ratio_prev <= HK_OBS_RATIO_RESET;
      sample_checked <= 1'b0;
    end else begin
      ratio_prev <= cic_ratio_log2;

      if (pick) begin
        sample_member[sample_wr] <= pick_member && ratio_held;
        sample_ratio[sample_wr] <= cic_ratio_log2;
        sample_wr <= sample_wr + 1'b1;
      end

      // The window is taken in the cycle before window_valid
      sample_checked <= window_valid && sample_member[sample_rd] &&
          sample_ratio[sample_rd] == ratio_prev;
      if (window_valid) sample_rd <= sample_rd + 1'b1;
    end
  end

  // Bookkeeping
  a_mark_started :
  assert property (@(posedge clk) disable iff (!rst_n) last_first |-> starts_waiting != 0);
  a_starts_room :
  assert property (@(posedge clk) disable iff (!rst_n) chan_start |-> starts_waiting < STARTS - 2);
  a_window_picked :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> samples_waiting != 0);
  a_samples_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> samples_waiting < SAMPLES - 1);

  // A normalized sample of a measurement stays inside the gain of the LO table
  a_u_bound_i :
  assert property (@(posedge clk) disable iff (!rst_n) cic_valid && sample_checked |-> $signed(
      cic_u_i
  ) <= U_MAX && $signed(
      cic_u_i
  ) >= -U_MAX);
  a_u_bound_q :
  assert property (@(posedge clk) disable iff (!rst_n) cic_valid && sample_checked |-> $signed(
      cic_u_q
  ) <= U_MAX && $signed(
      cic_u_q
  ) >= -U_MAX);

  c_first_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && pick_first && pick_member && ratio_held);
  c_last_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && pick_member && ratio_held && pick_index == 32'(run_length[measurement]) + 32'd4);
  c_ratio_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) sample_dropped);

endmodule
