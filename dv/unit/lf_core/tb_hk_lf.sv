// hk_lf with hk_stab against cycle vectors from the loop model
`timescale 1ns / 1ps
module tb_hk_lf;

  localparam int LANES = 4;
  localparam int X_W = 20;
  localparam int B_W = 29;
  localparam int S_W = 26;
  localparam int DITH_W = 20;
  localparam int STATES = 8;
  localparam int OFFSETS = 14;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES*X_W-1:0] nco_x = '0;
  logic time_phase = 1'b0;
  logic time_restart_early = 1'b0;
  logic seq_swap_valid = 1'b0;
  logic [1:0] seq_swap_lane = '0;
  logic [LANES-1:0] qz_y = '0;
  logic [LANES*DITH_W-1:0] qz_dither = '0;
  logic reg_prep_start = 1'b0;
  logic reg_prep_set = 1'b0;
  logic [31:0] reg_prep_cfg = '0;
  logic [47:0] reg_prep_kc = '0;
  logic [47:0] reg_prep_kc_b = '0;
  logic [95:0] reg_prep_d = '0;
  logic [3:0] reg_prep_band = '0;
  logic [95:0] reg_prep_a = '0;
  logic [95:0] reg_prep_b = '0;
  wire stab_restart;
  wire stab_overload;
  wire [LANES*B_W-1:0] lf_base_sum;
  wire [LANES*B_W-1:0] lf_base_carry;
  wire [OFFSETS*B_W-1:0] lf_offset;
  wire [STATES*S_W-1:0] lf_state;
  wire [STATES*S_W-1:0] lf_state_sum;
  wire [STATES*S_W-1:0] lf_state_carry;
  wire lf_state_valid;
  wire [S_W-1:0] lf_state_thr;
  wire [STATES-1:0] lf_state_mask;
  wire lf_prep_busy;
  wire lf_prep_done;
  wire lf_prep_error;
  wire [2:0] lf_prep_cause;

  always #1 clk = ~clk;

  hk_lf u_lf (
      .clk               (clk),
      .rst_n             (rst_n),
      .nco_x             (nco_x),
      .time_phase        (time_phase),
      .time_restart_early(time_restart_early),
      .seq_swap_valid    (seq_swap_valid),
      .seq_swap_lane     (seq_swap_lane),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_band     (reg_prep_band),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .qz_y              (qz_y),
      .qz_dither         (qz_dither),
      .stab_restart      (stab_restart),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .lf_state          (lf_state),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause)
  );

  hk_stab u_stab (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .time_restart_early(time_restart_early),
      .stab_restart      (stab_restart),
      .stab_overload     (stab_overload)
  );

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  function automatic longint base_value(input int k);
    logic [B_W-1:0] value;
    value = lf_base_sum[k*B_W+:B_W] + lf_base_carry[k*B_W+:B_W];
    return longint'($signed(value));
  endfunction

  function automatic longint offset_value(input int index);
    return longint'($signed(lf_offset[index*B_W+:B_W]));
  endfunction

  // Look-ahead quantizer stand-in
  function automatic logic [LANES-1:0] decide();
    logic [LANES-1:0] y;
    for (int k = 0; k < LANES; k++) begin
      longint v = base_value(k);
      if (k > 0) v += offset_value((1 << k) - 2 + int'(y & ((1 << k) - 1)));
      y[k] = (v >= 0);
    end
    return y;
  endfunction

  // Carry-save splits of a small value into two large halves of opposite sign,
  // in the pair registers ahead of the late decision term
  bit split_state = 1'b0;
  bit split_base = 1'b0;
  int splits = 0;

  task automatic apply_splits();
    if (split_state && !time_phase) begin
      for (int i = 0; i < STATES; i++) begin
        logic [S_W-1:0] value;
        logic [S_W-1:0] big;
        value = u_lf.g_four.u_core.state_sum[i*S_W+:S_W] + u_lf.g_four.u_core.state_carry[i*S_W+:S_W];
        big = (i % 2) ? 26'h1ff_fff1 : 26'h200_000f;
        u_lf.g_four.u_core.state_sum[i*S_W+:S_W] = value + big;
        u_lf.g_four.u_core.state_carry[i*S_W+:S_W] = -big;
      end
      splits++;
    end
    if (split_base) begin
      for (int k = 0; k < LANES; k++) begin
        logic [B_W-1:0] value;
        logic [B_W-1:0] big;
        value = u_lf.g_four.u_core.base_sum[k*B_W+:B_W] + u_lf.g_four.u_core.base_carry[k*B_W+:B_W];
        big = (k % 2) ? 29'hfff_fff3 : 29'h1000_0005;
        u_lf.g_four.u_core.base_sum[k*B_W+:B_W] = value + big;
        u_lf.g_four.u_core.base_carry[k*B_W+:B_W] = -big;
      end
    end
  endtask

  int fd;
  int line_no = 0;
  int checked = 0;
  int restarts = 0;
  int words[$];

  task automatic read_words(output string tag);
    string line;
    int code;
    int value;
    int pos;
    words.delete();
    tag = "E";
    if ($fgets(line, fd) == 0) return;
    line_no++;
    tag = line.substr(0, 0);
    pos = 2;
    while (pos < line.len()) begin
      string rest;
      rest = line.substr(pos, line.len() - 1);
      code = $sscanf(rest, "%d", value);
      if (code != 1) break;
      words.push_back(value);
      while (pos < line.len() && line[pos] != " ") pos++;
      pos++;
    end
  endtask

  // Preparation through the real constant sets, fields held until done
  int preps_started = 0;
  int preps_done = 0;
  int preps_failed = 0;
  always @(posedge clk) begin
    if (lf_prep_done) begin
      preps_done++;
      if (lf_prep_error) preps_failed++;
    end
  end

  task automatic start_prep();
    reg_prep_set = words[0][0];
    reg_prep_cfg = words[1];
    reg_prep_kc  = {words[3][23:0], words[2][23:0]};
    for (int i = 0; i < 4; i++) begin
      reg_prep_d[24*i+:24] = words[4+i][23:0];
      reg_prep_a[24*i+:24] = words[8+i][23:0];
      reg_prep_b[24*i+:24] = words[12+i][23:0];
      reg_prep_band[i] = words[4+i][24];
    end
    // A record without KC2 and KC3 is a single-band bank
    reg_prep_kc_b  = words.size() > 17 ? {words[17][23:0], words[16][23:0]} : '0;
    reg_prep_start = 1'b1;
    preps_started++;
  endtask

  task automatic load_set();
`ifndef LF_REAL_CSET
    int s;
    int w;
    s = words[0];
    w = 3;
    u_lf.g_four.u_cset.thr_word[s] = words[1];
    u_lf.g_four.u_cset.mask_word[s] = words[2];
    for (int i = 0; i < 64; i++) u_lf.g_four.u_cset.f_word[s][i] = words[w+i];
    w += 64;
    for (int i = 0; i < 64; i++) u_lf.g_four.u_cset.r_word[s][i] = words[w+i];
    w += 64;
    for (int i = 0; i < 64; i++) u_lf.g_four.u_cset.g_word[s][i] = words[w+i];
    w += 64;
    for (int i = 0; i < 15; i++) u_lf.g_four.u_cset.h_word[s][i] = words[w+i];
