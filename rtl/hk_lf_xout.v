// Outputs of the x-term section. The rounded sums of the next three blocks
// and the chain state are delayed until the tree of their target block runs,
// and the x words follow the products to D = 3. A sync load clears only the
// outputs, in the cycles that still carry blocks from before the load.
module hk_lf_xout (
    clk,
    rst_n,
    time_restart_early,
    x_d6,
    ah_rounded,
    ag_rounded,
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

  localparam integer STATES = 2 * RES;
  localparam integer HSUMS = LF_XAHEAD * HK_LANES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer BBLOCK_W = HK_LANES * HK_B_W;
  localparam integer SBLOCK_W = STATES * HK_S_W;

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire [XBLOCK_W-1:0] x_d6;
  input wire [HSUMS*LF_ACC_W-1:0] ah_rounded;
  input wire [STATES*LF_PROD_W-1:0] ag_rounded;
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

  // x words beside the products and sums
  reg [XBLOCK_W-1:0] x_d5;
  reg [XBLOCK_W-1:0] x_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_d5 <= {XBLOCK_W{1'b0}};
      x_d4 <= {XBLOCK_W{1'b0}};
    end else begin
      x_d5 <= x_d6;
      x_d4 <= x_d5;
    end
  end

  genvar s, e;

  // Terms at D = 4
  // The fraction bits below the shift are dropped after the rounding add
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSUMS*HK_B_W-1:0] xh_next;
  wire [SBLOCK_W-1:0] xg_next;

  generate
    for (s = 0; s < HSUMS; s = s + 1) begin : h_term
      wire [LF_ACC_W-1:0] rounded = ah_rounded[s*LF_ACC_W+:LF_ACC_W];
      // A rounded x sum has fewer significant bits than a base word
      assign xh_next[s*HK_B_W+:HK_B_W] = {
        {(HK_B_W + LF_XSHIFT - LF_ACC_W) {rounded[LF_ACC_W-1]}}, rounded[LF_ACC_W-1:LF_XSHIFT]
      };
    end
    for (e = 0; e < STATES; e = e + 1) begin : g_term
      wire [LF_PROD_W-1:0] rounded = ag_rounded[e*LF_PROD_W+:LF_PROD_W];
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
