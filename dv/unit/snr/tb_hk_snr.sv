// Bitstream harness of the modulator loop for SNR, spur and recovery runs
`timescale 1ns / 1ps

module tb_hk_snr;
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  `include "hk_reg_map.vh"

  localparam integer MaxRuns = 256;
  localparam integer RunWords = 32;
  localparam integer RunBase = 16;
  localparam integer ResetCycles = 4;
  localparam integer PrepCycle = 2;
  localparam integer DitherCycle = 3;
  localparam integer SwapLead = 8;
  localparam integer TailCycles = 8;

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
  logic [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  logic reg_prep_start;
  logic reg_prep_set;
  logic [31:0] reg_prep_cfg;
  logic [2*HK_CSD_W-1:0] reg_prep_kc;
  logic [2*HK_CSD_W-1:0] reg_prep_kc_b;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  logic [HK_RES-1:0] reg_prep_band;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  logic [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  logic [HK_QZ_SEED_W-1:0] reg_dither_seed;

  // Loop outputs
  logic [HK_LANES-1:0] qz_dec;
  logic stab_overload;
  logic lf_prep_busy;
  logic lf_prep_done;
  logic lf_prep_error;
  logic [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  hk_loop u_loop (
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

  // The restart flag is not a port of the wrapper, so we probe the
  // hk_stab output by name to place each restart on its block.
  wire stab_restart = u_loop.stab_restart;

  // Run table and input blocks
  logic [31:0] run_mem[RunBase+MaxRuns*RunWords];
  integer x_file;

  integer runs;
  integer cycle;
  integer watchdog;
  integer watchdog_limit;
  string check_cmd;

  task automatic fail_now(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic logic [31:0] run_word(input integer run, input integer index);
    run_word = run_mem[RunBase+RunWords*run+index];
  endfunction

  // The input blocks are read in order, one per cycle, because the phase
  // runs hold more blocks than a memory of the testbench should.
  task automatic next_x(output logic [HK_LANES*HK_X_W-1:0] word);
    if ($fscanf(x_file, "%h", word) != 1) fail_now("x.hex ends early");
  endtask

  function automatic logic [HK_CSD_W-1:0] bank_word(input integer run, input integer index);
    logic [31:0] word;
    word = run_word(run, index);
    bank_word = word[HK_CSD_W-1:0];
  endfunction

  // Watchdog
  initial begin
    watchdog = 0;
    watchdog_limit = 1000;
    forever begin
      @(posedge clk);
      watchdog = watchdog + 1;
      if (watchdog > watchdog_limit) fail_now("watchdog expired");
    end
  end

  task automatic idle_inputs();
    nco_x = '0;
    time_restart_early = 1'b0;
    seq_swap_valid = 1'b0;
    seq_swap_lane = '0;
    seq_dith_valid = 1'b0;
    seq_dith_lane = '0;
    seq_dith_enable = 1'b0;
    seq_dith_level = '0;
    reg_prep_start = 1'b0;
  endtask

  // A record holds CFG, KC0, KC1, D, A, B, KC2 and KC3. Single-band records
  // leave KC2, KC3 and the band bits (bit 24 of D) zero.
  task automatic load_bank(input integer run);
    logic [31:0] d_word;
    reg_prep_set  = 1'b1;
    reg_prep_cfg  = run_word(run, 4);
    reg_prep_kc   = {bank_word(run, 6), bank_word(run, 5)};
    reg_prep_kc_b = {bank_word(run, 20), bank_word(run, 19)};
    for (int i = 0; i < HK_RES; i++) begin
      d_word = run_word(run, 7 + i);
      reg_prep_band[i] = d_word[HK_BANK_D_BAND];
      reg_prep_d[HK_CSD_W*i+:HK_CSD_W] = bank_word(run, 7 + i);
      reg_prep_a[HK_CSD_W*i+:HK_CSD_W] = bank_word(run, 11 + i);
      reg_prep_b[HK_CSD_W*i+:HK_CSD_W] = bank_word(run, 15 + i);
    end
  endtask

  // One run: reset, prepare set 1, swap it in at lane 0, then stream x
  task automatic run_one(input integer run);
    integer blocks;
    integer swap_block;
    integer done_cycle;
    integer last_cycle;
    integer block;
    integer y_file;
    integer event_file;

    blocks = int'(run_word(run, 0));
    if (blocks <= 0) fail_now($sformatf("run %0d: bad block count", run));
    y_file = $fopen($sformatf("run%0d.y", run), "w");
    event_file = $fopen($sformatf("run%0d.events", run), "w");

    // Reset
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    load_bank(run);
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    done_cycle = -1;
    swap_block = -1;
    last_cycle = -1;
    cycle = 0;
    while (last_cycle < 0 || cycle <= last_cycle) begin
      idle_inputs();
      time_phase = cycle[0];

      // Preparation, dither setting and swap
      if (cycle == PrepCycle) reg_prep_start = 1'b1;
      if (cycle == DitherCycle && run_word(run, 2) != 0) begin
        seq_dith_valid  = 1'b1;
        seq_dith_enable = 1'b1;
        seq_dith_level  = HK_QZ_LEVEL_W'(run_word(run, 3));
      end
      if (swap_block >= 0 && cycle == swap_block - HK_D_XT) seq_swap_valid = 1'b1;

      // Input block at D = 7
      block = cycle + HK_D_XT;
      if (swap_block >= 0 && block >= swap_block && block < swap_block + blocks) next_x(nco_x);

      #1;

      // Decisions at D = 1 and restarts of the block at D = 3
      block = cycle + HK_D_DEC;
      if (swap_block >= 0 && block >= swap_block && block < swap_block + blocks)
        $fdisplay(y_file, "%1h", qz_dec);
      if (swap_block >= 0 && stab_restart === 1'b1)
        $fdisplay(event_file, "restart %0d", cycle + 1 - swap_block);
      if (swap_block >= 0 && stab_overload === 1'b1)
        $fdisplay(event_file, "overload %0d", cycle - swap_block);

      if (lf_prep_done === 1'b1 && done_cycle < 0) begin
        if (lf_prep_error !== 1'b0) fail_now($sformatf("run %0d: preparation error", run));
        done_cycle = cycle;

        // The swap tap leads its block by seven cycles. We round the swap block
        // up to a multiple of four, so the restart falls on a 16-sample slot.
        swap_block = ((cycle + SwapLead + HK_D_XT + 3) / 4) * 4;
        last_cycle = swap_block + blocks - HK_D_DEC + TailCycles;
        $fdisplay(event_file, "swap %0d", swap_block);
      end
      if (done_cycle < 0 && cycle > HK_PREP_MAX_CYC + PrepCycle + 4)
        fail_now($sformatf("run %0d: preparation still busy after %0d cycles", run, cycle));

      @(negedge clk);
      cycle = cycle + 1;
    end

    $fclose(y_file);
    $fclose(event_file);
  endtask

  initial begin
    integer status;
    $readmemh("runs.hex", run_mem);
    x_file = $fopen("x.hex", "r");
    if (x_file == 0) fail_now("cannot open x.hex");
    runs = int'(run_mem[0]);
    reg_dither_seed = run_mem[1][HK_QZ_SEED_W-1:0];
    if (runs <= 0 || runs > MaxRuns) fail_now("bad run count in runs.hex");
    if (!$value$plusargs("check=%s", check_cmd)) check_cmd = "sh check.sh";

    watchdog_limit = 0;
    for (int r = 0; r < runs; r++)
    watchdog_limit = watchdog_limit + int'(run_word(r, 0)) + HK_PREP_MAX_CYC + 64;

    idle_inputs();
    time_phase = 1'b0;
    load_bank(0);

    for (int r = 0; r < runs; r++) begin
      run_one(r);
      $display("run %0d done, %0d blocks", r, int'(run_word(r, 0)));
    end

    // The figures come from the Python check, which reads the dumped bits
    $fflush();
    status = $system(check_cmd);
    // A failed figure ends with $finish and not $fatal, so the run still writes
    // its coverage data. Without TEST PASSED the test fails all the same.
    if (status != 0) $display("TEST FAILED: bitstream check failed (status %0d)", status);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
