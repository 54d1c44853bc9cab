// Slot loop at one lane (hk_loop with LANES = 1) against the OSC1 model
`timescale 1ns / 1ps
module tb_hk_loop1;

  // Resonator count of the loop under test, set with -GRES
  parameter int RES = 4;

  localparam int K_W = 24;
  localparam int OSC_W = 62;
  localparam int SHOW = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Loop inputs of one cycle
  logic time_restart_early = 1'b0;
  logic seq_swap_valid = 1'b0;
  logic seq_dith_valid = 1'b0;
  logic seq_dith_enable = 1'b0;
  logic [3:0] seq_dith_level = '0;
  logic [30:0] reg_dither_seed = 31'd1;
  logic [1:0] osc_slot_next = '0;
  logic stim_odd_next = 1'b1;
  wire osc_round_odd_next;
  logic [2:0] osc_running = '0;
  logic osc_load_valid = 1'b0;
  logic osc_load_run = 1'b0;
  logic osc_clear = 1'b0;
  logic reg_prep_start = 1'b0;
  logic reg_prep_set = 1'b0;
  logic [31:0] reg_prep_cfg = '0;
  logic [47:0] reg_prep_kc = '0;
  logic [RES*24-1:0] reg_prep_d = '0;
  logic [RES*24-1:0] reg_prep_a = '0;
  logic [RES*24-1:0] reg_prep_b = '0;
  logic [3*32-1:0] osc_prep_k0 = '0;
  logic [3*30-1:0] osc_prep_k1 = '0;
  logic [3*20-1:0] osc_prep_ic1 = '0;
  logic [3*20-1:0] osc_prep_ic2 = '0;
  logic [0:0] qz_dec;
  logic stab_overload;
  logic lf_prep_busy;
  logic lf_prep_done;
  logic lf_prep_error;
  logic [2:0] lf_prep_cause;

  // The slot engine has no second center
  hk_loop #(
      .LANES(1),
      .RES  (RES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .nco_x             ('0),
      .time_phase        (1'b0),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (1'b0),
      .osc_slot_next     (osc_slot_next),
      .osc_round_odd_next(osc_round_odd_next),
      .osc_running       (osc_running),
      .osc_load_valid    (osc_load_valid),
      .osc_load_run      (osc_load_run),
      .osc_clear         (osc_clear),
      .osc_prep_k0       (osc_prep_k0),
      .osc_prep_k1       (osc_prep_k1),
      .osc_prep_ic1      (osc_prep_ic1),
      .osc_prep_ic2      (osc_prep_ic2),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (1'b0),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_kc_b     ('0),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_band     ('0),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .qz_dec            (qz_dec),
      .stab_overload     (stab_overload),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  // The sets file begins with the dither seed
  task automatic read_seed(input string path, output int fd);
    int seed;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", seed));
    reg_dither_seed = 31'(seed);
  endtask

`ifndef LOOP1_REAL_CSET
  function automatic logic [63:0] next_word(input int fd);
    logic [63:0] w;
    void'($fscanf(fd, "%h", w));
    return w;
  endfunction

  // Slot sets into the constant-set stand-in
  task automatic load_sets(input string path);
    int fd;
    read_seed(path, fd);
    for (int b = 0; b < 2; b++) begin
      u_dut.u_lf.g_one.u_cset.mask_word[b] = 8'(next_word(fd));
      for (int s = 0; s < 3; s++) begin
        int q = 3 * b + s;
        for (int i = 0; i < 80; i++) u_dut.u_lf.g_one.u_cset.f_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 4; i++) u_dut.u_lf.g_one.u_cset.fo_word[q][i] = OSC_W'(next_word(fd));
        for (int i = 0; i < 20; i++) u_dut.u_lf.g_one.u_cset.r_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 32; i++) u_dut.u_lf.g_one.u_cset.g_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 4; i++) u_dut.u_lf.g_one.u_cset.go_word[q][i] = OSC_W'(next_word(fd));
        for (int i = 0; i < 6; i++) u_dut.u_lf.g_one.u_cset.h_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 8; i++) u_dut.u_lf.g_one.u_cset.l_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 2; i++) u_dut.u_lf.g_one.u_cset.lo_word[q][i] = OSC_W'(next_word(fd));
        for (int i = 0; i < 2; i++) u_dut.u_lf.g_one.u_cset.z_word[q][i] = K_W'(next_word(fd));
        for (int i = 0; i < 2; i++) u_dut.u_lf.g_one.u_cset.ic_word[q][i] = 20'(next_word(fd));
        u_dut.u_lf.g_one.u_cset.thr_word[q] = 26'(next_word(fd));
      end
    end
    $fclose(fd);
  endtask
