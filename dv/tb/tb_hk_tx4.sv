// Top-level testbench of hk_tx4, and of hk_tx4d with HK_TB_TX4D defined

`timescale 1ns / 1ps

module tb_hk_tx4;
  import hk_tb_pkg::*;

  localparam real HalfPeriod = 0.8333;
`ifdef HK_PAIR
  localparam int Instances = 2;
`else
  localparam int Instances = 1;
`endif
`ifdef HK_TB_TX4D
  localparam int StimColumns = 19;
  localparam int MeasColumns = 11;
`else
  localparam int StimColumns = 13;
  localparam int MeasColumns = 10;
`endif

  logic clk = 0;
  always #(HalfPeriod) clk = ~clk;

  hk_tb_if bus[Instances] (.clk(clk));

`ifdef HK_TB_TX4D
  `define HK_TB_DUT hk_tx4d
`else
  `define HK_TB_DUT hk_tx4
`endif

  // One DUT per instance, with band B's stream port in TX4D
  for (genvar n = 0; n < Instances; n++) begin : g_dut
    `HK_TB_DUT u_dut (
        .clk            (clk),
        .rst_n          (bus[n].rst_n),
        .paddr          (bus[n].paddr),
        .psel           (bus[n].psel),
        .penable        (bus[n].penable),
        .pwrite         (bus[n].pwrite),
        .pwdata         (bus[n].pwdata),
        .pstrb          (bus[n].pstrb),
        .pprot          (bus[n].pprot),
        .prdata         (bus[n].prdata),
        .pready         (bus[n].pready),
        .pslverr        (bus[n].pslverr),
        .s_axis_tvalid  (bus[n].s_axis_tvalid),
        .s_axis_tready  (bus[n].s_axis_tready),
        .s_axis_tdata   (bus[n].s_axis_tdata),
        .s_axis_tlast   (bus[n].s_axis_tlast),
        .s_axis_tuser   (bus[n].s_axis_tuser),
`ifdef HK_TB_TX4D
        .s_axis_b_tvalid(bus[n].s_axis_b_tvalid),
        .s_axis_b_tready(bus[n].s_axis_b_tready),
        .s_axis_b_tdata (bus[n].s_axis_b_tdata),
        .s_axis_b_tlast (bus[n].s_axis_b_tlast),
        .s_axis_b_tuser (bus[n].s_axis_b_tuser),
`endif
        .sync_in        (bus[n].sync_in),
        .out_lane       (bus[n].out_lane),
        .out_marker     (bus[n].out_marker),
        .irq            (bus[n].irq)
    );
  end

  // cycle script of one instance
  class script;
    bit rst_n[];
    bit sync[];
    bit valid[];
    bit last[];
    bit [31:0] data[];
    bit [63:0] user[];
    bit [3:0] lane[];
    bit marker[];
    bit ready[];
    bit irq[];
    bit [4:0] check[];
    bit restart[];
    bit accept[];
`ifdef HK_TB_TX4D
    bit valid_b[];
    bit last_b[];
    bit [31:0] data_b[];
    bit [63:0] user_b[];
    bit ready_b[];
    bit accept_b[];
`endif
    int cycles;

    function void load(string path);
      int fd;
      int count;
      int r, s, v, l, m, t, q, x, a;
      bit [31:0] d;
      bit [63:0] u;
      bit [ 3:0] lanes;
      bit [ 4:0] mask;
`ifdef HK_TB_TX4D
      int vb, lb, tb, ab;
      bit [31:0] db;
      bit [63:0] ub;
`endif
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
      rst_n = new[1 << 18];
      sync = new[1 << 18];
      valid = new[1 << 18];
      last = new[1 << 18];
      data = new[1 << 18];
      user = new[1 << 18];
      lane = new[1 << 18];
      marker = new[1 << 18];
      ready = new[1 << 18];
      irq = new[1 << 18];
      check = new[1 << 18];
      restart = new[1 << 18];
      accept = new[1 << 18];
`ifdef HK_TB_TX4D
      valid_b  = new[1 << 18];
      last_b   = new[1 << 18];
      data_b   = new[1 << 18];
      user_b   = new[1 << 18];
      ready_b  = new[1 << 18];
      accept_b = new[1 << 18];
