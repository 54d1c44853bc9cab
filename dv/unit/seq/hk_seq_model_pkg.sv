// Command sequencer reference model, one call of eval per clock cycle
package hk_seq_model_pkg;

  localparam int TYPES = 5;
  localparam int RETUNE = 0;
  localparam int GAIN = 1;
  localparam int SWAP = 2;
  localparam int MUTE = 3;
  localparam int DITHER = 4;
  localparam int QDEPTH = 32;
  localparam longint unsigned MIN_LEAD = 128;
  localparam longint unsigned SPACING = 64;
  localparam longint unsigned POP_AHEAD_CYC = 22;

  typedef enum int {
    ACCEPT,
    INVALID,
    LATE,
    ORDER,
    TOO_CLOSE,
    FULL
  } outcome_e;

  class seq_cmd;
    int kind;
    longint unsigned t;
    bit [31:0] arg0;
    bit [31:0] arg1;
    bit checked;

    function new(int kind, longint unsigned t, bit [31:0] arg0, bit [31:0] arg1);
      this.kind = kind;
      this.t = t;
      this.arg0 = arg0;
      this.arg1 = arg1;
      this.checked = 1'b0;
    endfunction
  endclass

  function automatic int tap_depth(int kind);
    case (kind)
      RETUNE, GAIN: return 14;
      SWAP: return 7;
      MUTE: return 1;
      default: return 4;
    endcase
  endfunction

  // The block at depth D holds samples t_out + lanes D to t_out + lanes D + lanes - 1.
  function automatic bit at_depth(longint unsigned cmd_time, longint unsigned t, int depth,
                                  int lanes);
    longint unsigned offset = cmd_time - t - longint'(lanes * depth);
    return offset < longint'(lanes);
  endfunction

  // Time order: a is before b when a - b, read as a signed 64-bit number, is negative
  function automatic bit time_before(longint unsigned time_a, longint unsigned time_b);
    return longint'(time_a - time_b) < 0;
  endfunction

  class hk_seq_model;
    int lanes;
    bit [TYPES-1:0] types;
    bit last_valid;
    longint unsigned last_time;
    bit next_valid[TYPES];
    longint unsigned next_time[TYPES];
    seq_cmd queue[$];
    seq_cmd owed[$];
    seq_cmd post[$];
    seq_cmd live[$];
    int pending;

    // Results of the current cycle
    outcome_e outcome;
    seq_cmd tap[TYPES];
    bit swap_done;
    bit swap_reject;
    int flush;
    int level;

    // types holds one bit per command code the queue takes
    function new(int lanes = 4, bit [TYPES-1:0] types = '1);
      this.lanes = lanes;
      this.types = types;
      reset();
    endfunction

    function void reset();
      last_valid = 1'b0;
      foreach (next_valid[kind]) next_valid[kind] = 1'b0;
      queue.delete();
      owed.delete();
      post.delete();
      live.delete();
      pending = 0;
      clear_results();
    endfunction

    function void clear_results();
      foreach (tap[kind]) tap[kind] = null;
      swap_done = 1'b0;
      swap_reject = 1'b0;
      flush = 0;
      level = queue.size();
    endfunction

    function outcome_e check(int kind, longint unsigned cmd_time, bit [31:0] arg0,
                             longint unsigned t);
      if (kind > DITHER || !types[kind] || (kind == DITHER && arg0[7:4] > 11)) return INVALID;
      if (time_before(cmd_time, t + MIN_LEAD)) return LATE;
      if (last_valid && time_before(cmd_time, last_time)) return ORDER;
      if (next_valid[kind] && time_before(cmd_time, next_time[kind])) return TOO_CLOSE;
      if (queue.size() >= QDEPTH) return FULL;
      return ACCEPT;
    endfunction

    // One cycle with t_out = t. Pushes are checked before anything leaves the queue.
    function void eval(longint unsigned t, bit restart, bit push, int kind,
                       longint unsigned cmd_time, bit [31:0] arg0, bit [31:0] arg1, bit ready);
      seq_cmd keep[$];
      clear_results();

      outcome = ACCEPT;
      if (push) begin
        outcome = check(kind, cmd_time, arg0, t);
        if (outcome == ACCEPT) begin
          seq_cmd cmd = new(kind, cmd_time, arg0, arg1);
          queue.push_back(cmd);
          owed.push_back(cmd);
          live.push_back(cmd);
          last_valid = 1'b1;
          last_time = cmd_time;
          next_valid[kind] = 1'b1;
          next_time[kind] = cmd_time + SPACING;
          if (kind == SWAP && !restart) pending++;
        end
      end
      level = queue.size();

      // A swap refused at the command stage is rejected even in a restart cycle.
      foreach (owed[index]) begin
        seq_cmd cmd = owed[index];
        if (cmd.kind == SWAP && !cmd.checked && at_depth(cmd.t, t, 14, lanes)) begin
          cmd.checked = 1'b1;
          if (!ready) begin
            seq_cmd others[$];
            swap_reject = 1'b1;
            pending--;
            foreach (live[entry]) if (live[entry] != cmd) others.push_back(live[entry]);
            live = others;
          end else keep.push_back(cmd);
        end else keep.push_back(cmd);
      end
      owed = keep;
      keep.delete();

      // A swap whose sample is on the lane port in the restart cycle is done
      if (restart) begin
        foreach (post[index]) begin
          if (at_depth(post[index].t, t, 0, lanes)) swap_done = 1'b1;
        end
      end

      // A load counts every accepted command whose sample has not reached the
      // lane port, also one that has already applied at its stage.
      if (restart) begin
        foreach (live[index]) begin
          if (!time_before(live[index].t, t + longint'(lanes))) flush++;
        end
        queue.delete();
        owed.delete();
        post.delete();
        live.delete();
        pending = 0;
        last_valid = 1'b0;
        foreach (next_valid[type_index]) next_valid[type_index] = 1'b0;
        return;
      end

      // Taps due in this cycle
      foreach (owed[index]) begin
        seq_cmd cmd = owed[index];
        if (at_depth(cmd.t, t, tap_depth(cmd.kind), lanes)) begin
          if (tap[cmd.kind] != null) $fatal(1, "model: two taps of one type in a cycle");
          tap[cmd.kind] = cmd;
          if (cmd.kind == SWAP) post.push_back(cmd);
          continue;
        end
        keep.push_back(cmd);
      end
      owed = keep;

      keep.delete();
      foreach (post[index]) begin
        if (at_depth(post[index].t, t, 0, lanes)) begin
          swap_done = 1'b1;
          pending--;
        end else keep.push_back(post[index]);
      end
      post = keep;

      // Samples on the lane port
      keep.delete();
      foreach (live[index]) begin
        if (time_before(live[index].t, t + longint'(lanes))) continue;
        keep.push_back(live[index]);
      end
      live = keep;

      // Head leaves the queue
      if (queue.size() != 0) begin
        if (time_before(queue[0].t, t + POP_AHEAD_CYC * lanes)) void'(queue.pop_front());
      end
    endfunction
  endclass

endpackage
