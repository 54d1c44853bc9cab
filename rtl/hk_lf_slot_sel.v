// Constant selection of the slot loop. In the cycle before the tree we pick
// the set of the sample at D = 4 (bank and slot, running or stopped variant),
// turn its state constants into radix-4 digits, clear the terms that a
// restart drops and register everything, so the trees start from flops.
module hk_lf_slot_sel (
    clk,
    rst_n,
    cset_f,
    cset_fo,
    cset_r,
    cset_g,
    cset_go,
    cset_h,
    cset_l,
    cset_lo,
    cset_z,
    ctl_set_d4,
    ctl_run_d4,
    ctl_keep_d4,
    ctl_init_d4,
    sel_f_digits,
    sel_fo_digits,
    sel_r0_digits,
    sel_r1_digits,
    sel_f_fixed,
    sel_fo_fixed,
    sel_r0_fixed,
    sel_r1_fixed,
    sel_g0,
    sel_g1,
    sel_g0o,
    sel_g1o,
    sel_h0,
    sel_h1_base,
    sel_h1_part,
    sel_h2,
    sel_l,
    sel_lo,
    sel_z1,
    sel_z2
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
  localparam integer SETS = HK_OSC_SETS;
  localparam integer SET_W = HK_OSC_SET_W;
  localparam integer OSC_DSEL_W = HK_OSC_DIGITS * LF_DIGIT_W;
  localparam integer ROW_DIGITS_W = COLS * LF_DSEL_W;
  localparam integer OSC_ROUNDED = HK_OSC_FRAC / 2;

  // Bits of one set, and of one variant within a set
  localparam integer F_SET_W = F_WORDS * HK_K_W;
  localparam integer FO_SET_W = HK_OSC_FO_WORDS * HK_OSC_W;
  localparam integer R_SET_W = R_WORDS * HK_K_W;
  localparam integer G_SET_W = G_WORDS * HK_K_W;
  localparam integer GO_SET_W = HK_OSC_GO_WORDS * HK_OSC_W;
  localparam integer H_SET_W = HK_OSC_H_WORDS * HK_K_W;
  localparam integer L_SET_W = L_WORDS * HK_K_W;
  localparam integer LO_SET_W = HK_OSC_LO_WORDS * HK_OSC_W;
  localparam integer Z_SET_W = HK_OSC_Z_WORDS * HK_K_W;
  localparam integer G_VARIANT_W = G_SET_W / HK_OSC_VARIANTS;
  localparam integer H_VARIANT_W = H_SET_W / HK_OSC_VARIANTS;

  input wire clk;
  input wire rst_n;
  input wire [SETS*F_WORDS*HK_K_W-1:0] cset_f;
  input wire [SETS*HK_OSC_FO_WORDS*HK_OSC_W-1:0] cset_fo;
  input wire [SETS*R_WORDS*HK_K_W-1:0] cset_r;
  input wire [SETS*G_WORDS*HK_K_W-1:0] cset_g;
  input wire [SETS*HK_OSC_GO_WORDS*HK_OSC_W-1:0] cset_go;
  input wire [SETS*HK_OSC_H_WORDS*HK_K_W-1:0] cset_h;
  input wire [SETS*L_WORDS*HK_K_W-1:0] cset_l;
  input wire [SETS*HK_OSC_LO_WORDS*HK_OSC_W-1:0] cset_lo;
  input wire [SETS*HK_OSC_Z_WORDS*HK_K_W-1:0] cset_z;
  input wire [SET_W-1:0] ctl_set_d4;
  input wire ctl_run_d4;
  input wire ctl_keep_d4;
  input wire ctl_init_d4;
  output reg [STATES*ROW_DIGITS_W-1:0] sel_f_digits;
  output reg [HK_OSC_FO_WORDS*OSC_DSEL_W-1:0] sel_fo_digits;
  output reg [ROW_DIGITS_W-1:0] sel_r0_digits;
  output reg [ROW_DIGITS_W-1:0] sel_r1_digits;
  output reg [STATES*LF_FIXED_W-1:0] sel_f_fixed;
  output reg [HK_OSC_STATES*LF_FIXED_W-1:0] sel_fo_fixed;
  output reg [LF_FIXED_W-1:0] sel_r0_fixed;
  output reg [LF_FIXED_W-1:0] sel_r1_fixed;
  output reg [STATES*HK_K_W-1:0] sel_g0;
  output reg [STATES*HK_K_W-1:0] sel_g1;
  output reg [HK_OSC_STATES*HK_OSC_W-1:0] sel_g0o;
  output reg [HK_OSC_STATES*HK_OSC_W-1:0] sel_g1o;
  output reg [HK_K_W-1:0] sel_h0;
  output reg [HK_K_W-1:0] sel_h1_base;
  output reg [HK_K_W-1:0] sel_h1_part;
  output reg [HK_K_W-1:0] sel_h2;
  output reg [STATES*HK_K_W-1:0] sel_l;
  output reg [HK_OSC_STATES*HK_OSC_W-1:0] sel_lo;
  output reg [HK_K_W-1:0] sel_z1;
  output reg [HK_K_W-1:0] sel_z2;

  function automatic [LF_DSEL_W-1:0] booth_short(input [HK_K_W-1:0] word);
    reg [HK_K_W:0] padded;
    integer d;
    begin
      padded = {word, 1'b0};
      for (d = 0; d < LF_DIGITS; d = d + 1) begin
        booth_short[LF_DIGIT_W*d+2] = padded[2*d+2] & ~(padded[2*d+1] & padded[2*d]);
        booth_short[LF_DIGIT_W*d+1] = (padded[2*d+2] & ~padded[2*d+1] & ~padded[2*d]) |
            (~padded[2*d+2] & padded[2*d+1] & padded[2*d]);
        booth_short[LF_DIGIT_W*d] = padded[2*d+1] ^ padded[2*d];
      end
    end
  endfunction

  function automatic [OSC_DSEL_W-1:0] booth_long(input [HK_OSC_W-1:0] word);
    reg [HK_OSC_W:0] padded;
    integer d;
    begin
      padded = {word, 1'b0};
      for (d = 0; d < HK_OSC_DIGITS; d = d + 1) begin
        booth_long[LF_DIGIT_W*d+2] = padded[2*d+2] & ~(padded[2*d+1] & padded[2*d]);
        booth_long[LF_DIGIT_W*d+1] = (padded[2*d+2] & ~padded[2*d+1] & ~padded[2*d]) |
            (~padded[2*d+2] & padded[2*d+1] & padded[2*d]);
        booth_long[LF_DIGIT_W*d] = padded[2*d+1] ^ padded[2*d];
      end
    end
  endfunction

  // Negation ones of the digits that shift left, over the first count products
  function automatic [LF_FIXED_W-1:0] short_ones(input [ROW_DIGITS_W-1:0] digits,
                                                 input integer count);
    reg [LF_DIGIT_W-1:0] code;
    integer p;
    integer d;
    begin
      short_ones = {LF_FIXED_W{1'b0}};
      for (p = 0; p < STATES; p = p + 1) begin
        for (d = LF_ROUNDED; d < LF_DIGITS; d = d + 1) begin
          code = digits[(p*LF_DIGITS+d)*LF_DIGIT_W+:LF_DIGIT_W];
          if (p < count) begin
            short_ones = short_ones + {{(LF_FIXED_W - 2) {1'b0}}, code[2] & code[1], code[2] & code[0]};
          end
        end
      end
    end
  endfunction

  function automatic [LF_FIXED_W-1:0] long_ones(input [2*OSC_DSEL_W-1:0] digits);
    reg [LF_DIGIT_W-1:0] code;
    integer p;
    integer d;
    begin
      long_ones = {LF_FIXED_W{1'b0}};
      for (p = 0; p < HK_OSC_STATES; p = p + 1) begin
        for (d = OSC_ROUNDED; d < HK_OSC_DIGITS; d = d + 1) begin
          code = digits[(p*HK_OSC_DIGITS+d)*LF_DIGIT_W+:LF_DIGIT_W];
          long_ones = long_ones + {{(LF_FIXED_W - 2) {1'b0}}, code[2] & code[1], code[2] & code[0]};
        end
      end
    end
  endfunction

  // Set of the sample
  // The sets are combined by an AND-OR over a one-hot decode of ctl_set_d4. An
  // index computed from the set number would make a shifter over all sets.
  wire [SETS-1:0] set_hot;

  genvar i, l;
  generate
    for (i = 0; i < SETS; i = i + 1) begin : hot
      localparam [SET_W-1:0] SET = i;
      assign set_hot[i] = ctl_set_d4 == SET;
    end
  endgenerate

  reg [F_SET_W-1:0] set_f;
  reg [FO_SET_W-1:0] set_fo;
  reg [R_SET_W-1:0] set_r;
  reg [G_SET_W-1:0] set_g;
  reg [GO_SET_W-1:0] set_go;
  reg [H_SET_W-1:0] set_h;
  reg [L_SET_W-1:0] set_l;
  reg [LO_SET_W-1:0] set_lo;
  reg [Z_SET_W-1:0] set_z;

  integer set;
  always @(*) begin
    set_f  = {F_SET_W{1'b0}};
    set_fo = {FO_SET_W{1'b0}};
    set_r  = {R_SET_W{1'b0}};
    set_g  = {G_SET_W{1'b0}};
    set_go = {GO_SET_W{1'b0}};
    set_h  = {H_SET_W{1'b0}};
    set_l  = {L_SET_W{1'b0}};
    set_lo = {LO_SET_W{1'b0}};
    set_z  = {Z_SET_W{1'b0}};
    for (set = 0; set < SETS; set = set + 1) begin
      set_f  = set_f | (cset_f[set*F_SET_W+:F_SET_W] & {F_SET_W{set_hot[set]}});
      set_fo = set_fo | (cset_fo[set*FO_SET_W+:FO_SET_W] & {FO_SET_W{set_hot[set]}});
      set_r  = set_r | (cset_r[set*R_SET_W+:R_SET_W] & {R_SET_W{set_hot[set]}});
      set_g  = set_g | (cset_g[set*G_SET_W+:G_SET_W] & {G_SET_W{set_hot[set]}});
      set_go = set_go | (cset_go[set*GO_SET_W+:GO_SET_W] & {GO_SET_W{set_hot[set]}});
      set_h  = set_h | (cset_h[set*H_SET_W+:H_SET_W] & {H_SET_W{set_hot[set]}});
      set_l  = set_l | (cset_l[set*L_SET_W+:L_SET_W] & {L_SET_W{set_hot[set]}});
      set_lo = set_lo | (cset_lo[set*LO_SET_W+:LO_SET_W] & {LO_SET_W{set_hot[set]}});
      set_z  = set_z | (cset_z[set*Z_SET_W+:Z_SET_W] & {Z_SET_W{set_hot[set]}});
    end
  end

  // Running or stopped variant of the decision and tap words
  wire [G_VARIANT_W-1:0] variant_g = ctl_run_d4 ? set_g[0+:G_VARIANT_W] :
      set_g[G_VARIANT_W+:G_VARIANT_W];
  wire [H_VARIANT_W-1:0] variant_h = ctl_run_d4 ? set_h[0+:H_VARIANT_W] :
      set_h[H_VARIANT_W+:H_VARIANT_W];

  // State constants, cleared unless the sample's state products are kept
  wire [STATES*ROW_DIGITS_W-1:0] f_digits;
  wire [HK_OSC_FO_WORDS*OSC_DSEL_W-1:0] fo_digits;
  wire [ROW_DIGITS_W-1:0] r0_digits;
  wire [ROW_DIGITS_W-1:0] r1_digits;
  wire [STATES*LF_FIXED_W-1:0] f_fixed;
  wire [HK_OSC_STATES*LF_FIXED_W-1:0] fo_fixed;

  generate
    for (i = 0; i < STATES; i = i + 1) begin : f_row
      // Resonator i only sees resonators up to its own, so the rest of the row is zero
      localparam integer USED = (i / 2 + 1) * 2;
      for (l = 0; l < COLS; l = l + 1) begin : f_col
        if (l < USED || l >= STATES) begin : used
          wire [HK_K_W-1:0] word = set_f[(COLS*i+l)*HK_K_W+:HK_K_W];
          assign f_digits[(i*COLS+l)*LF_DSEL_W+:LF_DSEL_W] = ctl_keep_d4 ? booth_short(
              word
          ) : {LF_DSEL_W{1'b0}};
        end else begin : zero
          assign f_digits[(i*COLS+l)*LF_DSEL_W+:LF_DSEL_W] = {LF_DSEL_W{1'b0}};
        end
      end
      assign f_fixed[i*LF_FIXED_W+:LF_FIXED_W] = short_ones(
          f_digits[i*ROW_DIGITS_W+:ROW_DIGITS_W], USED
      );
    end

    for (i = 0; i < HK_OSC_FO_WORDS; i = i + 1) begin : fo_word
      wire [HK_OSC_W-1:0] word = set_fo[i*HK_OSC_W+:HK_OSC_W];
      assign fo_digits[i*OSC_DSEL_W+:OSC_DSEL_W] = ctl_keep_d4 ? booth_long(
          word
      ) : {OSC_DSEL_W{1'b0}};
    end

    for (i = 0; i < HK_OSC_STATES; i = i + 1) begin : fo_row
      assign fo_fixed[i*LF_FIXED_W+:LF_FIXED_W] = long_ones(
          fo_digits[2*i*OSC_DSEL_W+:2*OSC_DSEL_W]
      );
    end

    for (l = 0; l < COLS; l = l + 1) begin : r_col
      wire [HK_K_W-1:0] word_0 = set_r[l*HK_K_W+:HK_K_W];
      wire [HK_K_W-1:0] word_1 = set_r[(COLS+l)*HK_K_W+:HK_K_W];
      assign r0_digits[l*LF_DSEL_W+:LF_DSEL_W] = ctl_keep_d4 ? booth_short(
          word_0
      ) : {LF_DSEL_W{1'b0}};
      assign r1_digits[l*LF_DSEL_W+:LF_DSEL_W] = ctl_keep_d4 ? booth_short(
          word_1
      ) : {LF_DSEL_W{1'b0}};
    end
  endgenerate

  // Decision and initial-condition constants
  wire [STATES*HK_K_W-1:0] g0_next;
  wire [STATES*HK_K_W-1:0] g1_next;
  wire [STATES*HK_K_W-1:0] l_next;
  wire [HK_OSC_STATES*HK_OSC_W-1:0] g0o_next;
  wire [HK_OSC_STATES*HK_OSC_W-1:0] g1o_next;
  wire [HK_OSC_STATES*HK_OSC_W-1:0] lo_next;

  generate
    for (i = 0; i < STATES; i = i + 1) begin : g_entry
      localparam integer BASE_0 = i;
      localparam integer BASE_1 = STATES + i;
      wire [HK_K_W-1:0] g0 = variant_g[BASE_0*HK_K_W+:HK_K_W];
      wire [HK_K_W-1:0] g1 = variant_g[BASE_1*HK_K_W+:HK_K_W];
      wire [HK_K_W-1:0] lw = set_l[i*HK_K_W+:HK_K_W];
      assign g0_next[i*HK_K_W+:HK_K_W] = ctl_keep_d4 ? g0 : {HK_K_W{1'b0}};
      assign g1_next[i*HK_K_W+:HK_K_W] = g1;
      assign l_next[i*HK_K_W+:HK_K_W]  = (ctl_init_d4 & ctl_run_d4) ? lw : {HK_K_W{1'b0}};
    end

    // Oscillator entries have no stopped variant, they are zero there
    for (i = 0; i < HK_OSC_STATES; i = i + 1) begin : go_entry
      wire [HK_OSC_W-1:0] g0 = set_go[i*HK_OSC_W+:HK_OSC_W];
      wire [HK_OSC_W-1:0] g1 = set_go[(HK_OSC_STATES+i)*HK_OSC_W+:HK_OSC_W];
      wire [HK_OSC_W-1:0] lw = set_lo[i*HK_OSC_W+:HK_OSC_W];
      assign g0o_next[i*HK_OSC_W+:HK_OSC_W] = (ctl_keep_d4 & ctl_run_d4) ? g0 : {HK_OSC_W{1'b0}};
      assign g1o_next[i*HK_OSC_W+:HK_OSC_W] = ctl_run_d4 ? g1 : {HK_OSC_W{1'b0}};
      assign lo_next[i*HK_OSC_W+:HK_OSC_W]  = (ctl_init_d4 & ctl_run_d4) ? lw : {HK_OSC_W{1'b0}};
    end
  endgenerate

  wire [HK_K_W-1:0] h0 = variant_h[0+:HK_K_W];
  wire [HK_K_W-1:0] h1 = variant_h[HK_K_W+:HK_K_W];
  wire [HK_K_W-1:0] h2 = variant_h[2*HK_K_W+:HK_K_W];
  wire [HK_K_W-1:0] z1 = set_z[0+:HK_K_W];
  wire [HK_K_W-1:0] z2 = set_z[HK_K_W+:HK_K_W];
  wire init_run = ctl_init_d4 & ctl_run_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_f_digits  <= {(STATES * ROW_DIGITS_W) {1'b0}};
      sel_fo_digits <= {(HK_OSC_FO_WORDS * OSC_DSEL_W) {1'b0}};
      sel_r0_digits <= {ROW_DIGITS_W{1'b0}};
      sel_r1_digits <= {ROW_DIGITS_W{1'b0}};
      sel_f_fixed   <= {(STATES * LF_FIXED_W) {1'b0}};
      sel_fo_fixed  <= {(HK_OSC_STATES * LF_FIXED_W) {1'b0}};
      sel_r0_fixed  <= {LF_FIXED_W{1'b0}};
      sel_r1_fixed  <= {LF_FIXED_W{1'b0}};
      sel_g0        <= {(STATES * HK_K_W) {1'b0}};
      sel_g1        <= {(STATES * HK_K_W) {1'b0}};
      sel_g0o       <= {(HK_OSC_STATES * HK_OSC_W) {1'b0}};
      sel_g1o       <= {(HK_OSC_STATES * HK_OSC_W) {1'b0}};
      sel_h0        <= {HK_K_W{1'b0}};
      sel_h1_base   <= {HK_K_W{1'b0}};
      sel_h1_part   <= {HK_K_W{1'b0}};
      sel_h2        <= {HK_K_W{1'b0}};
      sel_l         <= {(STATES * HK_K_W) {1'b0}};
      sel_lo        <= {(HK_OSC_STATES * HK_OSC_W) {1'b0}};
      sel_z1        <= {HK_K_W{1'b0}};
      sel_z2        <= {HK_K_W{1'b0}};
    end else begin
      sel_f_digits  <= f_digits;
      sel_fo_digits <= fo_digits;
      sel_r0_digits <= r0_digits;
      sel_r1_digits <= r1_digits;
      sel_f_fixed   <= f_fixed;
      sel_fo_fixed  <= fo_fixed;
      sel_r0_fixed  <= short_ones(r0_digits, STATES);
      sel_r1_fixed  <= short_ones(r1_digits, STATES);
      sel_g0        <= g0_next;
      sel_g1        <= g1_next;
      sel_g0o       <= g0o_next;
      sel_g1o       <= g1o_next;
      sel_h0        <= h0;
      sel_h1_base   <= ctl_keep_d4 ? h1 : {HK_K_W{1'b0}};
      sel_h1_part   <= h1;
      sel_h2        <= ctl_keep_d4 ? h2 : {HK_K_W{1'b0}};
      sel_l         <= l_next;
      sel_lo        <= lo_next;
      sel_z1        <= init_run ? z1 : {HK_K_W{1'b0}};
      sel_z2        <= init_run ? z2 : {HK_K_W{1'b0}};
    end
  end

endmodule
