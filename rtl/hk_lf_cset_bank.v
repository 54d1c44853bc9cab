// One bank set of the four-lane constant sets, in flops. The engine clears the
// set of the bank being prepared and then writes one word per cycle by family
// and index, row above column. The threshold and state mask are taken with the
// engine's final pulse, so that every register of the set sits in this module.
module hk_lf_cset_bank (
    clk,
    rst_n,
    prep_set,
    eng_clear,
    eng_wr_en,
    eng_wr_family,
    eng_wr_index,
    eng_wr_data,
    eng_final,
    eng_thr,
    eng_mask,
    cset_f,
    cset_r,
    cset_g,
    cset_h,
    cset_thr,
    cset_mask
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;
  parameter integer SET = 0;

  // Words per family
  localparam integer STATES = 2 * RES;
  localparam integer TAPS = 2 * HK_LANES;
  localparam integer F_WORDS = STATES * STATES;
  localparam integer R_WORDS = TAPS * STATES;
  localparam integer G_WORDS = TAPS * STATES;
  localparam integer H_WORDS = HK_HTAPS;

  // Engine index fields, row above column, eight columns
  localparam integer INDEX_HALF_W = HK_ENG_INDEX_W / 2;

  input wire clk;
  input wire rst_n;
  input wire prep_set;
  input wire eng_clear;
  input wire eng_wr_en;
  input wire [HK_ENG_FAM_W-1:0] eng_wr_family;
  input wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
  input wire [HK_K_W-1:0] eng_wr_data;
  input wire eng_final;
  input wire [HK_S_W-1:0] eng_thr;
  input wire [STATES-1:0] eng_mask;
  output wire [F_WORDS*HK_K_W-1:0] cset_f;
  output wire [R_WORDS*HK_K_W-1:0] cset_r;
  output wire [G_WORDS*HK_K_W-1:0] cset_g;
  output wire [H_WORDS*HK_K_W-1:0] cset_h;
  output wire [HK_S_W-1:0] cset_thr;
  output wire [STATES-1:0] cset_mask;

  // Bank select and write port
  wire set_hit;
  wire set_clear;
  wire set_write;
  wire [INDEX_HALF_W-1:0] wr_row;
  wire [INDEX_HALF_W-1:0] wr_col;

  assign set_hit = prep_set == SET[0];
  assign set_clear = eng_clear && set_hit;
  assign set_write = eng_wr_en && set_hit;
  assign wr_row = eng_wr_index[HK_ENG_INDEX_W-1:INDEX_HALF_W];
  assign wr_col = eng_wr_index[INDEX_HALF_W-1:0];

  // Families F, R and G row by row
  hk_lf_eng_words #(
      .WORDS  (F_WORDS),
      .FIELD_W(INDEX_HALF_W),
      .STRIDE (STATES)
  ) u_f (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && eng_wr_family == HK_ENG_FAM_F),
      .words_row(wr_row),
      .words_col(wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_f)
  );

  hk_lf_eng_words #(
      .WORDS  (R_WORDS),
      .FIELD_W(INDEX_HALF_W),
      .STRIDE (STATES)
  ) u_r (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && eng_wr_family == HK_ENG_FAM_R),
      .words_row(wr_row),
      .words_col(wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_r)
  );

  hk_lf_eng_words #(
      .WORDS  (G_WORDS),
      .FIELD_W(INDEX_HALF_W),
      .STRIDE (STATES)
  ) u_g (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && eng_wr_family == HK_ENG_FAM_G),
      .words_row(wr_row),
      .words_col(wr_col),
      .words_data(eng_wr_data),
      .words_q(cset_g)
  );

  // h_t on the whole index
  hk_lf_eng_words #(
      .WORDS(H_WORDS),
      .FIELD_W(HK_ENG_INDEX_W),
      .COL_MAJOR(1),
      .ROW_MATCH(0)
  ) u_h (
      .clk(clk),
      .rst_n(rst_n),
      .words_clear(set_clear),
      .words_write(set_write && eng_wr_family == HK_ENG_FAM_H),
      .words_row({HK_ENG_INDEX_W{1'b0}}),
      .words_col(eng_wr_index),
      .words_data(eng_wr_data),
      .words_q(cset_h)
  );

  // Threshold and state mask
  reg [HK_S_W-1:0] thr_q;
  reg [STATES-1:0] mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_q  <= HK_ENG_THR_RESET;
      mask_q <= {STATES{1'b0}};
    end else if (eng_final && set_hit) begin
      thr_q  <= eng_thr;
      mask_q <= eng_mask;
    end
  end

  assign cset_thr  = thr_q;
  assign cset_mask = mask_q;

endmodule
