// One family of constant words in flops, cleared at the start of a preparation
// and written from the engine write port by row and column.
// Word i sits at row i / STRIDE and column i % STRIDE, or transposed with
// COL_MAJOR, both offset by ROW_BASE and COL_BASE. Without ROW_MATCH the row is
// not compared, which the column-only families use. Columns from COL_SPLIT up
// sit COL_JUMP further on the write port, which a reduced one-lane set uses to
// reach the oscillator columns of the full-size engine.
module hk_lf_eng_words (
    clk,
    rst_n,
    words_clear,
    words_write,
    words_row,
    words_col,
    words_data,
    words_q
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer WORDS = 1;
  parameter integer WIDTH = HK_K_W;
  parameter integer FIELD_W = HK_ENG_FIELD_W;
  parameter integer STRIDE = 1;
  parameter integer COL_MAJOR = 0;
  parameter integer ROW_BASE = 0;
  parameter integer COL_BASE = 0;
  parameter integer ROW_MATCH = 1;
  parameter integer COL_SPLIT = 1 << 16;
  parameter integer COL_JUMP = 0;

  input wire clk;
  input wire rst_n;
  input wire words_clear;
  input wire words_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // Not read without ROW_MATCH
  input wire [FIELD_W-1:0] words_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FIELD_W-1:0] words_col;
  input wire [WIDTH-1:0] words_data;
  output wire [WORDS*WIDTH-1:0] words_q;

  genvar index;
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : g_word
      localparam integer ROW = ROW_BASE + (COL_MAJOR != 0 ? index % STRIDE : index / STRIDE);
      localparam integer WORD_COL = COL_BASE + (COL_MAJOR != 0 ? index / STRIDE : index % STRIDE);
      localparam integer COL = WORD_COL >= COL_SPLIT ? WORD_COL + COL_JUMP : WORD_COL;

      wire row_hit;
      wire word_write;
      reg [WIDTH-1:0] word_q;

      assign row_hit = ROW_MATCH == 0 || words_row == ROW[FIELD_W-1:0];
      assign word_write = words_write && row_hit && words_col == COL[FIELD_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= {WIDTH{1'b0}};
        end else if (words_clear) begin
          word_q <= {WIDTH{1'b0}};
        end else if (word_write) begin
          word_q <= words_data;
        end
      end

      assign words_q[index*WIDTH+:WIDTH] = word_q;
    end
  endgenerate

endmodule
