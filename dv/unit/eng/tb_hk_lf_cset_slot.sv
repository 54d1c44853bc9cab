// Testbench for the one-lane hk_lf_cset against slot set vectors from slot_vectors.py
module tb_hk_lf_cset_slot;

  `include "hk_defs.vh"
  `include "hk_osc_defs.vh"

  localparam integer SETS = HK_OSC_SETS;
  localparam integer F_WORDS = 80;
  localparam integer R_WORDS = 20;
  localparam integer G_WORDS = 32;
  localparam integer H_WORDS = 6;
  localparam integer L_WORDS = 8;
  localparam integer Z_WORDS = 2;
  localparam integer NARROW = F_WORDS + R_WORDS + G_WORDS + H_WORDS + L_WORDS + Z_WORDS;
  localparam integer WIDE = 4 + 4 + 2;
  localparam integer WATCHDOG = 400000;

  wire clk;
  logic rst_n = 1'b0;
  wire reg_prep_start;
  wire reg_prep_set;
  wire [31:0] reg_prep_cfg;
  wire [2*HK_CSD_W-1:0] reg_prep_kc;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  logic [HK_OSC_SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0 = '0;
  logic [HK_OSC_SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1 = '0;
  logic [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1 = '0;
  logic [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2 = '0;
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  wire [SETS*F_WORDS*HK_K_W-1:0] cset_f;
  wire [SETS*R_WORDS*HK_K_W-1:0] cset_r;
  wire [SETS*G_WORDS*HK_K_W-1:0] cset_g;
  wire [SETS*H_WORDS*HK_K_W-1:0] cset_h;
  wire [SETS*4*HK_OSC_W-1:0] cset_fo;
  wire [SETS*4*HK_OSC_W-1:0] cset_go;
  wire [SETS*L_WORDS*HK_K_W-1:0] cset_l;
  wire [SETS*2*HK_OSC_W-1:0] cset_lo;
  wire [SETS*Z_WORDS*HK_K_W-1:0] cset_z;
  wire [SETS*2*HK_OSC_IC_W-1:0] cset_ic;
  wire [SETS*HK_S_W-1:0] cset_thr;
  wire [2*HK_STATES-1:0] cset_mask;

  hk_lf_cset #(
      .LANES(1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .reg_prep_set  (reg_prep_set),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_kc_b ('0),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band ('0),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .osc_prep_k0   (osc_prep_k0),
      .osc_prep_k1   (osc_prep_k1),
      .osc_prep_ic1  (osc_prep_ic1),
      .osc_prep_ic2  (osc_prep_ic2),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .lf_prep_cause (lf_prep_cause),
      .cset_f        (cset_f),
      .cset_r        (cset_r),
      .cset_g        (cset_g),
      .cset_h        (cset_h),
      .cset_fo       (cset_fo),
      .cset_go       (cset_go),
      .cset_l        (cset_l),
      .cset_lo       (cset_lo),
      .cset_z        (cset_z),
      .cset_ic       (cset_ic),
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
      .reg_prep_d    (reg_prep_d),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b)
  );

  // Narrow words of set q in the order of the vector file
  function automatic logic [HK_K_W-1:0] narrow_word(input integer q, input integer index);
    integer at;
    at = index;
    if (at < F_WORDS) return cset_f[(q*F_WORDS+at)*HK_K_W+:HK_K_W];
    at -= F_WORDS;
    if (at < R_WORDS) return cset_r[(q*R_WORDS+at)*HK_K_W+:HK_K_W];
    at -= R_WORDS;
    if (at < G_WORDS) return cset_g[(q*G_WORDS+at)*HK_K_W+:HK_K_W];
    at -= G_WORDS;
    if (at < H_WORDS) return cset_h[(q*H_WORDS+at)*HK_K_W+:HK_K_W];
    at -= H_WORDS;
    if (at < L_WORDS) return cset_l[(q*L_WORDS+at)*HK_K_W+:HK_K_W];
    at -= L_WORDS;
    return cset_z[(q*Z_WORDS+at)*HK_K_W+:HK_K_W];
  endfunction

  // Wide words of set q: F block, G_0 and G_1 of the oscillator rows, L[8] and L[9], then IC
  function automatic logic [HK_OSC_W-1:0] wide_word(input integer q, input integer index);
    if (index < 4) return cset_fo[(q*4+index)*HK_OSC_W+:HK_OSC_W];
    if (index < 8) return cset_go[(q*4+index-4)*HK_OSC_W+:HK_OSC_W];
    if (index < 10) return cset_lo[(q*2+index-8)*HK_OSC_W+:HK_OSC_W];
    return {{(HK_OSC_W - HK_OSC_IC_W) {1'b0}}, cset_ic[(q*2+index-10)*HK_OSC_IC_W+:HK_OSC_IC_W]};
  endfunction

  function automatic logic [HK_S_W-1:0] thr_of(input integer q);
    return cset_thr[q*HK_S_W+:HK_S_W];
  endfunction

  // Reset contents
  task automatic check_reset();
    for (int q = 0; q < SETS; q++) begin
      for (int index = 0; index < NARROW; index++) begin
        if (narrow_word(q, index) !== '0)
          u_host.fail($sformatf("set %0d word %0d after reset", q, index));
      end
      for (int index = 0; index < WIDE + 2; index++) begin
        if (wide_word(q, index) !== '0)
          u_host.fail($sformatf("set %0d wide %0d after reset", q, index));
      end
      if (thr_of(q) !== 26'h0800000) u_host.fail("THR after reset");
    end
    if (cset_mask !== '0) u_host.fail("mask after reset");
  endtask

  integer file;
  integer count;
  integer target;
  integer expect_error;
  integer expect_mask;
  integer specified;
  integer reset_at;
  integer expect_cause;
  logic [31:0] fields[15];
  logic [31:0] words[4*HK_OSC_SLOTS];
  logic [HK_S_W-1:0] expect_thr[HK_OSC_SLOTS];
  logic [HK_K_W-1:0] expect_narrow[HK_OSC_SLOTS][NARROW];
  logic [HK_OSC_W-1:0] expect_wide[HK_OSC_SLOTS][WIDE+2];
  logic [HK_K_W-1:0] other_narrow[HK_OSC_SLOTS][NARROW];
  logic [HK_OSC_W-1:0] other_wide[HK_OSC_SLOTS][WIDE+2];
  logic [HK_S_W-1:0] other_thr[HK_OSC_SLOTS];
  logic [HK_STATES-1:0] other_mask;
  integer wait_cycles;

  initial begin
    file = $fopen("vectors.hex", "r");
    if (file == 0) u_host.fail("cannot open vectors.hex");
    if ($fscanf(file, "%d", count) != 1) u_host.fail("vector count");

    repeat (3) u_host.tick();
    rst_n = 1'b1;
    u_host.tick();
    check_reset();

    for (int number = 0; number < count; number++) begin
      if ($fscanf(
              file,
              "%h %h %h %h %h %h",
              target,
              expect_error,
              expect_mask,
              specified,
              reset_at,
              expect_cause
          ) != 6)
        u_host.fail("case header");
      for (int index = 0; index < 15; index++) void'($fscanf(file, "%h", fields[index]));
      for (int index = 0; index < 4 * HK_OSC_SLOTS; index++)
      void'($fscanf(file, "%h", words[index]));
      for (int s = 0; s < HK_OSC_SLOTS; s++) begin
        void'($fscanf(file, "%h", expect_thr[s]));
        for (int index = 0; index < NARROW; index++)
        void'($fscanf(file, "%h", expect_narrow[s][index]));
        for (int index = 0; index < WIDE + 2; index++) begin
          if ($fscanf(file, "%h", expect_wide[s][index]) != 1) u_host.fail("short vector file");
        end
      end

      // Bank and slot words, and a snapshot of the other bank set
      u_host.load_bank(fields, target);
      for (int s = 0; s < HK_OSC_SLOTS; s++) begin
        osc_prep_k0[s*HK_OSC_K0_W+:HK_OSC_K0_W]  = words[4*s];
        osc_prep_k1[s*HK_OSC_K1_W+:HK_OSC_K1_W]  = words[4*s+1][HK_OSC_K1_W-1:0];
        osc_prep_ic1[s*HK_OSC_IC_W+:HK_OSC_IC_W] = words[4*s+2][HK_OSC_IC_W-1:0];
        osc_prep_ic2[s*HK_OSC_IC_W+:HK_OSC_IC_W] = words[4*s+3][HK_OSC_IC_W-1:0];
      end

      // Reset in mid-preparation: every set returns to its reset value, and the
      // request is then made again from the start
      if (reset_at != 0) begin
        u_host.start();
        repeat (reset_at) u_host.tick();
        if (!lf_prep_busy) u_host.fail("not busy before the reset");
        rst_n = 1'b0;
        u_host.tick();
        if (lf_prep_busy || lf_prep_done || lf_prep_error) u_host.fail("status in reset");
        check_reset();
        rst_n = 1'b1;
        u_host.tick();
        check_reset();
        $display("case %0d: reset %0d cycles into the preparation", number, reset_at);
      end

      for (int s = 0; s < HK_OSC_SLOTS; s++) begin
        for (int index = 0; index < NARROW; index++)
        other_narrow[s][index] = narrow_word(3 * (1 - target) + s, index);
        for (int index = 0; index < WIDE + 2; index++)
        other_wide[s][index] = wide_word(3 * (1 - target) + s, index);
        other_thr[s] = thr_of(3 * (1 - target) + s);
      end
      other_mask = cset_mask[(1-target)*HK_STATES+:HK_STATES];

      // Request and wait for done
      u_host.prepare(number, target, wait_cycles);

      // Results of the three slot sets
      u_host.check_error(number, expect_error);
      if (lf_prep_cause !== expect_cause[HK_PREP_CAUSE_W-1:0])
        u_host.fail($sformatf(
                    "case %0d cause %0d, expected %0d", number, lf_prep_cause, expect_cause));
      // Constants of a bank outside the format are not specified
      for (int s = 0; s < HK_OSC_SLOTS && specified != 0; s++) begin
        for (int index = 0; index < NARROW; index++) begin
          if (narrow_word(3 * target + s, index) !== expect_narrow[s][index])
            u_host.fail($sformatf(
                        "case %0d slot %0d word %0d is %h, expected %h",
                        number,
                        s,
                        index,
                        narrow_word(
                            3 * target + s, index
                        ),
                        expect_narrow[s][index]
                        ));
        end
        for (int index = 0; index < WIDE + 2; index++) begin
          if (wide_word(3 * target + s, index) !== expect_wide[s][index])
            u_host.fail($sformatf(
                        "case %0d slot %0d wide word %0d is %h, expected %h",
                        number,
                        s,
                        index,
                        wide_word(
                            3 * target + s, index
                        ),
                        expect_wide[s][index]
                        ));
        end
        if (expect_thr[s] != 0 && thr_of(3 * target + s) !== expect_thr[s])
          u_host.fail($sformatf(
                      "case %0d slot %0d THR %h, expected %h",
                      number,
                      s,
                      thr_of(
                          3 * target + s
                      ),
                      expect_thr[s]
                      ));
      end
      u_host.check_mask(number, target, expect_mask);

      // Other bank set untouched
      for (int s = 0; s < HK_OSC_SLOTS; s++) begin
        for (int index = 0; index < NARROW; index++) begin
          if (narrow_word(3 * (1 - target) + s, index) !== other_narrow[s][index])
            u_host.fail($sformatf("case %0d changed word %0d of the other set", number, index));
        end
        for (int index = 0; index < WIDE + 2; index++) begin
          if (wide_word(3 * (1 - target) + s, index) !== other_wide[s][index])
            u_host.fail($sformatf("case %0d changed wide word %0d of the other set", number, index
                        ));
        end
        if (thr_of(3 * (1 - target) + s) !== other_thr[s])
          u_host.fail($sformatf("case %0d changed THR of the other set", number));
      end
      if (cset_mask[(1-target)*HK_STATES+:HK_STATES] !== other_mask)
        u_host.fail($sformatf("case %0d changed the mask of the other set", number));

      $display("case %0d: bank set %0d error %0d in %0d cycles", number, target, expect_error,
               wait_cycles);
      repeat ($urandom_range(0, 5)) u_host.tick();
    end

    u_host.finish();
  end

endmodule
