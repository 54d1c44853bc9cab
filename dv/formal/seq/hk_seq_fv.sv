// Formal harness showing that hk_seq neither loses nor duplicates a command
module hk_seq_fv (
    input logic clk,
    input logic sync_in,
    input logic arm_request,
    input logic [63:0] load_value,
    input logic push_request,
    input logic field_request,
    input logic [2:0] type_in,
    input logic [63:0] time_in,
    input logic [31:0] arg0_in,
    input logic [31:0] arg1_in,
    input logic reg_ready
);

  localparam int QDEPTH = 4;
  localparam int COUNT_W = 8;

  // Reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // SYNC_ARM and the command fields, written like the register block does
  logic reg_sync_arm;
  logic [2:0] reg_cmd_type;
  logic [63:0] reg_cmd_time;
  logic [31:0] reg_cmd_arg0;
  logic [31:0] reg_cmd_arg1;
  logic fields_changed;
  logic push_busy;
  logic done_last;
  wire time_arm_clear;
  wire seq_push_done;

  wire push_allowed = !push_busy && !done_last && !fields_changed;
  wire reg_cmd_push = push_request && push_allowed && rst_n;
  wire field_write = field_request && !push_busy && !reg_cmd_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sync_arm <= 1'b0;
      reg_cmd_type <= 3'd0;
      reg_cmd_time <= 64'd0;
      reg_cmd_arg0 <= 32'd0;
      reg_cmd_arg1 <= 32'd0;
      fields_changed <= 1'b0;
      push_busy <= 1'b0;
      done_last <= 1'b0;
    end else begin
      reg_sync_arm   <= arm_request ? 1'b1 : reg_sync_arm && !time_arm_clear;
      fields_changed <= field_write;
      if (field_write) begin
        reg_cmd_type <= type_in;
        reg_cmd_time <= time_in;
        reg_cmd_arg0 <= arg0_in;
        reg_cmd_arg1 <= arg1_in;
      end
      push_busy <= reg_cmd_push || (push_busy && !seq_push_done);
      done_last <= seq_push_done;
    end
  end

  // Units
  wire [63:0] time_out;
  wire [63:0] time_cmd;
  wire time_restart_early;
  wire [5:0] seq_level;
  wire [5:0] seq_flush_inc;
  wire seq_swap_reject;
  wire seq_rt_valid;
  wire seq_gain_valid;
  wire seq_swap_valid;
  wire seq_dith_valid;
  wire seq_mute_valid;

  hk_time u_time (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .reg_sync_arm(reg_sync_arm),
      .reg_sync_load({load_value[63:4], 4'd0}),
      .time_out(time_out),
      .time_out_next(),
      .time_cmd(time_cmd),
      .time_ing(),
      .time_restart_early(time_restart_early),
      .time_arm_clear(time_arm_clear),
      .time_sync_unarmed()
  );

  hk_seq #(
      .SEQ_QDEPTH(QDEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_out(time_out),
      .time_cmd(time_cmd),
      .time_restart_early(time_restart_early),
      .reg_cmd_push(reg_cmd_push),
      .reg_cmd_type(reg_cmd_type),
      .reg_cmd_time(reg_cmd_time),
      .reg_cmd_arg0(reg_cmd_arg0),
      .reg_cmd_arg1(reg_cmd_arg1),
      .reg_ready(reg_ready),
      .seq_push_done(seq_push_done),
      .seq_push_error(),
      .seq_rej_late(),
      .seq_rej_order(),
      .seq_rej_spacing(),
      .seq_rej_full(),
      .seq_level(seq_level),
      .seq_swap_pending(),
      .seq_swap_reject(seq_swap_reject),
      .seq_swap_done(),
      .seq_flush_inc(seq_flush_inc),
      .seq_rt_valid(seq_rt_valid),
      .seq_rt_lane(),
      .seq_rt_ftw(),
      .seq_rt_pword(),
      .seq_rt_preset(),
      .seq_gain_valid(seq_gain_valid),
      .seq_gain_lane(),
      .seq_gain_value(),
      .seq_swap_valid(seq_swap_valid),
      .seq_swap_lane(),
      .seq_dith_valid(seq_dith_valid),
      .seq_dith_lane(),
      .seq_dith_enable(),
      .seq_dith_level(),
      .seq_mute_valid(seq_mute_valid),
      .seq_mute_lane(),
      .seq_mute_on()
  );

  // Commands held by the sequencer, counted from its state
  logic [COUNT_W-1:0] held;

  always_comb begin
    held = COUNT_W'(dut.seq_level) + COUNT_W'(dut.seq_wr_valid_s1) + COUNT_W'(dut.rt_tap_q) +
        COUNT_W'(dut.gain_tap_q) + COUNT_W'(dut.swap_check_q) + COUNT_W'(dut.swap_fly_q) +
        COUNT_W'(dut.swap_tap_q) + COUNT_W'(dut.mute_fly_q) + COUNT_W'(dut.mute_tap_q) +
        COUNT_W'(dut.dith_fly_q) + COUNT_W'(dut.dith_tap_q);
    for (int kind = 0; kind < 5; kind++) held += COUNT_W'(dut.stage_valid[kind]);
  end

  // Accepted minus fired, rejected and flushed, counted modulo 2^COUNT_W
  logic [COUNT_W-1:0] owed;
  wire [COUNT_W-1:0] fired = COUNT_W'(seq_rt_valid) + COUNT_W'(seq_gain_valid) +
      COUNT_W'(seq_swap_valid) + COUNT_W'(seq_dith_valid) + COUNT_W'(seq_mute_valid) +
      COUNT_W'(seq_swap_reject);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + COUNT_W'(dut.push_accept) - fired - COUNT_W'(seq_flush_inc);
  end

  always_comb begin
    if (rst_n) begin
      assert (owed == held);
      assert (seq_level <= 6'(QDEPTH));
    end
  end

endmodule
