// Testbench for hk_lf_cset against vectors from eng_ref.py
module tb_hk_lf_cset;

  `include "hk_defs.vh"

  localparam integer SET_WORDS = 64;
  localparam integer WORDS = 3 * SET_WORDS + HK_HTAPS;
  localparam integer WATCHDOG = 200000;
  localparam integer CAUSE_INPUT_SUM = 6;

  wire clk;
  logic rst_n = 1'b0;
  wire reg_prep_start;
  wire reg_prep_set;
  wire [31:0] reg_prep_cfg;
  wire [2*HK_CSD_W-1:0] reg_prep_kc;
  wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  wire [HK_RES-1:0] reg_prep_band;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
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
      .reg_prep_kc_b (reg_prep_kc_b),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band (reg_prep_band),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .lf_prep_cause (lf_prep_cause),
      .cset_f        (cset_f),
      .cset_r        (cset_r),
      .cset_g        (cset_g),
      .cset_h        (cset_h),
      .cset_thr      (cset_thr),
      .cset_mask     (cset_mask)
  );

  hk_tb_prep_host #(
      .WATCHDOG(WATCHDOG)
  ) u_host (
      .clk           (clk),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .cset_mask     (cset_mask),
      .reg_prep_start(reg_prep_start),
      .reg_prep_set  (reg_prep_set),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_kc_b (reg_prep_kc_b),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band (reg_prep_band),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b)
  );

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
        u_host.fail($sformatf("set %0d word %0d not zero after reset", set, index));
    end
    if (cset_thr[set*HK_S_W+:HK_S_W] !== 26'h0800000) u_host.fail("THR after reset");
    if (cset_mask[set*HK_STATES+:HK_STATES] !== '0) u_host.fail("mask after reset");
  endtask

  integer file;
  integer count;
  integer target;
  integer expect_error;
  integer expect_thr;
  integer expect_mask;
  integer expect_cause;
  logic [31:0] fields[15];
  logic [31:0] center_b[2];
  bit dual;
  logic [HK_K_W-1:0] expect_words[WORDS];
  logic [HK_K_W-1:0] other_words[WORDS];
  logic [HK_S_W-1:0] other_thr;
  logic [HK_STATES-1:0] other_mask;
  integer wait_cycles;

  initial begin
    file = $fopen("vectors.hex", "r");
    if (file == 0) u_host.fail("cannot open vectors.hex");
    void'($fscanf(file, "%d", count));
    // Dual-band vector files carry KC2 and KC3 after B3
    dual = $test$plusargs("dual");

    repeat (3) u_host.tick();
    rst_n = 1'b1;
    u_host.tick();
    check_reset_set(0);
    check_reset_set(1);

    for (int number = 0; number < count; number++) begin
      void'($fscanf(
          file, "%h %h %h %h %h", target, expect_error, expect_thr, expect_mask, expect_cause
      ));
      for (int index = 0; index < 15; index++) void'($fscanf(file, "%h", fields[index]));
      center_b = '{0, 0};
      if (dual) for (int index = 0; index < 2; index++) void'($fscanf(file, "%h", center_b[index]));
      for (int index = 0; index < WORDS; index++) void'($fscanf(file, "%h", expect_words[index]));

      // Bank fields and a snapshot of the other set
      u_host.load_bank(fields, target);
      u_host.load_center_b(center_b[0], center_b[1]);
      for (int index = 0; index < WORDS; index++) other_words[index] = set_word(1 - target, index);
      other_thr  = cset_thr[(1-target)*HK_S_W+:HK_S_W];
      other_mask = cset_mask[(1-target)*HK_STATES+:HK_STATES];

      // Request and wait for done
      u_host.prepare(number, target, wait_cycles);

      // Results
      u_host.check_error(number, expect_error);
      if (expect_thr != 0 || !expect_error) begin
        for (int index = 0; index < WORDS; index++) begin
          if (set_word(target, index) !== expect_words[index])
            u_host.fail($sformatf(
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
      // THR is written as computed after a refusal by the input sum
      if (!expect_error || expect_cause == CAUSE_INPUT_SUM) begin
        if (cset_thr[target*HK_S_W+:HK_S_W] !== expect_thr[HK_S_W-1:0])
          u_host.fail(
              $sformatf(
              "case %0d THR %h, expected %h", number, cset_thr[target*HK_S_W+:HK_S_W], expect_thr));
      end
      u_host.check_mask(number, target, expect_mask);
      if (lf_prep_cause !== expect_cause[HK_PREP_CAUSE_W-1:0])
        u_host.fail($sformatf(
                    "case %0d cause %0d, expected %0d", number, lf_prep_cause, expect_cause));

      // Other set untouched
      for (int index = 0; index < WORDS; index++) begin
        if (set_word(1 - target, index) !== other_words[index])
          u_host.fail($sformatf("case %0d changed word %0d of the other set", number, index));
      end
      if (cset_thr[(1-target)*HK_S_W+:HK_S_W] !== other_thr || cset_mask[(1-target)*HK_STATES+:HK_STATES] !== other_mask)
        u_host.fail($sformatf("case %0d changed THR or mask of the other set", number));

      $display("case %0d: set %0d error %0d cause %0d in %0d cycles", number, target, expect_error,
               expect_cause, wait_cycles);
      repeat ($urandom_range(0, 5)) u_host.tick();
    end

    u_host.finish();
  end

endmodule
