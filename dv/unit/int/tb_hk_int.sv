// Interpolator unit testbench, replays cycle vectors from gen_int_vectors.py
module tb_hk_int;
  `include "hk_defs.vh"

  localparam int VECTOR_W = 192;
  localparam int MAX_CYCLES = 20000;
  localparam int WATCHDOG = MAX_CYCLES + 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ing_stb = 1'b0;
  logic [HK_IQ_W-1:0] ing_i = '0;
  logic [HK_IQ_W-1:0] ing_q = '0;
  logic time_restart = 1'b0;
  logic [HK_LANES*HK_INT_W-1:0] int_i;
  logic [HK_LANES*HK_INT_W-1:0] int_q;

  logic [VECTOR_W-1:0] vectors[0:MAX_CYCLES];
  string path;
  int count;
  int errors = 0;
  int checked = 0;

  hk_int dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ing_stb     (ing_stb),
      .ing_i       (ing_i),
      .ing_q       (ing_q),
      .time_restart(time_restart),
      .int_i       (int_i),
      .int_q       (int_q)
  );

  always #5 clk = ~clk;

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  task automatic check_cycle(input int cycle, input logic [VECTOR_W-1:0] vector);
    logic [HK_LANES*HK_INT_W-1:0] expect_i;
    logic [HK_LANES*HK_INT_W-1:0] expect_q;
    expect_i = vector[34+:HK_LANES*HK_INT_W];
    expect_q = vector[106+:HK_LANES*HK_INT_W];
    checked++;
    if (int_i !== expect_i || int_q !== expect_q) begin
      errors++;
      if (errors <= 10)
        $display(
            "cycle %0d: int_i %h expected %h, int_q %h expected %h",
            cycle,
            int_i,
            expect_i,
            int_q,
            expect_q
        );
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

    // The first cycle after reset is cycle 0 of the vectors
    for (int cycle = 0; cycle < count; cycle++) begin
      ing_stb = vectors[cycle+1][0];
      time_restart = vectors[cycle+1][1];
      ing_i = vectors[cycle+1][2+:HK_IQ_W];
      ing_q = vectors[cycle+1][18+:HK_IQ_W];
      #3 check_cycle(cycle, vectors[cycle+1]);
      @(posedge clk);
      #1;
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d cycles wrong", errors, checked);
      $fatal(1);
    end
    $display("checked %0d cycles", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
