// Bank register and engine inputs shared by both engines of the constant sets.
// A reduced loop runs its first RES resonators on the full-size engine, so the
// order code is capped at RES - 1 and the bank words above are zero. The engine
// then never writes a column that is not kept.
module hk_lf_cset_ctl (
    clk,
    rst_n,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    lf_prep_busy,
    prep_set,
    eng_cfg,
    eng_d,
    eng_band,
    eng_a,
    eng_b
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  localparam integer ORDER_LAST = RES - 1;
  localparam [HK_ENG_CFG_ORDER_W-1:0] ORDER_MAX = ORDER_LAST[HK_ENG_CFG_ORDER_W-1:0];
  localparam integer BANK_W = RES * HK_CSD_W;
  localparam integer FULL_W = HK_RES * HK_CSD_W;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [BANK_W-1:0] reg_prep_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // Band bits above RES are dropped at a reduced RES
  input wire [HK_RES-1:0] reg_prep_band;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANK_W-1:0] reg_prep_a;
  input wire [BANK_W-1:0] reg_prep_b;
  input wire lf_prep_busy;
  output wire prep_set;
  output wire [31:0] eng_cfg;
  output wire [FULL_W-1:0] eng_d;
  output wire [HK_RES-1:0] eng_band;
  output wire [FULL_W-1:0] eng_a;
  output wire [FULL_W-1:0] eng_b;

  // Target bank set, held for the whole preparation
  reg prep_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_set_q <= 1'b0;
    end else if (reg_prep_start && !lf_prep_busy) begin
      prep_set_q <= reg_prep_set;
    end
  end

  assign prep_set = prep_set_q;

  // Order cap
  generate
    if (RES < HK_RES) begin : g_pad
      wire [HK_ENG_CFG_ORDER_W-1:0] order = reg_prep_cfg[HK_ENG_CFG_ORDER_W-1:0];
      assign eng_cfg = {reg_prep_cfg[31:HK_ENG_CFG_ORDER_W], order > ORDER_MAX ? ORDER_MAX : order};
      assign eng_d = {{(FULL_W - BANK_W) {1'b0}}, reg_prep_d};
      assign eng_a = {{(FULL_W - BANK_W) {1'b0}}, reg_prep_a};
      assign eng_b = {{(FULL_W - BANK_W) {1'b0}}, reg_prep_b};
      assign eng_band = {{(HK_RES - RES) {1'b0}}, reg_prep_band[RES-1:0]};
    end else begin : g_full
      assign eng_cfg = reg_prep_cfg;
      assign eng_d = reg_prep_d;
      assign eng_a = reg_prep_a;
      assign eng_b = reg_prep_b;
      assign eng_band = reg_prep_band;
    end
  endgenerate

endmodule
