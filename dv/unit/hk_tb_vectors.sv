// Clock, cycle vector replay and output check shared by the unit testbenches

module hk_tb_vectors #(
    parameter int    VectorW   = 328,
    parameter int    ExpectLsb = 248,
    parameter int    CheckW    = 80,
    parameter int    MaxCycles = 20000,
    parameter string CheckName = "nco_x"
) (
    output logic               clk,
    output logic               rst_n,
    output logic [VectorW-1:0] vector,
    output logic [VectorW-1:0] vector_next,
    input  logic [ CheckW-1:0] observed
);

  localparam int Watchdog = MaxCycles + 100;

  logic [VectorW-1:0] vectors[0:MaxCycles];
  string path;
  int count;
  int errors = 0;
  int nonzero = 0;
  int clock_count = 0;

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    vector = '0;
  end

  always #5 clk = ~clk;

  // Vector of the next cycle, for the taps that arrive one cycle early
  always @(posedge clk) if (rst_n) clock_count <= clock_count + 1;

  assign vector_next = vectors[clock_count+2];

  // Watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

  task automatic check_cycle(input int cycle);
    logic [CheckW-1:0] expected;
    expected = vector[ExpectLsb+:CheckW];
    if (expected != '0) nonzero++;
    if (observed !== expected) begin
      errors++;
      if (errors <= 10)
        $display("cycle %0d: %s %h expected %h", cycle, CheckName, observed, expected);
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors file");
      $fatal(1);
    end
    $readmemh(path, vectors);
    count = int'(vectors[0]);
    if (count <= 0 || count > MaxCycles) begin
      $display("TEST FAILED: bad vector count %0d", count);
      $fatal(1);
    end

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // The first cycle after reset is cycle 0 of the vectors
    for (int cycle = 0; cycle < count; cycle++) begin
      vector = vectors[cycle+1];
      #3 check_cycle(cycle);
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