`endif
      cycles = 0;
      while (!$feof(
          fd
      )) begin
        count = $fscanf(
            fd,
            "%d %d %d %d %h %h %h %d %d %d %h %d %d\n",
            r,
            s,
            v,
            l,
            d,
            u,
            lanes,
            m,
            t,
            q,
            mask,
            x,
            a
        );
`ifdef HK_TB_TX4D
        count += $fscanf(fd, "%d %d %h %h %d %d\n", vb, lb, db, ub, tb, ab);
`endif
        if (count != StimColumns) break;
        rst_n[cycles] = r[0];
        sync[cycles] = s[0];
        valid[cycles] = v[0];
        last[cycles] = l[0];
        data[cycles] = d;
        user[cycles] = u;
        lane[cycles] = lanes;
        marker[cycles] = m[0];
        ready[cycles] = t[0];
        irq[cycles] = q[0];
        check[cycles] = mask;
        restart[cycles] = x[0];
        accept[cycles] = a[0];
`ifdef HK_TB_TX4D
        valid_b[cycles]  = vb[0];
        last_b[cycles]   = lb[0];
        data_b[cycles]   = db;
        user_b[cycles]   = ub;
        ready_b[cycles]  = tb[0];
        accept_b[cycles] = ab[0];
`endif
        cycles++;
      end
      $fclose(fd);
    endfunction
  endclass

  script scripts[Instances];
  scoreboard boards[Instances];
  apb_master masters[Instances];
  stream_source sources[Instances];
`ifdef HK_TB_TX4D
  stream_source sources_b[Instances];
`endif
  serializer serials[Instances];
  virtual hk_tb_if vifs[2];
  int cycle = 0;
  int cycles = 0;
  int pair_from = -1;
  int pair_errors = 0;

  for (genvar n = 0; n < Instances; n++) begin : g_vif
    initial vifs[n] = bus[n];
  end

  // cycle watchdog
  int watchdog_limit = 0;
  initial begin
    wait (watchdog_limit > 0);
    repeat (watchdog_limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog_limit);
    $fatal(1, "watchdog");
  end

  function automatic void drive(int n, int c);
    virtual hk_tb_if vif = vifs[n];
    script sc = scripts[n];
    vif.rst_n   = sc.rst_n[c];
    vif.sync_in = sc.sync[c];
    if (!sc.rst_n[c]) sources[n].reset();
    sources[n].drive(c);
`ifdef HK_TB_TX4D
    if (!sc.rst_n[c]) sources_b[n].reset();
    sources_b[n].drive(c);
`endif
    if (sc.restart[c]) serials[n].restart();
    masters[n].drive(c);
  endfunction

  function automatic void observe(int n, int c);
    virtual hk_tb_if vif = vifs[n];
    script sc = scripts[n];
    scoreboard sb = boards[n];
    if (sc.check[c][0]) sb.compare(c, "out_lane", vif.out_lane, sc.lane[c]);
    if (sc.check[c][1]) sb.compare(c, "out_marker", vif.out_marker, sc.marker[c]);
    if (sc.check[c][2]) sb.compare(c, "s_axis_tready", vif.s_axis_tready, sc.ready[c]);
`ifdef HK_TB_TX4D
    if (sc.check[c][2]) sb.compare(c, "s_axis_b_tready", vif.s_axis_b_tready, sc.ready_b[c]);
`endif
    if (sc.check[c][3]) sb.compare(c, "irq", vif.irq, sc.irq[c]);
    if (sc.check[c][4]) sb.compare(c, "pready in reset", vif.pready, 0);
    sources[n].sample();
`ifdef HK_TB_TX4D
    sources_b[n].sample();
