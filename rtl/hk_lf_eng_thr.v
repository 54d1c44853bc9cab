// Row sums of absolute constant values and the threshold search.
// Every word on the engine write port adds its absolute value to the row sum it
// belongs to. After the last word we take the row maxima, then test s = e + 8
// from 0 to 13 with both sides scaled by 2^8 and keep the largest s that passes,
// with a flag when the G sum exceeds the THR of that s.
// The input terms count three times the G and h sums, because |x - y| reaches 3.
// At one lane the oscillator columns of F and R join the G and h sums, and G and h
// take the larger of the running and the stopped variant, so the maxima run over
// sixteen G rows (eight running, eight stopped).
module hk_lf_eng_thr (
    clk,
    rst_n,
    thr_clear,
    thr_start,
    eng_wr_en,
    eng_wr_family,
    eng_wr_index,
    eng_wr_row,
    eng_wr_col,
    eng_wr_data,
    thr_done,
    thr_found,
    thr_sg_over,
    eng_thr
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;

  localparam integer FAM_W = LANES == 1 ? HK_ENG_SFAM_W : HK_ENG_FAM_W;
  localparam integer DATA_W = LANES == 1 ? HK_OSC_W : HK_K_W;
  localparam integer ROW_W = 3;
  localparam integer MAX_ROW_W = LANES == 1 ? ROW_W + 1 : ROW_W;
  localparam [MAX_ROW_W-1:0] ROW_LAST = {MAX_ROW_W{1'b1}};
  localparam [HK_ENG_S_W-1:0] SEARCH_END = HK_ENG_S_MAX + 4'd1;

  localparam [1:0] THR_IDLE = 2'd0;
  localparam [1:0] THR_MAX = 2'd1;
  localparam [1:0] THR_SEARCH = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire thr_clear;
  input wire thr_start;
  input wire eng_wr_en;
  input wire [FAM_W-1:0] eng_wr_family;
  /* verilator lint_off UNUSEDSIGNAL */
  // Four lanes address a word by index, one lane by row and column, and only
  // the low K_W bits of a word enter the sums
  input wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
  input wire [HK_ENG_FIELD_W-1:0] eng_wr_row;
  input wire [HK_ENG_FIELD_W-1:0] eng_wr_col;
  input wire [DATA_W-1:0] eng_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg thr_done;
  output reg thr_found;
  output reg thr_sg_over;
  output wire [HK_S_W-1:0] eng_thr;

  reg [1:0] thr_state;
  reg [MAX_ROW_W-1:0] max_row;
  reg [HK_ENG_S_W-1:0] search_count;

  // Absolute values, one register stage after the write port
  wire word_sign;
  wire [HK_ENG_ABS_W-1:0] abs_term;
  wire [HK_STATES-1:0] add_f;
  wire [HK_STATES-1:0] add_r;
  wire [HK_STATES-1:0] add_g;
  wire add_h;

  assign word_sign = eng_wr_data[HK_K_W-1];
  assign abs_term = {{(HK_ENG_ABS_W - HK_K_W) {1'b0}}, eng_wr_data[HK_K_W-1:0] ^ {HK_K_W{word_sign}}} +
      {{(HK_ENG_ABS_W - 1) {1'b0}}, word_sign};

  reg [HK_ENG_ABS_W-1:0] abs_s7;
  reg [HK_STATES-1:0] add_f_s7;
  reg [HK_STATES-1:0] add_r_s7;
  reg [HK_STATES-1:0] add_g_s7;
  reg add_h_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_s7   <= {HK_ENG_ABS_W{1'b0}};
      add_f_s7 <= {HK_STATES{1'b0}};
      add_r_s7 <= {HK_STATES{1'b0}};
      add_g_s7 <= {HK_STATES{1'b0}};
      add_h_s7 <= 1'b0;
    end else begin
      abs_s7   <= abs_term;
      add_f_s7 <= add_f;
      add_r_s7 <= add_r;
      add_g_s7 <= add_g;
      add_h_s7 <= add_h;
    end
  end

  // Row sums, with the slot-only sums of the one-lane sets below
  wire [HK_ENG_ABS_W-1:0] row_g;
  wire [HK_ENG_ABS_W-1:0] sum_h;

  reg [HK_STATES*HK_ENG_ABS_W-1:0] acc_f;
  reg [HK_STATES*HK_ENG_ABS_W-1:0] acc_r;
  reg [HK_STATES*HK_ENG_ABS_W-1:0] acc_g;
  reg [HK_ENG_ABS_W-1:0] acc_h;

  integer row;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_f <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_r <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_g <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_h <= {HK_ENG_ABS_W{1'b0}};
    end else if (thr_clear) begin
      acc_f <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_r <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_g <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
      acc_h <= {HK_ENG_ABS_W{1'b0}};
    end else begin
      for (row = 0; row < HK_STATES; row = row + 1) begin
        if (add_f_s7[row]) begin
          acc_f[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] <= acc_f[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] + abs_s7;
        end
        if (add_r_s7[row]) begin
          acc_r[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] <= acc_r[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] + abs_s7;
        end
        if (add_g_s7[row]) begin
          acc_g[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] <= acc_g[row*HK_ENG_ABS_W+:HK_ENG_ABS_W] + abs_s7;
        end
      end
      if (add_h_s7) begin
        acc_h <= acc_h + abs_s7;
      end
    end
  end

  // Row selects and the sums that feed the search
  generate
    if (LANES == 1) begin : g_slot
      wire [HK_STATES-1:0] row_hot;
      wire col_osc;
      wire row_loop;
      wire f_osc;
      wire [HK_STATES-1:0] add_gs;
      wire [1:0] add_ro;
      wire add_hs;

      // An oscillator column of F counts in both variants of its G row
      assign row_hot = {{(HK_STATES - 1) {1'b0}}, 1'b1} << eng_wr_row[ROW_W-1:0];
      assign col_osc = eng_wr_col >= HK_ENG_OSC_COL;
      assign row_loop = !eng_wr_row[ROW_W];
      assign f_osc = eng_wr_en && eng_wr_family == HK_ENG_SFAM_F && row_loop && col_osc;
      assign add_f = row_hot & {HK_STATES{eng_wr_en && eng_wr_family == HK_ENG_SFAM_F &&
          row_loop && !col_osc}};
      assign add_r = row_hot & {HK_STATES{eng_wr_en && eng_wr_family == HK_ENG_SFAM_R && !col_osc}};
      assign add_ro = row_hot[1:0] & {2{eng_wr_en && eng_wr_family == HK_ENG_SFAM_R && col_osc}};
      assign add_g = row_hot & {HK_STATES{f_osc || (eng_wr_en && eng_wr_family == HK_ENG_SFAM_G &&
          row_loop && !eng_wr_col[HK_ENG_COL_STOP])}};
      assign add_gs = row_hot & {HK_STATES{f_osc || (eng_wr_en && eng_wr_family == HK_ENG_SFAM_G &&
          row_loop && eng_wr_col[HK_ENG_COL_STOP])}};
      assign add_h = eng_wr_en && eng_wr_family == HK_ENG_SFAM_H && !eng_wr_row[0];
      assign add_hs = eng_wr_en && eng_wr_family == HK_ENG_SFAM_H && eng_wr_row[0];

      reg [HK_STATES-1:0] add_gs_s7;
      reg [1:0] add_ro_s7;
      reg add_hs_s7;
      reg [HK_STATES*HK_ENG_ABS_W-1:0] acc_gs;
      reg [2*HK_ENG_ABS_W-1:0] acc_ro;
      reg [HK_ENG_ABS_W-1:0] acc_hs;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          add_gs_s7 <= {HK_STATES{1'b0}};
          add_ro_s7 <= 2'b00;
          add_hs_s7 <= 1'b0;
        end else begin
          add_gs_s7 <= add_gs;
          add_ro_s7 <= add_ro;
          add_hs_s7 <= add_hs;
        end
      end

      integer slot_row;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_gs <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
          acc_ro <= {(2 * HK_ENG_ABS_W) {1'b0}};
          acc_hs <= {HK_ENG_ABS_W{1'b0}};
        end else if (thr_clear) begin
          acc_gs <= {(HK_STATES * HK_ENG_ABS_W) {1'b0}};
          acc_ro <= {(2 * HK_ENG_ABS_W) {1'b0}};
          acc_hs <= {HK_ENG_ABS_W{1'b0}};
        end else begin
          for (slot_row = 0; slot_row < HK_STATES; slot_row = slot_row + 1) begin
            if (add_gs_s7[slot_row]) begin
              acc_gs[slot_row*HK_ENG_ABS_W+:HK_ENG_ABS_W] <=
                  acc_gs[slot_row*HK_ENG_ABS_W+:HK_ENG_ABS_W] + abs_s7;
            end
          end
          if (add_ro_s7[0]) acc_ro[0+:HK_ENG_ABS_W] <= acc_ro[0+:HK_ENG_ABS_W] + abs_s7;
          if (add_ro_s7[1]) begin
            acc_ro[HK_ENG_ABS_W+:HK_ENG_ABS_W] <= acc_ro[HK_ENG_ABS_W+:HK_ENG_ABS_W] + abs_s7;
          end
          if (add_hs_s7) acc_hs <= acc_hs + abs_s7;
        end
      end

      // Rows 8 to 15 of the maxima are the stopped variant
      assign row_g = max_row[ROW_W] ? acc_gs[max_row[ROW_W-1:0]*HK_ENG_ABS_W+:HK_ENG_ABS_W] :
          acc_g[max_row[ROW_W-1:0]*HK_ENG_ABS_W+:HK_ENG_ABS_W];

      // The larger h sum plus the larger oscillator R sum, registered because the
      // maxima take sixteen cycles after the sums have settled
      wire [HK_ENG_ABS_W-1:0] ro_0;
      wire [HK_ENG_ABS_W-1:0] ro_1;
      reg  [HK_ENG_ABS_W-1:0] sum_h_q;

      assign ro_0 = acc_ro[0+:HK_ENG_ABS_W];
      assign ro_1 = acc_ro[HK_ENG_ABS_W+:HK_ENG_ABS_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_h_q <= {HK_ENG_ABS_W{1'b0}};
        end else begin
          sum_h_q <= (acc_h > acc_hs ? acc_h : acc_hs) + (ro_0 > ro_1 ? ro_0 : ro_1);
        end
      end

      assign sum_h = sum_h_q;
    end else begin : g_block
      wire [HK_STATES-1:0] row_hot;
      wire [HK_STATES-1:0] row_low_hot;

      assign row_hot = {{(HK_STATES - 1) {1'b0}}, 1'b1} << eng_wr_index[2*ROW_W-1:ROW_W];
      assign row_low_hot = {{(HK_STATES - 1) {1'b0}}, 1'b1} << eng_wr_index[ROW_W-1:0];
      assign add_f = row_hot & {HK_STATES{eng_wr_en && eng_wr_family == HK_ENG_FAM_F}};
      assign add_r = row_hot & {HK_STATES{eng_wr_en && eng_wr_family == HK_ENG_FAM_R}};
      assign add_g = row_low_hot & {HK_STATES{eng_wr_en && eng_wr_family == HK_ENG_FAM_G}};
      assign add_h = eng_wr_en && eng_wr_family == HK_ENG_FAM_H;
      assign row_g = acc_g[max_row*HK_ENG_ABS_W+:HK_ENG_ABS_W];
      assign sum_h = acc_h;
    end
  endgenerate

  // Threshold search on s = e + 8, both sides scaled by 2^8
  reg [HK_ENG_ABS_W-1:0] max_f;
  reg [HK_ENG_ABS_W-1:0] max_r;
  reg [HK_ENG_ABS_W-1:0] max_g;
  reg signed [HK_ENG_CMP_W-1:0] limit_f;
  reg signed [HK_ENG_CMP_W-1:0] limit_r;
  reg signed [HK_ENG_CMP_W-1:0] scaled_f;
  reg signed [HK_ENG_CMP_W-1:0] scaled_r;
  reg [HK_ENG_S_W-1:0] best_s;
  reg [HK_ENG_ABS_W-1:0] search_thr;

  wire [HK_ENG_ABS_W-1:0] row_f;
  wire [HK_ENG_ABS_W-1:0] row_r;
  wire [HK_ENG_S_W-1:0] search_s;
  wire search_pass;

  localparam integer PAD_W = HK_ENG_CMP_W - HK_ENG_ABS_W - 2;

  // Three times the G and h sums, registered while the maxima are taken so
  // that the limits need one subtraction only
  reg  [HK_ENG_ABS_W+1:0] triple_g;
  reg  [HK_ENG_ABS_W+1:0] triple_h;

  wire [HK_ENG_CMP_W-1:0] start_limit_f;
  wire [HK_ENG_CMP_W-1:0] start_limit_r;

  assign start_limit_f = HK_ENG_LIMIT_F - ({{PAD_W{1'b0}}, triple_g} << HK_ENG_SUM_SHIFT);
  assign start_limit_r = HK_ENG_LIMIT_R - ({{PAD_W{1'b0}}, triple_h} << HK_ENG_SUM_SHIFT);

  assign row_f = acc_f[max_row[ROW_W-1:0]*HK_ENG_ABS_W+:HK_ENG_ABS_W];
  assign row_r = acc_r[max_row[ROW_W-1:0]*HK_ENG_ABS_W+:HK_ENG_ABS_W];
  assign search_s = search_count - 1'b1;
  assign search_pass = scaled_f <= limit_f && scaled_r <= limit_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_f <= {HK_ENG_ABS_W{1'b0}};
      max_r <= {HK_ENG_ABS_W{1'b0}};
      max_g <= {HK_ENG_ABS_W{1'b0}};
      triple_g <= {(HK_ENG_ABS_W + 2) {1'b0}};
      triple_h <= {(HK_ENG_ABS_W + 2) {1'b0}};
      limit_f <= {HK_ENG_CMP_W{1'b0}};
      limit_r <= {HK_ENG_CMP_W{1'b0}};
      scaled_f <= {HK_ENG_CMP_W{1'b0}};
      scaled_r <= {HK_ENG_CMP_W{1'b0}};
      best_s <= {HK_ENG_S_W{1'b0}};
      search_thr <= {HK_ENG_ABS_W{1'b0}};
      thr_found <= 1'b0;
      thr_sg_over <= 1'b0;
    end else if (thr_clear) begin
      max_f <= {HK_ENG_ABS_W{1'b0}};
      max_r <= {HK_ENG_ABS_W{1'b0}};
      max_g <= {HK_ENG_ABS_W{1'b0}};
      triple_g <= {(HK_ENG_ABS_W + 2) {1'b0}};
      triple_h <= {(HK_ENG_ABS_W + 2) {1'b0}};
      best_s <= {HK_ENG_S_W{1'b0}};
      thr_found <= 1'b0;
      thr_sg_over <= 1'b0;
    end else if (thr_state == THR_MAX) begin
      if (row_f > max_f) max_f <= row_f;
      if (row_r > max_r) max_r <= row_r;
      if (row_g > max_g) begin
        max_g <= row_g;
        triple_g <= {1'b0, row_g, 1'b0} + {2'b00, row_g};
      end
      triple_h <= {1'b0, sum_h, 1'b0} + {2'b00, sum_h};
    end else if (thr_state == THR_SEARCH) begin
      if (search_count == {HK_ENG_S_W{1'b0}}) begin
        limit_f <= start_limit_f;
        limit_r <= start_limit_r;
        scaled_f <= $signed({{(PAD_W + 2) {1'b0}}, max_f});
        scaled_r <= $signed({{(PAD_W + 2) {1'b0}}, max_r});
        search_thr <= {{(HK_ENG_ABS_W - 1) {1'b0}}, 1'b1} << HK_ENG_THR_LSB;
      end else begin
        if (search_pass) begin
          best_s <= search_s;
          thr_found <= 1'b1;
          thr_sg_over <= max_g > search_thr;
        end
        scaled_f   <= scaled_f <<< 1;
        scaled_r   <= scaled_r <<< 1;
        search_thr <= search_thr << 1;
      end
    end
  end

  assign eng_thr = {{(HK_S_W - 1) {1'b0}}, 1'b1} << ({1'b0, best_s} + {1'b0, HK_ENG_THR_LSB});

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_state <= THR_IDLE;
      max_row <= {MAX_ROW_W{1'b0}};
      search_count <= {HK_ENG_S_W{1'b0}};
      thr_done <= 1'b0;
    end else begin
      thr_done <= 1'b0;
      case (thr_state)
        THR_IDLE: begin
          if (thr_start) begin
            thr_state <= THR_MAX;
            max_row   <= {MAX_ROW_W{1'b0}};
          end
        end

        THR_MAX: begin
          max_row <= max_row + 1'b1;
          if (max_row == ROW_LAST) begin
            thr_state <= THR_SEARCH;
            search_count <= {HK_ENG_S_W{1'b0}};
          end
        end

        default: begin
          search_count <= search_count + 1'b1;
          if (search_count == SEARCH_END) begin
            thr_state <= THR_IDLE;
            thr_done  <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
