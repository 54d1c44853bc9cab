// Testbench classes of the hk_tx4 top level

`timescale 1ns / 1ps

package hk_tb_pkg;

  localparam int MaxSamples = 1 << 20;
  localparam real Pi = 3.14159265358979;

  class scoreboard;
    string name;
    int errors;
    int checks;
    int by_kind[string];

    function new(string name);
      this.name = name;
    endfunction

    function void fail(string what, string kind = "apb");
      errors++;
      if (by_kind.exists(kind)) by_kind[kind]++;
      else by_kind[kind] = 1;
      if (by_kind[kind] <= 12) $display("[%s] MISMATCH %s", name, what);
    endfunction

    function void compare(int cycle, string what, longint actual, longint expected);
      checks++;
      if (actual != expected)
        fail($sformatf("cycle %0d %s: expected %0h, got %0h", cycle, what, expected, actual), what);
    endfunction

    function void summary();
      foreach (by_kind[kind]) $display("[%s] %0d mismatches of %s", name, by_kind[kind], kind);
    endfunction
  endclass

  class apb_access;
    int cycle;
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [31:0] rdata;
    bit [31:0] rmask;
    bit error;
    bit aborted;
  endclass

  // A run of STATUS reads across the end of one preparation, by setup cycles
  class status_run;
    int first;
    int last;
    int cause;
    int reads;
    int busy_cycle;
    int fall_cycle;
  endclass

  typedef enum {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  // APB4 master playing the scripted accesses at their setup cycles. Every
  // access holds its access phase until pready, and an access that waits more
  // than MaxWait cycles or never completes is an error. An access marked
  // aborted is given up when rst_n is low, and any other access is held through
  // a reset, with its wait counted from the first cycle after reset.
  class apb_master;
    localparam int MaxWait = 2;
    localparam int HangLimit = 8;
    localparam bit [11:0] StatusAddr = 12'h00C;

    virtual hk_tb_if vif;
    scoreboard sb;
    apb_access list[$];
    apb_access current;
    int index;
    apb_phase_e phase;
    int begin_cycle;
    bit ready_seen;
    bit [31:0] ready_data;
    bit ready_error;
    int ready_cycle;
    int completed;
    int max_wait;
    int waited_accesses;
    int high_cycles;
    status_run runs[$];

    function new(virtual hk_tb_if vif, scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
      phase    = ApbIdle;
    endfunction

    function void load(string path);
      int fd;
      int count;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
      while (!$feof(
          fd
      )) begin
        apb_access access = new();
        int write, error, aborted;
        count = $fscanf(
            fd,
            "%d %d %h %h %h %h %h %d %d\n",
            access.cycle,
            write,
            access.addr,
            access.data,
            access.strobe,
            access.rdata,
            access.rmask,
            error,
            aborted
        );
        if (count != 9) break;
        access.write   = write[0];
        access.error   = error[0];
        access.aborted = aborted[0];
        list.push_back(access);
      end
      $fclose(fd);
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    function void next_access();
      phase = ApbIdle;
      index++;
      idle();
    endfunction

    // called just after the rising edge that starts a cycle
    function void drive(int cycle);
      bit in_reset;

      // the block leaves reset two cycles after rst_n rises
      if (vif.rst_n == 0) high_cycles = 0;
      else if (high_cycles < 3) high_cycles++;
      in_reset = high_cycles < 3;

      // the access phase ends at the edge after pready
      if (phase == ApbAccess && ready_seen) begin
        finish(cycle);
        next_access();
      end

      if (phase != ApbIdle && vif.rst_n == 0 && current.aborted) next_access();

      if (phase == ApbSetup) begin
        vif.penable = 1;
        phase = ApbAccess;
        begin_cycle = cycle;
      end else if (phase == ApbIdle && index < list.size() && list[index].cycle == cycle) begin
        current = list[index];
        if (current.aborted && vif.rst_n == 0) begin
          index++;
        end else begin
          vif.psel = 1;
          vif.penable = 0;
          vif.pwrite = current.write;
          vif.paddr = current.addr;
          vif.pwdata = current.data;
          vif.pstrb = current.write ? current.strobe : 4'h0;
          vif.pprot = 3'b010;
          phase = ApbSetup;
        end
      end else if (phase == ApbIdle && index < list.size() && list[index].cycle < cycle) begin
        sb.fail($sformatf(
                "cycle %0d APB access %0d to %03h could not start on time",
                cycle,
                index,
                list[index].addr
                ));
        index++;
      end
      if (phase == ApbAccess && in_reset) begin_cycle = cycle + 1;
      ready_seen = 0;
    endfunction

    // called in the middle of a cycle
    function void sample (int cycle);
      if (phase != ApbAccess || ready_seen) return;
      if (vif.pready) begin
        ready_seen  = 1;
        ready_data  = vif.prdata;
        ready_error = vif.pslverr;
        ready_cycle = cycle;
        if (cycle - begin_cycle > max_wait) max_wait = cycle - begin_cycle;
        if (cycle > begin_cycle) waited_accesses++;
        if (cycle - begin_cycle > MaxWait)
          sb.fail($sformatf(
                  "cycle %0d APB access to %03h took %0d wait cycles",
                  cycle,
                  current.addr,
                  cycle - begin_cycle
                  ));
      end else if (cycle - begin_cycle > HangLimit) begin
        sb.fail($sformatf("cycle %0d APB access to %03h never completed", cycle, current.addr));
        next_access();
      end
    endfunction

    function void finish(int cycle);
      completed++;
      if (current.aborted)
        sb.fail($sformatf(
                "cycle %0d APB access to %03h should have been cut by reset", cycle, current.addr));
      sb.checks++;
      if (ready_error != current.error)
        sb.fail($sformatf(
                "access at cycle %0d %s %03h data %08h: pslverr %0d, expected %0d",
                begin_cycle,
                current.write ? "write" : "read",
                current.addr,
                current.data,
                ready_error,
                current.error
                ));
      if (!current.write && ((ready_data ^ current.rdata) & current.rmask) != 0)
        sb.fail($sformatf(
                "access at cycle %0d read %03h: data %08h, expected %08h (mask %08h)",
                begin_cycle,
                current.addr,
                ready_data,
                current.rdata,
                current.rmask
                ));
      if (!current.write && !ready_error && current.addr == StatusAddr)
        check_status(current.cycle, ready_data);
    endfunction

    // Runs of STATUS reads, one line each: first and last setup cycle and the final PREP_CAUSE
    function void load_runs(string path);
      int fd;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
      while (!$feof(
          fd
      )) begin
        status_run run = new();
        if ($fscanf(fd, "%d %d %d\n", run.first, run.last, run.cause) != 3) break;
        run.busy_cycle = -1;
        run.fall_cycle = -1;
        runs.push_back(run);
      end
      $fclose(fd);
      if (runs.size() == 0) sb.fail($sformatf("%s holds no STATUS run", path), "status run");
    endfunction

    // While PREP_BUSY is high the outcome bits are clear. Once it is low they
    // hold the final outcome, and PREP_BUSY stays low for the rest of the run.
    function void check_status(int cycle, bit [31:0] data);
      bit busy = data[1];
      bit ready = data[2];
      bit error = data[3];
      bit [2:0] cause = data[18:16];
      foreach (runs[k]) begin
        status_run run = runs[k];
        if (cycle < run.first || cycle > run.last) continue;
        run.reads++;
        sb.checks++;
        if (busy) begin
          if (run.fall_cycle >= 0)
            sb.fail($sformatf(
                    "STATUS read at cycle %0d: %08h, PREP_BUSY high again after its fall at %0d",
                    cycle,
                    data,
                    run.fall_cycle
                    ), "status run");
          else if (ready || error || cause != 0)
            sb.fail($sformatf(
                    "STATUS read at cycle %0d: %08h, READY, PREP_ERROR or PREP_CAUSE set while busy",
                    cycle,
                    data
                    ), "status run");
          if (run.fall_cycle < 0) run.busy_cycle = cycle;
        end else begin
          if (ready != (run.cause == 0) || error != (run.cause != 0) || cause != run.cause)
            sb.fail($sformatf(
                    "STATUS read at cycle %0d: %08h, PREP_BUSY low without the outcome of cause %0d",
                    cycle,
                    data,
                    run.cause
                    ), "status run");
          if (run.busy_cycle >= 0 && run.fall_cycle < 0) run.fall_cycle = cycle;
        end
      end
    endfunction

    // Every run must have seen PREP_BUSY high and then low
    function void close_runs();
      foreach (runs[k]) begin
        status_run run = runs[k];
        if (run.fall_cycle < 0)
          sb.fail($sformatf(
                  "STATUS run from cycle %0d to %0d: %0d reads, PREP_BUSY never seen falling",
                  run.first,
                  run.last,
                  run.reads
                  ), "status run");
        else
          $display(
              "[%s] STATUS run from cycle %0d: %0d reads, PREP_BUSY fell between reads at %0d and %0d",
              sb.name,
              run.first,
              run.reads,
              run.busy_cycle,
              run.fall_cycle
          );
      end
    endfunction

    function bit done();
      return index >= list.size() && phase == ApbIdle;
    endfunction
  endclass

  // Baseband source: plays the scripted beats, each no earlier than its
  // scripted cycle and held until the DUT takes it, in reset too, and keeps
  // every accepted beat with its slot. Band 1 drives the s_axis_b port
  class stream_source;
    virtual hk_tb_if vif;
    bit band;
    bit [31:0] beat_data[$];
    bit beat_last[$];
    bit [63:0] beat_user[$];
    int beat_earliest[$];
    int next;
    longint slot[$];
    int i_value[$];
    int q_value[$];
    bit in_burst;
    longint start;
    int beat;
    int accepted;

    function new(virtual hk_tb_if vif, bit band = 0);
      this.vif  = vif;
      this.band = band;
    endfunction

    function void add(bit [31:0] data, bit last, bit [63:0] user, int earliest);
      beat_data.push_back(data);
      beat_last.push_back(last);
      beat_user.push_back(user);
      beat_earliest.push_back(earliest);
    endfunction

    function void reset();
      in_burst = 0;
    endfunction

    function void drive(int cycle);
      bit present = next < beat_data.size() && beat_earliest[next] <= cycle;
      bit [31:0] data = present ? beat_data[next] : 32'h0;
      bit last = present ? beat_last[next] : 1'b0;
      bit [63:0] user = present ? beat_user[next] : 64'h0;
      if (band) begin
        vif.s_axis_b_tvalid = present;
        vif.s_axis_b_tdata  = data;
        vif.s_axis_b_tlast  = last;
        vif.s_axis_b_tuser  = user;
      end else begin
        vif.s_axis_tvalid = present;
        vif.s_axis_tdata  = data;
        vif.s_axis_tlast  = last;
        vif.s_axis_tuser  = user;
      end
    endfunction

    function void sample ();
      bit [31:0] data = band ? vif.s_axis_b_tdata : vif.s_axis_tdata;
      bit [63:0] user = band ? vif.s_axis_b_tuser : vif.s_axis_tuser;
      bit last = band ? vif.s_axis_b_tlast : vif.s_axis_tlast;
      bit taken = band ? vif.s_axis_b_tvalid && vif.s_axis_b_tready
                       : vif.s_axis_tvalid && vif.s_axis_tready;
      if (!taken) return;
      accepted++;
      next++;
      if (!in_burst) begin
        start = longint'(user);
        beat = 0;
        in_burst = 1;
      end
      slot.push_back(start + 16 * beat);
      i_value.push_back(int'($signed(data[15:0])));
      q_value.push_back(int'($signed(data[31:16])));
      beat++;
      if (last) in_burst = 0;
    endfunction
  endclass

  // Serializer: lanes into the 2.4 GS/s stream (600 MS/s with one lane), marker framing
  class serializer;
    scoreboard sb;
    byte samples[];
    int lanes;
    int count;
    int period;
    int last_marker;
    bit framed;
    int frames;

    function new(scoreboard sb, int cycles, int lanes = 4);
      this.sb = sb;
      this.lanes = lanes;
      samples = new[lanes * cycles + lanes];
      last_marker = -1;
    endfunction

    function void restart();
      framed = 0;
    endfunction

    function void sample (int cycle, bit [3:0] lane, bit marker, bit checked);
      for (int k = 0; k < lanes; k++) samples[lanes*cycle+k] = lane[k] ? 8'sd1 : -8'sd1;
      if (marker) begin
        if (framed && checked && period > 0 && lanes * (cycle - last_marker) != period)
          sb.fail($sformatf(
                  "cycle %0d marker after %0d samples, period %0d",
                  cycle,
                  lanes * (cycle - last_marker),
                  period
                  ), "marker framing");
        frames++;
        last_marker = cycle;
        framed = 1;
      end
    endfunction
  endclass

  // Switch-mode amplifier and bandpass reconstruction filter. The filter is
  // realized as demodulation at the carrier and a Blackman windowed-sinc
  // lowpass centered on each sample, so it adds no delay of its own.
  class amplifier;
    serializer ser;
    real taps[];
    real env_re[];
    real env_im[];

    function new(serializer ser, int length = 257, real cutoff = 0.02);
      real total;
      this.ser = ser;
      taps = new[length];
      total = 0;
      for (int n = 0; n < length; n++) begin
        real u = real'(n) - real'(length - 1) / 2.0;
        real window = 0.42 - 0.5 * $cos(
            2.0 * Pi * n / (length - 1)
        ) + 0.08 * $cos(
            4.0 * Pi * n / (length - 1)
        );
        real sinc = (u == 0.0) ? 1.0 : $sin(2.0 * Pi * cutoff * u) / (2.0 * Pi * cutoff * u);
        taps[n] = sinc * window;
        total += taps[n];
      end
      foreach (taps[n]) taps[n] /= total;
    endfunction

    // complex envelope of samples [first, first + count) at carrier freq (cycles per sample)
    function void envelope(int first, int count, real freq);
      real demod_re[];
      real demod_im[];
      int half = taps.size() / 2;
      demod_re = new[count];
      demod_im = new[count];
      env_re   = new[count];
      env_im   = new[count];
      for (int s = 0; s < count; s++) begin
        real phase = 2.0 * Pi * freq * real'(s);
        real level = real'(ser.samples[first+s]);
        demod_re[s] = level * $cos(phase);
        demod_im[s] = -level * $sin(phase);
      end
      for (int s = 0; s < count; s++) begin
        real re = 0, im = 0;
        for (int k = 0; k < taps.size(); k++) begin
          int position = s + k - half;
          if (position >= 0 && position < count) begin
            re += taps[k] * demod_re[position];
            im += taps[k] * demod_im[position];
          end
        end
        env_re[s] = re;
        env_im[s] = im;
      end
    endfunction

    // delay in samples from the input slots to the envelope, from a quadratic
    // fit over the top of the correlation
    function real latency(stream_source src, int first, int count, longint time_first, real freq,
                          int lag_min, int lag_max);
      real corr[];
      int best;
      int span = 15;
      real sum_y, sum_uy, sum_uuy, sum_uu, sum_u4, n, slope, curve, offset;
      envelope(first, count, freq);
      corr = new[lag_max - lag_min + 1];
      for (int lag = lag_min; lag <= lag_max; lag++) begin
        real re = 0, im = 0;
        for (int k = 0; k < src.slot.size(); k++) begin
          longint position = src.slot[k] - time_first + lag;
          if (position >= 0 && position < count) begin
            re += env_re[position] * src.i_value[k] + env_im[position] * src.q_value[k];
            im += env_im[position] * src.i_value[k] - env_re[position] * src.q_value[k];
          end
        end
        corr[lag-lag_min] = $sqrt(re * re + im * im);
      end
      best = 0;
      for (int k = 1; k < corr.size(); k++) if (corr[k] > corr[best]) best = k;
      if (best < span || best + span >= corr.size()) return real'(lag_min + best);
      sum_y = 0;
      sum_uy = 0;
      sum_uuy = 0;
      sum_uu = 0;
      sum_u4 = 0;
      n = 2 * span + 1;
      for (int u = -span; u <= span; u++) begin
        real y = corr[best+u];
        sum_y += y;
        sum_uy += u * y;
        sum_uuy += u * u * y;
        sum_uu += u * u;
        sum_u4 += u * u * u * u;
      end
      slope  = sum_uy / sum_uu;
      curve  = (n * sum_uuy - sum_uu * sum_y) / (n * sum_u4 - sum_uu * sum_uu);
      offset = (curve < 0) ? -slope / (2.0 * curve) : 0.0;
      return real'(lag_min + best) + offset;
    endfunction
  endclass

endpackage
