// Vector replay and nco_x check shared by the NCO unit testbenches

module hk_tb_nco_vectors #(
    parameter int VectorW   = 328,
    parameter int ExpectLsb = 248,
    parameter int XW        = 80,
    parameter int MaxCycles = 20000
) (
    input  logic               clk,
    output logic               rst_n,
    output logic [VectorW-1:0] vector,
    input  logic [     XW-1:0] nco_x
);

  localparam int Watchdog = MaxCycles + 100;

  logic [VectorW-1:0] vectors[0:MaxCycles];
  string path;
  int count;
  int errors = 0;
  int nonzero = 0;

  initial begin
    rst_n  = 1'b0;
    vector = '0;
  end

  // Watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

  task automatic check_cycle(input int cycle);
    logic [XW-1:0] expect_x;
    expect_x = vector[ExpectLsb+:XW];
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
    if (count <= 0 || count > MaxCycles) begin
      $display("TEST FAILED: bad vector count %0d", count);
      $fatal(1);
    end

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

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