`else
  // Bank set 1 prepared by the expansion engine from the bank image and slot words
  task automatic prepare_bank(input string path);
    int fd;
    logic [31:0] w[27];
    int cycles_busy;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int i = 0; i < 27; i++) begin
      if ($fscanf(fd, "%h", w[i]) != 1) $fatal(1, "short preparation file");
    end
    $fclose(fd);
    reg_prep_cfg = w[0];
    reg_prep_kc  = {w[2][23:0], w[1][23:0]};
    for (int r = 0; r < RES; r++) begin
      reg_prep_d[r*24+:24] = w[3+r][23:0];
      reg_prep_a[r*24+:24] = w[7+r][23:0];
      reg_prep_b[r*24+:24] = w[11+r][23:0];
    end
    for (int s = 0; s < 3; s++) begin
      osc_prep_k0[s*32+:32]  = w[15+4*s];
      osc_prep_k1[s*30+:30]  = w[16+4*s][29:0];
      osc_prep_ic1[s*20+:20] = w[17+4*s][19:0];
      osc_prep_ic2[s*20+:20] = w[18+4*s][19:0];
    end
    reg_prep_set   = 1'b1;
    reg_prep_start = 1'b1;
    @(negedge clk);
    reg_prep_start = 1'b0;
    cycles_busy = 0;
    while (!lf_prep_done) begin
      @(negedge clk);
      cycles_busy++;
      if (cycles_busy > 4096) $fatal(1, "preparation takes over 4096 cycles");
    end
    if (lf_prep_error) $fatal(1, "preparation ends with an error");
    $display("bank set 1 prepared in %0d cycles", cycles_busy);
  endtask

  // The loop runs idle at N = 1 while the bank is prepared, so the round parity alternates
  logic idle_run = 1'b0;
  logic osc_round_odd = 1'b1;
  always @(posedge clk) if (idle_run) osc_round_odd <= ~osc_round_odd;

  task automatic seed_only(input string path);
    int fd;
    read_seed(path, fd);
    $fclose(fd);
  endtask
`endif

  // Parity of the next cycle, toggled while the loop runs idle
`ifdef LOOP1_REAL_CSET
  assign osc_round_odd_next = idle_run ? ~osc_round_odd : stim_odd_next;
`else
  assign osc_round_odd_next = stim_odd_next;
`endif

  // Cycle loop
  int fd;
  int cycles;
  int model_overloads;
  int checked = 0;
  int errors = 0;
  int overloads = 0;
  int v[13];
  int rows[];
  string sets_path;
  string stim_path;

  initial begin
    if (!$value$plusargs("sets=%s", sets_path)) sets_path = "sets.txt";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    void'($fscanf(fd, "%d %d", cycles, model_overloads));

    // The stimulus is read ahead, because the loop takes the restart, the slot
    // and the parity one cycle early
    rows = new[cycles * 13];
    for (int c = 0; c < cycles; c++) begin
      for (int k = 0; k < 13; k++) begin
        if ($fscanf(fd, "%d", rows[c*13+k]) != 1) $fatal(1, "stimulus ends at cycle %0d", c);
      end
    end
    if (cycles > 0 && rows[0][0]) $fatal(1, "restart in the first cycle");

`ifndef LOOP1_REAL_CSET
    load_sets(sets_path);
    repeat (3) @(negedge clk);
    // The first cycle after reset holds the slot and parity of reset
    if (cycles > 0 && (rows[5] != 0 || rows[6] != 1)) $fatal(1, "first cycle is not slot 0, odd");
`else
    // Prepare after reset, then restart the loop with a load, which from the
    // zero set and stopped slots is the same start as a reset
    seed_only(sets_path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle_run = 1'b1;
    repeat (2) @(negedge clk);
    prepare_bank("prep.txt");
    idle_run = 1'b0;
    stim_odd_next = osc_round_odd;
    time_restart_early = 1'b1;
    @(negedge clk);
    time_restart_early = 1'b0;
    if (cycles > 0) begin
      osc_slot_next = rows[5][1:0];
      stim_odd_next = rows[6][0];
    end
    @(negedge clk);
`endif
    for (int c = 0; c < cycles; c++) begin
      for (int k = 0; k < 13; k++) v[k] = rows[c*13+k];
      rst_n              = 1'b1;
      time_restart_early = c + 1 < cycles ? rows[(c+1)*13][0] : 1'b0;
      seq_swap_valid     = v[1][0];
      seq_dith_valid     = v[2][0];
      seq_dith_enable    = v[3][0];
      seq_dith_level     = v[4][3:0];
      if (c + 1 < cycles) begin
        osc_slot_next = rows[(c+1)*13+5][1:0];
        stim_odd_next = rows[(c+1)*13+6][0];
      end
      osc_running    = v[7][2:0];
      osc_load_valid = v[8][0];
      osc_load_run   = v[9][0];
      osc_clear      = v[10][0];
      // A restart pulse belongs to the sample now at D = 1, counted only if the model has it
      if (v[11] != 0) begin
        checked++;
        if (stab_overload) overloads++;
        if (qz_dec[0] !== v[12][0]) begin
          errors++;
          if (errors <= SHOW) $display("cycle %0d: decision %b, model %0d", c, qz_dec[0], v[12]);
        end
      end
      @(negedge clk);
    end

    $display("%0d cycles, %0d decisions checked, %0d mismatches, %0d overload restarts", cycles,
             checked, errors, overloads);
    if (overloads != model_overloads) begin
      $display("overload restarts %0d, model %0d", overloads, model_overloads);
      errors++;
    end
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
