// Unit testbench of the modulator loop (hk_loop)

module tb_hk_loop;
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

  // Resonator count of the loop under test, set with -GRES
  parameter int RES = HK_RES;
  localparam int STATES = 2 * RES;

  localparam integer MaxCycles = 65536;
  localparam integer MaxBanks = 64;
  // CFG, KC0, KC1, D, A, B, KC2, KC3 and the expected preparation error
  localparam integer BankWords = 18;
  localparam integer StimW = 104;
  localparam integer ExpW = 512;

  // Fields of an expected word above the decision and flag bits
  localparam integer ExpBaseLsb = 16;
  localparam integer ExpStateLsb = 136;
  localparam integer ExpDitherLsb = 344;
  localparam integer ExpDitherValid = 424;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Stimulus side
  logic [HK_LANES*HK_X_W-1:0] nco_x;
  logic time_phase;
  logic time_restart_early;
  logic seq_swap_valid;
  logic [HK_LANE_W-1:0] seq_swap_lane;
  logic seq_dith_valid;
  logic [HK_LANE_W-1:0] seq_dith_lane;
  logic seq_dith_enable;
  logic [3:0] seq_dith_level;
  logic reg_prep_start;
  logic reg_prep_set;
  logic [31:0] reg_prep_cfg;
  logic [2*HK_CSD_W-1:0] reg_prep_kc;
  logic [2*HK_CSD_W-1:0] reg_prep_kc_b;
  logic [RES*HK_CSD_W-1:0] reg_prep_d;
  logic [HK_RES-1:0] reg_prep_band;
  logic [RES*HK_CSD_W-1:0] reg_prep_a;
  logic [RES*HK_CSD_W-1:0] reg_prep_b;
  logic [30:0] reg_dither_seed;

  // Unit outputs
  logic [HK_LANES-1:0] qz_dec;
  logic stab_overload;
  logic lf_prep_busy;
  logic lf_prep_done;
  logic lf_prep_error;
  logic [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  hk_loop #(
      .RES(RES)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .nco_x             (nco_x),
      .time_phase        (time_phase),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (seq_swap_lane),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (seq_dith_lane),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_band     (reg_prep_band),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .qz_dec            (qz_dec),
      .stab_overload     (stab_overload),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  // Internal loop signals that the model also predicts
  wire [HK_LANES*HK_DITH_W-1:0] qz_dither = u_loop.qz_dither;
  wire stab_restart = u_loop.stab_restart;
  wire [HK_LANES*HK_B_W-1:0] lf_base_sum = u_loop.lf_base_sum;
  wire [HK_LANES*HK_B_W-1:0] lf_base_carry = u_loop.lf_base_carry;
  wire [STATES*HK_S_W-1:0] lf_state = u_loop.lf_state;
  wire lf_state_valid = u_loop.lf_state_valid;
  wire [HK_S_W-1:0] lf_state_thr = u_loop.lf_state_thr;
  wire [STATES-1:0] lf_state_mask = u_loop.lf_state_mask;

  // Test files from the model
  logic [StimW-1:0] stim_mem[MaxCycles];
  logic [ExpW-1:0] exp_mem[MaxCycles];
  logic [31:0] bank_mem[MaxBanks*BankWords];
  logic [63:0] params[4];

  integer cycles;
  integer cycle;
  integer watchdog;
  integer errors;
  integer dump_fd;
  logic keep_going;
  integer resets;
  integer prep_cycles;
  logic prep_open;
  logic prep_expect_error;
  integer flags_expected;
  integer flags_seen;
  integer flags_before;
  logic [ExpW-1:0] exp_prev;

  // Watchdog
  initial begin
    watchdog = 0;
    forever begin
      @(posedge clk);
      watchdog = watchdog + 1;
      if (watchdog > cycles + 64 * resets + 200) fail_now("watchdog expired");
    end
  end

  // With +keep_going mismatches are only counted, to see more than the first
  task automatic fail_now(input string reason);
    if (keep_going) begin
      errors = errors + 1;
      if (errors <= 20) $display("error: %s", reason);
      return;
    end
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic dump_cycle(input integer c);
    logic [HK_B_W-1:0] base;
    $fwrite(dump_fd, "%0d %h %h", c, qz_dec, qz_dither);
    for (int k = 0; k < HK_LANES; k++) begin
      base = lf_base_sum[HK_B_W*k+:HK_B_W] + lf_base_carry[HK_B_W*k+:HK_B_W];
      $fwrite(dump_fd, " %h", base);
    end
    $fwrite(dump_fd, " %b %h %b %b %b %b %b %h %h\n", lf_state_valid, lf_state, stab_restart,
            stab_overload, lf_prep_busy, lf_prep_done, lf_prep_error, lf_state_thr, lf_state_mask);
  endtask

  function automatic logic signed [HK_B_W-1:0] exp_base(input logic [ExpW-1:0] e, input integer k);
    exp_base = e[ExpBaseLsb+HK_B_W*k+:HK_B_W];
  endfunction

  task automatic show_bases(input logic [ExpW-1:0] e);
    for (int k = 0; k < HK_LANES; k++)
      $display(
          "  model base lane %0d = %0d (%f)",
          k,
          exp_base(
              e, k
          ),
          real'(exp_base(
              e, k
          )) / real'(1 << HK_V_FRAC)
      );
  endtask

  // Drive one cycle of stimulus
  task automatic drive(input integer c);
    logic [StimW-1:0] s;
    integer bank;
    s = stim_mem[c];
    nco_x = s[79:0];
    time_phase = s[80];
    // The loop takes the restart one cycle early, from the next cycle's stimulus
    time_restart_early = c + 1 < cycles && !stim_mem[c+1][103] ? stim_mem[c+1][81] : 1'b0;
    seq_swap_valid = s[82];
    seq_swap_lane = s[84:83];
    seq_dith_valid = s[85];
    seq_dith_lane = s[87:86];
    seq_dith_enable = s[88];
    seq_dith_level = s[92:89];
    reg_prep_start = s[93];
    if (s[93]) begin
      if (prep_open) fail_now($sformatf("cycle %0d: preparation requested while busy", c));
      bank = int'(s[102:95]);
      reg_prep_set = s[94];
      reg_prep_cfg = bank_mem[BankWords*bank];
      reg_prep_kc = {bank_mem[BankWords*bank+2][23:0], bank_mem[BankWords*bank+1][23:0]};
      reg_prep_kc_b = {bank_mem[BankWords*bank+16][23:0], bank_mem[BankWords*bank+15][23:0]};
      reg_prep_band = '0;
      for (int i = 0; i < RES; i++) begin
        reg_prep_d[HK_CSD_W*i+:HK_CSD_W] = bank_mem[BankWords*bank+3+i][23:0];
        reg_prep_band[i] = bank_mem[BankWords*bank+3+i][HK_BANK_D_BAND];
        reg_prep_a[HK_CSD_W*i+:HK_CSD_W] = bank_mem[BankWords*bank+7+i][23:0];
        reg_prep_b[HK_CSD_W*i+:HK_CSD_W] = bank_mem[BankWords*bank+11+i][23:0];
      end
      prep_expect_error = bank_mem[BankWords*bank+17][0];
      prep_open = 1'b1;
      prep_cycles = 0;
    end
    if (s[82] && prep_open)
      fail_now($sformatf("cycle %0d: bank swap before the preparation finished", c));
  endtask

  // Compare the outputs of one cycle
  task automatic check(input integer c);
    logic [ExpW-1:0] e;
    logic [HK_B_W-1:0] sum;
    logic [63:0] block;
    logic signed [HK_DITH_W-1:0] want_dither;
    logic signed [HK_DITH_W-1:0] got_dither;
    logic signed [HK_S_W-1:0] want_state;
    logic signed [HK_S_W-1:0] got_state;
    logic signed [HK_B_W-1:0] got_base;
    e = exp_mem[c];
    block = e[511:448];

    // Decisions
    if (e[4]) begin
      for (int k = 0; k < HK_LANES; k++) begin
        if (qz_dec[k] !== e[k]) begin
          if (errors < 20) begin
            $display("decision mismatch: cycle %0d block %0d lane %0d expected %0d actual %0d", c,
                     block, k, e[k] ? 1 : -1, qz_dec[k] === 1'b1 ? 1 : -1);
            show_bases(exp_prev);
          end
          fail_now($sformatf("qz_dec lane %0d at cycle %0d", k, c));
        end
      end
    end

    // Base values of the block at D = 2
    if (e[9]) begin
      for (int k = 0; k < HK_LANES; k++) begin
        sum = lf_base_sum[HK_B_W*k+:HK_B_W] + lf_base_carry[HK_B_W*k+:HK_B_W];
        if (sum !== exp_base(e, k)) begin
          if (errors < 20) begin
            got_base = sum;
            $display("base mismatch: cycle %0d block %0d lane %0d expected %0d actual %0d", c,
                     block + 1, k, exp_base(e, k), got_base);
            show_bases(e);
          end
          fail_now($sformatf("lf_base lane %0d at cycle %0d", k, c));
        end
      end
    end

    // Chain state of an even block
    if (lf_state_valid && !e[7]) begin
      if (!e[8]) fail_now($sformatf("cycle %0d: lf_state_valid without a chain state", c));
      for (int l = 0; l < STATES; l++) begin
        want_state = e[ExpStateLsb+HK_S_W*l+:HK_S_W];
        got_state  = lf_state[HK_S_W*l+:HK_S_W];
        if (got_state !== want_state) begin
          if (errors < 20)
            $display(
                "state mismatch: cycle %0d block %0d index %0d: %0d, expected %0d",
                c,
                block + 1,
                l,
                got_state,
                want_state
            );
          fail_now($sformatf("lf_state %0d at cycle %0d", l, c));
        end
      end
    end

    // Dither of the block at D = 3
    if (e[ExpDitherValid] && !e[7]) begin
      for (int k = 0; k < HK_LANES; k++) begin
        want_dither = e[ExpDitherLsb+HK_DITH_W*k+:HK_DITH_W];
        got_dither  = qz_dither[HK_DITH_W*k+:HK_DITH_W];
        if (got_dither !== want_dither) begin
          if (errors < 20)
            $display(
                "dither mismatch: cycle %0d block %0d lane %0d: %0d, expected %0d",
                c,
                block + 2,
                k,
                got_dither,
                want_dither
            );
          fail_now($sformatf("qz_dither lane %0d at cycle %0d", k, c));
        end
      end
    end

    // Overload restart and count
    if (!e[7]) begin
      if (stab_restart !== e[5])
        fail_now($sformatf(
                 "cycle %0d block %0d: stab_restart %0b, expected %0b", c, block, stab_restart, e[5]
                 ));
      if (e[6]) flags_expected = flags_expected + 1;
      if (stab_overload === 1'b1) flags_seen = flags_seen + 1;
      if (flags_seen > flags_expected || flags_seen < flags_before)
        fail_now($sformatf(
                 "cycle %0d block %0d: %0d overload pulses, model has %0d",
                 c,
                 block,
                 flags_seen,
                 flags_expected
                 ));
      flags_before = flags_expected;
    end else begin
      flags_expected = flags_expected + int'(e[6]);
      flags_seen = flags_seen + int'(stab_overload === 1'b1);
      flags_before = flags_seen;
    end

    // Preparation
    if (prep_open) begin
      prep_cycles = prep_cycles + 1;
      if (lf_prep_done === 1'b1) begin
        if (lf_prep_error !== prep_expect_error)
          fail_now($sformatf(
                   "cycle %0d: lf_prep_error %0b, expected %0b", c, lf_prep_error, prep_expect_error
                   ));
        prep_open = 1'b0;
        $display("preparation done after %0d cycles", prep_cycles);
      end else if (prep_cycles > HK_PREP_MAX_CYC) begin
        fail_now($sformatf("cycle %0d: preparation still busy after %0d cycles", c, HK_PREP_MAX_CYC
                 ));
      end
    end
    exp_prev = e;
  endtask

  initial begin
    $readmemh("stim.hex", stim_mem);
    $readmemh("expect.hex", exp_mem);
    $readmemh("banks.hex", bank_mem);
    $readmemh("params.hex", params);
    keep_going = $test$plusargs("keep_going");
    errors = 0;
    dump_fd = 0;
    if ($test$plusargs("dump")) dump_fd = $fopen("dump.txt", "w");
    cycles = int'(params[0]);
    resets = 1;
    for (int c = 0; c < cycles; c++) resets += int'(stim_mem[c][103]);
    reg_dither_seed = 31'd1;
    if (cycles <= 0 || cycles > MaxCycles) fail_now("bad cycle count in params.hex");
    prep_open = 1'b0;
    prep_expect_error = 1'b0;
    flags_expected = 0;
    flags_seen = 0;
    flags_before = 0;
    exp_prev = '0;
    reg_prep_set = 1'b0;
    reg_prep_cfg = '0;
    reg_prep_kc = '0;
    reg_prep_kc_b = '0;
    reg_prep_d = '0;
    reg_prep_band = '0;
    reg_prep_a = '0;
    reg_prep_b = '0;
    drive(0);
    reg_prep_start = 1'b0;
    prep_open = 1'b0;

    // Reset, then cycle 0 starts at the release
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The seed register reads 1 after reset, so a new seed only takes effect at a load
    reg_dither_seed = params[1][30:0];
    for (cycle = 0; cycle < cycles; cycle++) begin
      if (stim_mem[cycle][103]) begin
        rst_n = 1'b0;
        reg_dither_seed = 31'd1;
        prep_open = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        reg_dither_seed = params[1][30:0];
      end
      drive(cycle);
      #1;
      if (dump_fd != 0) dump_cycle(cycle);
      check(cycle);
      @(negedge clk);
    end

    if (prep_open) fail_now("preparation did not finish");
    if (flags_seen != flags_expected)
      fail_now($sformatf("%0d overload pulses, model has %0d", flags_seen, flags_expected));
    if (errors > 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $display("%0d cycles, %0d overload restarts", cycles, flags_expected);
    $display("TEST PASSED");
    $finish;
  end

endmodule
