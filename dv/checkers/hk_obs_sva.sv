// Bound assertions for one observation channel
module hk_obs_sva (
    clk,
    rst_n,
    time_restart,
    time_restart_early,
    chan_start,
    start_q,
    chan_busy,
    chan_done,
    chan_aborted,
    chan_end,
    chan_power,
    chan_ftw,
    chan_ratio_log2,
    chan_length,
    run_ftw_q,
    run_ratio_q,
    run_length_q,
    power_settled
);

  `include "hk_obs_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic time_restart;
  input logic time_restart_early;
  input logic chan_start;
  input logic start_q;
  input logic chan_busy;
  input logic chan_done;
  input logic chan_aborted;
  input logic chan_end;
  input logic [HK_OBS_POWER_W-1:0] chan_power;
  input logic [HK_OBS_FTW_W-1:0] chan_ftw;
  input logic [HK_OBS_RATIO_W-1:0] chan_ratio_log2;
  input logic [HK_OBS_LENGTH_W-1:0] chan_length;
  input logic [HK_OBS_FTW_W-1:0] run_ftw_q;
  input logic [HK_OBS_RATIO_W-1:0] run_ratio_q;
  input logic [HK_OBS_LENGTH_W-1:0] run_length_q;
  input logic power_settled;

  localparam integer SETUP_W = HK_OBS_FTW_W + HK_OBS_RATIO_W + HK_OBS_LENGTH_W;

  wire [SETUP_W-1:0] setup = {chan_ftw, chan_ratio_log2, chan_length};
  wire [SETUP_W-1:0] run_setup = {run_ftw_q, run_ratio_q, run_length_q};

  // Previous-cycle copies
  logic rst_prev;
  logic rst_prev2;
  logic end_prev;
  logic [HK_OBS_POWER_W-1:0] power_prev;
  logic start_prev;
  logic start_prev2;
  logic [SETUP_W-1:0] setup_prev;
  logic [SETUP_W-1:0] setup_prev2;
  logic [SETUP_W-1:0] run_setup_prev;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    rst_prev2 <= rst_prev;
    end_prev <= chan_end;
    power_prev <= chan_power;
    start_prev <= chan_start;
    start_prev2 <= start_prev;
    setup_prev <= setup;
    setup_prev2 <= setup_prev;
    run_setup_prev <= run_setup;
  end

  // Status bits exclude each other
  a_busy_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(chan_busy && chan_done));
  a_busy_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) !(chan_busy && chan_aborted));
  a_done_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) !(chan_done && chan_aborted));

  // Start, end and abort
  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_start |=> chan_busy && !chan_done && !chan_aborted);
  a_end_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_end |-> chan_busy && !chan_start && !time_restart);
  a_end_done :
  assert property (@(posedge clk) disable iff (!rst_n) chan_end |=> chan_done && !chan_busy);
  a_restart_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_busy && time_restart && !chan_start |=> chan_aborted && !chan_busy);

  // The data pipeline has finished when the fixed latency runs out
  a_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n) chan_end |-> power_settled);

  // The start is registered once
  a_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev |-> start_q == start_prev);

  // The running setup is the one of the start cycle, in place two cycles later
  a_setup_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev2 && start_prev2 |-> run_setup == setup_prev2);
  a_setup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev2 && !start_prev2 |-> run_setup == run_setup_prev);

  // The result changes only at the end of a measurement
  a_power_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev && !end_prev |-> chan_power == power_prev);

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
