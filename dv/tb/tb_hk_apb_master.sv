// APB master of the top-level testbench against a slave with wait states

`timescale 1ns / 1ps

module tb_hk_apb_master;
  import hk_tb_pkg::*;

  localparam int Accesses = 600;
  localparam int Registers = 16;
  localparam bit [11:0] CycleAddr = 12'h040;
  localparam bit [11:0] ErrorBase = 12'h080;

  logic clk = 0;
  always #1 clk = ~clk;

  hk_tb_if bus (.clk(clk));

  int cycle = 0;
  int now = 0;
  scoreboard sb;
  apb_master master;
  virtual hk_tb_if vif;
  initial vif = bus;

  // Slave with 0 to 2 wait states on any access. Read data is taken in the
  // first access cycle and held until pready, as a registered read port does.
  logic [31:0] slave_regs[Registers];
  logic [31:0] held;
  int waits;
  int count;
  int seen_waits[3];

  function automatic logic [31:0] read_now(logic [11:0] addr);
    if (addr == CycleAddr) return 32'(now);
    return slave_regs[addr[5:2]];
  endfunction

  assign bus.pready  = bus.rst_n && bus.psel && bus.penable && count == waits;
  assign bus.prdata  = !bus.pready ? 32'hDEAD_BEEF : count == 0 ? read_now(bus.paddr) : held;
  assign bus.pslverr = bus.pready && bus.paddr >= ErrorBase;

  always @(posedge clk) begin
    if (bus.psel && !bus.penable) begin
      waits <= $urandom_range(0, 2);
      count <= 0;
    end else if (bus.psel && bus.penable && !bus.pready) begin
      if (count == 0) held <= read_now(bus.paddr);
      count <= count + 1;
    end
    if (bus.pready && bus.pwrite && bus.paddr < ErrorBase && bus.paddr != CycleAddr)
      slave_regs[bus.paddr[5:2]] <= bus.pwdata;
    if (bus.pready) seen_waits[count]++;
  end

  // script with the expected read data of every access
  function automatic void build_script();
    logic [31:0] model_regs[Registers];
    int at = 4;
    foreach (model_regs[r]) model_regs[r] = 0;
    for (int n = 0; n < Accesses; n++) begin
      apb_access access = new();
      int pick = $urandom_range(0, 9);
      access.cycle  = at;
      access.write  = pick < 4;
      access.strobe = 4'hF;
      access.rmask  = 32'hFFFF_FFFF;
      if (pick == 9) access.addr = ErrorBase + 12'($urandom_range(0, 31) * 4);
      else if (pick == 8) access.addr = CycleAddr;
      else access.addr = 12'($urandom_range(0, Registers - 1) * 4);
      if (access.addr == CycleAddr) access.write = 0;
      access.data  = access.write ? $urandom : 32'h0;
      access.error = access.addr >= ErrorBase;
      if (!access.write && !access.error)
        access.rdata = access.addr == CycleAddr ? 32'(at + 1) : model_regs[access.addr[5:2]];
      if (access.write && !access.error) model_regs[access.addr[5:2]] = access.data;
      if (!access.write && access.error) access.rmask = 0;
      master.list.push_back(access);

      // setup, access and two wait cycles
      at += 4 + $urandom_range(0, 3);
    end
  endfunction

  initial begin
    int cycles;
    void'($urandom(7));
    foreach (slave_regs[r]) slave_regs[r] = 0;
    count = 0;
    waits = 0;
    #0.01;
    sb = new("apb");
    master = new(vif, sb);
    master.idle();
    bus.rst_n = 1;
    build_script();
    cycles = master.list[master.list.size()-1].cycle + 10;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #0.1;
      now = cycle;
      master.drive(cycle);
      @(negedge clk);
      master.sample(cycle);
    end

    if (!master.done()) sb.fail("script not finished");
    for (int w = 0; w < 3; w++)
    if (seen_waits[w] == 0) sb.fail($sformatf("no access with %0d wait states", w));
    $display("[apb] %0d accesses, %0d with wait states, %0d %0d %0d with 0, 1, 2 waits, %0d errors",
             master.completed, master.waited_accesses, seen_waits[0], seen_waits[1], seen_waits[2],
             sb.errors);
    sb.summary();
    if (sb.errors != 0 || master.completed != Accesses) begin
      $display("TEST FAILED");
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
