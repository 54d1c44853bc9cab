// Testbench for hk_sum: every lane against a reference sat20(a + b)
module tb_hk_sum;

  `include "hk_defs.vh"

  localparam int LANES = HK_LANES;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam longint X_MAX = (longint'(1) << (HK_X_W - 1)) - 1;
  localparam longint X_MIN = -(longint'(1) << (HK_X_W - 1));

  logic clk = 1'b0;
  // Reset falls after time zero, so the flops see a falling edge
  logic rst_n = 1'b1;
  logic [LANES*HK_X_W-1:0] nco_x = '0;
  logic [LANES*HK_X_W-1:0] nco_b_x = '0;
  wire [LANES*HK_X_W-1:0] sum_x;
  wire [HK_EV_INC_W-1:0] sum_clamp_inc;

  hk_sum #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .nco_x        (nco_x),
      .nco_b_x      (nco_b_x),
      .sum_x        (sum_x),
      .sum_clamp_inc(sum_clamp_inc)
  );

  always #5 clk = ~clk;

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    $display("TEST FAILED: %s", what);
    $fatal(1);
  endtask

  // Reference
  function automatic longint word_value(input logic [HK_X_W-1:0] word);
    return word[HK_X_W-1] ? longint'(word) - (longint'(1) << HK_X_W) : longint'(word);
  endfunction

  function automatic longint sat20(input longint value);
    if (value > X_MAX) return X_MAX;
    if (value < X_MIN) return X_MIN;
    return value;
  endfunction

  // Word classes: random, small, near either limit, exactly at a limit
  function automatic logic [HK_X_W-1:0] pick_word(input int mode);
    longint value;
    case (mode)
      0: value = longint'($urandom_range(0, 8)) - 4;
      1: value = X_MAX - longint'($urandom_range(0, 3));
      2: value = X_MIN + longint'($urandom_range(0, 3));
      3: value = $urandom_range(0, 1) ? X_MAX : X_MIN;
      4: value = longint'($urandom_range(0, 2 ** (HK_X_W - 1))) + (X_MAX + 1) / 2 - 2;
      5: value = -(longint'($urandom_range(0, 2 ** (HK_X_W - 1))) + (X_MAX + 1) / 2 - 2);
      default: value = word_value(HK_X_W'($urandom));
    endcase
    return HK_X_W'(value);
  endfunction

  // Pairs whose sum lands on a limit or one past it
  function automatic logic [HK_X_W-1:0] partner(input logic [HK_X_W-1:0] word);
    longint target;
    case ($urandom_range(
        0, 3
    ))
      0: target = X_MAX;
      1: target = X_MAX + 1;
      2: target = X_MIN;
      default: target = X_MIN - 1;
    endcase
    return HK_X_W'(sat20(target - word_value(word)));
  endfunction

  task automatic drive_block(input int mode);
    for (int k = 0; k < LANES; k++) begin
      int lane_mode;
      lane_mode = mode < 0 ? $urandom_range(0, 7) : mode;
      nco_x[k*HK_X_W+:HK_X_W] = pick_word(lane_mode);
      if ($urandom_range(0, 3) == 0) nco_b_x[k*HK_X_W+:HK_X_W] = partner(nco_x[k*HK_X_W+:HK_X_W]);
      else nco_b_x[k*HK_X_W+:HK_X_W] = pick_word(mode < 0 ? $urandom_range(0, 7) : mode);
    end
  endtask

  int expected_count;
  int count_prev = 0;
  bit rst_prev = 1'b0;
  int clamps_high = 0;
  int clamps_low = 0;
  int full_blocks = 0;
  int exact_limits = 0;

  task automatic check_block(input int cycle);
    expected_count = 0;
    for (int k = 0; k < LANES; k++) begin
      longint total;
      longint got;
      total = word_value(nco_x[k*HK_X_W+:HK_X_W]) + word_value(nco_b_x[k*HK_X_W+:HK_X_W]);
      got   = word_value(sum_x[k*HK_X_W+:HK_X_W]);
      if (got != sat20(total))
        fail($sformatf(
             "cycle %0d lane %0d: %0d + %0d gave %0d, expected %0d",
             cycle,
             k,
             word_value(
                 nco_x[k*HK_X_W+:HK_X_W]
             ),
             word_value(
                 nco_b_x[k*HK_X_W+:HK_X_W]
             ),
             got,
             sat20(
                 total
             )
             ));
      if (total > X_MAX) clamps_high++;
      if (total < X_MIN) clamps_low++;
      if (total == X_MAX || total == X_MIN) exact_limits++;
      if (total != sat20(total)) expected_count++;
    end
    if (expected_count == LANES) full_blocks++;
    if (!rst_n && sum_clamp_inc != 0)
      fail($sformatf("cycle %0d: count %0d in reset", cycle, sum_clamp_inc));
    if (rst_n && int'(sum_clamp_inc) != (rst_prev ? count_prev : 0))
      fail($sformatf(
           "cycle %0d: count %0d, expected %0d", cycle, sum_clamp_inc, rst_prev ? count_prev : 0));
  endtask

  initial begin
    int seed;
    int resets;
    int reset_left;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    resets = 0;
    reset_left = 0;
    #1 rst_n = 1'b0;

    // Inputs move while in reset, and the count must stay zero
    repeat (4) begin
      drive_block(-1);
      #1;
      check_block(-1);
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int mode;
      // Mostly mixed lanes, with runs of one word class on every lane
      mode = $urandom_range(0, 9) < 6 ? -1 : $urandom_range(0, 7);
      drive_block(mode);
      #1;
      check_block(cycle);
      count_prev = expected_count;
      rst_prev   = rst_n;
      @(posedge clk);
      #1;

      // A few short resets in the middle of the run
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if ($urandom_range(0, 1999) == 0) begin
        rst_n = 1'b0;
        reset_left = $urandom_range(1, 3);
        resets++;
      end
    end

    $display(
        "%0d blocks, %0d high and %0d low clamps, %0d blocks all clamped, %0d sums at a limit, %0d resets",
        CYCLES, clamps_high, clamps_low, full_blocks, exact_limits, resets);
    if (clamps_high < 100 || clamps_low < 100 || full_blocks < 10 || exact_limits < 100)
      fail("too little coverage");
    $display("TEST PASSED");
    $finish;
  end

endmodule