`endif
    serials[n].sample(c, vif.out_lane, vif.out_marker, sc.check[c][1]);
    masters[n].sample(c);
  endfunction

  // latency figures from the amplifier output
  task automatic measure(string path);
    int fd;
    int count;
    string label;
    int first, length, lag_min, lag_max, beat_from, beat_to, expected;
    int band = 0;
    longint time_first;
    real freq, value;
    int windows;
    amplifier amp;
    stream_source part;
    stream_source whole;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      boards[0].fail($sformatf("cannot open %s, so no latency was measured", path), "latency");
      return;
    end
    amp = new(serials[0]);
    windows = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%s %d %d %d %f %d %d %d %d %d\n",
          label,
          first,
          length,
          time_first,
          freq,
          lag_min,
          lag_max,
          beat_from,
          beat_to,
          expected
      );
`ifdef HK_TB_TX4D
      count += $fscanf(fd, "%d\n", band);
`endif
      if (count != MeasColumns) begin
        if (!$feof(fd))
          boards[0].fail($sformatf("%s line %0d does not parse", path, windows + 1), "latency");
        break;
      end
      windows++;
      whole = sources[0];
`ifdef HK_TB_TX4D
      if (band != 0) whole = sources_b[0];
`endif
      part = new(vifs[0]);
      for (int k = beat_from; k < beat_to && k < whole.slot.size(); k++) begin
        part.slot.push_back(whole.slot[k]);
        part.i_value.push_back(whole.i_value[k]);
        part.q_value.push_back(whole.q_value[k]);
      end
      value = amp.latency(part, 4 * first, 4 * length, time_first, freq, lag_min, lag_max);
      $display("latency %s: %.2f samples (expected %0d)", label, value, expected);
      if (value < expected - 0.5 || value > expected + 0.5)
        boards[0].fail($sformatf("latency %s measured %.2f, expected %0d", label, value, expected),
                       "latency");
    end
    $fclose(fd);
    if (windows == 0) boards[0].fail($sformatf("%s holds no latency window", path), "latency");
  endtask

  initial begin
    string stim_path[2];
    string apb_path[2];
    string meas_path;
    string meas_path_pair;
    string runs_path;
    int period;
    bit failed;
    string beats;

    // let the interface handles settle before the first drive
    #0.01;
    if (!$value$plusargs("stim=%s", stim_path[0])) stim_path[0] = "stim.txt";
    if (!$value$plusargs("apb=%s", apb_path[0])) apb_path[0] = "apb.txt";
    if (!$value$plusargs("meas=%s", meas_path)) meas_path = "";
    if (!$value$plusargs("marker_period=%d", period)) period = 0;
    if (!$value$plusargs("pair_from=%d", pair_from)) pair_from = -1;
    if ($value$plusargs("pair_file=%s", meas_path_pair)) begin
      int fd;
      fd = $fopen(meas_path_pair, "r");
      if (fd == 0 || $fscanf(fd, "%d", pair_from) != 1)
        $fatal(1, "TEST FAILED: no %s", meas_path_pair);
      $fclose(fd);
    end
    if (Instances > 1) begin
      if (!$value$plusargs("stim_b=%s", stim_path[1])) stim_path[1] = "stim_b.txt";
      if (!$value$plusargs("apb_b=%s", apb_path[1])) apb_path[1] = "apb_b.txt";
    end

    for (int n = 0; n < Instances; n++) begin
      scripts[n] = new();
      scripts[n].load(stim_path[n]);
      boards[n]  = new($sformatf("dut%0d", n));
      masters[n] = new(vifs[n], boards[n]);
      masters[n].load(apb_path[n]);
      masters[n].idle();
      if (n == 0 && $value$plusargs("prep_runs=%s", runs_path)) masters[n].load_runs(runs_path);
      sources[n] = new(vifs[n]);
`ifdef HK_TB_TX4D
      sources_b[n] = new(vifs[n], 1);
