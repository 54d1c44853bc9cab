// Expansion engine: derives one constant set from the bank on reg_prep_*.
// We run the recursion on impulses in 48-bit words, one 15-cycle step per sample,
// and every cycle issue one pass (a resonator update, half of c' s, or a conversion
// to a 24-bit word) into hk_lf_eng_sum. Converted words leave one per cycle on the
// write port, where hk_lf_eng_thr also picks them up for the threshold.
module hk_lf_engine (
    clk,
    rst_n,
    reg_prep_start,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_d,
    reg_prep_a,
    reg_prep_b,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    eng_clear,
    eng_wr_en,
    eng_wr_family,
    eng_wr_index,
    eng_wr_data,
    eng_final,
    eng_thr,
    eng_mask
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output reg lf_prep_busy;
  output reg lf_prep_done;
  output reg lf_prep_error;
  output reg eng_clear;
  output wire eng_wr_en;
  output wire [HK_ENG_FAM_W-1:0] eng_wr_family;
  output wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
  output wire [HK_K_W-1:0] eng_wr_data;
  output wire eng_final;
  output wire [HK_S_W-1:0] eng_thr;
  output wire [HK_STATES-1:0] eng_mask;

  // Controller states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_THR = 3'd3;
  localparam [2:0] ST_FINAL = 3'd4;

  // Step schedule, by phase of the decision
  localparam [HK_ENG_PHASE_W-1:0] PH_OUT_LOW = 4'd0;
  localparam [HK_ENG_PHASE_W-1:0] PH_STATE_FIRST = 4'd1;
  localparam [HK_ENG_PHASE_W-1:0] PH_STATE_LAST = 4'd4;
  localparam [HK_ENG_PHASE_W-1:0] PH_CONV_EARLY = 4'd5;
  localparam [HK_ENG_PHASE_W-1:0] PH_OUT_HIGH = 4'd7;
  localparam [HK_ENG_PHASE_W-1:0] PH_CONV_LATE = 4'd8;
  localparam [HK_ENG_PHASE_W-1:0] PH_CONV_OUT = 4'd14;
  localparam [HK_ENG_PHASE_W-1:0] PH_END = HK_ENG_PHASE_LAST;

  // The low half of c' s leaves hk_lf_eng_sum exactly in PH_OUT_HIGH and the high
  // half exactly in PH_CONV_OUT, so both are taken from the sum port without a
  // holding register. Moving a phase or HK_ENG_LAT breaks this.

  // Slots of a state pass after the nine digit terms
  localparam integer SLOT_Q = 3 * HK_ENG_DIGITS;
  localparam integer SLOT_CHAIN = SLOT_Q + 1;

  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_END = HK_ENG_LAT + 4'd1;

  // Bank fields
  wire [HK_ENG_CFG_ORDER_W-1:0] order_code;
  wire [HK_ENG_RUN_W-1:0] state_count;
  wire [HK_RES-1:0] res_active;
  wire [HK_STATES-1:0] state_mask;

  assign order_code  = reg_prep_cfg[HK_ENG_CFG_ORDER_W-1:0];
  assign state_count = {{(HK_ENG_RUN_W - HK_ENG_CFG_ORDER_W - 1) {1'b0}}, order_code, 1'b0} + 4'd2;

  assign res_active  = ~({HK_RES{1'b1}} << ({1'b0, order_code} + 3'd1));

  genvar res_index;
  generate
    for (res_index = 0; res_index < HK_RES; res_index = res_index + 1) begin : g_active
      assign state_mask[2*res_index]   = res_active[res_index];
      assign state_mask[2*res_index+1] = res_active[res_index];
    end
  endgenerate

  function [HK_ENG_SIGMA_W-1:0] sigma_of;
    input [31:0] cfg;
    input [1:0] resonator;
    begin
      sigma_of = {
        cfg[HK_ENG_CFG_SIGMA_HIGH+{30'd0, resonator}],
        cfg[HK_ENG_CFG_SIGMA_LSB+resonator*HK_SIGMA_W+:HK_SIGMA_W]
      };
    end
  endfunction

  // Position p weighs 2^(1-p), so the shift is p - 1 and negative shifts go left
  function [HK_ENG_SHIFT_W-1:0] digit_shift;
    input [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      digit_shift = position - 1'b1;
    end
  endfunction

  // Nonzero digit at a position below HK_ENG_POS_MIN
  function digit_reserved;
    input [HK_ENG_DIGIT_W-1:0] digit_field;
    reg signed [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      position = digit_field[HK_ENG_DIGIT_POS_W-1:0];
      digit_reserved = digit_field[HK_ENG_DIGIT_NZ] && position < HK_ENG_POS_MIN;
    end
  endfunction

  function word_reserved;
    input [HK_CSD_W-1:0] word;
    integer index;
    begin
      word_reserved = 1'b0;
      for (index = 0; index < HK_ENG_DIGITS; index = index + 1) begin
        word_reserved = word_reserved | digit_reserved(word[index*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W]);
      end
    end
  endfunction

  // Bank format errors, checked once at the request
  reg bank_invalid;

  integer check_res;
  always @(*) begin
    bank_invalid = word_reserved(reg_prep_kc[0+:HK_CSD_W]) |
        word_reserved(reg_prep_kc[HK_CSD_W+:HK_CSD_W]);
    for (check_res = 0; check_res < HK_RES; check_res = check_res + 1) begin
      if (res_active[check_res]) begin
        bank_invalid = bank_invalid | word_reserved(reg_prep_d[check_res*HK_CSD_W+:HK_CSD_W]) |
            word_reserved(reg_prep_a[check_res*HK_CSD_W+:HK_CSD_W]) |
            word_reserved(reg_prep_b[check_res*HK_CSD_W+:HK_CSD_W]);
      end
      if (check_res > 0 && res_active[check_res]) begin
        bank_invalid = bank_invalid |
            ({1'b0, sigma_of(reg_prep_cfg, check_res[1:0] - 2'd1)} >
             {1'b0, sigma_of(reg_prep_cfg, check_res[1:0])} + HK_ENG_STEP_DOWN_MAX);
      end
    end
  end

  // Controller registers
  reg [2:0] eng_state;
  reg [HK_ENG_RUN_W-1:0] run_index;
  reg [HK_ENG_STEP_W-1:0] step_index;
  reg [HK_ENG_PHASE_W-1:0] phase;
  reg [DRAIN_W-1:0] drain_count;
  reg thr_start;

  wire run_input;
  wire [HK_ENG_STEP_W-1:0] step_last;
  wire run_last;
  wire step_end;

  assign run_input = run_index == state_count;
  assign step_last = run_input ? HK_ENG_INPUT_STEP_LAST : HK_ENG_STATE_STEP_LAST;
  assign run_last  = run_input;
  assign step_end  = eng_state == ST_RUN && phase == PH_END;

  // Recorded words of this step
  wire rec_state;
  wire rec_out;

  assign rec_state = run_input ? step_index < HK_ENG_F_STEP : step_index == HK_ENG_F_STEP;
  assign rec_out   = run_input || step_index >= HK_ENG_F_STEP;

  // State vector, p_i and q_i of resonator i in slot i-1
  reg [HK_RES*HK_ENG_W-1:0] state_p;
  reg [HK_RES*HK_ENG_W-1:0] state_q;
  reg [HK_RES*HK_ENG_W-1:0] next_p;

  // Start vector of a run: e_l scaled by 2^32, or b for the input run
  reg [HK_RES*HK_ENG_W-1:0] init_p;
  reg [HK_RES*HK_ENG_W-1:0] init_q;
  wire [HK_ENG_RUN_W-1:0] init_run;

  assign init_run = step_end ? run_index + 1'b1 : {HK_ENG_RUN_W{1'b0}};

  integer init_res;
  always @(*) begin
    init_res = 0;
    init_p   = {(HK_RES * HK_ENG_W) {1'b0}};
    init_q   = {(HK_RES * HK_ENG_W) {1'b0}};
    if (init_run == state_count) begin
      init_p[HK_ENG_W-1:0] = {{(HK_ENG_W - 1) {1'b0}}, 1'b1} <<
          (HK_ENG_FRAC - {{(32 - HK_ENG_SIGMA_W) {1'b0}}, sigma_of(reg_prep_cfg, 2'd0)});
    end else begin
      for (init_res = 0; init_res < HK_RES; init_res = init_res + 1) begin
        if ({28'd0, init_run} == 2 * init_res) begin
          init_p[init_res*HK_ENG_W+:HK_ENG_W] = {{(HK_ENG_W - 1) {1'b0}}, 1'b1} << HK_ENG_FRAC;
        end
        if ({28'd0, init_run} == 2 * init_res + 1) begin
          init_q[init_res*HK_ENG_W+:HK_ENG_W] = {{(HK_ENG_W - 1) {1'b0}}, 1'b1} << HK_ENG_FRAC;
        end
      end
    end
  end

  // Pass results
  wire sum_valid;
  wire [HK_ENG_TAG_W-1:0] sum_tag;
  wire [HK_ENG_ACC_W-1:0] sum_value;
  wire sum_fits_wide;
  wire sum_fits_const;
  wire [HK_ENG_KIND_W-1:0] sum_kind;
  wire [HK_ENG_INDEX_W-1:0] sum_index;
  wire sum_conv;

  assign sum_kind  = sum_tag[HK_ENG_TAG_W-1:HK_ENG_INDEX_W];
  assign sum_index = sum_tag[HK_ENG_INDEX_W-1:0];
  assign sum_conv  = sum_valid && sum_kind[HK_ENG_KIND_W-1];

  // Pass issue
  reg issue_valid;
  reg [HK_ENG_KIND_W-1:0] issue_kind;
  reg [HK_ENG_INDEX_W-1:0] issue_index;
  reg [HK_ENG_SLOTS*HK_ENG_W-1:0] issue_src;
  reg [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] issue_shift;
  reg [HK_ENG_SLOTS-1:0] issue_neg;
  reg [HK_ENG_SLOTS-1:0] issue_en;
  reg [HK_ENG_ACC_W-1:0] issue_extra;
  reg issue_overflow;

  reg [1:0] res_sel;
  reg [1:0] res_prev;
  reg [2:0] entry_sel;
  reg [HK_CSD_W-1:0] coef_word;
  reg [HK_ENG_DIGIT_W-1:0] digit;
  reg [HK_ENG_W-1:0] entry_word;

  integer slot;
  integer half;
  integer side;
  integer res;
  always @(*) begin
    slot = 0;
    half = 0;
    side = 0;
    res = 0;
    issue_valid = 1'b0;
    issue_kind = HK_ENG_KIND_NONE;
    issue_index = {HK_ENG_INDEX_W{1'b0}};
    issue_src = {(HK_ENG_SLOTS * HK_ENG_W) {1'b0}};
    issue_shift = {(HK_ENG_SLOTS * HK_ENG_SHIFT_W) {1'b0}};
    issue_neg = {HK_ENG_SLOTS{1'b0}};
    issue_en = {HK_ENG_SLOTS{1'b0}};
    issue_extra = {HK_ENG_ACC_W{1'b0}};
    issue_overflow = 1'b0;
    res_sel = phase[1:0] - PH_STATE_FIRST[1:0];
    res_prev = res_sel - 2'd1;
    entry_sel = phase < PH_OUT_HIGH ? phase[2:0] - PH_CONV_EARLY[2:0] :
        phase[2:0] - (PH_CONV_LATE[2:0] - 3'd2);
    coef_word = {HK_CSD_W{1'b0}};
    digit = {HK_ENG_DIGIT_W{1'b0}};
    entry_word = entry_sel[0] ? state_q[entry_sel[2:1]*HK_ENG_W+:HK_ENG_W] :
        state_p[entry_sel[2:1]*HK_ENG_W+:HK_ENG_W];

    if (eng_state == ST_RUN) begin
      if (phase == PH_OUT_LOW || phase == PH_OUT_HIGH) begin
        // c' s over two resonators, A digits on p and B digits on q
        issue_valid = 1'b1;
        issue_kind = phase == PH_OUT_LOW ? HK_ENG_KIND_OUT_LOW : HK_ENG_KIND_OUT_HIGH;
        half = phase == PH_OUT_LOW ? 0 : 2;
        for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin
          res = half + slot / (2 * HK_ENG_DIGITS);
          side = (slot / HK_ENG_DIGITS) % 2;
          coef_word = side == 1 ? reg_prep_b[res*HK_CSD_W+:HK_CSD_W] :
              reg_prep_a[res*HK_CSD_W+:HK_CSD_W];
          digit = coef_word[(slot%HK_ENG_DIGITS)*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W];
          issue_src[slot*HK_ENG_W+:HK_ENG_W] = side == 1 ? state_q[res*HK_ENG_W+:HK_ENG_W] :
              state_p[res*HK_ENG_W+:HK_ENG_W];
          issue_shift[slot*HK_ENG_SHIFT_W+:HK_ENG_SHIFT_W] =
              digit_shift(digit[HK_ENG_DIGIT_POS_W-1:0]);
          issue_neg[slot] = digit[HK_ENG_DIGIT_NEG];
          issue_en[slot] = digit[HK_ENG_DIGIT_NZ];
        end
        if (phase == PH_OUT_HIGH) begin
          issue_extra = sum_value;
        end
      end else if (phase >= PH_STATE_FIRST && phase <= PH_STATE_LAST) begin
        // p' = -(K_c + D_i) p - q + rsh(p_(i-1), sigma_i - sigma_(i-1))
        issue_valid = 1'b1;
        issue_kind  = HK_ENG_KIND_STATE;
        issue_index = {{(HK_ENG_INDEX_W - 2) {1'b0}}, res_sel};
        for (slot = 0; slot < 3 * HK_ENG_DIGITS; slot = slot + 1) begin
          case (slot / HK_ENG_DIGITS)
            0: coef_word = reg_prep_kc[0+:HK_CSD_W];
            1: coef_word = reg_prep_kc[HK_CSD_W+:HK_CSD_W];
            default: coef_word = reg_prep_d[res_sel*HK_CSD_W+:HK_CSD_W];
          endcase
          digit = coef_word[(slot%HK_ENG_DIGITS)*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W];
          issue_src[slot*HK_ENG_W+:HK_ENG_W] = state_p[res_sel*HK_ENG_W+:HK_ENG_W];
          issue_shift[slot*HK_ENG_SHIFT_W+:HK_ENG_SHIFT_W] =
              digit_shift(digit[HK_ENG_DIGIT_POS_W-1:0]);
          issue_neg[slot] = ~digit[HK_ENG_DIGIT_NEG];
          issue_en[slot] = digit[HK_ENG_DIGIT_NZ] & res_active[res_sel];
        end
        issue_src[SLOT_Q*HK_ENG_W+:HK_ENG_W] = state_q[res_sel*HK_ENG_W+:HK_ENG_W];
        issue_neg[SLOT_Q] = 1'b1;
        issue_en[SLOT_Q] = res_active[res_sel];
        if (res_sel != 2'd0) begin
          issue_src[SLOT_CHAIN*HK_ENG_W+:HK_ENG_W] = state_p[res_prev*HK_ENG_W+:HK_ENG_W];
          issue_shift[SLOT_CHAIN*HK_ENG_SHIFT_W+:HK_ENG_SHIFT_W] =
              {1'b0, sigma_of(reg_prep_cfg, res_sel)} - {1'b0, sigma_of(reg_prep_cfg, res_prev)};
          issue_en[SLOT_CHAIN] = res_active[res_sel];
        end
      end else if (phase == PH_CONV_OUT) begin
        // c' s of this step to a constant word
        issue_valid = rec_out;
        issue_kind = run_input ? HK_ENG_KIND_CONV_H : HK_ENG_KIND_CONV_R;
        issue_index = run_input ? {{(HK_ENG_INDEX_W - HK_ENG_STEP_W) {1'b0}}, step_index} :
            {step_index[2:0], run_index[2:0]};
        issue_src[HK_ENG_W-1:0] = sum_value[HK_ENG_W-1:0];
        issue_shift[HK_ENG_SHIFT_W-1:0] = HK_ENG_CONST_SHIFT;
        issue_en[0] = 1'b1;
        issue_overflow = rec_out && !sum_fits_wide;
      end else if (phase != PH_END) begin
        // State entries to constant words
        issue_valid = rec_state && {1'b0, entry_sel} < state_count;
        issue_kind = run_input ? HK_ENG_KIND_CONV_G : HK_ENG_KIND_CONV_F;
        issue_index = run_input ? {~step_index[2:0], entry_sel} : {entry_sel, run_index[2:0]};
        issue_src[HK_ENG_W-1:0] = entry_word;
        issue_shift[HK_ENG_SHIFT_W-1:0] = HK_ENG_CONST_SHIFT;
        issue_en[0] = 1'b1;
      end
    end
  end

  // Issue registers
  reg pass_valid_s0;
  reg [HK_ENG_TAG_W-1:0] pass_tag_s0;
  reg [HK_ENG_SLOTS*HK_ENG_W-1:0] pass_src_s0;
  reg [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] pass_shift_s0;
  reg [HK_ENG_SLOTS-1:0] pass_neg_s0;
  reg [HK_ENG_SLOTS-1:0] pass_en_s0;
  reg [HK_ENG_ACC_W-1:0] pass_extra_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s0 <= 1'b0;
      pass_tag_s0 <= {HK_ENG_TAG_W{1'b0}};
      pass_src_s0 <= {(HK_ENG_SLOTS * HK_ENG_W) {1'b0}};
      pass_shift_s0 <= {(HK_ENG_SLOTS * HK_ENG_SHIFT_W) {1'b0}};
      pass_neg_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_en_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_extra_s0 <= {HK_ENG_ACC_W{1'b0}};
    end else begin
      pass_valid_s0 <= issue_valid;
      pass_tag_s0 <= {issue_kind, issue_index};
      pass_src_s0 <= issue_src;
      pass_shift_s0 <= issue_shift;
      pass_neg_s0 <= issue_neg;
      pass_en_s0 <= issue_en & {HK_ENG_SLOTS{issue_valid}};
      pass_extra_s0 <= issue_extra;
    end
  end

  hk_lf_eng_sum u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_valid_s0 (pass_valid_s0),
      .pass_tag_s0   (pass_tag_s0),
      .pass_src_s0   (pass_src_s0),
      .pass_shift_s0 (pass_shift_s0),
      .pass_neg_s0   (pass_neg_s0),
      .pass_en_s0    (pass_en_s0),
      .pass_dbl_s0   ({HK_ENG_SLOTS{1'b0}}),
      .pass_extra_s0 (pass_extra_s0),
      .sum_valid     (sum_valid),
      .sum_tag       (sum_tag),
      .sum_value     (sum_value),
      .sum_fits_wide (sum_fits_wide),
      .sum_fits_const(sum_fits_const)
  );

  // Error events. A state word past 48 bits only counts while later steps of
  // the run still read it, so the last step of a run is exempt.
  wire state_result;
  wire error_event;

  assign state_result = sum_valid && sum_kind == HK_ENG_KIND_STATE;
  assign error_event = issue_overflow || (sum_conv && !sum_fits_const) ||
      (state_result && !sum_fits_wide && step_index != step_last);

  // Write port
  assign eng_wr_en = sum_conv;
  assign eng_wr_family = sum_kind[HK_ENG_FAM_W-1:0];
  assign eng_wr_index = sum_index;
  assign eng_wr_data = sum_value[HK_K_W-1:0];

  // Row sums and threshold
  wire thr_done;
  wire thr_found;

  hk_lf_eng_thr u_thr (
      .clk          (clk),
      .rst_n        (rst_n),
      .thr_clear    (eng_clear),
      .thr_start    (thr_start),
      .eng_wr_en    (eng_wr_en),
      .eng_wr_family(eng_wr_family),
      .eng_wr_index (eng_wr_index),
      .eng_wr_row   ({HK_ENG_FIELD_W{1'b0}}),
      .eng_wr_col   ({HK_ENG_FIELD_W{1'b0}}),
      .eng_wr_data  (eng_wr_data),
      .thr_done     (thr_done),
      .thr_found    (thr_found),
      .eng_thr      (eng_thr)
  );

  assign eng_final = eng_state == ST_FINAL;
  assign eng_mask  = state_mask;

  // Controller
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= ST_IDLE;
      run_index <= {HK_ENG_RUN_W{1'b0}};
      step_index <= {HK_ENG_STEP_W{1'b0}};
      phase <= {HK_ENG_PHASE_W{1'b0}};
      drain_count <= {DRAIN_W{1'b0}};
      thr_start <= 1'b0;
      lf_prep_busy <= 1'b0;
      lf_prep_done <= 1'b0;
      lf_prep_error <= 1'b0;
      eng_clear <= 1'b0;
    end else begin
      lf_prep_done <= 1'b0;
      eng_clear <= 1'b0;
      thr_start <= 1'b0;
      if (error_event) begin
        lf_prep_error <= 1'b1;
      end

      case (eng_state)
        ST_IDLE: begin
          if (reg_prep_start) begin
            eng_state <= ST_RUN;
            run_index <= {HK_ENG_RUN_W{1'b0}};
            step_index <= {HK_ENG_STEP_W{1'b0}};
            phase <= {HK_ENG_PHASE_W{1'b0}};
            lf_prep_busy <= 1'b1;
            lf_prep_error <= bank_invalid;
            eng_clear <= 1'b1;
          end
        end

        ST_RUN: begin
          if (phase != PH_END) begin
            phase <= phase + 1'b1;
          end else begin
            phase <= {HK_ENG_PHASE_W{1'b0}};
            if (step_index != step_last) begin
              step_index <= step_index + 1'b1;
            end else if (!run_last) begin
              step_index <= {HK_ENG_STEP_W{1'b0}};
              run_index  <= run_index + 1'b1;
            end else begin
              eng_state   <= ST_DRAIN;
              drain_count <= {DRAIN_W{1'b0}};
            end
          end
        end

        ST_DRAIN: begin
          drain_count <= drain_count + 1'b1;
          if (drain_count == DRAIN_END) begin
            eng_state <= ST_THR;
            thr_start <= 1'b1;
          end
        end

        ST_THR: begin
          if (thr_done) begin
            eng_state <= ST_FINAL;
          end
        end

        default: begin
          eng_state <= ST_IDLE;
          lf_prep_busy <= 1'b0;
          lf_prep_done <= 1'b1;
          if (!thr_found) begin
            lf_prep_error <= 1'b1;
          end
        end
      endcase
    end
  end

  // State vector update at the end of a step, or the start vector of the next run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_p <= {(HK_RES * HK_ENG_W) {1'b0}};
      state_q <= {(HK_RES * HK_ENG_W) {1'b0}};
      next_p  <= {(HK_RES * HK_ENG_W) {1'b0}};
    end else begin
      if (state_result) begin
        next_p[sum_index[1:0]*HK_ENG_W+:HK_ENG_W] <= sum_value[HK_ENG_W-1:0];
      end

      if ((eng_state == ST_IDLE && reg_prep_start) || (step_end && step_index == step_last)) begin
        state_p <= init_p;
        state_q <= init_q;
      end else if (step_end) begin
        state_p <= next_p;
        state_q <= state_p;
      end
    end
  end

endmodule
