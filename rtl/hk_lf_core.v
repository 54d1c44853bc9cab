// Loop core: the base and state trees of the block at D = 3, its candidate
// offsets, and stage A, which resolves the chain state every second cycle.
// Constants, restart masks and the block parity are all registered one cycle
// ahead, so the trees start from flops. An overload restart is known only at
// the start of the tree cycle, so it overrides the tree results at the
// registers instead. The decision word of the block at D = 2 is added one
// cycle later, after the pair registers, from registered half words and
// register copies of the decisions (hk_lf_late).
module hk_lf_core (
    clk,
    rst_n,
    time_restart_early,
    stab_restart,
    qz_y,
    qz_dither,
    cset_f,
    cset_r,
    cset_g,
    cset_h,
    cset_thr,
    cset_mask,
    seg_sel_set,
    seg_sel_swap,
    seg_sel_lane,
    seg_sel_odd,
    seg_swap_d3,
    seg_lane_d3,
    seg_rv_d3,
    seg_rv_d2,
    seg_rv_d1,
    seg_set_d2,
    xt_x_d3,
    xt_own_d3,
    xt_t1_d2,
    xt_t2_d1,
    xt_t3_d0,
    xt_st_d2,
    xt_st_d1,
    lf_base_sum,
    lf_base_carry,
    lf_offset,
    lf_state,
    lf_state_sum,
    lf_state_carry,
    lf_state_valid,
    lf_state_thr,
    lf_state_mask
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  localparam integer STATES = 2 * RES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer BBLOCK_W = HK_LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer TAP_WORDS = 2 * HK_LANES * STATES;
  localparam integer F_BUS_W = STATES * STATES * HK_K_W;
  localparam integer TAP_BUS_W = TAP_WORDS * HK_K_W;
  localparam integer H_BUS_W = HK_HTAPS * HK_K_W;
  localparam integer RES_STATES = STATES / RES;
  localparam integer BASE_WORDS = 7;
  localparam integer FIXED_TERMS = STATES * (LF_DIGITS - LF_ROUNDED);
  localparam integer BASE_DECISIONS = 2 * HK_LANES;
  localparam integer STATE_WORDS = 3;
  localparam integer G_EARLY_W = HK_LANES * STATES * HK_K_W;

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire stab_restart;
  input wire [HK_LANES-1:0] qz_y;
  input wire [HK_LANES*HK_DITH_W-1:0] qz_dither;
  input wire [2*F_BUS_W-1:0] cset_f;
  input wire [2*TAP_BUS_W-1:0] cset_r;
  input wire [2*TAP_BUS_W-1:0] cset_g;
  input wire [2*H_BUS_W-1:0] cset_h;
  input wire [2*HK_S_W-1:0] cset_thr;
  input wire [2*STATES-1:0] cset_mask;
  input wire seg_sel_set;
  input wire seg_sel_swap;
  input wire [HK_LANE_W-1:0] seg_sel_lane;
  input wire seg_sel_odd;
  input wire seg_swap_d3;
  input wire [HK_LANE_W-1:0] seg_lane_d3;
  input wire [HK_LANES-1:0] seg_rv_d3;
  input wire [HK_LANES-1:0] seg_rv_d2;
  input wire [HK_LANES-1:0] seg_rv_d1;
  input wire seg_set_d2;
  input wire [XBLOCK_W-1:0] xt_x_d3;
  input wire [BBLOCK_W-1:0] xt_own_d3;
  input wire [BBLOCK_W-1:0] xt_t1_d2;
  input wire [BBLOCK_W-1:0] xt_t2_d1;
  input wire [BBLOCK_W-1:0] xt_t3_d0;
  input wire [SBLOCK_W-1:0] xt_st_d2;
  input wire [SBLOCK_W-1:0] xt_st_d1;
  output wire [BBLOCK_W-1:0] lf_base_sum;
  output wire [BBLOCK_W-1:0] lf_base_carry;
  output reg [HK_OFFSETS*HK_B_W-1:0] lf_offset;
  output wire [SBLOCK_W-1:0] lf_state;
  output wire [SBLOCK_W-1:0] lf_state_sum;
  output wire [SBLOCK_W-1:0] lf_state_carry;
  output wire lf_state_valid;
  output wire [HK_S_W-1:0] lf_state_thr;
  output wire [STATES-1:0] lf_state_mask;

  // Restart copies
  // One for the lane bookkeeping, one for the base pair, one for the state
  // pair and one for the half words of each late term, so no clear net
  // passes 500 loads. The trees take no copy, because the masks of the load
  // cycle already zero every digit that would read an old resolved state.
  localparam integer RESTART_OUT = 1;
  localparam integer RESTART_STATE = 2;
  localparam integer RESTART_LATE = 3;
  localparam integer RESTART_COPIES = RESTART_LATE + HK_LANES + STATES;

  wire [RESTART_COPIES-1:0] restart_copy;
  wire time_restart = restart_copy[0];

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

  function automatic [LF_DSEL_W-1:0] booth_digits(input [HK_K_W-1:0] word);
    reg [HK_K_W:0] padded;
    reg b2, b1, b0;
    integer d;
    begin
      padded = {word, 1'b0};
      for (d = 0; d < LF_DIGITS; d = d + 1) begin
        b2 = padded[2*d+2];
        b1 = padded[2*d+1];
        b0 = padded[2*d];
        booth_digits[LF_DIGIT_W*d+2] = b2 & ~(b1 & b0);
        booth_digits[LF_DIGIT_W*d+1] = (b2 & ~b1 & ~b0) | (~b2 & b1 & b0);
        booth_digits[LF_DIGIT_W*d] = b1 ^ b0;
      end
    end
  endfunction

  // Two's-complement ones of the negated decision terms, added once per word
  function automatic [2:0] count_ones(input [HK_LANES-1:0] bits);
    integer b;
    begin
      count_ones = 3'd0;
      for (b = 0; b < HK_LANES; b = b + 1) count_ones = count_ones + {2'b00, bits[b]};
    end
  endfunction

  // Negation ones of the digits that shift left, one small word per digit
  function automatic [FIXED_TERMS*LF_FIXED_W-1:0] fixed_ones(input [STATES*LF_DSEL_W-1:0] digits,
                                                             input integer products);
    reg [LF_DIGIT_W-1:0] code;
    integer p;
    integer d;
    integer t;
    begin
      fixed_ones = {FIXED_TERMS * LF_FIXED_W{1'b0}};
      for (p = 0; p < STATES; p = p + 1) begin
        for (d = LF_ROUNDED; d < LF_DIGITS; d = d + 1) begin
          code = digits[(p*LF_DIGITS+d)*LF_DIGIT_W+:LF_DIGIT_W];
          t = p * (LF_DIGITS - LF_ROUNDED) + d - LF_ROUNDED;
          if (p < products) fixed_ones[t*LF_FIXED_W+:2] = {code[2] & code[1], code[2] & code[0]};
        end
      end
    end
  endfunction

  // Constant selection for the next tree cycle
  // Lane k of a block with a swap at lane r uses the new set when r <= k.
  // The chain state takes the set in effect before the block.
  wire [HK_LANES-1:0] sel_from = {HK_LANES{1'b1}} << seg_sel_lane;
  wire [HK_LANES*STATES*LF_DSEL_W-1:0] r_digits_next;
  wire [STATES*STATES*LF_DSEL_W-1:0] f_digits_next;
  wire [TAP_BUS_W-1:0] g_next;
  wire [HK_LANES*H_BUS_W-1:0] h_next;

  genvar k, l, i, j, c;
  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : sel_lane
      wire set = seg_sel_set ^ (seg_sel_swap & sel_from[k]);
      wire [H_BUS_W-1:0] h_set = set ? cset_h[H_BUS_W+:H_BUS_W] : cset_h[0+:H_BUS_W];
      for (l = 0; l < STATES; l = l + 1) begin : sel_r
        localparam integer EVEN_WORD = STATES * k + l;
        localparam integer ODD_WORD = STATES * (k + HK_LANES) + l;
        wire [HK_K_W-1:0] r_even = set ? cset_r[(TAP_WORDS+EVEN_WORD)*HK_K_W+:HK_K_W] :
            cset_r[EVEN_WORD*HK_K_W+:HK_K_W];
        wire [HK_K_W-1:0] r_odd = set ? cset_r[(TAP_WORDS+ODD_WORD)*HK_K_W+:HK_K_W] :
            cset_r[ODD_WORD*HK_K_W+:HK_K_W];
        assign r_digits_next[(k*STATES+l)*LF_DSEL_W+:LF_DSEL_W] = booth_digits(
            seg_sel_odd ? r_odd : r_even
        );
      end
      assign h_next[k*H_BUS_W+:H_BUS_W] = h_set;
    end
  endgenerate

  wire [F_BUS_W-1:0] f_set = seg_sel_set ? cset_f[F_BUS_W+:F_BUS_W] : cset_f[0+:F_BUS_W];
  assign g_next = seg_sel_set ? cset_g[TAP_BUS_W+:TAP_BUS_W] : cset_g[0+:TAP_BUS_W];

  generate
    for (i = 0; i < STATES * STATES; i = i + 1) begin : sel_f
      assign f_digits_next[i*LF_DSEL_W+:LF_DSEL_W] = booth_digits(f_set[i*HK_K_W+:HK_K_W]);
    end
  endgenerate

  // Restart lanes and parity of the next tree cycle
  // The next block at D = 3 restarts at its swap lane, or at lane 0 in the
  // load cycle. The blocks below it move down one depth, and a load clears
  // them. An overload restart of the next cycle is not known yet and is
  // applied in the tree cycle itself.
  wire [HK_LANES-1:0] swap_onehot_next = {{(HK_LANES - 1) {1'b0}}, 1'b1} << seg_sel_lane;
  wire [HK_LANES-1:0] rv3_next = (seg_sel_swap ? swap_onehot_next : {HK_LANES{1'b0}}) |
      {{(HK_LANES - 1) {1'b0}}, time_restart};
  wire [HK_LANES-1:0] rv2_next = time_restart ? {HK_LANES{1'b0}} : seg_rv_d3;
  wire [HK_LANES-1:0] rv1_next = time_restart ? {HK_LANES{1'b0}} : seg_rv_d2;
  wire [HK_LANES-1:0] rv0_next = time_restart ? {HK_LANES{1'b0}} : seg_rv_d1;
  wire any2_next = |rv2_next;
  wire any1_next = |rv1_next;
  wire any0_next = |rv0_next;
  wire even_next = ~seg_sel_odd;
  wire odd_next = seg_sel_odd;
  wire lane0_next = rv3_next[0];

  // Base tree masks per lane
  wire [HK_LANES-1:0] keep_state_next;
  wire [HK_LANES-1:0] keep_t1_next;
  wire [HK_LANES-1:0] keep_t2_next;
  wire [HK_LANES-1:0] keep_t3_next;
  wire [HK_LANES*BASE_DECISIONS-1:0] dec_inc_next;
  wire [HK_LANES*HK_LANES-1:0] last_inc_next;

  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : mask_lane
      localparam [HK_LANES-1:0] UPTO = (2 << k) - 1;
      wire upto = |(rv3_next & UPTO);
      assign keep_state_next[k] = ~any1_next & ~any2_next & ~upto & (even_next | ~any0_next);
      assign keep_t1_next[k] = ~upto;
      assign keep_t2_next[k] = ~any2_next & ~upto;
      assign keep_t3_next[k] = odd_next & ~any1_next & ~any2_next & ~upto;
      for (i = 0; i < HK_LANES; i = i + 1) begin : mask_dec
        localparam integer ABOVE_ALL = ((1 << HK_LANES) - 1) & ~((2 << i) - 1);
        localparam [HK_LANES-1:0] ABOVE = ABOVE_ALL[HK_LANES-1:0];
        assign dec_inc_next[k*BASE_DECISIONS+i] = ~|(rv1_next & ABOVE) & ~any2_next & ~upto;
        assign dec_inc_next[k*BASE_DECISIONS+HK_LANES+i] = odd_next & ~|(rv0_next & ABOVE) &
            ~any1_next & ~any2_next & ~upto;
        assign last_inc_next[k*HK_LANES+i] = ~|(rv2_next & ABOVE) & ~upto;
      end
    end
  endgenerate

  // State tree masks
  // Resonator i only sees resonators up to i, so F[i][l] is zero for l
  // above its own pair and those products are left out.
  wire keep_f_next = ~any1_next & ~any2_next & ~lane0_next;
  wire keep_st1_next = ~any2_next & ~lane0_next;
  wire keep_st2_next = ~lane0_next;
  wire [HK_LANES-1:0] state_dec_inc_next;
  wire [HK_LANES-1:0] state_last_inc_next;

  generate
    for (j = 0; j < HK_LANES; j = j + 1) begin : mask_state
      localparam integer ABOVE_ALL = ((1 << HK_LANES) - 1) & ~((2 << j) - 1);
      localparam [HK_LANES-1:0] ABOVE = ABOVE_ALL[HK_LANES-1:0];
      assign state_dec_inc_next[j]  = ~|(rv1_next & ABOVE) & ~any2_next & ~lane0_next;
      assign state_last_inc_next[j] = ~|(rv2_next & ABOVE) & ~lane0_next;
    end
  endgenerate

  // Decision pairs of the block at D = 2
  // With a_i the masked constant of lane i, the decision word of the block at
  // D = 2 is the sum of a pair word of lanes 0 and 1 (a_0 + a_1 or a_0 - a_1,
  // negated when y_0 is +1) and one of lanes 2 and 3 (a_2 + a_3 or a_3 - a_2,
  // for y_3 = -1). We register the four pair words, so only one adder per
  // decision word is left in the tree cycle.
  localparam integer PAIRS = 4;
  wire [HK_LANES*PAIRS*HK_B_W-1:0] base_pair_next;
  wire [  STATES*PAIRS*HK_S_W-1:0] state_pair_next;

  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : pair_lane
      wire [HK_LANES*HK_B_W-1:0] masked;
      for (i = 0; i < HK_LANES; i = i + 1) begin : term
        wire [HK_K_W-1:0] hc = h_next[k*H_BUS_W+(3+k-i)*HK_K_W+:HK_K_W];
        assign masked[i*HK_B_W+:HK_B_W] = last_inc_next[k*HK_LANES+i] ?
            {{(HK_B_W - HK_K_W) {hc[HK_K_W-1]}}, hc} : {HK_B_W{1'b0}};
      end
      wire [HK_B_W-1:0] a0 = masked[0+:HK_B_W];
      wire [HK_B_W-1:0] a1 = masked[HK_B_W+:HK_B_W];
      wire [HK_B_W-1:0] a2 = masked[2*HK_B_W+:HK_B_W];
      wire [HK_B_W-1:0] a3 = masked[3*HK_B_W+:HK_B_W];
      assign base_pair_next[k*PAIRS*HK_B_W+:PAIRS*HK_B_W] = {a3 - a2, a2 + a3, a0 - a1, a0 + a1};
    end
    for (i = 0; i < STATES; i = i + 1) begin : pair_entry
      wire [HK_LANES*HK_S_W-1:0] masked;
      for (j = 0; j < HK_LANES; j = j + 1) begin : term
        wire [HK_K_W-1:0] gc = g_next[(STATES*(j+HK_LANES)+i)*HK_K_W+:HK_K_W];
        assign masked[j*HK_S_W+:HK_S_W] = state_last_inc_next[j] ?
            {{(HK_S_W - HK_K_W) {gc[HK_K_W-1]}}, gc} : {HK_S_W{1'b0}};
      end
      wire [HK_S_W-1:0] a0 = masked[0+:HK_S_W];
      wire [HK_S_W-1:0] a1 = masked[HK_S_W+:HK_S_W];
      wire [HK_S_W-1:0] a2 = masked[2*HK_S_W+:HK_S_W];
      wire [HK_S_W-1:0] a3 = masked[3*HK_S_W+:HK_S_W];
      assign state_pair_next[i*PAIRS*HK_S_W+:PAIRS*HK_S_W] = {a3 - a2, a2 + a3, a0 - a1, a0 + a1};
    end
  endgenerate

  // Negation ones of the shifted-left digits
  wire [HK_LANES*LF_FIXED_W-1:0] base_fixed_next;
  wire [  STATES*LF_FIXED_W-1:0] state_fixed_next;

  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : fixed_lane
      wire [LF_FIXED_W-1:0] sum;
      wire [LF_FIXED_W-1:0] carry;
      hk_lf_csa #(
          .N(FIXED_TERMS),
          .W(LF_FIXED_W)
      ) u_count (
          .csa_in(fixed_ones(r_digits_next[k*STATES*LF_DSEL_W+:STATES*LF_DSEL_W], STATES)),
          .csa_sum(sum),
          .csa_carry(carry)
      );
      assign base_fixed_next[k*LF_FIXED_W+:LF_FIXED_W] = sum + carry;
    end
    for (i = 0; i < STATES; i = i + 1) begin : fixed_entry
      wire [LF_FIXED_W-1:0] sum;
      wire [LF_FIXED_W-1:0] carry;
      hk_lf_csa #(
          .N(FIXED_TERMS),
          .W(LF_FIXED_W)
      ) u_count (
          .csa_in(fixed_ones(
              f_digits_next[i*STATES*LF_DSEL_W+:STATES*LF_DSEL_W], (i / RES_STATES + 1) * RES_STATES
          )),
          .csa_sum(sum),
          .csa_carry(carry)
      );
      assign state_fixed_next[i*LF_FIXED_W+:LF_FIXED_W] = sum + carry;
    end
  endgenerate

  // Registers of the tree cycle
  // A dropped state product has its digits and negation ones cleared here
  // rather than its state word masked, which keeps the mask gate off the
  // resolved state path. All-zero digits give exactly the zero product.
  reg [HK_LANES*LF_FIXED_W-1:0] base_fixed_d3;
  reg [STATES*LF_FIXED_W-1:0] state_fixed_d3;
  reg [HK_LANES*STATES*LF_DSEL_W-1:0] r_digits_d3;
  reg [G_EARLY_W-1:0] g_d3;
  // F above the own resonator is structurally zero and lane 0 never reaches
  // the last three taps, so those bits have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  reg [STATES*STATES*LF_DSEL_W-1:0] f_digits_d3;
  reg [HK_LANES*H_BUS_W-1:0] h_d3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg tree_even;
  reg [HK_LANES-1:0] keep_t1_d3;
  reg [HK_LANES-1:0] keep_t2_d3;
  reg [HK_LANES-1:0] keep_t3_d3;
  reg [HK_LANES*BASE_DECISIONS-1:0] dec_inc_d3;
  reg [HK_LANES*PAIRS*HK_B_W-1:0] base_pair_d3;
  reg keep_st1_d3;
  reg keep_st2_d3;
  reg [HK_LANES-1:0] state_dec_inc_d3;
  reg [STATES*PAIRS*HK_S_W-1:0] state_pair_d3;

  wire [HK_LANES*STATES*LF_DSEL_W-1:0] r_digits_kept;
  wire [HK_LANES*LF_FIXED_W-1:0] base_fixed_kept;

  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : keep_lane
      localparam integer DIGITS_W = STATES * LF_DSEL_W;
      assign r_digits_kept[k*DIGITS_W+:DIGITS_W] = keep_state_next[k] ?
          r_digits_next[k*DIGITS_W+:DIGITS_W] : {DIGITS_W{1'b0}};
      assign base_fixed_kept[k*LF_FIXED_W+:LF_FIXED_W] = keep_state_next[k] ?
          base_fixed_next[k*LF_FIXED_W+:LF_FIXED_W] : {LF_FIXED_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_fixed_d3    <= {HK_LANES * LF_FIXED_W{1'b0}};
      state_fixed_d3   <= {STATES * LF_FIXED_W{1'b0}};
      r_digits_d3      <= {HK_LANES * STATES * LF_DSEL_W{1'b0}};
      f_digits_d3      <= {STATES * STATES * LF_DSEL_W{1'b0}};
      g_d3             <= {G_EARLY_W{1'b0}};
      h_d3             <= {HK_LANES * H_BUS_W{1'b0}};
      tree_even        <= 1'b0;
      keep_t1_d3       <= {HK_LANES{1'b0}};
      keep_t2_d3       <= {HK_LANES{1'b0}};
      keep_t3_d3       <= {HK_LANES{1'b0}};
      dec_inc_d3       <= {HK_LANES * BASE_DECISIONS{1'b0}};
      base_pair_d3     <= {HK_LANES * PAIRS * HK_B_W{1'b0}};
      keep_st1_d3      <= 1'b0;
      keep_st2_d3      <= 1'b0;
      state_dec_inc_d3 <= {HK_LANES{1'b0}};
      state_pair_d3    <= {STATES * PAIRS * HK_S_W{1'b0}};
    end else begin
      base_fixed_d3    <= base_fixed_kept;
      state_fixed_d3   <= keep_f_next ? state_fixed_next : {STATES * LF_FIXED_W{1'b0}};
      r_digits_d3      <= r_digits_kept;
      f_digits_d3      <= keep_f_next ? f_digits_next : {STATES * STATES * LF_DSEL_W{1'b0}};
      g_d3             <= g_next[G_EARLY_W-1:0];
      h_d3             <= h_next;
      tree_even        <= even_next;
      keep_t1_d3       <= keep_t1_next;
      keep_t2_d3       <= keep_t2_next;
      keep_t3_d3       <= keep_t3_next;
      dec_inc_d3       <= dec_inc_next;
      base_pair_d3     <= base_pair_next;
      keep_st1_d3      <= keep_st1_next;
      keep_st2_d3      <= keep_st2_next;
      state_dec_inc_d3 <= state_dec_inc_next;
      state_pair_d3    <= state_pair_next;
    end
  end

  // Decision history
  reg [HK_LANES-1:0] y_d1;
  reg [HK_LANES-1:0] y_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_d1 <= {HK_LANES{1'b0}};
      y_d2 <= {HK_LANES{1'b0}};
    end else if (time_restart) begin
      y_d1 <= {HK_LANES{1'b0}};
      y_d2 <= {HK_LANES{1'b0}};
    end else begin
      y_d1 <= qz_y;
      y_d2 <= y_d1;
    end
  end

  // Late terms
  // Every base lane and every resonator takes its own register copy of the
  // decisions of the block at D = 2, placed beside its late terms. The copies
  // have no load clear, because a cleared late term ignores its decisions.
  wire [RES*HK_LANES-1:0] y_res;

  generate
    for (j = 0; j < RES; j = j + 1) begin : decision_res
      hk_copy_reg #(
          .WIDTH(HK_LANES)
      ) u_y_state (
          .clk   (clk),
          .rst_n (rst_n),
          .copy_d(qz_y),
          .copy_q(y_res[j*HK_LANES+:HK_LANES])
      );
    end
  endgenerate

  // Base trees
  wire [BBLOCK_W-1:0] base_sum_next;
  wire [BBLOCK_W-1:0] base_carry_next;
  wire [BBLOCK_W-1:0] restart_sum;
  wire [BBLOCK_W-1:0] restart_carry;
  reg  [BBLOCK_W-1:0] base_sum;
  reg  [BBLOCK_W-1:0] base_carry;

  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : base
      /* verilator lint_off UNUSEDSIGNAL */
      wire [H_BUS_W-1:0] h = h_d3[k*H_BUS_W+:H_BUS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire keep_t1 = keep_t1_d3[k];
      wire keep_t2 = keep_t2_d3[k];
      wire keep_t3 = keep_t3_d3[k];
      wire [HK_B_W-1:0] t1 = xt_t1_d2[k*HK_B_W+:HK_B_W];
      wire [HK_B_W-1:0] t2 = xt_t2_d1[k*HK_B_W+:HK_B_W];
      wire [HK_B_W-1:0] t3 = xt_t3_d0[k*HK_B_W+:HK_B_W];
      wire [HK_X_W-1:0] x = xt_x_d3[k*HK_X_W+:HK_X_W];
      wire [HK_DITH_W-1:0] dither = qz_dither[k*HK_DITH_W+:HK_DITH_W];
      wire [HK_B_W-1:0] x_word = {{(HK_B_W - HK_X_W) {x[HK_X_W-1]}}, x};
      wire [HK_B_W-1:0] dither_word = {{(HK_B_W - HK_DITH_W) {dither[HK_DITH_W-1]}}, dither};
      wire [LF_FIXED_W-1:0] fixed = base_fixed_d3[k*LF_FIXED_W+:LF_FIXED_W];
      wire [HK_B_W-1:0] own = xt_own_d3[k*HK_B_W+:HK_B_W];
      wire [BASE_WORDS*HK_B_W-1:0] words = {
        {{(HK_B_W - LF_FIXED_W) {1'b0}}, fixed},
        dither_word,
        x_word,
        own,
        keep_t3 ? t3 : {HK_B_W{1'b0}},
        keep_t2 ? t2 : {HK_B_W{1'b0}},
        keep_t1 ? t1 : {HK_B_W{1'b0}}
      };

      // After an overload restart at lane 0 only x, dither and the own-block
      // x terms are left
      wire [HK_B_W-2:0] restart_major = (own[HK_B_W-2:0] & x_word[HK_B_W-2:0]) |
          (own[HK_B_W-2:0] & dither_word[HK_B_W-2:0]) | (x_word[HK_B_W-2:0] & dither_word[HK_B_W-2:0]);
      assign restart_sum[k*HK_B_W+:HK_B_W]   = own ^ x_word ^ dither_word;
      assign restart_carry[k*HK_B_W+:HK_B_W] = {restart_major, 1'b0};

      // Decision rows of the two blocks before the one at D = 2
      wire [BASE_DECISIONS*HK_K_W-1:0] dec_const;
      wire [BASE_DECISIONS-1:0] dec_inc = dec_inc_d3[k*BASE_DECISIONS+:BASE_DECISIONS];
      for (i = 0; i < HK_LANES; i = i + 1) begin : dec
        assign dec_const[i*HK_K_W+:HK_K_W] = h[(7+k-i)*HK_K_W+:HK_K_W];
        assign dec_const[(HK_LANES+i)*HK_K_W+:HK_K_W] = h[(11+k-i)*HK_K_W+:HK_K_W];
      end

      hk_lf_tree #(
          .W        (HK_B_W),
          .PRODUCTS (STATES),
          .WORDS    (BASE_WORDS),
          .DECISIONS(BASE_DECISIONS)
      ) u_tree (
          .clk           (clk),
          .rst_n         (rst_n),
          .tree_load     (lf_state_valid),
          .tree_digits   (r_digits_d3[k*STATES*LF_DSEL_W+:STATES*LF_DSEL_W]),
          .tree_state    (lf_state),
          .tree_words    (words),
          .tree_dec_const(dec_const),
          .tree_dec_y    ({y_d2, y_d1}),
          .tree_dec_inc  (dec_inc),
          .tree_sum      (base_sum_next[k*HK_B_W+:HK_B_W]),
          .tree_carry    (base_carry_next[k*HK_B_W+:HK_B_W])
      );

      wire [HK_LANES-1:0] y_base;

      hk_copy_reg #(
          .WIDTH(HK_LANES)
      ) u_y_base (
          .clk   (clk),
          .rst_n (rst_n),
          .copy_d(qz_y),
          .copy_q(y_base)
      );

      hk_lf_late #(
          .W(HK_B_W)
      ) u_late_base (
          .clk            (clk),
          .rst_n          (rst_n),
          .late_clear     (restart_copy[RESTART_LATE+k] | stab_restart),
          .late_pair      (base_pair_d3[k*PAIRS*HK_B_W+:PAIRS*HK_B_W]),
          .late_y         (y_base),
          .late_tree_sum  (base_sum[k*HK_B_W+:HK_B_W]),
          .late_tree_carry(base_carry[k*HK_B_W+:HK_B_W]),
          .late_sum       (lf_base_sum[k*HK_B_W+:HK_B_W]),
          .late_carry     (lf_base_carry[k*HK_B_W+:HK_B_W])
      );
    end
  endgenerate

  // State trees
  wire keep_st1 = keep_st1_d3;
  wire keep_st2 = keep_st2_d3;
  wire [HK_LANES-1:0] state_dec_inc = state_dec_inc_d3;
  wire [SBLOCK_W-1:0] state_sum_next;
  wire [SBLOCK_W-1:0] state_carry_next;
  reg [SBLOCK_W-1:0] state_sum;
  reg [SBLOCK_W-1:0] state_carry;

  generate
    for (i = 0; i < STATES; i = i + 1) begin : state
      localparam integer PRODUCTS = (i / RES_STATES + 1) * RES_STATES;
      wire [HK_S_W-1:0] st1 = xt_st_d1[i*HK_S_W+:HK_S_W];
      wire [HK_S_W-1:0] st2 = xt_st_d2[i*HK_S_W+:HK_S_W];
      wire [LF_FIXED_W-1:0] fixed = state_fixed_d3[i*LF_FIXED_W+:LF_FIXED_W];
      wire [STATE_WORDS*HK_S_W-1:0] words = {
        {{(HK_S_W - LF_FIXED_W) {1'b0}}, fixed},
        keep_st2 ? st2 : {HK_S_W{1'b0}},
        keep_st1 ? st1 : {HK_S_W{1'b0}}
      };

      wire [HK_LANES*HK_K_W-1:0] dec_const;
      for (j = 0; j < HK_LANES; j = j + 1) begin : dec
        assign dec_const[j*HK_K_W+:HK_K_W] = g_d3[(STATES*j+i)*HK_K_W+:HK_K_W];
      end

      hk_lf_tree #(
          .W        (HK_S_W),
          .PRODUCTS (PRODUCTS),
          .WORDS    (STATE_WORDS),
          .DECISIONS(HK_LANES)
      ) u_tree (
          .clk           (clk),
          .rst_n         (rst_n),
          .tree_load     (lf_state_valid),
          .tree_digits   (f_digits_d3[i*STATES*LF_DSEL_W+:PRODUCTS*LF_DSEL_W]),
          .tree_state    (lf_state[0+:PRODUCTS*HK_S_W]),
          .tree_words    (words),
          .tree_dec_const(dec_const),
          .tree_dec_y    (y_d1),
          .tree_dec_inc  (state_dec_inc),
          .tree_sum      (state_sum_next[i*HK_S_W+:HK_S_W]),
          .tree_carry    (state_carry_next[i*HK_S_W+:HK_S_W])
      );

      hk_lf_late #(
          .W(HK_S_W)
      ) u_late_state (
          .clk            (clk),
          .rst_n          (rst_n),
          .late_clear     (restart_copy[RESTART_LATE+HK_LANES+i] | stab_restart),
          .late_pair      (state_pair_d3[i*PAIRS*HK_S_W+:PAIRS*HK_S_W]),
          .late_y         (y_res[(i/RES_STATES)*HK_LANES+:HK_LANES]),
          .late_tree_sum  (state_sum[i*HK_S_W+:HK_S_W]),
          .late_tree_carry(state_carry[i*HK_S_W+:HK_S_W]),
          .late_sum       (lf_state_sum[i*HK_S_W+:HK_S_W]),
          .late_carry     (lf_state_carry[i*HK_S_W+:HK_S_W])
      );
    end
  endgenerate

  // Candidate offsets of this block, registered for the quantizer
  // Lane k leaves out lane i when a swap at lane r of this block has i < r <= k.
  // A load drops every term, so the offsets of the load cycle are zero
  // without a clear on their registers.
  wire [HK_OFFSETS*HK_B_W-1:0] offset_next;
  wire [HK_LANES-1:0] swap_from_d3 = {HK_LANES{1'b1}} << seg_lane_d3;
  wire offset_restart = restart_copy[RESTART_OUT];

  generate
    for (k = 1; k < HK_LANES; k = k + 1) begin : offset_lane
      wire [k*HK_K_W-1:0] h = h_d3[k*H_BUS_W+:k*HK_K_W];
      for (c = 0; c < (1 << k); c = c + 1) begin : offset_combo
        localparam integer INDEX = (1 << k) - 2 + c;
        wire [HK_LANES*HK_B_W-1:0] terms;
        wire [HK_LANES-1:0] negated;
        wire [HK_B_W-1:0] sum;
        wire [HK_B_W-1:0] carry;
        for (i = 0; i < HK_LANES - 1; i = i + 1) begin : term_lane
          if (i < k) begin : used
            localparam integer NEGATE = (c >> i) & 1;
            wire [HK_K_W-1:0] hc = h[(k-1-i)*HK_K_W+:HK_K_W];
            wire [HK_B_W-1:0] hw = {{(HK_B_W - HK_K_W) {hc[HK_K_W-1]}}, hc};
            wire keep = ~(seg_swap_d3 & ~swap_from_d3[i] & swap_from_d3[k]) & ~offset_restart;
            assign negated[i] = (NEGATE != 0) & keep;
            assign terms[i*HK_B_W+:HK_B_W] = keep ? ((NEGATE != 0) ? ~hw : hw) : {HK_B_W{1'b0}};
          end else begin : unused
            assign negated[i] = 1'b0;
            assign terms[i*HK_B_W+:HK_B_W] = {HK_B_W{1'b0}};
          end
        end
        assign negated[HK_LANES-1] = 1'b0;
        assign terms[(HK_LANES-1)*HK_B_W+:HK_B_W] = {{(HK_B_W - 3) {1'b0}}, count_ones(negated)};
        hk_lf_csa #(
            .N(HK_LANES),
            .W(HK_B_W)
        ) u_offset (
            .csa_in   (terms),
            .csa_sum  (sum),
            .csa_carry(carry)
        );
        assign offset_next[INDEX*HK_B_W+:HK_B_W] = sum + carry;
      end
    end
  endgenerate

  // Base pair
  // The overload restart selects its base values at the register, which
  // costs one mux on the base paths and keeps its fanout out of the trees.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_sum   <= {BBLOCK_W{1'b0}};
      base_carry <= {BBLOCK_W{1'b0}};
    end else if (restart_copy[RESTART_OUT]) begin
      base_sum   <= {BBLOCK_W{1'b0}};
      base_carry <= {BBLOCK_W{1'b0}};
    end else begin
      base_sum   <= stab_restart ? restart_sum : base_sum_next;
      base_carry <= stab_restart ? restart_carry : base_carry_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lf_offset <= {HK_OFFSETS * HK_B_W{1'b0}};
    else lf_offset <= offset_next;
  end

  // Chain state pair
  // We write it every cycle, although only the one after an even tree block
  // is read, because a write enable would add a mux to stage B. An overload
  // restart at lane 0 makes the state zero and shares the load clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_sum   <= {SBLOCK_W{1'b0}};
      state_carry <= {SBLOCK_W{1'b0}};
    end else if (restart_copy[RESTART_STATE] || stab_restart) begin
      state_sum   <= {SBLOCK_W{1'b0}};
      state_carry <= {SBLOCK_W{1'b0}};
    end else begin
      state_sum   <= state_sum_next;
      state_carry <= state_carry_next;
    end
  end

  // Stage A
  // The resolved state is registered inside the products, one copy each,
  // and the trees read it for the two cycles that follow. We resolve it with
  // our own prefix adder, because synthesis mapped the upper carries of a
  // plain + as a ripple on the worst path of TX4.
  generate
    for (i = 0; i < STATES; i = i + 1) begin : resolve
      hk_lf_cpa #(
          .W(HK_S_W)
      ) u_cpa (
          .cpa_a  (lf_state_sum[i*HK_S_W+:HK_S_W]),
          .cpa_b  (lf_state_carry[i*HK_S_W+:HK_S_W]),
          .cpa_sum(lf_state[i*HK_S_W+:HK_S_W])
      );
    end
  endgenerate

  assign lf_state_valid = ~tree_even;

  assign lf_state_thr   = seg_set_d2 ? cset_thr[HK_S_W+:HK_S_W] : cset_thr[0+:HK_S_W];
  assign lf_state_mask  = seg_set_d2 ? cset_mask[STATES+:STATES] : cset_mask[0+:STATES];

endmodule
