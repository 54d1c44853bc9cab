// NCO unit testbench, replays cycle vectors from gen_nco_vectors.py
module tb_hk_nco;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 328;
  localparam int MAX_CYCLES = 20000;
  localparam int WATCHDOG = MAX_CYCLES + 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [HK_LANES*HK_INT_W-1:0] int_i = '0;
  logic [HK_LANES*HK_INT_W-1:0] int_q = '0;
  logic seq_rt_valid = 1'b0;
  logic [HK_LANE_W-1:0] seq_rt_lane = '0;
  logic [HK_FTW_W-1:0] seq_rt_ftw = '0;
  logic [HK_PWORD_W-1:0] seq_rt_pword = '0;
  logic seq_rt_preset = 1'b0;
  logic seq_gain_valid = 1'b0;
  logic [HK_LANE_W-1:0] seq_gain_lane = '0;
  logic [HK_GAIN_W-1:0] seq_gain_value = '0;
  logic [HK_PHASE_W-1:0] reg_nco_phase0 = '0;
  logic time_restart = 1'b0;
  logic [HK_LANES*HK_X_W-1:0] nco_x;

  logic [VECTOR_W-1:0] vectors[0:MAX_CYCLES];
  string path;
  int count;
  int errors = 0;
  int nonzero = 0;

  hk_nco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .int_i         (int_i),
      .int_q         (int_q),
      .seq_rt_valid  (seq_rt_valid),
      .seq_rt_lane   (seq_rt_lane),
      .seq_rt_ftw    (seq_rt_ftw),
      .seq_rt_pword  (seq_rt_pword),
      .seq_rt_preset (seq_rt_preset),
      .seq_gain_valid(seq_gain_valid),
      .seq_gain_lane (seq_gain_lane),
      .seq_gain_value(seq_gain_value),
      .reg_nco_phase0(reg_nco_phase0),
      .time_restart  (time_restart),
      .nco_x         (nco_x)
  );

  always #5 clk = ~clk;

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  task automatic drive(input logic [VECTOR_W-1:0] vector);
    time_restart = vector[0];
    seq_rt_valid = vector[1];
    seq_rt_lane = vector[2+:HK_LANE_W];
    seq_rt_ftw = vector[4+:HK_FTW_W];
    seq_rt_pword = vector[36+:HK_PWORD_W];
    seq_rt_preset = vector[52];
    seq_gain_valid = vector[53];
    seq_gain_lane = vector[54+:HK_LANE_W];
    seq_gain_value = vector[56+:HK_GAIN_W];
    reg_nco_phase0 = vector[72+:HK_PHASE_W];
    int_i = vector[104+:HK_LANES*HK_INT_W];
    int_q = vector[176+:HK_LANES*HK_INT_W];
  endtask

  task automatic check_cycle(input int cycle, input logic [VECTOR_W-1:0] vector);
    logic [HK_LANES*HK_X_W-1:0] expect_x;
    expect_x = vector[248+:HK_LANES*HK_X_W];
    if (expect_x != '0) nonzero++;
    if (nco_x !== expect_x) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: nco_x %h expected %h", cycle, nco_x, expect_x);
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors file");
      $fatal(1);
    end
    $readmemh(path, vectors);
    count = int'(vectors[0]);
    if (count <= 0 || count > MAX_CYCLES) begin
      $display("TEST FAILED: bad vector count %0d", count);
      $fatal(1);
    end

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < count; cycle++) begin
      drive(vectors[cycle+1]);
      #3 check_cycle(cycle, vectors[cycle+1]);
      @(posedge clk);
      #1;
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d cycles wrong", errors, count);
      $fatal(1);
    end
    if (nonzero < count / 2) begin
      $display("TEST FAILED: only %0d of %0d cycles carry a signal", nonzero, count);
      $fatal(1);
    end
    $display("checked %0d cycles, %0d with a signal", count, nonzero);
    $display("TEST PASSED");
    $finish;
  end

endmodule
