// x-term section. Each block entering at D = 7 is multiplied by the h and G
// constants of every target that takes it as a source (its own base values,
// the base values of the next three blocks and the next chain state), and each
// partial sum is rounded once and delayed until the tree of its target block
// runs at D = 3. A swap in the source block is applied here, because it decides
// which lanes and which set each sum uses. A sync load clears only the section
// outputs, in the cycles that still carry blocks from before the load.
module hk_lf_xterm (
    clk,
    rst_n,
    time_phase,
    time_restart_early,
    nco_x,
    seq_swap_valid,
    seq_swap_lane,
    seg_set_d7,
    cset_h,
    cset_g,
    xt_x_d3,
    xt_own_d3,
    xt_t1_d2,
    xt_t2_d1,
    xt_t3_d0,
    xt_st_d2,
    xt_st_d1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  // Source block distance 0 to 3, times target lane and source lane
  localparam integer STATES = 2 * RES;
  localparam integer TAP_WORDS = 2 * HK_LANES * STATES;
  localparam integer HSLOTS = LF_XAHEAD * HK_LANES * HK_LANES;
  localparam integer HSUMS = LF_XAHEAD * HK_LANES;
  localparam integer GSLOTS = STATES * HK_LANES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer BBLOCK_W = HK_LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer G_HALF = HK_LANES;

  input wire clk;
  input wire rst_n;
  input wire time_phase;
  input wire time_restart_early;
  input wire [XBLOCK_W-1:0] nco_x;
  input wire seq_swap_valid;
  input wire [HK_LANE_W-1:0] seq_swap_lane;
  input wire seg_set_d7;
  input wire [2*HK_HTAPS*HK_K_W-1:0] cset_h;
  input wire [2*TAP_WORDS*HK_K_W-1:0] cset_g;
  output reg [XBLOCK_W-1:0] xt_x_d3;
  output reg [BBLOCK_W-1:0] xt_own_d3;
  output reg [BBLOCK_W-1:0] xt_t1_d2;
  output reg [BBLOCK_W-1:0] xt_t2_d1;
  output reg [BBLOCK_W-1:0] xt_t3_d0;
  output reg [SBLOCK_W-1:0] xt_st_d2;
  output reg [SBLOCK_W-1:0] xt_st_d1;

  // Restart copy and flush flags
  // stale[d] is set while the registers at D = d hold a block from before the
  // load, and flush[d] zeroes the outputs loaded at D = d. Zeroing only the
  // outputs gives the values of a cleared pipeline, because zero x words give
  // zero products, sums and rounded terms.
  localparam integer FIRST_D = HK_D_XT - 1;

  wire time_restart;
  reg [FIRST_D:1] stale;
  wire [FIRST_D:0] flush = {(FIRST_D + 1) {time_restart}} | {1'b0, stale};

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale <= {FIRST_D{1'b0}};
    else stale <= flush[FIRST_D:1];
  end

  wire set_after = seg_set_d7 ^ seq_swap_valid;
  wire [HK_LANES-1:0] swap_from = {HK_LANES{1'b1}} << seq_swap_lane;

  // Constant selection at D = 7
  // A constant that must be left out is zeroed here, so its product is zero.
  wire [HSLOTS*HK_K_W-1:0] kh_next;
  wire [GSLOTS*HK_K_W-1:0] kg_next;

  genvar q, k, i, e;
  generate
    for (q = 0; q < LF_XAHEAD; q = q + 1) begin : h_ahead
      for (k = 0; k < HK_LANES; k = k + 1) begin : h_target
        for (i = 0; i < HK_LANES; i = i + 1) begin : h_source
          localparam integer SLOT = (q * HK_LANES + k) * HK_LANES + i;
          if (q > 0 || i < k) begin : used
            localparam integer TAP = 4 * q + k - 1 - i;
            wire cut = seq_swap_valid & (q > 0 || swap_from[k]);
            wire keep = ~(cut & ~swap_from[i]);
            wire set = cut ? set_after : seg_set_d7;
            wire [HK_K_W-1:0] word = set ? cset_h[(HK_HTAPS+TAP)*HK_K_W+:HK_K_W]
                                         : cset_h[TAP*HK_K_W+:HK_K_W];
            assign kh_next[SLOT*HK_K_W+:HK_K_W] = keep ? word : {HK_K_W{1'b0}};
          end else begin : unused
            assign kh_next[SLOT*HK_K_W+:HK_K_W] = {HK_K_W{1'b0}};
          end
        end
      end
    end

    // Block m of S(m+2) takes G_0..G_3, block m+1 takes G_4..G_7
    for (e = 0; e < STATES; e = e + 1) begin : g_entry
      for (i = 0; i < HK_LANES; i = i + 1) begin : g_source
        localparam integer SLOT = e * HK_LANES + i;
        wire keep = ~(seq_swap_valid & ~swap_from[i]);
        wire [HK_K_W-1:0] even_word = set_after ?
            cset_g[(TAP_WORDS+STATES*i+e)*HK_K_W+:HK_K_W] : cset_g[(STATES*i+e)*HK_K_W+:HK_K_W];
        wire [HK_K_W-1:0] odd_word = set_after ?
            cset_g[(TAP_WORDS+STATES*(i+G_HALF)+e)*HK_K_W+:HK_K_W] :
            cset_g[(STATES*(i+G_HALF)+e)*HK_K_W+:HK_K_W];
        wire [HK_K_W-1:0] word = time_phase ? even_word : odd_word;
        assign kg_next[SLOT*HK_K_W+:HK_K_W] = keep ? word : {HK_K_W{1'b0}};
      end
    end
  endgenerate

  reg [XBLOCK_W-1:0] x_d6;
  reg [XBLOCK_W-1:0] x_d5;
  reg [XBLOCK_W-1:0] x_d4;
  // Slots that no target takes hold zero and have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HSLOTS*HK_K_W-1:0] kh_d6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [GSLOTS*HK_K_W-1:0] kg_d6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_d6  <= {XBLOCK_W{1'b0}};
      kh_d6 <= {HSLOTS * HK_K_W{1'b0}};
      kg_d6 <= {GSLOTS * HK_K_W{1'b0}};
    end else begin
      x_d6  <= nco_x;
      kh_d6 <= kh_next;
      kg_d6 <= kg_next;
    end
  end

  // Products at D = 6, kept as carry-save pairs
  // We recode each lane's x into radix-4 digits once and let every slot of
  // that lane select its multiples of the constant. The pair is resolved only
  // after the sums, so no stage has more than one carry-propagate adder.
  localparam integer X_DIGITS = HK_X_W / 2;
  localparam integer PP_WORDS = X_DIGITS + 1;
  wire [HK_LANES*X_DIGITS*3-1:0] x_digits;

  genvar s, d;
  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : x_recode
      wire [HK_X_W:0] padded = {x_d6[k*HK_X_W+:HK_X_W], 1'b0};
      for (d = 0; d < X_DIGITS; d = d + 1) begin : digit
        wire b2 = padded[2*d+2];
        wire b1 = padded[2*d+1];
        wire b0 = padded[2*d];
        assign x_digits[(k*X_DIGITS+d)*3+2] = b2 & ~(b1 & b0);
        assign x_digits[(k*X_DIGITS+d)*3+1] = (b2 & ~b1 & ~b0) | (~b2 & b1 & b0);
        assign x_digits[(k*X_DIGITS+d)*3]   = b1 ^ b0;
      end
    end
  endgenerate

  wire [ HSLOTS*LF_ACC_W-1:0] ph_sum_next;
  wire [ HSLOTS*LF_ACC_W-1:0] ph_carry_next;
  wire [GSLOTS*LF_PROD_W-1:0] pg_sum_next;
  wire [GSLOTS*LF_PROD_W-1:0] pg_carry_next;

  generate
    for (s = 0; s < HSLOTS + GSLOTS; s = s + 1) begin : mult
      localparam integer IS_H = (s < HSLOTS) ? 1 : 0;
      localparam integer SLOT = IS_H != 0 ? s : s - HSLOTS;
      localparam integer W = IS_H != 0 ? LF_ACC_W : LF_PROD_W;
      localparam integer Q = SLOT / (HK_LANES * HK_LANES);
      localparam integer TARGET = (SLOT / HK_LANES) % HK_LANES;
      localparam integer LANE = SLOT % HK_LANES;
      if (IS_H != 0 && Q == 0 && LANE >= TARGET) begin : unused
        assign ph_sum_next[SLOT*LF_ACC_W+:LF_ACC_W]   = {LF_ACC_W{1'b0}};
        assign ph_carry_next[SLOT*LF_ACC_W+:LF_ACC_W] = {LF_ACC_W{1'b0}};
      end else begin : used
        wire [HK_K_W-1:0] c;
        if (IS_H != 0) begin : h_constant
          assign c = kh_d6[SLOT*HK_K_W+:HK_K_W];
        end else begin : g_constant
          assign c = kg_d6[SLOT*HK_K_W+:HK_K_W];
        end
        wire [W-1:0] c_word = {{(W - HK_K_W) {c[HK_K_W-1]}}, c};
        wire [PP_WORDS*W-1:0] rows;
        wire [W-1:0] ones;
        wire [W-1:0] sum;
        wire [W-1:0] carry;
        for (d = 0; d < X_DIGITS; d = d + 1) begin : row
          wire negative = x_digits[(LANE*X_DIGITS+d)*3+2];
          wire two = x_digits[(LANE*X_DIGITS+d)*3+1];
          wire one = x_digits[(LANE*X_DIGITS+d)*3];
          wire [W-1:0] multiple = two ? {c_word[W-2:0], 1'b0} : (one ? c_word : {W{1'b0}});
          wire [W-1:0] signed_multiple = negative ? ~multiple : multiple;
          assign rows[d*W+:W] = signed_multiple << (2 * d);
          assign ones[2*d] = negative;
          assign ones[2*d+1] = 1'b0;
        end
        assign ones[W-1:2*X_DIGITS] = {(W - 2 * X_DIGITS) {1'b0}};
        assign rows[X_DIGITS*W+:W]  = ones;
        hk_lf_csa #(
            .N(PP_WORDS),
            .W(W)
        ) u_product (
            .csa_in   (rows),
            .csa_sum  (sum),
            .csa_carry(carry)
        );
        if (IS_H != 0) begin : h_pair
          assign ph_sum_next[SLOT*LF_ACC_W+:LF_ACC_W]   = sum;
          assign ph_carry_next[SLOT*LF_ACC_W+:LF_ACC_W] = carry;
        end else begin : g_pair
          assign pg_sum_next[SLOT*LF_PROD_W+:LF_PROD_W]   = sum;
          assign pg_carry_next[SLOT*LF_PROD_W+:LF_PROD_W] = carry;
        end
      end
    end
  endgenerate

  reg [ HSLOTS*LF_ACC_W-1:0] ph_d5;
  reg [ HSLOTS*LF_ACC_W-1:0] ph_carry_d5;
  reg [GSLOTS*LF_PROD_W-1:0] pg_d5;
  reg [GSLOTS*LF_PROD_W-1:0] pg_carry_d5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_d5        <= {XBLOCK_W{1'b0}};
      ph_d5       <= {HSLOTS * LF_ACC_W{1'b0}};
      ph_carry_d5 <= {HSLOTS * LF_ACC_W{1'b0}};
      pg_d5       <= {GSLOTS * LF_PROD_W{1'b0}};
      pg_carry_d5 <= {GSLOTS * LF_PROD_W{1'b0}};
    end else begin
      x_d5        <= x_d6;
      ph_d5       <= ph_sum_next;
      ph_carry_d5 <= ph_carry_next;
      pg_d5       <= pg_sum_next;
      pg_carry_d5 <= pg_carry_next;
    end
  end

  // Sums at D = 5, still carry-save; the state sums wrap at their own width
  wire [  HSUMS*LF_ACC_W-1:0] ah_next;
  wire [  HSUMS*LF_ACC_W-1:0] ah_carry_next;
  wire [STATES*LF_PROD_W-1:0] ag_next;
  wire [STATES*LF_PROD_W-1:0] ag_carry_next;

  generate
    for (s = 0; s < HSUMS; s = s + 1) begin : h_sum
      hk_lf_csa #(
          .N(2 * HK_LANES),
          .W(LF_ACC_W)
      ) u_sum (
          .csa_in({
            ph_carry_d5[s*HK_LANES*LF_ACC_W+:HK_LANES*LF_ACC_W],
            ph_d5[s*HK_LANES*LF_ACC_W+:HK_LANES*LF_ACC_W]
          }),
          .csa_sum(ah_next[s*LF_ACC_W+:LF_ACC_W]),
          .csa_carry(ah_carry_next[s*LF_ACC_W+:LF_ACC_W])
      );
    end
    for (e = 0; e < STATES; e = e + 1) begin : g_sum
      hk_lf_csa #(
          .N(2 * HK_LANES),
          .W(LF_PROD_W)
      ) u_sum (
          .csa_in({
            pg_carry_d5[e*HK_LANES*LF_PROD_W+:HK_LANES*LF_PROD_W],
            pg_d5[e*HK_LANES*LF_PROD_W+:HK_LANES*LF_PROD_W]
          }),
          .csa_sum(ag_next[e*LF_PROD_W+:LF_PROD_W]),
          .csa_carry(ag_carry_next[e*LF_PROD_W+:LF_PROD_W])
      );
    end
  endgenerate

  reg [  HSUMS*LF_ACC_W-1:0] ah_d4;
  reg [STATES*LF_PROD_W-1:0] ag_d4;
  reg [  HSUMS*LF_ACC_W-1:0] ah_carry_d4;
  reg [STATES*LF_PROD_W-1:0] ag_carry_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_d4        <= {XBLOCK_W{1'b0}};
      ah_d4       <= {HSUMS * LF_ACC_W{1'b0}};
      ah_carry_d4 <= {HSUMS * LF_ACC_W{1'b0}};
      ag_d4       <= {STATES * LF_PROD_W{1'b0}};
      ag_carry_d4 <= {STATES * LF_PROD_W{1'b0}};
    end else begin
      x_d4        <= x_d5;
      ah_d4       <= ah_next;
      ah_carry_d4 <= ah_carry_next;
      ag_d4       <= ag_next;
      ag_carry_d4 <= ag_carry_next;
    end
  end

  // Rounding at D = 4
  localparam [LF_ACC_W-1:0] HALF_ACC = {
    {(LF_ACC_W - LF_XSHIFT) {1'b0}}, 1'b1, {(LF_XSHIFT - 1) {1'b0}}
  };
  localparam [LF_PROD_W-1:0] HALF_PROD = HALF_ACC[LF_PROD_W-1:0];

  // The fraction bits below the shift are dropped after the rounding add
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSUMS*HK_B_W-1:0] xh_next;
  wire [SBLOCK_W-1:0] xg_next;

  generate
    for (s = 0; s < HSUMS; s = s + 1) begin : h_round
      wire [LF_ACC_W-1:0] rounded = ah_d4[s*LF_ACC_W+:LF_ACC_W] + ah_carry_d4[s*LF_ACC_W+:LF_ACC_W] +
          HALF_ACC;
      // A rounded x sum has fewer significant bits than a base word
      assign xh_next[s*HK_B_W+:HK_B_W] = {
        {(HK_B_W + LF_XSHIFT - LF_ACC_W) {rounded[LF_ACC_W-1]}}, rounded[LF_ACC_W-1:LF_XSHIFT]
      };
    end
    for (e = 0; e < STATES; e = e + 1) begin : g_round
      wire [LF_PROD_W-1:0] rounded = ag_d4[e*LF_PROD_W+:LF_PROD_W] + ag_carry_d4[e*LF_PROD_W+:LF_PROD_W] +
          HALF_PROD;
      assign xg_next[e*HK_S_W+:HK_S_W] = rounded[LF_XSHIFT+:HK_S_W];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  // Terms of the next three blocks and the chain state
  reg [3*BBLOCK_W-1:0] xh_d3;
  reg [  SBLOCK_W-1:0] xt_st_d3;
  reg [  BBLOCK_W-1:0] xt_t2_d2;
  reg [  BBLOCK_W-1:0] xt_t3_d2;
  reg [  BBLOCK_W-1:0] xt_t3_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xh_d3    <= {3 * BBLOCK_W{1'b0}};
      xt_st_d3 <= {SBLOCK_W{1'b0}};
      xt_t2_d2 <= {BBLOCK_W{1'b0}};
      xt_t3_d2 <= {BBLOCK_W{1'b0}};
      xt_t3_d1 <= {BBLOCK_W{1'b0}};
    end else begin
      xh_d3    <= xh_next[BBLOCK_W+:3*BBLOCK_W];
      xt_st_d3 <= xg_next;
      xt_t2_d2 <= xh_d3[BBLOCK_W+:BBLOCK_W];
      xt_t3_d2 <= xh_d3[2*BBLOCK_W+:BBLOCK_W];
      xt_t3_d1 <= xt_t3_d2;
    end
  end

  // Outputs at D = 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xt_x_d3   <= {XBLOCK_W{1'b0}};
      xt_own_d3 <= {BBLOCK_W{1'b0}};
    end else if (flush[3]) begin
      xt_x_d3   <= {XBLOCK_W{1'b0}};
      xt_own_d3 <= {BBLOCK_W{1'b0}};
    end else begin
      xt_x_d3   <= x_d4;
      xt_own_d3 <= xh_next[0+:BBLOCK_W];
    end
  end

  // Outputs delayed to the tree cycle of each target
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xt_t1_d2 <= {BBLOCK_W{1'b0}};
      xt_st_d2 <= {SBLOCK_W{1'b0}};
    end else if (flush[2]) begin
      xt_t1_d2 <= {BBLOCK_W{1'b0}};
      xt_st_d2 <= {SBLOCK_W{1'b0}};
    end else begin
      xt_t1_d2 <= xh_d3[0+:BBLOCK_W];
      xt_st_d2 <= xt_st_d3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xt_t2_d1 <= {BBLOCK_W{1'b0}};
      xt_st_d1 <= {SBLOCK_W{1'b0}};
    end else if (flush[1]) begin
      xt_t2_d1 <= {BBLOCK_W{1'b0}};
      xt_st_d1 <= {SBLOCK_W{1'b0}};
    end else begin
      xt_t2_d1 <= xt_t2_d2;
      xt_st_d1 <= xt_st_d2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) xt_t3_d0 <= {BBLOCK_W{1'b0}};
    else if (flush[0]) xt_t3_d0 <= {BBLOCK_W{1'b0}};
    else xt_t3_d0 <= xt_t3_d1;
  end

endmodule
