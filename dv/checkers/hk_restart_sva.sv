// Restart copies of a unit without its own checker
module hk_restart_sva #(
    parameter int COPIES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic time_restart_early,
    input logic [COPIES-1:0] restart_copy
);

  a_restart_copy :
  assert property (@(posedge clk) disable iff (!rst_n) restart_copy == {COPIES{$past(
      time_restart_early
  )}});

endmodule
