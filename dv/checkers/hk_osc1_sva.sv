// Bound assertions for the hk_osc1 top
module hk_osc1_sva (
    clk,
    core_rst_n,
    pready,
    out_lane,
    out_marker,
    irq,
    reg_cmd_push,
    reg_cmd_type,
    osc_cmd_push,
    osc_cmd_type,
    osc_push_done,
    osc_line_valid,
    seq_gain_valid
);

  `include "hk_defs.vh"
  `include "hk_osc_defs.vh"

  localparam logic [HK_CMD_TYPE_W-1:0] TYPE_RETUNE = HK_CMD_RETUNE[HK_CMD_TYPE_W-1:0];
  localparam logic [HK_CMD_TYPE_W-1:0] TYPE_GAIN = HK_CMD_GAIN[HK_CMD_TYPE_W-1:0];
  localparam logic [HK_CMD_TYPE_W-1:0] TYPE_OSC = HK_CMD_OSC[HK_CMD_TYPE_W-1:0];

  input logic clk;
  input logic core_rst_n;
  input logic pready;
  input logic out_lane;
  input logic out_marker;
  input logic irq;
  input logic reg_cmd_push;
  input logic [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  input logic osc_cmd_push;
  input logic [HK_CMD_TYPE_W-1:0] osc_cmd_type;
  input logic osc_push_done;
  input logic [HK_OSC_PORT_CYC-2:0] osc_line_valid;
  input logic seq_gain_valid;

  // Pins while the core is in reset
  a_reset_pins :
  assert property (@(posedge clk) !core_rst_n |-> !pready & out_lane & !out_marker & !irq);

  // hk_seq sees type 0 only for an oscillator command, and never a gain
  a_type_zero_is_osc :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      osc_cmd_push |-> (osc_cmd_type == TYPE_RETUNE) == (reg_cmd_type == TYPE_OSC));
  a_no_gain_push :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      osc_cmd_push |-> osc_cmd_type != TYPE_GAIN);
  a_no_gain_tap :
  assert property (@(posedge clk) disable iff (!core_rst_n) !seq_gain_valid);

  // Every push is answered one or two cycles after it
  logic push_d1;
  logic push_d2;
  logic done_d1;

  always_ff @(posedge clk) begin
    push_d1 <= reg_cmd_push;
    push_d2 <= push_d1;
    done_d1 <= osc_push_done;
  end

  a_push_answered :
  assert property (@(posedge clk) disable iff (!core_rst_n) push_d2 & !done_d1 |-> osc_push_done);
  a_answer_needs_push :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      osc_push_done |-> push_d1 | (push_d2 & !done_d1));

  // Spacing leaves at most one oscillator command between the command stage
  // and the lane port
  a_line_single :
  assert property (@(posedge clk) disable iff (!core_rst_n) $countones(osc_line_valid) <= 1);

endmodule
