// Clock and bank side of a preparation request, shared by the hk_lf_cset testbenches
module hk_tb_prep_host (
    clk,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    cset_mask,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b
);

  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

  parameter integer WATCHDOG = 200000;

  output logic clk;
  input wire lf_prep_busy;
  input wire lf_prep_done;
  input wire lf_prep_error;
  input wire [2*HK_STATES-1:0] cset_mask;
  output logic reg_prep_start;
  output logic reg_prep_set;
  output logic [31:0] reg_prep_cfg;
  output logic [2*HK_CSD_W-1:0] reg_prep_kc;
  output logic [2*HK_CSD_W-1:0] reg_prep_kc_b;
  output logic [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  output logic [HK_RES-1:0] reg_prep_band;
  output logic [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  output logic [HK_RES*HK_CSD_W-1:0] reg_prep_b;

  initial begin
    clk = 1'b0;
    reg_prep_start = 1'b0;
    reg_prep_set = 1'b0;
    reg_prep_cfg = '0;
    reg_prep_kc = '0;
    reg_prep_kc_b = '0;
    reg_prep_d = '0;
    reg_prep_band = '0;
    reg_prep_a = '0;
    reg_prep_b = '0;
  end

  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  integer errors = 0;
  integer max_cycles = 0;

  // Inputs change and outputs are read just after the edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: %s", what);
    $fatal(1);
  endtask

  // Bank fields in the order of the vector file. KC2 and KC3 stay zero until load_center_b.
  task automatic load_bank(input logic [31:0] fields[15], input integer target);
    tick();
    reg_prep_cfg  = fields[0];
    reg_prep_kc   = {fields[2][HK_CSD_W-1:0], fields[1][HK_CSD_W-1:0]};
    reg_prep_kc_b = '0;
    for (int res = 0; res < HK_RES; res++) begin
      reg_prep_d[res*HK_CSD_W+:HK_CSD_W] = fields[3+res][HK_CSD_W-1:0];
      reg_prep_band[res] = fields[3+res][HK_BANK_D_BAND];
      reg_prep_a[res*HK_CSD_W+:HK_CSD_W] = fields[7+res][HK_CSD_W-1:0];
      reg_prep_b[res*HK_CSD_W+:HK_CSD_W] = fields[11+res][HK_CSD_W-1:0];
    end
    reg_prep_set = target[0];
  endtask

  // Second center of a dual-band record, right after load_bank
  task automatic load_center_b(input logic [31:0] kc2, input logic [31:0] kc3);
    reg_prep_kc_b = {kc3[HK_CSD_W-1:0], kc2[HK_CSD_W-1:0]};
  endtask

  task automatic start();
    tick();
    reg_prep_start = 1'b1;
    tick();
    reg_prep_start = 1'b0;
  endtask

  // The set select moves away from the target while the request runs
  task automatic prepare(input integer number, input integer target, output integer wait_cycles);
    start();
    reg_prep_set = ~target[0];
    wait_cycles  = 1;
    while (!lf_prep_done) begin
      if (!lf_prep_busy) fail("busy low before done");
      tick();
      wait_cycles++;
      if (wait_cycles > HK_PREP_MAX_CYC)
        fail($sformatf("case %0d runs past %0d cycles", number, HK_PREP_MAX_CYC));
    end
    if (lf_prep_busy) fail("busy high with done");
    if (wait_cycles > max_cycles) max_cycles = wait_cycles;
  endtask

  task automatic check_error(input integer number, input integer expect_error);
    if (lf_prep_error !== expect_error[0])
      fail($sformatf("case %0d error %0b, expected %0d", number, lf_prep_error, expect_error));
  endtask

  task automatic check_mask(input integer number, input integer target, input integer expect_mask);
    if (cset_mask[target*HK_STATES+:HK_STATES] !== expect_mask[HK_STATES-1:0])
      fail($sformatf(
           "case %0d mask %h, expected %h",
           number,
           cset_mask[target*HK_STATES+:HK_STATES],
           expect_mask
           ));
  endtask

  task automatic finish();
    $display("longest preparation %0d cycles", max_cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  endtask

endmodule
