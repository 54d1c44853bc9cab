// One-lane loop core: up to three slots share one pipeline, each with its own
// resolved chain state, partial base and decision history. In an even round
// the trees compute S(r+2), base(r+2) and the partial base(r+3) of the slot in
// the tree stage, and an odd round adds only its partial base, its dither and
// the decision of the slot's previous round, which always enters the last
// compressor level. A restart replaces the tree results at the registers.
module hk_lf_slot (
    clk,
    rst_n,
    time_restart_early,
    seq_swap_valid,
    osc_slot_next,
    osc_round_odd_next,
    osc_running,
    osc_load_valid,
    osc_clear,
    qz_y,
    qz_dither,
    stab_restart,
    cset_f,
    cset_fo,
    cset_r,
    cset_g,
    cset_go,
    cset_h,
    cset_l,
    cset_lo,
    cset_z,
    cset_ic,
    cset_thr,
    cset_mask,
    lf_base_sum,
    lf_base_carry,
    lf_state,
    lf_state_sum,
    lf_state_carry,
    lf_state_valid,
    lf_state_thr,
    lf_state_mask,
    lf_osc_sum,
    lf_osc_carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  // Words of one slot set at RES resonators
  localparam integer STATES = 2 * RES;
  localparam integer COLS = STATES + HK_OSC_STATES;
  localparam integer F_WORDS = STATES * COLS;
  localparam integer R_WORDS = 2 * COLS;
  localparam integer G_WORDS = HK_OSC_VARIANTS * 2 * STATES;
  localparam integer L_WORDS = STATES;
  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer SLOT_W = HK_OSC_SLOT_W;
  localparam integer SETS = HK_OSC_SETS;
  localparam integer SET_W = HK_OSC_SET_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;
  localparam integer STATE_W = SBLOCK_W + OBLOCK_W;
  localparam integer OSC_DSEL_W = HK_OSC_DIGITS * LF_DIGIT_W;
  localparam integer ROW_DIGITS_W = COLS * LF_DSEL_W;
  localparam integer OSC_ROUNDED = HK_OSC_FRAC / 2;
  localparam integer IC_SET_W = HK_OSC_IC_WORDS * HK_OSC_IC_W;
  localparam integer Z_SET_W = HK_OSC_Z_WORDS * HK_K_W;

  // Tree rows per product kind
  localparam integer LOOP_ROWS = LF_ROWS;
  localparam integer WIDE_ROWS = 2 * LF_DIGITS;
  localparam integer BLOCK_ROWS = HK_OSC_DIGITS + OSC_ROUNDED;
  localparam integer STATE_WORDS = 4;
  localparam integer BASE_WORDS = 7;
  localparam integer PART_WORDS = 4;
  localparam integer BASE_OPS = STATES * LOOP_ROWS + HK_OSC_STATES * WIDE_ROWS + BASE_WORDS;
  localparam integer PART_OPS = STATES * LOOP_ROWS + HK_OSC_STATES * WIDE_ROWS + PART_WORDS;
  localparam integer BLOCK_OPS = HK_OSC_STATES * BLOCK_ROWS + STATE_WORDS;

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire seq_swap_valid;
  input wire [SLOT_W-1:0] osc_slot_next;
  input wire osc_round_odd_next;
  input wire [SLOTS-1:0] osc_running;
  input wire osc_load_valid;
  input wire osc_clear;
  input wire qz_y;
  input wire [HK_DITH_W-1:0] qz_dither;
  input wire stab_restart;
  input wire [SETS*F_WORDS*HK_K_W-1:0] cset_f;
  input wire [SETS*HK_OSC_FO_WORDS*HK_OSC_W-1:0] cset_fo;
  input wire [SETS*R_WORDS*HK_K_W-1:0] cset_r;
  input wire [SETS*G_WORDS*HK_K_W-1:0] cset_g;
  input wire [SETS*HK_OSC_GO_WORDS*HK_OSC_W-1:0] cset_go;
  input wire [SETS*HK_OSC_H_WORDS*HK_K_W-1:0] cset_h;
  input wire [SETS*L_WORDS*HK_K_W-1:0] cset_l;
  input wire [SETS*HK_OSC_LO_WORDS*HK_OSC_W-1:0] cset_lo;
  input wire [SETS*HK_OSC_Z_WORDS*HK_K_W-1:0] cset_z;
  input wire [SETS*HK_OSC_IC_WORDS*HK_OSC_IC_W-1:0] cset_ic;
  input wire [SETS*HK_S_W-1:0] cset_thr;
  input wire [HK_OSC_BANKS*STATES-1:0] cset_mask;
  output reg [HK_B_W-1:0] lf_base_sum;
  output reg [HK_B_W-1:0] lf_base_carry;
  output wire [SBLOCK_W-1:0] lf_state;
  output wire [SBLOCK_W-1:0] lf_state_sum;
  output wire [SBLOCK_W-1:0] lf_state_carry;
  output wire lf_state_valid;
  output reg [HK_S_W-1:0] lf_state_thr;
  output reg [STATES-1:0] lf_state_mask;
  output wire [OBLOCK_W-1:0] lf_osc_sum;
  output wire [OBLOCK_W-1:0] lf_osc_carry;

  // Restart copies
  // One for the chain state pair, one for the control and one for the
  // oscillator pair and the base
  localparam integer RESTART_COPIES = 3;

  wire [RESTART_COPIES-1:0] restart_copy;
  wire time_restart = restart_copy[0];
  wire osc_restart = restart_copy[2];

  genvar copy;
  generate
    for (copy = 0; copy < RESTART_COPIES; copy = copy + 1) begin : restart
      hk_copy_reg u_copy (
          .clk   (clk),
          .rst_n (rst_n),
          .copy_d(time_restart_early),
          .copy_q(restart_copy[copy])
      );
    end
  endgenerate

  // Sample bookkeeping
  wire [SET_W-1:0] ctl_set_d4;
  wire ctl_run_d4;
  wire ctl_keep_d4;
  wire ctl_init_d4;
  wire ctl_even_d4;
  wire ctl_copy_d4;
  wire [SLOT_W-1:0] ctl_slot_d4;
  wire ctl_bypass_d4;
  wire [SLOT_W-1:0] ctl_slot_d3;
  wire ctl_even_d3;
  wire [SET_W-1:0] ctl_set_d3;
  wire ctl_run_d3;
  wire ctl_restart_d3;
  wire ctl_same_d3;
  wire [SLOT_W-1:0] ctl_slot_d2;
  wire ctl_valid_d2;
  wire ctl_bank_d3;

  hk_lf_slot_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart      (restart_copy[1]),
      .seq_swap_valid    (seq_swap_valid),
      .osc_slot_next     (osc_slot_next),
      .osc_round_odd_next(osc_round_odd_next),
      .osc_running       (osc_running),
      .osc_load_valid    (osc_load_valid),
      .osc_clear         (osc_clear),
      .stab_restart      (stab_restart),
      .ctl_set_d4        (ctl_set_d4),
      .ctl_run_d4        (ctl_run_d4),
      .ctl_keep_d4       (ctl_keep_d4),
      .ctl_init_d4       (ctl_init_d4),
      .ctl_even_d4       (ctl_even_d4),
      .ctl_copy_d4       (ctl_copy_d4),
      .ctl_slot_d4       (ctl_slot_d4),
      .ctl_bypass_d4     (ctl_bypass_d4),
      .ctl_slot_d3       (ctl_slot_d3),
      .ctl_even_d3       (ctl_even_d3),
      .ctl_set_d3        (ctl_set_d3),
      .ctl_run_d3        (ctl_run_d3),
      .ctl_restart_d3    (ctl_restart_d3),
      .ctl_same_d3       (ctl_same_d3),
      .ctl_slot_d2       (ctl_slot_d2),
      .ctl_valid_d2      (ctl_valid_d2),
      .ctl_bank_d3       (ctl_bank_d3)
  );

  // Constant selection
  wire [STATES*ROW_DIGITS_W-1:0] sel_f_digits;
  wire [HK_OSC_FO_WORDS*OSC_DSEL_W-1:0] sel_fo_digits;
  wire [ROW_DIGITS_W-1:0] sel_r0_digits;
  wire [ROW_DIGITS_W-1:0] sel_r1_digits;
  wire [STATES*LF_FIXED_W-1:0] sel_f_fixed;
  wire [HK_OSC_STATES*LF_FIXED_W-1:0] sel_fo_fixed;
  wire [LF_FIXED_W-1:0] sel_r0_fixed;
  wire [LF_FIXED_W-1:0] sel_r1_fixed;
  wire [STATES*HK_K_W-1:0] sel_g0;
  wire [STATES*HK_K_W-1:0] sel_g1;
  wire [OBLOCK_W-1:0] sel_g0o;
  wire [OBLOCK_W-1:0] sel_g1o;
  wire [HK_K_W-1:0] sel_h0;
  wire [HK_K_W-1:0] sel_h1_base;
  wire [HK_K_W-1:0] sel_h1_part;
  wire [HK_K_W-1:0] sel_h2;
  wire [STATES*HK_K_W-1:0] sel_l;
  wire [OBLOCK_W-1:0] sel_lo;
  wire [HK_K_W-1:0] sel_z1;
  wire [HK_K_W-1:0] sel_z2;

  hk_lf_slot_sel #(
      .RES(RES)
  ) u_sel (
      .clk          (clk),
      .rst_n        (rst_n),
      .cset_f       (cset_f),
      .cset_fo      (cset_fo),
      .cset_r       (cset_r),
      .cset_g       (cset_g),
      .cset_go      (cset_go),
      .cset_h       (cset_h),
      .cset_l       (cset_l),
      .cset_lo      (cset_lo),
      .cset_z       (cset_z),
      .ctl_set_d4   (ctl_set_d4),
      .ctl_run_d4   (ctl_run_d4),
      .ctl_keep_d4  (ctl_keep_d4),
      .ctl_init_d4  (ctl_init_d4),
      .sel_f_digits (sel_f_digits),
      .sel_fo_digits(sel_fo_digits),
      .sel_r0_digits(sel_r0_digits),
      .sel_r1_digits(sel_r1_digits),
      .sel_f_fixed  (sel_f_fixed),
      .sel_fo_fixed (sel_fo_fixed),
      .sel_r0_fixed (sel_r0_fixed),
      .sel_r1_fixed (sel_r1_fixed),
      .sel_g0       (sel_g0),
      .sel_g1       (sel_g1),
      .sel_g0o      (sel_g0o),
      .sel_g1o      (sel_g1o),
      .sel_h0       (sel_h0),
      .sel_h1_base  (sel_h1_base),
      .sel_h1_part  (sel_h1_part),
      .sel_h2       (sel_h2),
      .sel_l        (sel_l),
      .sel_lo       (sel_lo),
      .sel_z1       (sel_z1),
      .sel_z2       (sel_z2)
  );

  // Chain state pair and stage A
  reg  [SBLOCK_W-1:0] state_sum;
  reg  [SBLOCK_W-1:0] state_carry;
  reg  [OBLOCK_W-1:0] osc_sum;
  reg  [OBLOCK_W-1:0] osc_carry;
  wire [ STATE_W-1:0] resolved;

  genvar i, s;
  generate
    for (i = 0; i < STATES; i = i + 1) begin : resolve_loop
      assign resolved[i*HK_S_W+:HK_S_W] = state_sum[i*HK_S_W+:HK_S_W] + state_carry[i*HK_S_W+:HK_S_W];
    end
    for (i = 0; i < HK_OSC_STATES; i = i + 1) begin : resolve_osc
      assign resolved[SBLOCK_W+i*HK_OSC_W+:HK_OSC_W] = osc_sum[i*HK_OSC_W+:HK_OSC_W] +
          osc_carry[i*HK_OSC_W+:HK_OSC_W];
    end
  endgenerate

  // Resolved states per slot, and the state the trees load
  // With N = 1 the state a tree needs is resolved in the cycle before, so it
  // bypasses the slot register. Only even rounds read the state, and every
  // product keeps its own copy of it, loaded on the registered ctl_copy_d4.
  reg [STATE_W-1:0] slot_state[0:SLOTS-1];
  wire [STATE_W-1:0] tree_state = ctl_bypass_d4 ? resolved : slot_state[ctl_slot_d4];
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < SLOTS; index = index + 1) slot_state[index] <= {STATE_W{1'b0}};
    end else if (ctl_valid_d2) begin
      slot_state[ctl_slot_d2] <= resolved;
    end
  end

  // Decision history per slot
  // qz_y belongs to the sample at D = 2. With N = 1 that is the slot in the
  // tree, so its previous round is qz_y itself and the round before is the
  // last one written. Otherwise both come from the slot's registers.
  reg [SLOTS-1:0] y_last;
  reg [SLOTS-1:0] y_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_last   <= {SLOTS{1'b0}};
      y_before <= {SLOTS{1'b0}};
    end else begin
      y_last[ctl_slot_d2]   <= qz_y;
      y_before[ctl_slot_d2] <= y_last[ctl_slot_d2];
    end
  end

  // Slot selects of the sample in the tree, registered a cycle ahead
  // They follow the registered slot and parity, not the load-cycle values of
  // ctl_slot_d3. A load cycle restarts the sample in the tree and writes no
  // partial base, so the trees' results are dropped there anyway.
  reg [SLOTS-1:0] tree_slot_hot;
  reg [SLOTS-1:0] tree_odd_hot;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : tree_slot
      localparam [SLOT_W-1:0] SLOT = s;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tree_slot_hot[s] <= 1'b0;
          tree_odd_hot[s]  <= 1'b0;
        end else begin
          tree_slot_hot[s] <= ctl_slot_d4 == SLOT;
          tree_odd_hot[s]  <= !ctl_even_d4 && ctl_slot_d4 == SLOT;
        end
      end
    end
  endgenerate

  wire y_held = |(y_last & tree_slot_hot);
  wire y_1 = ctl_same_d3 ? qz_y : y_held;
  wire y_2 = ctl_same_d3 ? y_held : |(y_before & tree_slot_hot);

  // Partial base of each slot's next odd round, carry-save
  reg [HK_B_W-1:0] part_sum[0:SLOTS-1];
  reg [HK_B_W-1:0] part_carry[0:SLOTS-1];
  reg [HK_B_W-1:0] held_sum;
  reg [HK_B_W-1:0] held_carry;

  integer entry;

  always @(*) begin
    held_sum   = {HK_B_W{1'b0}};
    held_carry = {HK_B_W{1'b0}};
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      held_sum   = held_sum | (part_sum[entry] & {HK_B_W{tree_odd_hot[entry]}});
      held_carry = held_carry | (part_carry[entry] & {HK_B_W{tree_odd_hot[entry]}});
    end
  end

  // Loop-filter rows
  wire [SBLOCK_W-1:0] state_sum_next;
  wire [SBLOCK_W-1:0] state_carry_next;

  generate
    for (i = 0; i < STATES; i = i + 1) begin : loop_row
      localparam integer USED = (i / 2 + 1) * 2;
      localparam integer OPS = USED * LOOP_ROWS + HK_OSC_STATES * WIDE_ROWS + STATE_WORDS;
      wire [OPS*HK_S_W-1:0] operands;
      // Columns past the own resonator are zero and have no product
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_DIGITS_W-1:0] digits = sel_f_digits[i*ROW_DIGITS_W+:ROW_DIGITS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [HK_K_W-1:0] g0 = sel_g0[i*HK_K_W+:HK_K_W];
      wire [HK_K_W-1:0] g1 = sel_g1[i*HK_K_W+:HK_K_W];
      wire [HK_K_W-1:0] lw = sel_l[i*HK_K_W+:HK_K_W];
      wire [HK_S_W-1:0] g0_word = {{(HK_S_W - HK_K_W) {g0[HK_K_W-1]}}, g0};
      wire [HK_S_W-1:0] g1_word = {{(HK_S_W - HK_K_W) {g1[HK_K_W-1]}}, g1};
      genvar l;
      for (l = 0; l < USED; l = l + 1) begin : loop_col
        hk_lf_slot_prod #(
            .W     (HK_S_W),
            .SW    (HK_S_W),
            .SHIFT0(HK_V_FRAC),
            .DIGITS(LF_DIGITS)
        ) u_prod (
            .clk        (clk),
            .rst_n      (rst_n),
            .prod_load  (ctl_copy_d4),
            .prod_digits(digits[l*LF_DSEL_W+:LF_DSEL_W]),
            .prod_state (tree_state[l*HK_S_W+:HK_S_W]),
            .prod_rows  (operands[l*LOOP_ROWS*HK_S_W+:LOOP_ROWS*HK_S_W])
        );
      end
      for (l = 0; l < HK_OSC_STATES; l = l + 1) begin : osc_col
        hk_lf_slot_prod #(
            .W     (HK_S_W),
            .SW    (HK_OSC_W),
            .SHIFT0(HK_OSC_FRAC),
            .DIGITS(LF_DIGITS)
        ) u_prod (
            .clk        (clk),
            .rst_n      (rst_n),
            .prod_load  (ctl_copy_d4),
            .prod_digits(digits[(STATES+l)*LF_DSEL_W+:LF_DSEL_W]),
            .prod_state (tree_state[SBLOCK_W+l*HK_OSC_W+:HK_OSC_W]),
            .prod_rows  (operands[(USED*LOOP_ROWS+l*WIDE_ROWS)*HK_S_W+:WIDE_ROWS*HK_S_W])
        );
      end
      assign operands[(OPS-STATE_WORDS)*HK_S_W+:STATE_WORDS*HK_S_W] = {
        {{(HK_S_W - 1) {1'b0}}, y_2},
        y_2 ? ~g0_word : g0_word,
        {{(HK_S_W - LF_FIXED_W) {1'b0}}, sel_f_fixed[i*LF_FIXED_W+:LF_FIXED_W]},
        {{(HK_S_W - HK_K_W) {lw[HK_K_W-1]}}, lw}
      };
      hk_lf_slot_tree #(
          .W(HK_S_W),
          .N(OPS)
      ) u_tree (
          .tree_operands(operands),
          .tree_last    (y_1 ? ~g1_word : g1_word),
          .tree_last_one(y_1),
          .tree_sum     (state_sum_next[i*HK_S_W+:HK_S_W]),
          .tree_carry   (state_carry_next[i*HK_S_W+:HK_S_W])
      );
    end
  endgenerate

  // Oscillator rows, exact in their wide words
  wire [OBLOCK_W-1:0] osc_sum_next;
  wire [OBLOCK_W-1:0] osc_carry_next;

  generate
    for (i = 0; i < HK_OSC_STATES; i = i + 1) begin : osc_row
      wire [BLOCK_OPS*HK_OSC_W-1:0] operands;
      wire [HK_OSC_W-1:0] g0 = sel_g0o[i*HK_OSC_W+:HK_OSC_W];
      wire [HK_OSC_W-1:0] g1 = sel_g1o[i*HK_OSC_W+:HK_OSC_W];
      genvar l;
      for (l = 0; l < HK_OSC_STATES; l = l + 1) begin : osc_col
        hk_lf_slot_prod #(
            .W     (HK_OSC_W),
            .SW    (HK_OSC_W),
            .SHIFT0(HK_OSC_FRAC),
            .DIGITS(HK_OSC_DIGITS)
        ) u_prod (
            .clk        (clk),
            .rst_n      (rst_n),
            .prod_load  (ctl_copy_d4),
            .prod_digits(sel_fo_digits[(2*i+l)*OSC_DSEL_W+:OSC_DSEL_W]),
            .prod_state (tree_state[SBLOCK_W+l*HK_OSC_W+:HK_OSC_W]),
            .prod_rows  (operands[l*BLOCK_ROWS*HK_OSC_W+:BLOCK_ROWS*HK_OSC_W])
        );
      end
      assign operands[(BLOCK_OPS-STATE_WORDS)*HK_OSC_W+:STATE_WORDS*HK_OSC_W] = {
        {{(HK_OSC_W - 1) {1'b0}}, y_2},
        y_2 ? ~g0 : g0,
        {{(HK_OSC_W - LF_FIXED_W) {1'b0}}, sel_fo_fixed[i*LF_FIXED_W+:LF_FIXED_W]},
        sel_lo[i*HK_OSC_W+:HK_OSC_W]
      };
      hk_lf_slot_tree #(
          .W(HK_OSC_W),
          .N(BLOCK_OPS)
      ) u_tree (
          .tree_operands(operands),
          .tree_last    (y_1 ? ~g1 : g1),
          .tree_last_one(y_1),
          .tree_sum     (osc_sum_next[i*HK_OSC_W+:HK_OSC_W]),
          .tree_carry   (osc_carry_next[i*HK_OSC_W+:HK_OSC_W])
      );
    end
  endgenerate

  // Base and partial base, both from the state products of R_0 and R_1
  wire [BASE_OPS*HK_B_W-1:0] base_operands;
  wire [PART_OPS*HK_B_W-1:0] part_operands;

  generate
    for (i = 0; i < COLS; i = i + 1) begin : base_col
      localparam integer ROWS = (i < STATES) ? LOOP_ROWS : WIDE_ROWS;
      localparam integer FIRST = (i < STATES) ? i * LOOP_ROWS :
          STATES * LOOP_ROWS + (i - STATES) * WIDE_ROWS;
      localparam integer SW = (i < STATES) ? HK_S_W : HK_OSC_W;
      localparam integer OFFSET = (i < STATES) ? i * HK_S_W : SBLOCK_W + (i - STATES) * HK_OSC_W;
      localparam integer SHIFT0 = (i < STATES) ? HK_V_FRAC : HK_OSC_FRAC;
      hk_lf_slot_prod #(
          .W     (HK_B_W),
          .SW    (SW),
          .SHIFT0(SHIFT0),
          .DIGITS(LF_DIGITS)
      ) u_base (
          .clk        (clk),
          .rst_n      (rst_n),
          .prod_load  (ctl_copy_d4),
          .prod_digits(sel_r0_digits[i*LF_DSEL_W+:LF_DSEL_W]),
          .prod_state (tree_state[OFFSET+:SW]),
          .prod_rows  (base_operands[FIRST*HK_B_W+:ROWS*HK_B_W])
      );
      hk_lf_slot_prod #(
          .W     (HK_B_W),
          .SW    (SW),
          .SHIFT0(SHIFT0),
          .DIGITS(LF_DIGITS)
      ) u_part (
          .clk        (clk),
          .rst_n      (rst_n),
          .prod_load  (ctl_copy_d4),
          .prod_digits(sel_r1_digits[i*LF_DSEL_W+:LF_DSEL_W]),
          .prod_state (tree_state[OFFSET+:SW]),
          .prod_rows  (part_operands[FIRST*HK_B_W+:ROWS*HK_B_W])
      );
    end
  endgenerate

  function automatic [HK_B_W-1:0] widen(input [HK_K_W-1:0] word);
    begin
      widen = {{(HK_B_W - HK_K_W) {word[HK_K_W-1]}}, word};
    end
  endfunction

  wire [HK_B_W-1:0] dither_word = {{(HK_B_W - HK_DITH_W) {qz_dither[HK_DITH_W-1]}}, qz_dither};
  wire [HK_B_W-1:0] h0_word = widen(sel_h0);
  wire [HK_B_W-1:0] h1_base_word = widen(sel_h1_base);
  wire [HK_B_W-1:0] h1_part_word = widen(sel_h1_part);
  wire [HK_B_W-1:0] h2_word = widen(sel_h2);

  assign base_operands[(BASE_OPS-BASE_WORDS)*HK_B_W+:BASE_WORDS*HK_B_W] = {
    {{(HK_B_W - 1) {1'b0}}, y_2},
    y_2 ? ~h1_base_word : h1_base_word,
    {{(HK_B_W - LF_FIXED_W) {1'b0}}, sel_r0_fixed},
    widen(sel_z1),
    held_carry,
    held_sum,
    dither_word
  };

  assign part_operands[(PART_OPS-PART_WORDS)*HK_B_W+:PART_WORDS*HK_B_W] = {
    {{(HK_B_W - 1) {1'b0}}, y_2},
    y_2 ? ~h2_word : h2_word,
    {{(HK_B_W - LF_FIXED_W) {1'b0}}, sel_r1_fixed},
    widen(sel_z2)
  };

  wire [HK_B_W-1:0] base_sum_next;
  wire [HK_B_W-1:0] base_carry_next;
  wire [HK_B_W-1:0] part_sum_next;
  wire [HK_B_W-1:0] part_carry_next;

  hk_lf_slot_tree #(
      .W(HK_B_W),
      .N(BASE_OPS)
  ) u_base_tree (
      .tree_operands(base_operands),
      .tree_last    (y_1 ? ~h0_word : h0_word),
      .tree_last_one(y_1),
      .tree_sum     (base_sum_next),
      .tree_carry   (base_carry_next)
  );

  hk_lf_slot_tree #(
      .W(HK_B_W),
      .N(PART_OPS)
  ) u_part_tree (
      .tree_operands(part_operands),
      .tree_last    (y_1 ? ~h1_part_word : h1_part_word),
      .tree_last_one(y_1),
      .tree_sum     (part_sum_next),
      .tree_carry   (part_carry_next)
  );

  // Set words of the sample in the tree
  // As in the select stage, the sets are combined by an AND-OR over a one-hot
  // decode of the set, to avoid a shifter over all of them.
  reg [IC_SET_W-1:0] tree_ic;
  reg [HK_K_W-1:0] tree_z1;
  reg [HK_S_W-1:0] tree_thr;
  wire [SETS-1:0] tree_set_hot;

  generate
    for (i = 0; i < SETS; i = i + 1) begin : tree_hot
      localparam [SET_W-1:0] SET = i;
      assign tree_set_hot[i] = ctl_set_d3 == SET;
    end
  endgenerate

  integer set;
  always @(*) begin
    tree_ic  = {IC_SET_W{1'b0}};
    tree_z1  = {HK_K_W{1'b0}};
    tree_thr = {HK_S_W{1'b0}};
    for (set = 0; set < SETS; set = set + 1) begin
      tree_ic  = tree_ic | (cset_ic[set*IC_SET_W+:IC_SET_W] & {IC_SET_W{tree_set_hot[set]}});
      tree_z1  = tree_z1 | (cset_z[set*Z_SET_W+:HK_K_W] & {HK_K_W{tree_set_hot[set]}});
      tree_thr = tree_thr | (cset_thr[set*HK_S_W+:HK_S_W] & {HK_S_W{tree_set_hot[set]}});
    end
  end

  // Restart words of the sample in the tree
  // They come from the sample's own set in the tree cycle, because the load
  // cycle learns its slot only then. g = 0 for a stopped slot.
  wire [HK_OSC_IC_W-1:0] ic1 = tree_ic[0+:HK_OSC_IC_W];
  wire [HK_OSC_IC_W-1:0] ic2 = tree_ic[HK_OSC_IC_W+:HK_OSC_IC_W];
  wire [HK_OSC_IC_W-1:0] ic1_run = ctl_run_d3 ? ic1 : {HK_OSC_IC_W{1'b0}};
  wire [HK_OSC_IC_W-1:0] ic2_run = ctl_run_d3 ? ic2 : {HK_OSC_IC_W{1'b0}};
  wire [HK_B_W-1:0] restart_base = {{(HK_B_W - HK_OSC_IC_W) {ic2_run[HK_OSC_IC_W-1]}}, ic2_run};
  wire [HK_B_W-1:0] restart_part = ctl_run_d3 ? widen(tree_z1) : {HK_B_W{1'b0}};
  wire [OBLOCK_W-1:0] restart_osc = {
    {
      {(HK_OSC_W - HK_OSC_IC_W - HK_OSC_IC_SHIFT) {ic2_run[HK_OSC_IC_W-1]}},
      ic2_run,
      {HK_OSC_IC_SHIFT{1'b0}}
    },
    {
      {(HK_OSC_W - HK_OSC_IC_W - HK_OSC_IC_SHIFT) {ic1_run[HK_OSC_IC_W-1]}},
      ic1_run,
      {HK_OSC_IC_SHIFT{1'b0}}
    }
  };

  // Output registers
  // The base and state registers are written every cycle. The state pair of
  // an odd round is never read, and a write enable would add a mux to stage B.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_sum   <= {SBLOCK_W{1'b0}};
      state_carry <= {SBLOCK_W{1'b0}};
    end else if (time_restart) begin
      state_sum   <= {SBLOCK_W{1'b0}};
      state_carry <= {SBLOCK_W{1'b0}};
    end else begin
      state_sum   <= ctl_restart_d3 ? {SBLOCK_W{1'b0}} : state_sum_next;
      state_carry <= ctl_restart_d3 ? {SBLOCK_W{1'b0}} : state_carry_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_base_sum   <= {HK_B_W{1'b0}};
      lf_base_carry <= {HK_B_W{1'b0}};
      osc_sum       <= {OBLOCK_W{1'b0}};
      osc_carry     <= {OBLOCK_W{1'b0}};
    end else if (osc_restart) begin
      lf_base_sum   <= {HK_B_W{1'b0}};
      lf_base_carry <= {HK_B_W{1'b0}};
      osc_sum       <= {OBLOCK_W{1'b0}};
      osc_carry     <= {OBLOCK_W{1'b0}};
    end else begin
      lf_base_sum   <= ctl_restart_d3 ? restart_base : base_sum_next;
      lf_base_carry <= ctl_restart_d3 ? dither_word : base_carry_next;
      osc_sum       <= ctl_restart_d3 ? restart_osc : osc_sum_next;
      osc_carry     <= ctl_restart_d3 ? {OBLOCK_W{1'b0}} : osc_carry_next;
    end
  end

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : part_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          part_sum[s]   <= {HK_B_W{1'b0}};
          part_carry[s] <= {HK_B_W{1'b0}};
        end else if (ctl_even_d3 && ctl_slot_d3 == s) begin
          part_sum[s]   <= ctl_restart_d3 ? restart_part : part_sum_next;
          part_carry[s] <= ctl_restart_d3 ? {HK_B_W{1'b0}} : part_carry_next;
        end
      end
    end
  endgenerate

  // Threshold and mask of the set that computed the state at D = 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_state_thr  <= {HK_S_W{1'b0}};
      lf_state_mask <= {STATES{1'b0}};
    end else begin
      lf_state_thr  <= tree_thr;
      lf_state_mask <= ctl_bank_d3 ? cset_mask[STATES+:STATES] : cset_mask[0+:STATES];
    end
  end

  assign lf_state       = resolved[SBLOCK_W-1:0];
  assign lf_state_sum   = state_sum;
  assign lf_state_carry = state_carry;
  assign lf_state_valid = ctl_valid_d2;
  assign lf_osc_sum     = osc_sum;
  assign lf_osc_carry   = osc_carry;

endmodule
