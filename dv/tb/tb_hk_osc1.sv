// Top-level testbench of hk_osc1, scripted by the Python model

`timescale 1ns / 1ps

module tb_hk_osc1;
  import hk_tb_pkg::*;

  localparam real HalfPeriod = 0.8333;
  localparam int MaxCycles = 1 << 18;

  logic clk = 0;
  always #(HalfPeriod) clk = ~clk;

  hk_tb_if bus (.clk(clk));
  logic dut_lane;

  // One lane on bit 0, the stream pins of the interface stay unused
  assign bus.out_lane = {3'b000, dut_lane};

  hk_osc1 u_dut (
      .clk       (clk),
      .rst_n     (bus.rst_n),
      .paddr     (bus.paddr),
      .psel      (bus.psel),
      .penable   (bus.penable),
      .pwrite    (bus.pwrite),
      .pwdata    (bus.pwdata),
      .pstrb     (bus.pstrb),
      .pprot     (bus.pprot),
      .prdata    (bus.prdata),
      .pready    (bus.pready),
      .pslverr   (bus.pslverr),
      .sync_in   (bus.sync_in),
      .out_lane  (dut_lane),
      .out_marker(bus.out_marker),
      .irq       (bus.irq)
  );

  // cycle script
  class script;
    bit rst_n[];
    bit sync[];
    bit lane[];
    bit marker[];
    bit irq[];
    bit [4:0] check[];
    bit restart[];
    int cycles;

    function void load(string path);
      int fd;
      int count;
      int r, s, l, m, q, x;
      bit [4:0] mask;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
      rst_n = new[MaxCycles];
      sync = new[MaxCycles];
      lane = new[MaxCycles];
      marker = new[MaxCycles];
      irq = new[MaxCycles];
      check = new[MaxCycles];
      restart = new[MaxCycles];
      cycles = 0;
      while (!$feof(
          fd
      )) begin
        count = $fscanf(fd, "%d %d %d %d %d %h %d\n", r, s, l, m, q, mask, x);
        if (count != 7) break;
        if (cycles == MaxCycles)
          $fatal(1, "TEST FAILED: %s is longer than %0d cycles", path, MaxCycles);
        rst_n[cycles] = r[0];
        sync[cycles] = s[0];
        lane[cycles] = l[0];
        marker[cycles] = m[0];
        irq[cycles] = q[0];
        check[cycles] = mask;
        restart[cycles] = x[0];
        cycles++;
      end
      if (!$feof(fd)) $fatal(1, "TEST FAILED: %s line %0d does not parse", path, cycles + 1);
      $fclose(fd);
    endfunction
  endclass

  script sc;
  scoreboard sb;
  apb_master master;
  serializer serial;
  int cycle = 0;
  int cycles = 0;
  int dump_fd = 0;

  // cycle watchdog
  int watchdog_limit = 0;
  initial begin
    wait (watchdog_limit > 0);
    repeat (watchdog_limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog_limit);
    $fatal(1, "watchdog");
  end

  function automatic void drive(int c);
    bus.rst_n   = sc.rst_n[c];
    bus.sync_in = sc.sync[c];
    if (sc.restart[c]) serial.restart();
    master.drive(c);
  endfunction

  function automatic void observe(int c);
    if (sc.check[c][0]) sb.compare(c, "out_lane", dut_lane, sc.lane[c]);
    if (sc.check[c][1]) sb.compare(c, "out_marker", bus.out_marker, sc.marker[c]);
    if (sc.check[c][3]) sb.compare(c, "irq", bus.irq, sc.irq[c]);
    if (sc.check[c][4]) sb.compare(c, "pready in reset", bus.pready, 0);
    serial.sample(c, {3'b000, dut_lane}, bus.out_marker, sc.check[c][1]);
    if (dump_fd != 0) $fwrite(dump_fd, "%0d %0d %0d\n", c, dut_lane, bus.out_marker);
    master.sample(c);
  endfunction

  initial begin
    string stim_path;
    string apb_path;
    string dump_path;
    string check_path;
    string runs_path;
    int period;
    int status;

    // let the interface handles settle before the first drive
    #0.01;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("apb=%s", apb_path)) apb_path = "apb.txt";
    if (!$value$plusargs("marker_period=%d", period)) period = 0;
    if (!$value$plusargs("check=%s", check_path)) check_path = "";
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "TEST FAILED: cannot write %s", dump_path);
    end

    sc = new();
    sc.load(stim_path);
    if (sc.cycles == 0) $fatal(1, "TEST FAILED: %s holds no cycle", stim_path);
    sb = new("dut");
    master = new(bus, sb);
    master.load(apb_path);
    master.idle();
    if ($value$plusargs("prep_runs=%s", runs_path)) master.load_runs(runs_path);
    serial = new(sb, sc.cycles, 1);
    serial.period = period;
    bus.rst_n = 1;
    bus.sync_in = 0;

    // a real falling edge, so the asynchronous reset acts before the first clock
    #0.2;
    bus.rst_n = 0;
    cycles = sc.cycles;
    $display("running %0d cycles, %0d APB accesses", cycles, master.list.size());
    watchdog_limit = cycles + 200;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #0.1;
      drive(cycle);
      @(negedge clk);
      observe(cycle);
    end
    if (dump_fd != 0) $fclose(dump_fd);

    // A script given with +check measures the dumped bitstream, and its exit status decides
    if (check_path != "") begin
      if (dump_fd == 0) sb.fail("+check needs +dump", "check");
      else begin
        status = $system(check_path);
        $display("%s exited with %0d", check_path, status);
        if (status != 0) sb.fail($sformatf("%s failed", check_path), "check");
      end
    end

    if (!master.done()) sb.fail("APB script not finished");
    master.close_runs();
    $display(
        "[%s] %0d checks, %0d errors, %0d APB accesses (%0d with wait states, at most %0d), %0d markers",
        sb.name, sb.checks, sb.errors, master.completed, master.waited_accesses, master.max_wait,
        serial.frames);
    sb.summary();
    if (sb.errors != 0) begin
      $display("TEST FAILED: %0d mismatches", sb.errors);
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