`endif
      begin
        int first;
        first = -1;
        for (int c = 0; c < scripts[n].cycles; c++) begin
          // the source gives up a beat that the script stops presenting at a reset
          if (!scripts[n].valid[c]) first = -1;
          else if (first < 0) first = c;
          if (scripts[n].accept[c]) begin
            sources[n].add(scripts[n].data[c], scripts[n].last[c], scripts[n].user[c], first);
            first = -1;
          end
        end
      end
`ifdef HK_TB_TX4D
      begin
        int first;
        first = -1;
        for (int c = 0; c < scripts[n].cycles; c++) begin
          if (!scripts[n].valid_b[c]) first = -1;
          else if (first < 0) first = c;
          if (scripts[n].accept_b[c]) begin
            sources_b[n].add(scripts[n].data_b[c], scripts[n].last_b[c], scripts[n].user_b[c],
                             first);
            first = -1;
          end
        end
      end
`endif
      serials[n] = new(boards[n], scripts[n].cycles);
      serials[n].period = period;
      vifs[n].rst_n = 1;
      vifs[n].sync_in = 0;
      vifs[n].s_axis_tvalid = 0;
      vifs[n].s_axis_tlast = 0;
      vifs[n].s_axis_tdata = 0;
      vifs[n].s_axis_tuser = 0;
`ifdef HK_TB_TX4D
      vifs[n].s_axis_b_tvalid = 0;
      vifs[n].s_axis_b_tlast  = 0;
      vifs[n].s_axis_b_tdata  = 0;
      vifs[n].s_axis_b_tuser  = 0;
`endif
    end
    // a real falling edge, so the asynchronous reset acts before the first clock
    #0.2;
    for (int n = 0; n < Instances; n++) vifs[n].rst_n = 0;
    cycles = scripts[0].cycles;
    for (int n = 1; n < Instances; n++)
    if (scripts[n].cycles != cycles) $fatal(1, "TEST FAILED: scripts differ in length");
    $display("running %0d cycles on %0d instance(s)", cycles, Instances);
    watchdog_limit = cycles + 200;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #0.1;
      for (int n = 0; n < Instances; n++) drive(n, cycle);
      @(negedge clk);
      for (int n = 0; n < Instances; n++) observe(n, cycle);
      if (Instances > 1 && pair_from >= 0 && cycle >= pair_from) begin
        if (vifs[0].out_lane != vifs[Instances-1].out_lane || vifs[0].out_marker != vifs[Instances-1].out_marker) begin
          pair_errors++;
          if (pair_errors <= 10)
            $display(
                "[pair] cycle %0d lanes %h and %h, markers %0d and %0d",
                cycle,
                vifs[0].out_lane,
                vifs[Instances-1].out_lane,
                vifs[0].out_marker,
                vifs[Instances-1].out_marker
            );
        end
      end
    end

    if (meas_path != "") measure(meas_path);

    failed = 0;
    for (int n = 0; n < Instances; n++) begin
      if (!masters[n].done()) boards[n].fail("APB script not finished");
      masters[n].close_runs();
      beats = $sformatf("%0d", sources[n].accepted);
`ifdef HK_TB_TX4D
      beats = $sformatf("%s and %0d", beats, sources_b[n].accepted);
`endif
      $display(
          "[%s] %0d checks, %0d errors, %0d APB accesses (%0d with wait states, at most %0d), %s beats, %0d markers",
          boards[n].name, boards[n].checks, boards[n].errors, masters[n].completed,
          masters[n].waited_accesses, masters[n].max_wait, beats, serials[n].frames);
      boards[n].summary();
      if (boards[n].errors != 0) failed = 1;
    end
    if (pair_errors != 0) begin
      $display("[pair] %0d cycles differ between the instances", pair_errors);
      failed = 1;
    end
    if (failed) begin
      $display("TEST FAILED: %0d mismatches",
               boards[0].errors + (Instances > 1 ? boards[Instances-1].errors : 0) + pair_errors);
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
