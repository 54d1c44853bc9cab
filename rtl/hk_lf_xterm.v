// x-term section. Each block entering at D = 7 is multiplied by the h and G
// constants of every target that takes it as a source (its own base values,
// the base values of the next three blocks and the next chain state), and each
// partial sum is rounded once and delayed until the tree of its target block
// runs at D = 3. A swap in the source block is applied here, because it decides
// which lanes and which set each sum uses. The logic sits in the operand
// selection, one module per product slot and per partial sum, and the output
// stage, so each of them can be laid out on its own.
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
  localparam integer X_DIGITS = HK_X_W / 2;
  localparam integer HSLOTS = LF_XAHEAD * HK_LANES * HK_LANES;
  localparam integer HSUMS = LF_XAHEAD * HK_LANES;
  localparam integer GSLOTS = STATES * HK_LANES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer BBLOCK_W = HK_LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;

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
  output wire [XBLOCK_W-1:0] xt_x_d3;
  output wire [BBLOCK_W-1:0] xt_own_d3;
  output wire [BBLOCK_W-1:0] xt_t1_d2;
  output wire [BBLOCK_W-1:0] xt_t2_d1;
  output wire [BBLOCK_W-1:0] xt_t3_d0;
  output wire [SBLOCK_W-1:0] xt_st_d2;
  output wire [SBLOCK_W-1:0] xt_st_d1;

  // Operands at D = 7
  wire [XBLOCK_W-1:0] x_d6;
  wire [HK_LANES*X_DIGITS*3-1:0] x_digits;
  // Slots that no target takes hold zero and have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSLOTS*HK_K_W-1:0] kh_d6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GSLOTS*HK_K_W-1:0] kg_d6;

  hk_lf_xselect #(
      .RES(RES)
  ) u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_phase    (time_phase),
      .nco_x         (nco_x),
      .seq_swap_valid(seq_swap_valid),
      .seq_swap_lane (seq_swap_lane),
      .seg_set_d7    (seg_set_d7),
      .cset_h        (cset_h),
      .cset_g        (cset_g),
      .x_d6          (x_d6),
      .x_digits      (x_digits),
      .kh_d6         (kh_d6),
      .kg_d6         (kg_d6)
  );

  // Products at D = 6
  wire [ HSLOTS*LF_ACC_W-1:0] ph_d5;
  wire [ HSLOTS*LF_ACC_W-1:0] ph_carry_d5;
  wire [GSLOTS*LF_PROD_W-1:0] pg_d5;
  wire [GSLOTS*LF_PROD_W-1:0] pg_carry_d5;

  genvar s;
  generate
    for (s = 0; s < HSLOTS; s = s + 1) begin : h_product
      localparam integer Q = s / (HK_LANES * HK_LANES);
      localparam integer TARGET = (s / HK_LANES) % HK_LANES;
      localparam integer LANE = s % HK_LANES;
      if (Q == 0 && LANE >= TARGET) begin : unused
        assign ph_d5[s*LF_ACC_W+:LF_ACC_W]       = {LF_ACC_W{1'b0}};
        assign ph_carry_d5[s*LF_ACC_W+:LF_ACC_W] = {LF_ACC_W{1'b0}};
      end else begin : used
        hk_lf_xproduct #(
            .W(LF_ACC_W)
        ) u_product (
            .clk       (clk),
            .rst_n     (rst_n),
            .x_digits  (x_digits[LANE*X_DIGITS*3+:X_DIGITS*3]),
            .k_d6      (kh_d6[s*HK_K_W+:HK_K_W]),
            .p_d5      (ph_d5[s*LF_ACC_W+:LF_ACC_W]),
            .p_carry_d5(ph_carry_d5[s*LF_ACC_W+:LF_ACC_W])
        );
      end
    end

    for (s = 0; s < GSLOTS; s = s + 1) begin : g_product
      localparam integer LANE = s % HK_LANES;
      hk_lf_xproduct #(
          .W(LF_PROD_W)
      ) u_product (
          .clk       (clk),
          .rst_n     (rst_n),
          .x_digits  (x_digits[LANE*X_DIGITS*3+:X_DIGITS*3]),
          .k_d6      (kg_d6[s*HK_K_W+:HK_K_W]),
          .p_d5      (pg_d5[s*LF_PROD_W+:LF_PROD_W]),
          .p_carry_d5(pg_carry_d5[s*LF_PROD_W+:LF_PROD_W])
      );
    end
  endgenerate

  // Sums at D = 5 and rounding at D = 4
  wire [  HSUMS*LF_ACC_W-1:0] ah_rounded;
  wire [STATES*LF_PROD_W-1:0] ag_rounded;

  generate
    for (s = 0; s < HSUMS; s = s + 1) begin : h_sum
      hk_lf_xsum #(
          .W(LF_ACC_W)
      ) u_sum (
          .clk       (clk),
          .rst_n     (rst_n),
          .p_d5      (ph_d5[s*HK_LANES*LF_ACC_W+:HK_LANES*LF_ACC_W]),
          .p_carry_d5(ph_carry_d5[s*HK_LANES*LF_ACC_W+:HK_LANES*LF_ACC_W]),
          .rounded   (ah_rounded[s*LF_ACC_W+:LF_ACC_W])
      );
    end

    for (s = 0; s < STATES; s = s + 1) begin : g_sum
      hk_lf_xsum #(
          .W(LF_PROD_W)
      ) u_sum (
          .clk       (clk),
          .rst_n     (rst_n),
          .p_d5      (pg_d5[s*HK_LANES*LF_PROD_W+:HK_LANES*LF_PROD_W]),
          .p_carry_d5(pg_carry_d5[s*HK_LANES*LF_PROD_W+:HK_LANES*LF_PROD_W]),
          .rounded   (ag_rounded[s*LF_PROD_W+:LF_PROD_W])
      );
    end
  endgenerate

  // Output delays and restart flush
  hk_lf_xout #(
      .RES(RES)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(time_restart_early),
      .x_d6              (x_d6),
      .ah_rounded        (ah_rounded),
      .ag_rounded        (ag_rounded),
      .xt_x_d3           (xt_x_d3),
      .xt_own_d3         (xt_own_d3),
      .xt_t1_d2          (xt_t1_d2),
      .xt_t2_d1          (xt_t2_d1),
      .xt_t3_d0          (xt_t3_d0),
      .xt_st_d2          (xt_st_d2),
      .xt_st_d1          (xt_st_d1)
  );

endmodule
