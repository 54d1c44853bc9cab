// hk_time testbench
`timescale 1ns / 1ps

module tb_hk_time;
  import hk_time_model_pkg::*;

  parameter int LANES = 4;

  localparam int MAX_CYCLES = 200000;
  localparam longint unsigned CMD_AHEAD = 14 * LANES;
  localparam longint unsigned ING_AHEAD = 32 * LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sync_in = 1'b0;
  logic reg_sync_arm = 1'b0;
  logic [63:0] reg_sync_load = '0;
  wire [63:0] time_out;
  wire [63:0] time_out_next;
  wire [63:0] time_cmd;
  wire [63:0] time_ing;
  wire time_restart_early;
  logic time_restart;
  wire time_arm_clear;
  wire time_sync_unarmed;

  hk_time #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .reg_sync_arm(reg_sync_arm),
      .reg_sync_load(reg_sync_load),
      .time_out(time_out),
      .time_out_next(time_out_next),
      .time_cmd(time_cmd),
      .time_ing(time_ing),
      .time_restart_early(time_restart_early),
      .time_arm_clear(time_arm_clear),
      .time_sync_unarmed(time_sync_unarmed)
  );

  always #5 clk = ~clk;

  // Restart as a unit registers it from the early restart
  always @(posedge clk or negedge rst_n)
    if (!rst_n) time_restart <= 1'b0;
    else time_restart <= time_restart_early;

  hk_time_model model = new(LANES);
  string test_name = "directed";
  int seed = 1;
  int cycle = 0;
  int arm_clear_cycle = -1;
  int loads_seen = 0;
  int unarmed_seen = 0;
  int unarmed_expected = 0;
  bit arm_write = 1'b0;
  bit arm_cleared = 1'b0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d, t_out %0d)", reason, cycle, time_out);
    $fatal(1);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  // Scoreboard
  always @(negedge clk) begin
    if (!rst_n) begin
      model.reset();
      arm_cleared = 1'b0;
    end else begin
      model.eval(reg_sync_arm, reg_sync_load);
      if (time_out !== model.t) fail($sformatf("time_out %0d, expected %0d", time_out, model.t));
      if (time_cmd !== model.t + CMD_AHEAD) fail("time_cmd is not 14 cycles ahead");
      if (time_ing !== model.t + ING_AHEAD) fail("time_ing is not 32 cycles ahead");
      if (time_restart !== model.restart) fail("time_restart");
      if (time_arm_clear !== model.arm_clear) fail("time_arm_clear");
      if (time_sync_unarmed !== model.unarmed) fail("time_sync_unarmed");
      if (time_out_next !== (model.restart ? model.load_value : model.t + LANES))
        fail("time_out_next");
      if (time_arm_clear) arm_clear_cycle = cycle;
      if (time_restart) loads_seen++;
      if (time_sync_unarmed) unarmed_seen++;
      arm_cleared = time_arm_clear;
      model.step(sync_in);
    end
  end

  // One stimulus cycle. SYNC_ARM behaves like the register: a write shows
  // in the next cycle, and so does the clear by an armed pulse.
  task automatic tick();
    @(posedge clk);
    #1;
    if (arm_cleared) reg_sync_arm = 1'b0;
    if (arm_write) reg_sync_arm = 1'b1;
    arm_write = 1'b0;
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    reg_sync_arm = 1'b0;
    arm_write = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) tick();
  endtask

  // Directed cases
  task automatic case_reset();
    do_reset(3);
    if (time_out !== 64'd0) fail("t_out is not 0 in the first cycle after reset");
    tick();
    if (time_out !== 64'(LANES)) fail("t_out does not step by the lane count");
    wait_cycles(20);
  endtask

  task automatic case_armed_load(longint unsigned value);
    int start;
    reg_sync_load = value;
    arm_write = 1'b1;
    wait_cycles(3);
    sync_in = 1'b1;
    tick();
    sync_in = 1'b0;
    @(negedge clk);
    #1;
    if (arm_clear_cycle != cycle) fail("armed pulse not taken");
    start = cycle;
    while (cycle < start + 4) tick();
    if (time_out !== value) fail("load value not in the cycle at edge k+4");
    wait_cycles(10);
  endtask

  task automatic case_pulse(int high_cycles, int low_cycles);
    sync_in = 1'b1;
    wait_cycles(high_cycles);
    sync_in = 1'b0;
    wait_cycles(low_cycles);
  endtask

  task automatic case_second_pulse(int gap_high);
    int unarmed_before = unarmed_seen;
    reg_sync_load = 64'h0000_0100_0000_0000;
    arm_write = 1'b1;
    wait_cycles(2);
    sync_in = 1'b1;
    wait_cycles(gap_high);
    sync_in = 1'b0;
    tick();
    sync_in   = 1'b1;
    arm_write = 1'b1;
    tick();
    sync_in = 1'b0;
    wait_cycles(10);
    if (unarmed_seen != unarmed_before + 1)
      fail("pulse during the load was not counted as unarmed");
    if (reg_sync_arm !== 1'b1) fail("SYNC_ARM written during the load was cleared");
    case_pulse(1, 10);
  endtask

  task automatic case_held();
    int unarmed_before = unarmed_seen;
    case_pulse(60, 5);
    if (unarmed_seen != unarmed_before + 1) fail("a held level counted more than once");
  endtask

  task automatic case_reset_mid_sync(int delay);
    int loads = loads_seen;
    reg_sync_load = 64'hFFFF_0000_0000_0010;
    arm_write = 1'b1;
    wait_cycles(2);
    sync_in = 1'b1;
    wait_cycles(delay);
    do_reset(2);
    sync_in = 1'b0;
    wait_cycles(12);
    if (loads_seen != loads) fail("load survived a reset");
  endtask

  task automatic case_high_through_reset();
    int unarmed_before = unarmed_seen;
    sync_in = 1'b1;
    do_reset(3);
    wait_cycles(5);
    sync_in = 1'b0;
    wait_cycles(5);
    if (unarmed_seen != unarmed_before) fail("level held through reset taken as a pulse");
  endtask

  task automatic run_directed();
    case_reset();
    case_armed_load(64'h1234_5678_9ABC_DEF0);
    case_armed_load(64'h0000_0000_0000_0010);
    case_armed_load(64'hFFFF_FFFF_FFFF_FF00);
    wait_cycles(70);
    case_armed_load(64'h0000_0000_0000_0000);
    case_pulse(1, 5);
    case_pulse(3, 5);
    case_second_pulse(1);
    case_second_pulse(2);
    case_held();
    for (int delay = 0; delay < 5; delay++) case_reset_mid_sync(delay);
    case_high_through_reset();
    case_armed_load(64'h0000_0000_0001_0000);
  endtask

  task automatic run_random(int cycles);
    int run;
    for (int i = 0; i < cycles; i += run) begin
      run = $urandom_range(1, 6);
      if ($urandom_range(0, 3) == 0) run = $urandom_range(1, 40);
      sync_in = ~sync_in;
      if ($urandom_range(0, 4) == 0) arm_write = 1'b1;
      if ($urandom_range(0, 2) == 0) begin
        reg_sync_load = {$urandom(), $urandom()};
        reg_sync_load[3:0] = 4'd0;
      end
      if ($urandom_range(0, 300) == 0) do_reset($urandom_range(1, 3));
      wait_cycles(run);
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    do_reset(3);
    case (test_name)
      "directed": run_directed();
      "random": run_random(40000);
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    if (test_name == "directed" && loads_seen < 5) fail("too few loads");
    $display("LANES %0d, loads %0d, unarmed pulses %0d", LANES, loads_seen, unarmed_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
