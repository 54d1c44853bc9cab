// One slot set of the one-lane constant sets, in flops. The slot engine clears
// the three sets of the bank being prepared and then writes one word per cycle
// by family, row and column to the set of its current slot. The first set of
// each bank also keeps that bank's state mask, so that every register of the
// slot sets sits in this module and is laid out with it.
module hk_lf_cset_slot (
    clk,
    rst_n,
    prep_set,
    osc_prep_ic1,
    osc_prep_ic2,
    eng_clear,
    eng_slot,
    eng_wr_en,
    eng_wr_family,
    eng_wr_row,
    eng_wr_col,
    eng_wr_data,
    eng_thr_en,
    eng_thr,
    eng_final,
    eng_mask,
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

  parameter integer RES = HK_RES;
  parameter integer BANK = 0;
  parameter integer SLOT = 0;

  // Words per family
  localparam integer STATES = 2 * RES;
  localparam integer COLS = STATES + HK_OSC_STATES;
  localparam integer F_WORDS = STATES * COLS;
  localparam integer R_WORDS = 2 * COLS;
  localparam integer G_WORDS = 4 * STATES;
  localparam integer H_WORDS = 6;

  input wire clk;
  input wire rst_n;
  input wire prep_set;
  input wire [HK_OSC_IC_W-1:0] osc_prep_ic1;
  input wire [HK_OSC_IC_W-1:0] osc_prep_ic2;
  input wire eng_clear;
  input wire [HK_OSC_SLOT_W-1:0] eng_slot;
  input wire eng_wr_en;
  input wire [HK_ENG_SFAM_W-1:0] eng_wr_family;
  input wire [HK_ENG_FIELD_W-1:0] eng_wr_row;
  input wire [HK_ENG_FIELD_W-1:0] eng_wr_col;
  input wire [HK_OSC_W-1:0] eng_wr_data;
  input wire eng_thr_en;
  input wire [HK_S_W-1:0] eng_thr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Mask inputs, read by the first set of a bank only
  input wire eng_final;
  input wire [STATES-1:0] eng_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [F_WORDS*HK_K_W-1:0] cset_f;
  output wire [R_WORDS*HK_K_W-1:0] cset_r;
  output wire [G_WORDS*HK_K_W-1:0] cset_g;
  output wire [H_WORDS*HK_K_W-1:0] cset_h;
  output wire [4*HK_OSC_W-1:0] cset_fo;
  output wire [4*HK_OSC_W-1:0] cset_go;
  output wire [STATES*HK_K_W-1:0] cset_l;
  output wire [2*HK_OSC_W-1:0] cset_lo;
  output wire [2*HK_K_W-1:0] cset_z;
  output wire [2*HK_OSC_IC_W-1:0] cset_ic;
  output wire [HK_S_W-1:0] cset_thr;
  output wire [STATES-1:0] cset_mask;

  // Word selects of the write port
  wire write_f;
  wire write_r;
  wire write_g;
  wire write_h;
  wire write_l;
  wire write_z;
  wire [HK_K_W-1:0] write_word;

  assign write_f = eng_wr_en && eng_wr_family == HK_ENG_SFAM_F;
  assign write_r = eng_wr_en && eng_wr_family == HK_ENG_SFAM_R;
  assign write_g = eng_wr_en && eng_wr_family == HK_ENG_SFAM_G;
  assign write_h = eng_wr_en && eng_wr_family == HK_ENG_SFAM_H;
  assign write_l = eng_wr_en && eng_wr_family == HK_ENG_SFAM_L;
  assign write_z = eng_wr_en && eng_wr_family == HK_ENG_SFAM_Z;
  assign write_word = eng_wr_data[HK_K_W-1:0];

  // Bank and slot selects
  wire bank_hit;
  wire set_clear;
  wire set_write;

  assign bank_hit  = prep_set == BANK[0];
  assign set_clear = eng_clear && bank_hit;
  assign set_write = bank_hit && eng_slot == SLOT[HK_OSC_SLOT_W-1:0];

  // F[i][l] of the loop rows at COLS i + l. The engine writes the
  // oscillator columns at 8 and 9, and the oscillator block goes to u_fo.
  hk_lf_eng_words #(
      .WORDS    (F_WORDS),
      .STRIDE   (COLS),
      .COL_SPLIT(STATES),
      .COL_JUMP (HK_STATES - STATES)
  ) u_f (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_f),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_f)
  );

  hk_lf_eng_words #(
      .WORDS(4),
      .WIDTH(HK_OSC_W),
      .STRIDE(2),
      .ROW_BASE(8),
      .COL_BASE(8)
  ) u_fo (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_f),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_fo)
  );

  hk_lf_eng_words #(
      .WORDS(4),
      .WIDTH(HK_OSC_W),
      .STRIDE(2),
      .COL_MAJOR(1),
      .ROW_BASE(8)
  ) u_go (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_g),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_go)
  );

  // R_k[l] at COLS k + l
  hk_lf_eng_words #(
      .WORDS    (R_WORDS),
      .STRIDE   (COLS),
      .COL_SPLIT(STATES),
      .COL_JUMP (HK_STATES - STATES)
  ) u_r (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_r),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_r)
  );

  // G_j[i] at 2 STATES v + STATES j + i, the column holding {v, j}
  hk_lf_eng_words #(
      .WORDS(G_WORDS),
      .STRIDE(STATES),
      .COL_MAJOR(1)
  ) u_g (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_g),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_g)
  );

  // h_t at 3v + t
  hk_lf_eng_words #(
      .WORDS (H_WORDS),
      .STRIDE(3)
  ) u_h (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_h),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_h)
  );

  // L[i] and Z_t
  hk_lf_eng_words #(
      .WORDS(STATES),
      .COL_MAJOR(1),
      .ROW_MATCH(0)
  ) u_l (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_l),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_l)
  );

  hk_lf_eng_words #(
      .WORDS(2),
      .WIDTH(HK_OSC_W),
      .COL_MAJOR(1),
      .COL_BASE(8),
      .ROW_MATCH(0)
  ) u_lo (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_l),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_lo)
  );

  hk_lf_eng_words #(
      .WORDS(2),
      .COL_MAJOR(1),
      .ROW_MATCH(0)
  ) u_z (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && write_z),
      .words_row(eng_wr_row),
      .words_col(eng_wr_col),
      .words_data(write_word),
      .words_q(cset_z)
  );

  // Initial conditions as written, taken when preparation starts
  reg [2*HK_OSC_IC_W-1:0] ic_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_q <= {(2 * HK_OSC_IC_W) {1'b0}};
    end else if (set_clear) begin
      ic_q <= {osc_prep_ic2, osc_prep_ic1};
    end
  end

  assign cset_ic = ic_q;

  // Threshold of the slot
  reg [HK_S_W-1:0] thr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_q <= HK_ENG_THR_RESET;
    end else if (set_write && eng_thr_en) begin
      thr_q <= eng_thr;
    end
  end

  assign cset_thr = thr_q;

  // State mask of the bank
  generate
    if (SLOT == 0) begin : g_mask
      reg [STATES-1:0] mask_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {STATES{1'b0}};
        end else if (eng_final && bank_hit) begin
          mask_q <= eng_mask;
        end
      end

      assign cset_mask = mask_q;
    end else begin : g_no_mask
      assign cset_mask = {STATES{1'b0}};
    end
  endgenerate

endmodule