`endif
  endtask

  // Restart of every cycle line, read ahead, because the units take the
  // restart one cycle early
  bit restart_at[$];

  task automatic read_restarts(input string path);
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    forever begin
      read_words(tag);
      if (tag == "C") restart_at.push_back(words[1][0]);
      else if (tag != "K" && tag != "P") break;
    end
    $fclose(fd);
    line_no = 0;
    if (restart_at.size() > 0 && restart_at[0]) fail("restart in the first cycle");
  endtask

  task automatic run_cycle();
    int w;
    logic [LANES-1:0] y;
    logic [LANES-1:0] y_expected;
    time_phase = words[0][0];
    time_restart_early = checked + 1 < restart_at.size() ? restart_at[checked+1] : 1'b0;
    for (int k = 0; k < LANES; k++) nco_x[k*X_W+:X_W] = words[2+k][X_W-1:0];
    seq_swap_valid = words[6][0];
    seq_swap_lane  = words[7][1:0];
    for (int k = 0; k < LANES; k++) qz_dither[k*DITH_W+:DITH_W] = words[8+k][DITH_W-1:0];
    apply_splits();
    #0.2;
    y = decide();
    qz_y = y;
    #0.2;
    w = 12;
    for (int k = 0; k < LANES; k++) begin
      if (base_value(k) != longint'(words[w+k]))
        fail($sformatf(
             "line %0d base lane %0d is %0d, expected %0d", line_no, k, base_value(k), words[w+k]));
    end
    w += LANES;
    for (int i = 0; i < OFFSETS; i++) begin
      if (offset_value(i) != longint'(words[w+i]))
        fail($sformatf(
             "line %0d offset %0d is %0d, expected %0d", line_no, i, offset_value(i), words[w+i]));
    end
    w += OFFSETS;
    if (lf_state_valid != words[w][0]) fail($sformatf("line %0d lf_state_valid", line_no));
    if (words[w][0]) begin
      for (int i = 0; i < STATES; i++) begin
        if ($signed(lf_state[i*S_W+:S_W]) != words[w+1+i])
          fail($sformatf(
               "line %0d state %0d is %0d, expected %0d",
               line_no,
               i,
               $signed(
                   lf_state[i*S_W+:S_W]
               ),
               words[w+1+i]
               ));
      end
    end
    w += 1 + STATES;
    for (int k = 0; k < LANES; k++) y_expected[k] = words[w+k][0];
    if (y != y_expected)
      fail($sformatf("line %0d decisions %b, expected %b", line_no, y, y_expected));
    if (stab_restart) restarts++;
    checked++;
    @(posedge clk);
    #0.1;
    reg_prep_start = 1'b0;
  endtask

  initial begin
    string path;
    string tag;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    split_state = $test$plusargs("split_state");
    split_base  = $test$plusargs("split_base");
    read_restarts(path);
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    forever begin
      read_words(tag);
      if (tag == "K") load_set();
      else if (tag == "P") start_prep();
      else if (tag == "C") run_cycle();
      else break;
    end
    $display("checked %0d cycles, %0d overload restarts, %0d state splits", checked, restarts,
             splits);
    if (checked == 0) fail("no vectors");
    if (preps_failed > 0) fail("preparation ended with an error");
    if (preps_done < preps_started) fail("preparation did not finish");
    $display("TEST PASSED");
    $finish;
  end

endmodule
