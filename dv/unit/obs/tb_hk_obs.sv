// Observation path unit testbench, replays cycle vectors from gen_obs_vectors.py
`timescale 1ns / 1ps

module tb_hk_obs;

  parameter int Lanes = 4;

  localparam int Channels = 2;
  localparam int MaxErrors = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Lanes-1:0] qz_dec = '0;
  logic time_restart_early = 1'b0;
  logic [Channels-1:0] reg_obs_start = '0;
  logic [Channels*32-1:0] reg_obs_ftw = '0;
  logic [Channels*4-1:0] reg_obs_ratio_log2 = {Channels{4'd4}};
  logic [Channels*16-1:0] reg_obs_length = '0;
  logic [Channels-1:0] obs_busy;
  logic [Channels-1:0] obs_done;
  logic [Channels-1:0] obs_aborted;
  logic [Channels-1:0] obs_end;
  logic [Channels*64-1:0] obs_power;

  hk_obs #(
      .LANES(Lanes)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .qz_dec            (qz_dec),
      .time_restart_early(time_restart_early),
      .reg_obs_start     (reg_obs_start),
      .reg_obs_ftw       (reg_obs_ftw),
      .reg_obs_ratio_log2(reg_obs_ratio_log2),
      .reg_obs_length    (reg_obs_length),
      .obs_busy          (obs_busy),
      .obs_done          (obs_done),
      .obs_aborted       (obs_aborted),
      .obs_end           (obs_end),
      .obs_power         (obs_power)
  );

  always #5 clk = ~clk;

  // one cycle of the vector file
  typedef struct {
    bit rst_n;
    bit restart;
    bit [1:0] start;
    bit [3:0] dec;
    bit [31:0] ftw[Channels];
    bit [3:0] ratio[Channels];
    bit [15:0] length[Channels];
    bit [1:0] busy;
    bit [1:0] done;
    bit [1:0] aborted;
    bit [1:0] end_pulse;
    bit [63:0] power[Channels];
  } row_t;

  row_t rows[];
  int errors = 0;
  int checks = 0;
  int ends = 0;

  function automatic void load(string path);
    int fd;
    int count;
    int total;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    if ($fscanf(fd, "%d\n", total) != 1 || total <= 0) $fatal(1, "TEST FAILED: no cycle count");
    rows = new[total];
    for (int c = 0; c < total; c++) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rows[c].rst_n,
          rows[c].restart,
          rows[c].start,
          rows[c].dec,
          rows[c].ftw[0],
          rows[c].ftw[1],
          rows[c].ratio[0],
          rows[c].ratio[1],
          rows[c].length[0],
          rows[c].length[1],
          rows[c].busy,
          rows[c].done,
          rows[c].aborted,
          rows[c].end_pulse,
          rows[c].power[0],
          rows[c].power[1]
      );
      if (count != 16) $fatal(1, "TEST FAILED: line %0d of %s has %0d fields", c + 2, path, count);
    end
    $fclose(fd);
  endfunction

  function automatic void compare(int cycle, string what, longint unsigned actual,
                                  longint unsigned expected, bit known);
    checks++;
    if (!known || actual != expected) begin
      errors++;
      if (errors <= MaxErrors)
        $display(
            "cycle %0d: %s is %0h, expected %0h%s",
            cycle,
            what,
            actual,
            expected,
            known ? "" : " (X or Z)"
        );
    end
  endfunction

  task automatic check(int cycle);
    row_t r = rows[cycle];
    compare(cycle, "obs_busy", obs_busy, r.busy, !$isunknown(obs_busy));
    compare(cycle, "obs_done", obs_done, r.done, !$isunknown(obs_done));
    compare(cycle, "obs_aborted", obs_aborted, r.aborted, !$isunknown(obs_aborted));
    compare(cycle, "obs_end", obs_end, r.end_pulse, !$isunknown(obs_end));
    for (int ch = 0; ch < Channels; ch++)
      compare(cycle, $sformatf("obs_power[%0d]", ch), obs_power[64*ch+:64], r.power[ch],
              !$isunknown(obs_power[64*ch+:64]));
    ends += $countones(r.end_pulse);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    load(path);
    $display("running %0d cycles with %0d lanes", rows.size(), Lanes);

    // Inputs change just after a rising edge, outputs are checked before the next one
    for (int c = 0; c < rows.size(); c++) begin
      @(posedge clk);
      #1;
      rst_n = rows[c].rst_n;
      // The unit takes the restart one cycle early, so it cannot follow a reset directly
      if (rows[c].restart && rst_n && (c == 0 || !rows[c-1].rst_n))
        $fatal(1, "TEST FAILED: restart in the first cycle after reset, row %0d", c);
      time_restart_early = c + 1 < rows.size() && rows[c+1].rst_n ? rows[c+1].restart : 1'b0;
      reg_obs_start = rows[c].start;
      qz_dec = rows[c].dec[Lanes-1:0];
      for (int ch = 0; ch < Channels; ch++) begin
        reg_obs_ftw[32*ch+:32] = rows[c].ftw[ch];
        reg_obs_ratio_log2[4*ch+:4] = rows[c].ratio[ch];
        reg_obs_length[16*ch+:16] = rows[c].length[ch];
      end
      #3;
      check(c);
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks wrong", errors, checks);
      $fatal(1);
    end
    $display("checked %0d values in %0d cycles, %0d measurements ended", checks, rows.size(), ends);
    $display("TEST PASSED");
    $finish;
  end

endmodule
