// Reset of the hk_tx4d netlist from an unknown state, for Icarus
`timescale 1ns / 1ps

module tb_hk_tx4d_xreset;

  localparam real HalfPeriod = 0.8333;
  localparam integer UnknownCycles = 8;
  localparam integer ResetCycles = 16;
  localparam integer RunCycles = 300;
  localparam integer ApbTimeout = 32;
  localparam [11:0] IdAddr = 12'h000;
  localparam [31:0] IdValue = 32'h484B4453;
  localparam [3:0] LaneReset = 4'b0101;

  reg         clk;
  reg         rst_n;
  reg  [11:0] paddr;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [31:0] pwdata;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        s_axis_tready;
  wire        s_axis_b_tready;
  wire [ 3:0] out_lane;
  wire        out_marker;
  wire        irq;

  hk_tx4d u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (4'hF),
      .pprot          (3'b000),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .s_axis_tvalid  (1'b0),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (32'd0),
      .s_axis_tlast   (1'b0),
      .s_axis_tuser   (64'd0),
      .s_axis_b_tvalid(1'b0),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (32'd0),
      .s_axis_b_tlast (1'b0),
      .s_axis_b_tuser (64'd0),
      .sync_in        (1'b0),
      .out_lane       (out_lane),
      .out_marker     (out_marker),
      .irq            (irq)
  );

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Checks in the middle of every cycle
  // The block is in reset from the fall of rst_n to the second rising edge
  // after its rise, and rises_after counts those edges.
  reg     checking;
  integer rises_after;
  integer checks;
  integer errors;

  initial begin
    checking = 1'b0;
    rises_after = 0;
    checks = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) rises_after = rises_after + 1;
    else rises_after = 0;
  end

  task fail;
    input [8*40-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 20)
        $display(
            "[%0t] %0s: rst_n %b tready %b b_tready %b pready %b pslverr %b lane %b marker %b irq %b",
            $time,
            what,
            rst_n,
            s_axis_tready,
            s_axis_b_tready,
            pready,
            pslverr,
            out_lane,
            out_marker,
            irq
        );
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      checks = checks + 1;
      if (^{s_axis_tready, s_axis_b_tready, pready, pslverr, out_lane, out_marker, irq} === 1'bx)
        fail("unknown");
      if (rst_n !== 1'b1 || rises_after < 2) begin
        if (pready !== 1'b0 || s_axis_tready !== 1'b0 || s_axis_b_tready !== 1'b0 ||
            out_lane !== LaneReset || out_marker !== 1'b0 || irq !== 1'b0)
          fail("reset value");
      end
    end
  end

  // APB access
  task apb;
    input write;
    input [11:0] addr;
    input [31:0] data;
    input expect_error;
    input check_data;
    integer wait_cycles;
    begin
      @(posedge clk);
      #0.1;
      paddr = addr;
      pwrite = write;
      pwdata = data;
      psel = 1'b1;
      penable = 1'b0;
      @(posedge clk);
      #0.1;
      penable = 1'b1;
      wait_cycles = 0;
      @(negedge clk);
      while (pready !== 1'b1 && wait_cycles < ApbTimeout) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (pready !== 1'b1) fail("APB time-out");
      else if (pslverr !== expect_error) fail("APB error response");
      else if (check_data && prdata !== data) fail("APB read data");
      @(posedge clk);
      #0.1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // Unknown state, reset, idle, then a read and a refused write
  initial begin
    rst_n = 1'bx;
    paddr = 12'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'd0;
    repeat (UnknownCycles) @(posedge clk);
    #0.1;
    rst_n = 1'b0;
    #0.1;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    apb(1'b0, IdAddr, IdValue, 1'b0, 1'b1);
    apb(1'b1, IdAddr, 32'd0, 1'b1, 1'b0);
    repeat (16) @(posedge clk);
    @(negedge clk);
    $display("%0d cycles checked, %0d errors", checks, errors);
    if (errors == 0 && checks > RunCycles) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
