// Testbench for hk_qz: decisions against a direct sum, dither against the bit sequence
module tb_hk_qz;

  `include "hk_defs.vh"

  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int B_W = HK_B_W;
  localparam logic [B_W-1:0] B_MAX = {1'b0, {(B_W - 1) {1'b1}}};
  localparam logic [B_W-1:0] B_MIN = {1'b1, {(B_W - 1) {1'b0}}};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [HK_LANES*B_W-1:0] lf_base_sum = '0;
  logic [HK_LANES*B_W-1:0] lf_base_carry = '0;
  logic [HK_OFFSETS*B_W-1:0] lf_offset = '0;
  logic seq_dith_valid = 1'b0;
  logic [HK_LANE_W-1:0] seq_dith_lane = '0;
  logic seq_dith_enable = 1'b0;
  logic [3:0] seq_dith_level = '0;
  logic [30:0] reg_dither_seed = 31'd1;
  logic time_restart = 1'b0;
  logic time_restart_early = 1'b0;
  wire [HK_LANES-1:0] qz_y;
  wire [HK_LANES-1:0] qz_dec;
  wire [HK_LANES*HK_DITH_W-1:0] qz_dither;

  hk_qz dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         (lf_offset),
      .seq_dith_valid    (seq_dith_valid),
      .seq_dith_lane     (seq_dith_lane),
      .seq_dith_enable   (seq_dith_enable),
      .seq_dith_level    (seq_dith_level),
      .reg_dither_seed   (reg_dither_seed),
      .time_restart_early(time_restart_early),
      .qz_y              (qz_y),
      .qz_dec            (qz_dec),
      .qz_dither         (qz_dither)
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

  // Decisions from the full-width sum, wrapped to B_W bits
  function automatic logic [3:0] expect_y();
    logic [3:0] y;
    for (int lane = 0; lane < HK_LANES; lane++) begin
      longint total;
      logic [B_W-1:0] word;
      int choice;
      choice = 0;
      for (int earlier = 0; earlier < lane; earlier++) choice += int'(y[earlier]) << earlier;
      total = longint'(lf_base_sum[lane*B_W+:B_W]) + longint'(lf_base_carry[lane*B_W+:B_W]);
      if (lane > 0) total += longint'(lf_offset[((1<<lane)-2+choice)*B_W+:B_W]);
      word = total[B_W-1:0];
      y[lane] = !word[B_W-1];
    end
    return y;
  endfunction

  // Word classes: random, tiny, extremes
  function automatic logic [B_W-1:0] pick_word();
    case ($urandom_range(
        0, 5
    ))
      0: return B_W'($urandom_range(0, 4)) - B_W'(2);
      1: return $urandom_range(0, 1) ? B_MAX : B_MIN;
      2: return B_MAX - B_W'($urandom_range(0, 3));
      3: return B_MIN + B_W'($urandom_range(0, 3));
      default: return B_W'({$urandom, $urandom});
    endcase
  endfunction

  // Some offsets are set so that a candidate lands exactly on 0 or -1
  task automatic drive_words();
    for (int lane = 0; lane < HK_LANES; lane++) begin
      lf_base_sum[lane*B_W+:B_W]   = pick_word();
      lf_base_carry[lane*B_W+:B_W] = pick_word();
    end
    for (int index = 0; index < HK_OFFSETS; index++) begin
      int lane;
      lane = index < 2 ? 1 : (index < 6 ? 2 : 3);
      if ($urandom_range(0, 2) == 0) begin
        lf_offset[index*B_W+:B_W] = -(lf_base_sum[lane*B_W+:B_W] + lf_base_carry[lane*B_W+:B_W]) -
            B_W'($urandom_range(0, 1));
      end else begin
        lf_offset[index*B_W+:B_W] = pick_word();
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      lf_base_carry[0+:B_W] = -lf_base_sum[0+:B_W] - B_W'($urandom_range(0, 1));
    end
  endtask

  // Dither model: one epoch per reset or load
  localparam int MAX_BITS = 8 * 4 * (CYCLES + 64);
  bit seq_bits[];
  longint origin;
  int cmd_count;
  longint cmd_time[$];
  bit cmd_enable[$];
  int cmd_level[$];
  bit start_enable;
  int start_level;

  task automatic new_epoch(input logic [30:0] seed, input longint new_origin, input bit enable,
                           input int level);
    seq_bits = new[MAX_BITS];
    for (int n = 0; n < 31; n++) seq_bits[n] = seed[n];
    for (int n = 31; n < MAX_BITS; n++) seq_bits[n] = seq_bits[n-31] ^ seq_bits[n-28];
    origin = new_origin;
    cmd_time.delete();
    cmd_enable.delete();
    cmd_level.delete();
    start_enable = enable;
    start_level  = level;
  endtask

  function automatic void setting_at(input longint t, output bit enable, output int level);
    enable = start_enable;
    level  = start_level;
    foreach (cmd_time[index]) begin
      if (cmd_time[index] <= t) begin
        enable = cmd_enable[index];
        level  = cmd_level[index];
      end
    end
  endfunction

  function automatic logic [HK_DITH_W-1:0] dither_at(input longint t);
    bit enable;
    int level;
    logic signed [7:0] r;
    logic signed [HK_DITH_W-1:0] wide;
    if (t < origin) return '0;
    setting_at(t, enable, level);
    if (!enable) return '0;
    for (int i = 0; i < 8; i++) r[i] = seq_bits[8*(t-origin)+i];
    wide = HK_DITH_W'(r);
    return wide <<< level;
  endfunction

  longint t_out;
  logic [3:0] y_prev;
  bit restart_prev;
  int loads = 0;
  int taps = 0;
  int dither_nonzero = 0;
  int restart_gap;
  int tap_gap;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    t_out = 0;
    new_epoch(31'd1, 16, 1'b0, 0);
    restart_prev = 1'b1;
    restart_gap = $urandom_range(50, 400);
    tap_gap = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit enable;
      int level;

      // Stimulus of this cycle
      drive_words();
      seq_dith_valid = 1'b0;
      if (tap_gap == 0) begin
        seq_dith_valid = 1'b1;
        seq_dith_lane = HK_LANE_W'($urandom_range(0, 3));
        seq_dith_enable = $urandom_range(0, 3) != 0;
        seq_dith_level = 4'($urandom_range(0, 11));
        tap_gap = $urandom_range(0, 1) ? $urandom_range(0, 4) : $urandom_range(5, 40);
        cmd_time.push_back(t_out + 16 + seq_dith_lane);
        cmd_enable.push_back(seq_dith_enable);
        cmd_level.push_back(seq_dith_level);
        taps++;
      end else begin
        tap_gap--;
      end
      if ($urandom_range(0, 15) == 0)
        reg_dither_seed = 31'($urandom_range(
            1, 3
        ) == 1 ? 1 : $urandom) | 31'd1 << $urandom_range(
            0, 30
        );
      // The unit registers the early restart, which is high one cycle ahead
      time_restart = restart_gap == 0;
      time_restart_early = restart_gap == 1;
      #1;

      // Outputs of this cycle
      if (qz_y !== expect_y())
        fail($sformatf("cycle %0d qz_y %b, expected %b", cycle, qz_y, expect_y()));
      if (qz_dec !== (restart_prev ? 4'b0 : y_prev))
        fail($sformatf(
             "cycle %0d qz_dec %b, expected %b", cycle, qz_dec, restart_prev ? 4'b0 : y_prev));
      for (int lane = 0; lane < HK_LANES; lane++) begin
        logic [HK_DITH_W-1:0] expect_d;
        expect_d = dither_at(t_out + 12 + lane);
        if (qz_dither[lane*HK_DITH_W+:HK_DITH_W] !== expect_d)
          fail($sformatf(
               "cycle %0d sample %0d dither %h, expected %h",
               cycle,
               t_out + 12 + lane,
               qz_dither[lane*HK_DITH_W+:HK_DITH_W],
               expect_d
               ));
        if (expect_d != 0) dither_nonzero++;
      end
      y_prev = expect_y();
      restart_prev = time_restart;

      // Edge, with a load in the next cycle after time_restart
      @(posedge clk);
      #1;
      if (time_restart) begin
        longint load_time;
        setting_at(t_out + 3, enable, level);
        load_time = longint'({$urandom, $urandom}) & ~longint'(15);
        if ($urandom_range(0, 3) == 0) load_time = 0;
        new_epoch(reg_dither_seed, load_time + 16, enable, level);
        t_out = load_time;
        restart_gap = $urandom_range(0, 1) ? $urandom_range(5, 20) : $urandom_range(50, 600);
        loads++;
      end else begin
        t_out += 4;
        restart_gap--;
      end
    end

    $display("%0d cycles, %0d loads, %0d dither taps, %0d nonzero dither samples", CYCLES, loads,
             taps, dither_nonzero);
    if (loads < 10 || dither_nonzero < 1000) fail("too little coverage");
    $display("TEST PASSED");
    $finish;
  end

endmodule
