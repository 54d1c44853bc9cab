// Unit testbench for hk_out
module tb_hk_out;

  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

  parameter int LANES = 4;

  localparam int MAX_CYCLES = 400_000;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam logic [LANES-1:0] LANE_RESET = HK_MUTE_PATTERN_RESET[LANES-1:0];

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [LANES-1:0] qz_dec = '0;
  logic seq_mute_valid = 1'b0;
  logic [LANE_W-1:0] seq_mute_lane = '0;
  logic seq_mute_on = 1'b0;
  logic [3:0] reg_mute_pattern = 4'h5;
  logic [4:0] reg_marker_log2 = 5'd8;
  logic [63:0] time_out_next;
  logic time_restart = 1'b0;
  logic time_restart_early = 1'b0;
  wire [LANES-1:0] out_lane;
  wire out_marker;
  wire out_muted;

  hk_out #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .qz_dec            (qz_dec),
      .seq_mute_valid    (seq_mute_valid),
      .seq_mute_lane     (seq_mute_lane),
      .seq_mute_on       (seq_mute_on),
      .reg_mute_pattern  (reg_mute_pattern),
      .reg_marker_log2   (reg_marker_log2),
      .time_out_next     (time_out_next),
      .time_restart_early(time_restart_early),
      .out_lane          (out_lane),
      .out_marker        (out_marker),
      .out_muted         (out_muted)
  );

  int cycle = 0;
  string test_name;
  int checks = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  // Timebase as hk_time presents it
  logic [63:0] t_out;
  logic [63:0] load_value = '0;

  assign time_out_next = time_restart ? load_value : t_out + 64'(LANES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t_out <= '0;
    else t_out <= time_out_next;
  end

  // Stimulus knobs
  int tap_gap_min = 8;
  int tap_gap_max = 200;
  int load_rate = 0;  // per 10000 cycles
  int pattern_rate = 0;  // per 1000 cycles
  int log2_rate = 0;  // per 1000 cycles
  int log2_max = 12;
  bit restart_tap = 1'b0;  // place a tap in every time_restart cycle

  // Next mute command of the current timebase
  bit cmd_valid = 1'b0;
  logic [63:0] cmd_time;
  bit cmd_on;
  bit next_on = 1'b0;
  bit force_load = 1'b0;
  logic [63:0] load_next;
  logic [63:0] force_value;

  task automatic schedule(input logic [63:0] base);
    cmd_valid = 1;
    cmd_time = base + 64'($urandom_range(tap_gap_min, tap_gap_max));
    cmd_on = next_on;
    next_on = !next_on;
  endtask

  // Reference model: mute commands as seen at the lane port
  typedef struct {
    logic [63:0] when;
    bit on;
  } cmd_t;
  cmd_t applied[$];
  bit epoch_mute;
  int since_load;  // cycles since the load cycle, -1 when none is near
  int since_reset;

  // Times compare through their difference so the model holds across the
  // 2^64 wrap
  function automatic bit not_after(input logic [63:0] a, input logic [63:0] b);
    logic [63:0] diff = b - a;
    return !diff[63];
  endfunction

  function automatic bit muted_at(input logic [63:0] s);
    bit m = epoch_mute;
    foreach (applied[i]) if (not_after(applied[i].when, s)) m = applied[i].on;
    return m;
  endfunction

  // Values captured at the edge that loads the lane port
  logic [LANES-1:0] cap_dec;
  logic [3:0] cap_pattern;
  logic [4:0] cap_log2;
  bit cap_valid = 0;

  // Drive one cycle after each edge
  always @(posedge clk) begin
    #1;
    seq_mute_valid = 0;

    // A load is decided one cycle ahead, because the unit registers the early restart
    time_restart   = rst_n && time_restart_early;
    if (time_restart) load_value = load_next;
    time_restart_early = 0;
    qz_dec = LANES'($urandom);
    if (!rst_n) begin
      cmd_valid = 0;
    end else begin
      if (pattern_rate > 0 && $urandom_range(0, 999) < pattern_rate)
        reg_mute_pattern = 4'($urandom);
      if (log2_rate > 0 && $urandom_range(0, 999) < log2_rate)
        reg_marker_log2 = 5'($urandom_range(2, log2_max));

      // Sync load
      if (force_load || (load_rate > 0 && $urandom_range(0, 9999) < load_rate)) begin
        time_restart_early = 1;
        load_next          = force_load ? force_value : {$urandom, $urandom} & ~64'hF;
        force_load         = 0;
      end

      // Mute tap at D = 1
      if (!cmd_valid) schedule(t_out + LANES);
      if (not_after(t_out + LANES, cmd_time) && not_after(cmd_time, t_out + 2 * LANES - 1)) begin
        seq_mute_valid = 1;
        seq_mute_lane = LANE_W'(cmd_time % LANES);
        seq_mute_on = cmd_on;
        cmd_valid = 0;
      end else if (!not_after(t_out + LANES, cmd_time)) begin
        cmd_valid = 0;
      end
      if (time_restart && restart_tap && !seq_mute_valid) begin
        seq_mute_valid = 1;
        seq_mute_lane = LANE_W'($urandom_range(0, LANES - 1));
        seq_mute_on = $urandom;
      end
    end
  end

  // Model update at each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      applied.delete();
      epoch_mute  = 1;
      since_load  = -1;
      since_reset = -1;
      cap_valid   = 0;
    end else begin
      if (seq_mute_valid) applied.push_back('{t_out + LANES + seq_mute_lane, seq_mute_on});
      cap_dec = qz_dec;
      cap_pattern = reg_mute_pattern;
      cap_log2 = reg_marker_log2;
      cap_valid = 1;
      since_reset = since_reset + 1;
      if (since_load >= 0) since_load = since_load + 1;
      if (since_load > 3) since_load = -1;
      if (time_restart) begin
        epoch_mute = muted_at(t_out + LANES - 1);
        applied.delete();
        since_load = 1;
        cmd_valid  = 0;
      end
      while (applied.size() > 1 && not_after(
          applied[1].when, t_out
      )) begin
        epoch_mute = applied[0].on;
        void'(applied.pop_front());
      end
    end
  end

  // Compare at the middle of each cycle
  always @(negedge clk) begin
    logic [LANES-1:0] exp_lane;
    bit exp_muted, exp_marker, forced, lane_muted;
    logic [63:0] mask;
    if (!rst_n) begin
      if (out_lane !== LANE_RESET || out_marker !== 0 || out_muted !== 1) fail("reset values");
    end else if (since_reset < 0) begin
      if (out_lane !== LANE_RESET || out_marker !== 1 || out_muted !== 1)
        fail("first cycle after reset");
    end else if (cap_valid) begin
      forced = (since_load >= 1 && since_load <= 3);
      for (int k = 0; k < LANES; k++) begin
        lane_muted  = forced || muted_at(t_out + k);
        exp_lane[k] = lane_muted ? cap_pattern[(t_out+k)%4] : cap_dec[k];
        if (k == LANES - 1) exp_muted = lane_muted;
      end
      mask = (64'd1 << cap_log2) - 1;
      exp_marker = (t_out & mask) == 0;
      if (out_lane !== exp_lane)
        fail($sformatf("out_lane %b, expected %b at t_out %0d", out_lane, exp_lane, t_out));
      if (out_muted !== exp_muted) fail("out_muted");
      if (out_marker !== exp_marker) fail($sformatf("out_marker at t_out %0d", t_out));
      checks++;
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 0;
    wait_cycles(2);
    @(posedge clk) #2 rst_n = 1;
  endtask

  // Mute then unmute from each lane, blocks apart
  task automatic test_mute();
    tap_gap_min = 5;
    tap_gap_max = 11;
    wait_cycles(400);
    tap_gap_min  = 64;
    tap_gap_max  = 300;
    pattern_rate = 20;
    wait_cycles(20000);
  endtask

  task automatic test_pattern();
    pattern_rate = 300;
    tap_gap_min  = 16;
    tap_gap_max  = 200;
    wait_cycles(20000);
  endtask

  task automatic test_marker();
    for (int l = 2; l <= 31; l++) begin
      reg_marker_log2 = l[4:0];
      wait_cycles(64);
      if (l < 12) begin
        wait_cycles(1 << (l - 2));
        // Load onto a marker boundary, off a boundary and far away
        force_value = 64'(1) << l;
        force_load  = 1;
        wait_cycles(1 << (l - 1));
        force_value = (64'(1) << l) - 16;
        force_load  = 1;
        wait_cycles(1 << (l - 1));
      end else begin
        force_value = (64'(1) << l) - 64;
        force_load  = 1;
        wait_cycles(40);
      end
    end
    force_value = 64'hFFFF_FFFF_FFFF_FFC0;
    force_load  = 1;
    wait_cycles(40);
    log2_rate = 30;
    load_rate = 20;
    wait_cycles(20000);
  endtask

  task automatic test_restart();
    restart_tap = 1;
    tap_gap_min = 4;
    tap_gap_max = 40;
    for (int n = 0; n < 200; n++) begin
      force_value = {$urandom, $urandom} & ~64'hF;
      force_load  = 1;
      wait_cycles($urandom_range(1, 30));
    end
    load_rate = 300;
    wait_cycles(20000);
  endtask

  task automatic test_reset();
    load_rate = 50;
    pattern_rate = 20;
    log2_rate = 20;
    tap_gap_min = 4;
    tap_gap_max = 60;
    for (int n = 0; n < 100; n++) begin
      wait_cycles($urandom_range(1, 200));
      #($urandom_range(1, 9)) rst_n = 0;
      wait_cycles($urandom_range(0, 3));
      @(posedge clk) #2 rst_n = 1;
    end
  endtask

  task automatic test_random();
    load_rate = 30;
    pattern_rate = 50;
    log2_rate = 10;
    restart_tap = 1;
    tap_gap_min = 4;
    tap_gap_max = 100;
    wait_cycles(100000);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "mute";
    // Start high so the first assertion is a real falling edge
    #1 do_reset();
    case (test_name)
      "mute": test_mute();
      "pattern": test_pattern();
      "marker": test_marker();
      "restart": test_restart();
      "reset": test_reset();
      "random": test_random();
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(5);
    $display("LANES %0d, %0d lane port checks", LANES, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
