// Two coefficient banks with the inactive bank presented to preparation
module hk_reg_bank (
    clk,
    rst_n,
    bank_wr_en,
    bank_wr_sel,
    bank_wr_index,
    bank_wr_data,
    bank_rd_sel,
    bank_rd_index,
    bank_rd_data,
    bank_prep_sel,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b
);

  // Shared tables, most entries are for other units
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Second center words and band bits, cleared in OSC1
  parameter [0:0] DUAL_BAND = 1'b1;

  // Index bit 4 is address bit 7, which picks the second center words
  localparam integer INDEX_W = 5;
  localparam integer WORDS = DUAL_BAND ? HK_BANK_WORDS_DUAL : HK_BANK_REGS;
  localparam [HK_DATA_W-1:0] D_MASK = DUAL_BAND ? HK_BANK_D_MASK_DUAL : HK_BANK_WORD_MASK;

  input wire clk;
  input wire rst_n;
  input wire bank_wr_en;
  input wire bank_wr_sel;
  input wire [INDEX_W-1:0] bank_wr_index;
  input wire [HK_DATA_W-1:0] bank_wr_data;
  input wire bank_rd_sel;
  input wire [INDEX_W-1:0] bank_rd_index;
  output reg [HK_DATA_W-1:0] bank_rd_data;
  input wire bank_prep_sel;
  output wire [HK_DATA_W-1:0] reg_prep_cfg;
  output wire [2*HK_CSD_W-1:0] reg_prep_kc;
  output wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  output wire [HK_RES-1:0] reg_prep_band;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;

  // Storage index of an address index
  function automatic [INDEX_W-1:0] word_of;
    input [INDEX_W-1:0] addr_index;
    begin
      if (!addr_index[INDEX_W-1]) word_of = addr_index;
      else if (addr_index[0]) word_of = HK_BANK_KC3[INDEX_W-1:0];
      else word_of = HK_BANK_KC2[INDEX_W-1:0];
    end
  endfunction

  wire [INDEX_W-1:0] wr_word = word_of(bank_wr_index);
  wire [INDEX_W-1:0] rd_word = word_of(bank_rd_index);

  // Word storage, bank b word i at flat index WORDS * b + i
  wire [2*WORDS*HK_DATA_W-1:0] bank_words;

  genvar bank;
  genvar index;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      for (index = 0; index < WORDS; index = index + 1) begin : g_word
        localparam [HK_DATA_W-1:0] MASK = (index == HK_BANK_CFG) ? HK_BANK_CFG_MASK :
            (index >= HK_BANK_D0 && index < HK_BANK_A0) ? D_MASK : HK_BANK_WORD_MASK;
        reg [HK_DATA_W-1:0] word_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= {HK_DATA_W{1'b0}};
          end else if (bank_wr_en && bank_wr_sel == bank && wr_word == index) begin
            word_q <= bank_wr_data & MASK;
          end
        end

        assign bank_words[(bank*WORDS+index)*HK_DATA_W+:HK_DATA_W] = word_q;
      end
    end
  endgenerate

  // Read port
  integer word;
  always @(*) begin
    bank_rd_data = {HK_DATA_W{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if ({27'd0, rd_word} == word) begin
        bank_rd_data = bank_words[(bank_rd_sel*WORDS+word)*HK_DATA_W+:HK_DATA_W];
      end
    end
  end

  // Inactive bank to preparation
  /* verilator lint_off UNUSEDSIGNAL */
  // Coefficient words keep only their low CSD_W bits and the band bits
  wire [WORDS*HK_DATA_W-1:0] prep_words;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prep_words = bank_prep_sel ? bank_words[WORDS*HK_DATA_W+:WORDS*HK_DATA_W] :
      bank_words[0+:WORDS*HK_DATA_W];

  assign reg_prep_cfg = prep_words[HK_BANK_CFG*HK_DATA_W+:HK_DATA_W];

  genvar res;
  generate
    for (res = 0; res < 2; res = res + 1) begin : g_kc
      assign reg_prep_kc[res*HK_CSD_W+:HK_CSD_W] =
          prep_words[(HK_BANK_KC0+res)*HK_DATA_W+:HK_CSD_W];
      if (DUAL_BAND) begin : g_dual
        assign reg_prep_kc_b[res*HK_CSD_W+:HK_CSD_W] =
            prep_words[(HK_BANK_KC2+res)*HK_DATA_W+:HK_CSD_W];
      end else begin : g_single
        assign reg_prep_kc_b[res*HK_CSD_W+:HK_CSD_W] = {HK_CSD_W{1'b0}};
      end
    end
    for (res = 0; res < HK_RES; res = res + 1) begin : g_res
      assign reg_prep_d[res*HK_CSD_W+:HK_CSD_W] = prep_words[(HK_BANK_D0+res)*HK_DATA_W+:HK_CSD_W];
      assign reg_prep_band[res] = prep_words[(HK_BANK_D0+res)*HK_DATA_W+HK_BANK_D_BAND];
      assign reg_prep_a[res*HK_CSD_W+:HK_CSD_W] = prep_words[(HK_BANK_A0+res)*HK_DATA_W+:HK_CSD_W];
      assign reg_prep_b[res*HK_CSD_W+:HK_CSD_W] = prep_words[(HK_BANK_B0+res)*HK_DATA_W+:HK_CSD_W];
    end
  endgenerate

endmodule
