// Testbench for hk_lf_cset against vectors from eng_ref.py
module tb_hk_lf_cset;

  `include "hk_defs.vh"

  localparam integer SET_WORDS = 64;
  localparam integer WORDS = 3 * SET_WORDS + HK_HTAPS;
  localparam integer WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_prep_start = 1'b0;
  logic reg_prep_set = 1'b0;
  logic [31:0] reg_prep_cfg = '0;
  logic [2*HK_CSD_W-1:0] reg_prep_kc = '0;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_d = '0;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_a = '0;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_b = '0;
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [2*SET_WORDS*HK_K_W-1:0] cset_f;
  wire [2*SET_WORDS*HK_K_W-1:0] cset_r;
  wire [2*SET_WORDS*HK_K_W-1:0] cset_g;
  wire [2*HK_HTAPS*HK_K_W-1:0] cset_h;
  wire [2*HK_S_W-1:0] cset_thr;
  wire [2*HK_STATES-1:0] cset_mask;

  hk_lf_cset dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .reg_prep_set  (reg_prep_set),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .cset_f        (cset_f),
      .cset_r        (cset_r),
      .cset_g        (cset_g),
      .cset_h        (cset_h),
      .cset_thr      (cset_thr),
      .cset_mask     (cset_mask)
  );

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

  // One word of a set, in the order of the vector file
  function automatic logic [HK_K_W-1:0] set_word(input integer set, input integer index);
    if (index < SET_WORDS) return cset_f[(set*SET_WORDS+index)*HK_K_W+:HK_K_W];
    if (index < 2 * SET_WORDS) return cset_r[(set*SET_WORDS+index-SET_WORDS)*HK_K_W+:HK_K_W];
    if (index < 3 * SET_WORDS) return cset_g[(set*SET_WORDS+index-2*SET_WORDS)*HK_K_W+:HK_K_W];
    return cset_h[(set*HK_HTAPS+index-3*SET_WORDS)*HK_K_W+:HK_K_W];
  endfunction

  // Reset contents
  task automatic check_reset_set(input integer set);
    for (int index = 0; index < WORDS; index++) begin
      if (set_word(set, index) !== '0)
        fail($sformatf("set %0d word %0d not zero after reset", set, index));
    end
    if (cset_thr[set*HK_S_W+:HK_S_W] !== 26'h0800000) fail("THR after reset");
    if (cset_mask[set*HK_STATES+:HK_STATES] !== '0) fail("mask after reset");
  endtask

  integer file;
  integer count;
  integer target;
  integer expect_error;
  integer expect_thr;
  integer expect_mask;
  logic [31:0] fields[15];
  logic [HK_K_W-1:0] expect_words[WORDS];
  logic [HK_K_W-1:0] other_words[WORDS];
  logic [HK_S_W-1:0] other_thr;
  logic [HK_STATES-1:0] other_mask;
  integer wait_cycles;
  integer max_cycles = 0;

  initial begin
    file = $fopen("vectors.hex", "r");
    if (file == 0) fail("cannot open vectors.hex");
    void'($fscanf(file, "%d", count));

    repeat (3) tick();
    rst_n = 1'b1;
    tick();
    check_reset_set(0);
    check_reset_set(1);

    for (int number = 0; number < count; number++) begin
      void'($fscanf(file, "%h %h %h %h", target, expect_error, expect_thr, expect_mask));
      for (int index = 0; index < 15; index++) void'($fscanf(file, "%h", fields[index]));
      for (int index = 0; index < WORDS; index++) void'($fscanf(file, "%h", expect_words[index]));

      // Bank fields and a snapshot of the other set
      tick();
      reg_prep_cfg = fields[0];
      reg_prep_kc  = {fields[2][HK_CSD_W-1:0], fields[1][HK_CSD_W-1:0]};
      for (int res = 0; res < HK_RES; res++) begin
        reg_prep_d[res*HK_CSD_W+:HK_CSD_W] = fields[3+res][HK_CSD_W-1:0];
        reg_prep_a[res*HK_CSD_W+:HK_CSD_W] = fields[7+res][HK_CSD_W-1:0];
        reg_prep_b[res*HK_CSD_W+:HK_CSD_W] = fields[11+res][HK_CSD_W-1:0];
      end
      reg_prep_set = target[0];
      for (int index = 0; index < WORDS; index++) other_words[index] = set_word(1 - target, index);
      other_thr  = cset_thr[(1-target)*HK_S_W+:HK_S_W];
      other_mask = cset_mask[(1-target)*HK_STATES+:HK_STATES];

      // Request and wait for done
      tick();
      reg_prep_start = 1'b1;
      tick();
      reg_prep_start = 1'b0;
      reg_prep_set = ~target[0];
      wait_cycles = 1;
      while (!lf_prep_done) begin
        if (!lf_prep_busy) fail("busy low before done");
        tick();
        wait_cycles++;
        if (wait_cycles > HK_PREP_MAX_CYC)
          fail($sformatf("case %0d runs past %0d cycles", number, HK_PREP_MAX_CYC));
      end
      if (lf_prep_busy) fail("busy high with done");
      if (wait_cycles > max_cycles) max_cycles = wait_cycles;

      // Results
      if (lf_prep_error !== expect_error[0])
        fail($sformatf("case %0d error %0b, expected %0d", number, lf_prep_error, expect_error));
      if (expect_thr != 0 || !expect_error) begin
        for (int index = 0; index < WORDS; index++) begin
          if (set_word(target, index) !== expect_words[index])
            fail($sformatf(
                 "case %0d set %0d word %0d is %h, expected %h",
                 number,
                 target,
                 index,
                 set_word(
                     target, index
                 ),
                 expect_words[index]
                 ));
        end
      end
      if (!expect_error) begin
        if (cset_thr[target*HK_S_W+:HK_S_W] !== expect_thr[HK_S_W-1:0])
          fail($sformatf(
               "case %0d THR %h, expected %h", number, cset_thr[target*HK_S_W+:HK_S_W], expect_thr
               ));
      end
      if (cset_mask[target*HK_STATES+:HK_STATES] !== expect_mask[HK_STATES-1:0])
        fail($sformatf(
             "case %0d mask %h, expected %h",
             number,
             cset_mask[target*HK_STATES+:HK_STATES],
             expect_mask
             ));

      // Other set untouched
      for (int index = 0; index < WORDS; index++) begin
        if (set_word(1 - target, index) !== other_words[index])
          fail($sformatf("case %0d changed word %0d of the other set", number, index));
      end
      if (cset_thr[(1-target)*HK_S_W+:HK_S_W] !== other_thr || cset_mask[(1-target)*HK_STATES+:HK_STATES] !== other_mask)
        fail($sformatf("case %0d changed THR or mask of the other set", number));

      $display("case %0d: set %0d error %0d in %0d cycles", number, target, expect_error,
               wait_cycles);
      repeat ($urandom_range(0, 5)) tick();
    end

    $display("longest preparation %0d cycles", max_cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
