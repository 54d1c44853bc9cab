// Ingress assertions, bound into hk_ing
module hk_ing_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [31:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic [63:0] s_axis_tuser,
    input logic [63:0] time_ing,
    input logic        time_restart,
    input logic        time_restart_early,
    input logic        ing_stb,
    input logic        ing_load,
    input logic        ing_head_next,
    input logic [ 7:0] ing_level,
    input logic [ 7:0] ing_rows_s1,
    input logic [ 7:0] ing_wr_ptr,
    input logic [ 7:0] ing_rd_ptr,
    input logic [ 7:0] ing_held,
    input logic [ 7:0] ing_live_count,
    input logic        ing_decide,
    input logic        ing_found_p1,
    input logic        ing_hit,
    input logic [22:0] ing_row_tag,
    input logic [59:0] ing_release_idx
);

  // Stream master holds a beat until it is taken
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  wire [8:0] fill = {1'b0, ing_level} + {1'b0, ing_rows_s1};

  // Occupancy
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) ing_level <= 8'd128 && fill <= 9'd128);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) ing_wr_ptr - ing_rd_ptr == ing_level);

  a_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_held <= 8'd128 && ing_live_count <= ing_held && ing_held <= ing_level);

  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tready == !((fill == 9'd128) || (fill == 9'd127 && ing_head_next)));

  // One release every fourth cycle, a load restarts the grid
  a_release_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_stb |=> (!ing_stb || ing_load) ##1 (!ing_stb || ing_load) ##1 (!ing_stb || ing_load));

  a_release_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_stb && !time_restart ##1 !time_restart [*3] |=> ing_stb);

  // A live row is never behind the release, and leaves on its own slot
  a_live_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_decide && ing_found_p1 |-> !(ing_row_tag - ing_release_idx[22:0] >= 23'h40_0000));

  a_release_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_decide && ing_hit |=> ing_stb && (time_ing[26:4] == $past(
      ing_row_tag
  )));

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
