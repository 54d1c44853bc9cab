// Smoke test of the hk_osc1 top: reset, BUILD, OSC_SLOTS and one slot start
module tb_hk_osc1_smoke;

  localparam int PERIOD = 10;
  localparam int MAX_CYCLES = 20_000;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] BUILD = 12'h004;
  localparam bit [11:0] STATUS = 12'h00C;
  localparam bit [11:0] IRQ_STATUS = 12'h010;
  localparam bit [11:0] TIME_LO = 12'h018;
  localparam bit [11:0] NCO_PHASE0 = 12'h028;
  localparam bit [11:0] CMD_TIME_LO = 12'h040;
  localparam bit [11:0] CMD_TIME_HI = 12'h044;
  localparam bit [11:0] CMD_ARG0 = 12'h048;
  localparam bit [11:0] CMD_PUSH = 12'h050;
  localparam bit [11:0] CNT_CMD_LATE = 12'h080;
  localparam bit [11:0] CNT_OSC_SLOT = 12'h0B4;
  localparam bit [11:0] OSC_SLOTS = 12'h300;
  localparam bit [11:0] OSC_STATUS = 12'h304;
  localparam bit [11:0] BANK1_K1_0 = 12'h384;
  localparam bit [11:0] BANK0_K1_0 = 12'h344;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(PERIOD / 2) clk = ~clk;

  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic sync_in = 1'b0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire out_lane;
  wire out_marker;
  wire irq;

  hk_osc1 dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .sync_in   (sync_in),
      .out_lane  (out_lane),
      .out_marker(out_marker),
      .irq       (irq)
  );

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // APB master, one access at a time
  bit [31:0] last_rdata;
  bit last_error;

  task automatic apb(input bit wr, input bit [11:0] a, input bit [31:0] d);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1;
    do @(posedge clk); while (!pready);
    last_rdata = prdata;
    last_error = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input bit [11:0] a, input bit [31:0] d, input bit expect_err = 0);
    apb(1, a, d);
    if (last_error !== expect_err)
      fail($sformatf("write %h to %h, error %0b expected %0b", d, a, last_error, expect_err));
  endtask

  task automatic rd_expect(input bit [11:0] a, input bit [31:0] exp);
    apb(0, a, 0);
    if (last_error) fail($sformatf("read %h refused", a));
    if (last_rdata !== exp) fail($sformatf("read %h: %h, expected %h", a, last_rdata, exp));
  endtask

  task automatic push_osc(input bit [63:0] t, input int slot, input bit start, input bit err);
    wr(CMD_TIME_LO, t[31:0]);
    wr(CMD_TIME_HI, t[63:32]);
    wr(CMD_ARG0, (32'(slot) << 4) | 32'(start));
    wr(CMD_PUSH, 32'd5, err);
  endtask

  // Pins while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (pready !== 1'b0) fail("pready high in reset");
      if (out_lane !== 1'b1) fail("out_lane not 1 in reset");
      if (out_marker !== 1'b0 || irq !== 1'b0) fail("marker or irq high in reset");
    end
  end

  initial begin
    bit [63:0] now;
    bit [63:0] start_time;
    int slot;

    // Access phase in the first cycle after reset
    #1 rst_n = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) begin
      psel  = 1;
      paddr = BUILD;
    end
    @(posedge clk) #1 rst_n = 1;
    @(negedge clk) penable = 1;
    do @(posedge clk); while (!pready);
    if (pslverr || prdata !== 32'h0100_0101) fail("BUILD in the first cycle after reset");
    @(negedge clk) begin
      psel = 0;
      penable = 0;
    end

    // Identification and the slot count after reset
    rd_expect(ID, 32'h484B_4453);
    rd_expect(BUILD, 32'h0100_0101);
    rd_expect(OSC_SLOTS, 32'd1);
    rd_expect(OSC_STATUS, 32'd0);
    wr(NCO_PHASE0, 32'h1234_5678);
    rd_expect(NCO_PHASE0, 32'h1234_5678);

    // Slot count: zero refused, a second write within 8 cycles refused
    wr(OSC_SLOTS, 32'd0, 1);
    wr(OSC_SLOTS, 32'd3);
    wr(OSC_SLOTS, 32'd2, 1);
    rd_expect(OSC_SLOTS, 32'd3);

    // Slot words: bank 1 is inactive after reset, bank 0 is active
    wr(BANK1_K1_0, 32'h061C_8864);
    rd_expect(BANK1_K1_0, 32'h061C_8864);
    wr(BANK0_K1_0, 32'h061C_8864, 1);

    // A start on its own slot, one off its slot and a retune
    apb(0, TIME_LO, 0);
    now = 64'(last_rdata);
    slot = 2;
    start_time = now + 400;
    while (start_time % 3 != 64'(slot)) start_time++;
    push_osc(start_time, slot, 1'b1, 1'b0);
    rd_expect(OSC_STATUS, 32'h0000_0100);
    push_osc(start_time + 65, slot, 1'b1, 1'b1);
    rd_expect(CNT_OSC_SLOT, 32'd1);
    rd_expect(CNT_CMD_LATE, 32'd0);
    rd_expect(IRQ_STATUS, 32'h1);
    wr(CMD_PUSH, 32'd0, 1);
    rd_expect(CNT_OSC_SLOT, 32'd1);

    // The slot runs once its sample is on the lane port
    do begin
      apb(0, TIME_LO, 0);
    end while (64'(last_rdata) <= start_time);
    rd_expect(OSC_STATUS, 32'h0000_0004);
    wr(OSC_SLOTS, 32'd1, 1);

    // Nothing refused or flushed on the way
    rd_expect(STATUS, 32'h0000_0020);
    repeat (20) @(posedge clk);
    $display("slot %0d started at sample %0d, %0d cycles", slot, start_time, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
