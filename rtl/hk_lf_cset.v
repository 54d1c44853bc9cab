// Two constant sets in flops, written one word per cycle by the expansion engine
module hk_lf_cset (
    clk,
    rst_n,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_d,
    reg_prep_a,
    reg_prep_b,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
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

  localparam integer SET_WORDS = HK_STATES * HK_STATES;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire reg_prep_set;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [2*SET_WORDS*HK_K_W-1:0] cset_f;
  output wire [2*SET_WORDS*HK_K_W-1:0] cset_r;
  output wire [2*SET_WORDS*HK_K_W-1:0] cset_g;
  output wire [2*HK_HTAPS*HK_K_W-1:0] cset_h;
  output wire [2*HK_S_W-1:0] cset_thr;
  output wire [2*HK_STATES-1:0] cset_mask;

  wire eng_clear;
  wire eng_wr_en;
  wire [HK_ENG_FAM_W-1:0] eng_wr_family;
  wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
  wire [HK_K_W-1:0] eng_wr_data;
  wire eng_final;
  wire [HK_S_W-1:0] eng_thr;
  wire [HK_STATES-1:0] eng_mask;

  hk_lf_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .eng_clear     (eng_clear),
      .eng_wr_en     (eng_wr_en),
      .eng_wr_family (eng_wr_family),
      .eng_wr_index  (eng_wr_index),
      .eng_wr_data   (eng_wr_data),
      .eng_final     (eng_final),
      .eng_thr       (eng_thr),
      .eng_mask      (eng_mask)
  );

  // Target set, held for the whole preparation
  reg prep_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_set_q <= 1'b0;
    end else if (reg_prep_start && !lf_prep_busy) begin
      prep_set_q <= reg_prep_set;
    end
  end

  // Constant words
  genvar set;
  genvar index;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire set_clear;
      wire set_write;

      assign set_clear = eng_clear && prep_set_q == set;
      assign set_write = eng_wr_en && prep_set_q == set;

      for (index = 0; index < SET_WORDS; index = index + 1) begin : g_word
        reg [HK_K_W-1:0] f_q;
        reg [HK_K_W-1:0] r_q;
        reg [HK_K_W-1:0] g_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            f_q <= {HK_K_W{1'b0}};
            r_q <= {HK_K_W{1'b0}};
            g_q <= {HK_K_W{1'b0}};
          end else if (set_clear) begin
            f_q <= {HK_K_W{1'b0}};
            r_q <= {HK_K_W{1'b0}};
            g_q <= {HK_K_W{1'b0}};
          end else if (set_write && eng_wr_index == index) begin
            if (eng_wr_family == HK_ENG_FAM_F) f_q <= eng_wr_data;
            if (eng_wr_family == HK_ENG_FAM_R) r_q <= eng_wr_data;
            if (eng_wr_family == HK_ENG_FAM_G) g_q <= eng_wr_data;
          end
        end

        assign cset_f[(set*SET_WORDS+index)*HK_K_W+:HK_K_W] = f_q;
        assign cset_r[(set*SET_WORDS+index)*HK_K_W+:HK_K_W] = r_q;
        assign cset_g[(set*SET_WORDS+index)*HK_K_W+:HK_K_W] = g_q;
      end

      for (index = 0; index < HK_HTAPS; index = index + 1) begin : g_tap
        reg [HK_K_W-1:0] h_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            h_q <= {HK_K_W{1'b0}};
          end else if (set_clear) begin
            h_q <= {HK_K_W{1'b0}};
          end else if (set_write && eng_wr_family == HK_ENG_FAM_H && eng_wr_index == index) begin
            h_q <= eng_wr_data;
          end
        end

        assign cset_h[(set*HK_HTAPS+index)*HK_K_W+:HK_K_W] = h_q;
      end

      // Threshold and state mask
      reg [HK_S_W-1:0] thr_q;
      reg [HK_STATES-1:0] mask_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          thr_q  <= HK_ENG_THR_RESET;
          mask_q <= {HK_STATES{1'b0}};
        end else if (eng_final && prep_set_q == set) begin
          thr_q  <= eng_thr;
          mask_q <= eng_mask;
        end
      end

      assign cset_thr[set*HK_S_W+:HK_S_W] = thr_q;
      assign cset_mask[set*HK_STATES+:HK_STATES] = mask_q;
    end
  endgenerate

endmodule
