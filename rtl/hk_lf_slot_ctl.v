// Sample bookkeeping of the slot loop. Every sample carries its slot, round
// parity, bank and running bit from the loop input (D = 7) down to the tree.
// A restart of every slot is kept as one pending bit per slot until that
// slot's next sample reaches the tree, and an overload restart (known only at
// the start of the tree cycle) is reported apart so it can act at the registers.
module hk_lf_slot_ctl (
    clk,
    rst_n,
    time_restart,
    seq_swap_valid,
    osc_slot_next,
    osc_round_odd_next,
    osc_running,
    osc_load_valid,
    osc_clear,
    stab_restart,
    ctl_set_d4,
    ctl_run_d4,
    ctl_keep_d4,
    ctl_init_d4,
    ctl_even_d4,
    ctl_copy_d4,
    ctl_slot_d4,
    ctl_bypass_d4,
    ctl_slot_d3,
    ctl_even_d3,
    ctl_set_d3,
    ctl_run_d3,
    ctl_restart_d3,
    ctl_same_d3,
    ctl_slot_d2,
    ctl_valid_d2,
    ctl_bank_d3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer SLOT_W = HK_OSC_SLOT_W;
  localparam integer SET_W = HK_OSC_SET_W;

  // Stages from the loop input down to the lane port, index = depth
  localparam integer D_IN = HK_D_XT;
  localparam integer D_SEL = HK_D_DITH;
  localparam integer D_TREE = HK_D_TREE;

  localparam [SLOT_W-1:0] SLOT_0 = 2'd0;
  localparam [SLOT_W-1:0] SLOT_1 = 2'd1;
  localparam [SLOT_W-1:0] SLOT_2 = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input wire seq_swap_valid;
  input wire [SLOT_W-1:0] osc_slot_next;
  input wire osc_round_odd_next;
  input wire [SLOTS-1:0] osc_running;
  input wire osc_load_valid;
  input wire osc_clear;
  input wire stab_restart;
  output wire [SET_W-1:0] ctl_set_d4;
  output wire ctl_run_d4;
  output wire ctl_keep_d4;
  output wire ctl_init_d4;
  output wire ctl_even_d4;
  output reg ctl_copy_d4;
  output wire [SLOT_W-1:0] ctl_slot_d4;
  output wire ctl_bypass_d4;
  output wire [SLOT_W-1:0] ctl_slot_d3;
  output wire ctl_even_d3;
  output wire [SET_W-1:0] ctl_set_d3;
  output wire ctl_run_d3;
  output wire ctl_restart_d3;
  output reg ctl_same_d3;
  output reg [SLOT_W-1:0] ctl_slot_d2;
  output reg ctl_valid_d2;
  output wire ctl_bank_d3;

  function automatic [SET_W-1:0] set_of(input bank_set, input [SLOT_W-1:0] slot);
    begin
      set_of = bank_set ? {1'b0, slot} + SLOTS[SET_W-1:0] : {1'b0, slot};
    end
  endfunction

  // Bank in effect per depth, after the swap its sample carries
  reg [D_IN-1:0] bank;
  wire bank_in = bank[D_IN-1] ^ seq_swap_valid;

  // A load returns every stage to the bank of the lane port, undoing swaps in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank <= {D_IN{1'b0}};
    else if (time_restart) bank <= {D_IN{bank[HK_D_OUT]}};
    else bank <= {bank_in, bank[D_IN-1:1]};
  end

  assign ctl_bank_d3 = bank[D_TREE];

  // Samples between the loop input and the select stage
  reg [SLOT_W-1:0] slot_q[D_SEL:D_IN-1];
  reg [D_IN-1:D_SEL] odd_q;
  reg [D_IN-1:D_SEL] run_q;
  reg [D_IN-1:D_SEL] own_q;
  reg [D_IN-1:D_SEL] swap_q;
  reg [D_IN-1:D_SEL] clear_q;
  reg load_cycle;

  // Slot and parity at the loop input
  // hk_osc gives them a cycle early, so they and the slot-count decode below
  // start at flops here. They reset as the slot counter does, to slot 0 of
  // sample 7 at N = 1.
  localparam integer ODD_AT_RESET = HK_OSC_D_LOOP % 2;

  reg [SLOT_W-1:0] loop_slot;
  reg loop_odd;
  reg slots_two;
  reg slots_three;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_slot   <= SLOT_0;
      loop_odd    <= ODD_AT_RESET[0];
      slots_two   <= 1'b0;
      slots_three <= 1'b0;
    end else begin
      loop_slot   <= osc_slot_next;
      loop_odd    <= osc_round_odd_next;
      slots_two   <= (osc_slot_next == SLOT_1) & osc_round_odd_next;
      slots_three <= (osc_slot_next == SLOT_1) & ~osc_round_odd_next;
    end
  end

  // Samples 3 to 6 of a load cycle
  // They entered the pipeline before the load, numbered from the old sync.
  // The loop input already holds sample 7 of the new numbering, and its slot
  // and parity tell N apart: (0, odd) for 1, (1, odd) for 2, (1, even) for 3.
  wire [SLOT_W-1:0] load_slot_3 = slots_two ? SLOT_1 : SLOT_0;
  wire [SLOT_W-1:0] load_slot_4 = slots_three ? SLOT_1 : SLOT_0;
  wire [SLOT_W-1:0] load_slot_5 = slots_two ? SLOT_1 : (slots_three ? SLOT_2 : SLOT_0);
  wire load_odd_4 = slots_three;
  wire load_odd_5 = ~slots_two;
  wire load_odd_6 = slots_two;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_cycle <= 1'b1;
    else load_cycle <= time_restart;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q[D_IN-1] <= {SLOT_W{1'b0}};
      slot_q[D_IN-2] <= {SLOT_W{1'b0}};
      slot_q[D_SEL]  <= {SLOT_W{1'b0}};
      odd_q          <= {(D_IN - D_SEL) {1'b0}};
      run_q          <= {(D_IN - D_SEL) {1'b0}};
      own_q          <= {(D_IN - D_SEL) {1'b0}};
      swap_q         <= {(D_IN - D_SEL) {1'b0}};
      clear_q        <= {(D_IN - D_SEL) {1'b0}};
    end else if (load_cycle) begin
      slot_q[D_IN-1] <= loop_slot;
      slot_q[D_IN-2] <= SLOT_0;
      slot_q[D_SEL]  <= load_slot_5;
      odd_q          <= {loop_odd, load_odd_6, load_odd_5};
      run_q          <= {osc_running[loop_slot], osc_running[SLOT_0], osc_running[load_slot_5]};
      own_q          <= {osc_load_valid, 2'b00};
      swap_q         <= {seq_swap_valid, 2'b00};
      clear_q        <= {osc_clear, 2'b00};
    end else begin
      slot_q[D_IN-1] <= loop_slot;
      slot_q[D_IN-2] <= slot_q[D_IN-1];
      slot_q[D_SEL]  <= slot_q[D_IN-2];
      odd_q          <= {loop_odd, odd_q[D_IN-1:D_SEL+1]};
      run_q          <= {osc_running[loop_slot], run_q[D_IN-1:D_SEL+1]};
      own_q          <= {osc_load_valid, own_q[D_IN-1:D_SEL+1]};
      swap_q         <= {seq_swap_valid, swap_q[D_IN-1:D_SEL+1]};
      clear_q        <= {osc_clear, clear_q[D_IN-1:D_SEL+1]};
    end
  end

  // Load enable of the state copies
  // This flop holds the inverse of odd_q[D_SEL], so the 80 copies see a flop
  // and not the load-cycle mux. It only differs from ctl_even_d4 in a load
  // cycle, where the next tree cycle either has its state digits cleared or
  // restarts, so the copy is never read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_copy_d4 <= 1'b1;
    else if (load_cycle) ctl_copy_d4 <= ~load_odd_5;
    else ctl_copy_d4 <= ~odd_q[D_SEL+1];
  end

  // Select stage, the sample at D = 4
  wire [SLOT_W-1:0] slot_4 = load_cycle ? load_slot_4 : slot_q[D_SEL];
  wire odd_4 = load_cycle ? load_odd_4 : odd_q[D_SEL];
  wire run_4 = load_cycle ? osc_running[load_slot_4] : run_q[D_SEL];
  wire own_4 = ~load_cycle & own_q[D_SEL];
  wire swap_4 = ~load_cycle & swap_q[D_SEL];
  wire clear_4 = ~load_cycle & clear_q[D_SEL];

  // Tree stage registers, the sample at D = 3
  reg [SLOT_W-1:0] slot_q3;
  reg odd_q3;
  reg run_q3;
  reg early_q3;
  reg global_q3;

  wire [SLOT_W-1:0] slot_3 = load_cycle ? load_slot_3 : slot_q3;
  wire run_3 = load_cycle ? osc_running[load_slot_3] : run_q3;
  wire odd_3 = load_cycle | odd_q3;

  // Restarts
  // The sample in the tree restarts when it was known a cycle ahead, on an
  // overload flag of the cycle before, and in the load cycle. A swap, a
  // slot-count change or an overload restart every other slot at its next
  // sample, through the pending bits.
  reg [SLOTS-1:0] pending;
  reg [SLOTS-1:0] last_restart;

  wire restart_3 = early_q3 | stab_restart | load_cycle;
  wire global_3 = (~load_cycle & global_q3) | stab_restart;
  wire same_43 = slot_4 == slot_3;
  wire early_4 = own_4 | swap_4 | clear_4 | ((pending[slot_4] | global_3) & ~same_43);
  wire previous_4 = same_43 ? restart_3 : last_restart[slot_4];

  wire [SLOTS-1:0] slot_3_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << slot_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= {SLOTS{1'b1}};
      last_restart <= {SLOTS{1'b0}};
    end else if (time_restart) begin
      pending <= {SLOTS{1'b1}};
    end else begin
      pending <= (pending | {SLOTS{global_3}}) & ~slot_3_onehot;
      last_restart[slot_3] <= restart_3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q3     <= {SLOT_W{1'b0}};
      odd_q3      <= 1'b0;
      run_q3      <= 1'b0;
      early_q3    <= 1'b0;
      global_q3   <= 1'b0;
      ctl_same_d3 <= 1'b0;
    end else begin
      slot_q3     <= slot_4;
      odd_q3      <= odd_4;
      run_q3      <= run_4;
      early_q3    <= early_4;
      global_q3   <= swap_4 | clear_4;
      ctl_same_d3 <= same_43;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_slot_d2  <= {SLOT_W{1'b0}};
      ctl_valid_d2 <= 1'b0;
    end else begin
      ctl_slot_d2  <= slot_3;
      ctl_valid_d2 <= ~time_restart & ~odd_3;
    end
  end

  assign ctl_set_d4     = set_of(bank[D_SEL], slot_4);
  assign ctl_run_d4     = run_4;
  assign ctl_even_d4    = ~odd_4;
  assign ctl_keep_d4    = ~odd_4 & ~previous_4;
  assign ctl_init_d4    = ~odd_4 & previous_4;
  assign ctl_slot_d4    = slot_4;
  assign ctl_bypass_d4  = ctl_valid_d2 & (ctl_slot_d2 == slot_4);

  assign ctl_slot_d3    = slot_3;
  assign ctl_even_d3    = ~odd_3;
  assign ctl_set_d3     = set_of(bank[D_TREE], slot_3);
  assign ctl_run_d3     = run_3;
  assign ctl_restart_d3 = restart_3;

endmodule
