// Constant sets in flops, written one word per cycle by the expansion engine.
// With four lanes there are two sets, one per bank, each in hk_lf_cset_bank.
// With one lane each bank has three slot sets in hk_lf_cset_slot (set 3b + s
// is slot s of bank set b), and the one-lane engine fills the three of the
// inactive bank from its slot words. The bank register and the order cap of a
// reduced loop sit in hk_lf_cset_ctl, so this module holds only instances.
module hk_lf_cset (
    clk,
    rst_n,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    osc_prep_k0,
    osc_prep_k1,
    osc_prep_ic1,
    osc_prep_ic2,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause,
    cset_f,
    cset_r,
    cset_g,
    cset_h,
    cset_fo,
    cset_go,
    cset_l,
    cset_lo,
    cset_z,
    cset_ic,
    cset_thr,
    cset_mask
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer RES = HK_RES;

  // Words per set, and the one-lane buses that are one zero word at four lanes
  localparam integer STATES = 2 * RES;
  localparam integer TAPS = 2 * HK_LANES;
  localparam integer COLS = STATES + HK_OSC_STATES;
  localparam integer SETS = LANES == 1 ? HK_OSC_SETS : 2;
  localparam integer F_WORDS = LANES == 1 ? STATES * COLS : STATES * STATES;
  localparam integer R_WORDS = LANES == 1 ? 2 * COLS : TAPS * STATES;
  localparam integer G_WORDS = LANES == 1 ? 4 * STATES : TAPS * STATES;
  localparam integer H_WORDS = LANES == 1 ? 6 : HK_HTAPS;
  localparam integer FO_W = LANES == 1 ? HK_OSC_SETS * 4 * HK_OSC_W : HK_OSC_W;
  localparam integer L_W = LANES == 1 ? HK_OSC_SETS * STATES * HK_K_W : HK_K_W;
  localparam integer LO_W = LANES == 1 ? HK_OSC_SETS * 2 * HK_OSC_W : HK_OSC_W;
  localparam integer Z_W = LANES == 1 ? HK_OSC_SETS * 2 * HK_K_W : HK_K_W;
  localparam integer IC_W = LANES == 1 ? HK_OSC_SETS * 2 * HK_OSC_IC_W : HK_OSC_IC_W;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  // Second center and band bits, read at four lanes only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RES*HK_CSD_W-1:0] reg_prep_d;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HK_RES-1:0] reg_prep_band;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [RES*HK_CSD_W-1:0] reg_prep_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slot words are read at one lane only
  input wire [HK_OSC_SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  input wire [HK_OSC_SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output wire [SETS*F_WORDS*HK_K_W-1:0] cset_f;
  output wire [SETS*R_WORDS*HK_K_W-1:0] cset_r;
  output wire [SETS*G_WORDS*HK_K_W-1:0] cset_g;
  output wire [SETS*H_WORDS*HK_K_W-1:0] cset_h;
  output wire [FO_W-1:0] cset_fo;
  output wire [FO_W-1:0] cset_go;
  output wire [L_W-1:0] cset_l;
  output wire [LO_W-1:0] cset_lo;
  output wire [Z_W-1:0] cset_z;
  output wire [IC_W-1:0] cset_ic;
  output wire [SETS*HK_S_W-1:0] cset_thr;
  output wire [2*STATES-1:0] cset_mask;

  // Bank register and engine inputs. The register's net keeps its name here,
  // because the bound checker reads prep_set_q.
  wire prep_set_q;
  wire [31:0] eng_cfg;
  wire [HK_RES*HK_CSD_W-1:0] eng_d;
  wire [HK_RES*HK_CSD_W-1:0] eng_a;
  wire [HK_RES*HK_CSD_W-1:0] eng_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot engine has no band bits
  wire [HK_RES-1:0] eng_band;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_lf_cset_ctl #(
      .RES(RES)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .reg_prep_set  (reg_prep_set),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band (reg_prep_band),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .lf_prep_busy  (lf_prep_busy),
      .prep_set      (prep_set_q),
      .eng_cfg       (eng_cfg),
      .eng_d         (eng_d),
      .eng_band      (eng_band),
      .eng_a         (eng_a),
      .eng_b         (eng_b)
  );

  genvar set;

  generate
    if (LANES == 1) begin : g_slot
      wire eng_clear;
      wire [HK_OSC_SLOT_W-1:0] eng_slot;
      wire eng_wr_en;
      wire [HK_ENG_SFAM_W-1:0] eng_wr_family;
      wire [HK_ENG_FIELD_W-1:0] eng_wr_row;
      wire [HK_ENG_FIELD_W-1:0] eng_wr_col;
      wire [HK_OSC_W-1:0] eng_wr_data;
      wire eng_thr_en;
      wire [HK_S_W-1:0] eng_thr;
      wire eng_final;
      /* verilator lint_off UNUSEDSIGNAL */
      // The engine's mask above the kept states is zero after the order cap
      wire [HK_STATES-1:0] eng_mask;
      /* verilator lint_on UNUSEDSIGNAL */

      hk_lf_eng_slot u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .reg_prep_start(reg_prep_start),
          .reg_prep_cfg  (eng_cfg),
          .reg_prep_kc   (reg_prep_kc),
          .reg_prep_d    (eng_d),
          .reg_prep_a    (eng_a),
          .reg_prep_b    (eng_b),
          .osc_prep_k0   (osc_prep_k0),
          .osc_prep_k1   (osc_prep_k1),
          .osc_prep_ic1  (osc_prep_ic1),
          .osc_prep_ic2  (osc_prep_ic2),
          .lf_prep_busy  (lf_prep_busy),
          .lf_prep_done  (lf_prep_done),
          .lf_prep_error (lf_prep_error),
          .lf_prep_cause (lf_prep_cause),
          .eng_clear     (eng_clear),
          .eng_slot      (eng_slot),
          .eng_wr_en     (eng_wr_en),
          .eng_wr_family (eng_wr_family),
          .eng_wr_row    (eng_wr_row),
          .eng_wr_col    (eng_wr_col),
          .eng_wr_data   (eng_wr_data),
          .eng_thr_en    (eng_thr_en),
          .eng_thr       (eng_thr),
          .eng_final     (eng_final),
          .eng_mask      (eng_mask)
      );

      // Slot sets
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the first set of a bank gives a mask
      wire [HK_OSC_SETS*STATES-1:0] set_mask;
      /* verilator lint_on UNUSEDSIGNAL */

      for (set = 0; set < HK_OSC_SETS; set = set + 1) begin : g_set
        localparam integer SLOT = set % HK_OSC_SLOTS;

        hk_lf_cset_slot #(
            .RES (RES),
            .BANK(set / HK_OSC_SLOTS),
            .SLOT(SLOT)
        ) u_set (
            .clk          (clk),
            .rst_n        (rst_n),
            .prep_set     (prep_set_q),
            .osc_prep_ic1 (osc_prep_ic1[SLOT*HK_OSC_IC_W+:HK_OSC_IC_W]),
            .osc_prep_ic2 (osc_prep_ic2[SLOT*HK_OSC_IC_W+:HK_OSC_IC_W]),
            .eng_clear    (eng_clear),
            .eng_slot     (eng_slot),
            .eng_wr_en    (eng_wr_en),
            .eng_wr_family(eng_wr_family),
            .eng_wr_row   (eng_wr_row),
            .eng_wr_col   (eng_wr_col),
            .eng_wr_data  (eng_wr_data),
            .eng_thr_en   (eng_thr_en),
            .eng_thr      (eng_thr),
            .eng_final    (eng_final),
            .eng_mask     (eng_mask[STATES-1:0]),
            .cset_f       (cset_f[set*F_WORDS*HK_K_W+:F_WORDS*HK_K_W]),
            .cset_r       (cset_r[set*R_WORDS*HK_K_W+:R_WORDS*HK_K_W]),
            .cset_g       (cset_g[set*G_WORDS*HK_K_W+:G_WORDS*HK_K_W]),
            .cset_h       (cset_h[set*H_WORDS*HK_K_W+:H_WORDS*HK_K_W]),
            .cset_fo      (cset_fo[set*4*HK_OSC_W+:4*HK_OSC_W]),
            .cset_go      (cset_go[set*4*HK_OSC_W+:4*HK_OSC_W]),
            .cset_l       (cset_l[set*STATES*HK_K_W+:STATES*HK_K_W]),
            .cset_lo      (cset_lo[set*2*HK_OSC_W+:2*HK_OSC_W]),
            .cset_z       (cset_z[set*2*HK_K_W+:2*HK_K_W]),
            .cset_ic      (cset_ic[set*2*HK_OSC_IC_W+:2*HK_OSC_IC_W]),
            .cset_thr     (cset_thr[set*HK_S_W+:HK_S_W]),
            .cset_mask    (set_mask[set*STATES+:STATES])
        );
      end

      // The first set of each bank holds the bank's state mask
      assign cset_mask = {set_mask[HK_OSC_SLOTS*STATES+:STATES], set_mask[0+:STATES]};
    end else begin : g_block
      wire eng_clear;
      wire eng_wr_en;
      wire [HK_ENG_FAM_W-1:0] eng_wr_family;
      wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
      wire [HK_K_W-1:0] eng_wr_data;
      wire eng_final;
      wire [HK_S_W-1:0] eng_thr;
      /* verilator lint_off UNUSEDSIGNAL */
      // The engine's mask above the kept states is zero after the order cap
      wire [HK_STATES-1:0] eng_mask;
      /* verilator lint_on UNUSEDSIGNAL */

      hk_lf_engine u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .reg_prep_start(reg_prep_start),
          .reg_prep_cfg  (eng_cfg),
          .reg_prep_kc   (reg_prep_kc),
          .reg_prep_kc_b (reg_prep_kc_b),
          .reg_prep_d    (eng_d),
          .reg_prep_band (eng_band),
          .reg_prep_a    (eng_a),
          .reg_prep_b    (eng_b),
          .lf_prep_busy  (lf_prep_busy),
          .lf_prep_done  (lf_prep_done),
          .lf_prep_error (lf_prep_error),
          .lf_prep_cause (lf_prep_cause),
          .eng_clear     (eng_clear),
          .eng_wr_en     (eng_wr_en),
          .eng_wr_family (eng_wr_family),
          .eng_wr_index  (eng_wr_index),
          .eng_wr_data   (eng_wr_data),
          .eng_final     (eng_final),
          .eng_thr       (eng_thr),
          .eng_mask      (eng_mask)
      );

      // Bank sets
      for (set = 0; set < 2; set = set + 1) begin : g_set
        hk_lf_cset_bank #(
            .RES(RES),
            .SET(set)
        ) u_set (
            .clk          (clk),
            .rst_n        (rst_n),
            .prep_set     (prep_set_q),
            .eng_clear    (eng_clear),
            .eng_wr_en    (eng_wr_en),
            .eng_wr_family(eng_wr_family),
            .eng_wr_index (eng_wr_index),
            .eng_wr_data  (eng_wr_data),
            .eng_final    (eng_final),
            .eng_thr      (eng_thr),
            .eng_mask     (eng_mask[STATES-1:0]),
            .cset_f       (cset_f[set*F_WORDS*HK_K_W+:F_WORDS*HK_K_W]),
            .cset_r       (cset_r[set*R_WORDS*HK_K_W+:R_WORDS*HK_K_W]),
            .cset_g       (cset_g[set*G_WORDS*HK_K_W+:G_WORDS*HK_K_W]),
            .cset_h       (cset_h[set*H_WORDS*HK_K_W+:H_WORDS*HK_K_W]),
            .cset_thr     (cset_thr[set*HK_S_W+:HK_S_W]),
            .cset_mask    (cset_mask[set*STATES+:STATES])
        );
      end

      // One-lane buses
      assign cset_fo = {FO_W{1'b0}};
      assign cset_go = {FO_W{1'b0}};
      assign cset_l  = {L_W{1'b0}};
      assign cset_lo = {LO_W{1'b0}};
      assign cset_z  = {Z_W{1'b0}};
      assign cset_ic = {IC_W{1'b0}};
    end
  endgenerate

endmodule
