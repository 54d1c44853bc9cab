// The one-lane expansion engine derives the three slot sets of a bank, one slot
// after the other. Each slot runs the impulses of the extended step (resonators,
// and o1 and o2 with the radix-4 digits of K1) through the pass datapath of
// hk_lf_eng_sum, 19 cycles a step, and converts the recorded words to 24 bits. The
// exact oscillator rows follow as sixteen passes that multiply by the K1 digits,
// then hk_lf_eng_thr finds the THR of the slot.
module hk_lf_eng_slot (
    clk,
    rst_n,
    reg_prep_start,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_d,
    reg_prep_a,
    reg_prep_b,
    osc_prep_k0,
    osc_prep_k1,
    osc_prep_ic1,
    osc_prep_ic2,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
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
    eng_mask
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KIND_W = HK_ENG_SKIND_W;
  localparam [HK_OSC_SLOT_W-1:0] SLOT_LAST = 2'd2;
  localparam integer TAG_W = KIND_W + 2 * HK_ENG_FIELD_W;
  localparam integer FW = HK_ENG_FIELD_W;
  localparam integer SIGMA_LSB = HK_ENG_CFG_SIGMA_LSB;
  localparam integer SIGMA_HIGH = HK_ENG_CFG_SIGMA_HIGH;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire [31:0] reg_prep_cfg;
  input wire [2*HK_CSD_W-1:0] reg_prep_kc;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  input wire [HK_OSC_SLOTS*HK_OSC_K0_W-1:0] osc_prep_k0;
  input wire [HK_OSC_SLOTS*HK_OSC_K1_W-1:0] osc_prep_k1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic1;
  input wire [HK_OSC_SLOTS*HK_OSC_IC_W-1:0] osc_prep_ic2;
  output reg lf_prep_busy;
  output reg lf_prep_done;
  output reg lf_prep_error;
  output reg eng_clear;
  output reg [HK_OSC_SLOT_W-1:0] eng_slot;
  output wire eng_wr_en;
  output wire [HK_ENG_SFAM_W-1:0] eng_wr_family;
  output wire [FW-1:0] eng_wr_row;
  output wire [FW-1:0] eng_wr_col;
  output wire [HK_OSC_W-1:0] eng_wr_data;
  output wire eng_thr_en;
  output wire [HK_S_W-1:0] eng_thr;
  output wire eng_final;
  output wire [HK_STATES-1:0] eng_mask;

  // Controller states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_ROWS = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_THR = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;

  // Runs of a slot
  localparam [1:0] RUN_STATE = 2'd0;
  localparam [1:0] RUN_INPUT = 2'd1;
  localparam [1:0] RUN_STOP = 2'd2;
  localparam [1:0] RUN_IC = 2'd3;

  // Pass kinds
  localparam [KIND_W-1:0] KIND_NONE = HK_ENG_SKIND_NONE;
  localparam [KIND_W-1:0] KIND_STATE = HK_ENG_SKIND_STATE;
  localparam [KIND_W-1:0] KIND_OUT = HK_ENG_SKIND_OUT;
  localparam [KIND_W-1:0] KIND_PART = HK_ENG_SKIND_PART;

  // Step schedule, by phase. The o1 passes start the step because their second
  // half takes the first half's sum from the sum port exactly HK_ENG_LAT later,
  // as does the upper half of c' s.
  localparam [HK_ENG_SPHASE_W-1:0] PH_OSC_A = 5'd0;
  localparam [HK_ENG_SPHASE_W-1:0] PH_OSC_A2 = 5'd1;
  localparam [HK_ENG_SPHASE_W-1:0] PH_OUT_LOW = 5'd2;
  localparam [HK_ENG_SPHASE_W-1:0] PH_STATE_FIRST = 5'd3;
  localparam [HK_ENG_SPHASE_W-1:0] PH_STATE_LAST = 5'd6;
  localparam [HK_ENG_SPHASE_W-1:0] PH_OSC_B = 5'd7;
  localparam [HK_ENG_SPHASE_W-1:0] PH_OSC_B2 = 5'd8;
  localparam [HK_ENG_SPHASE_W-1:0] PH_OUT_HIGH = 5'd9;
  localparam [HK_ENG_SPHASE_W-1:0] PH_CONV_FIRST = 5'd10;
  localparam [HK_ENG_SPHASE_W-1:0] PH_CONV_OUT = 5'd16;
  localparam [HK_ENG_SPHASE_W-1:0] PH_END = HK_ENG_SPHASE_LAST;

  // Oscillator row passes
  localparam integer ROWS_W = 4;
  localparam [ROWS_W-1:0] ROWS_LAST = 4'd15;

  // State pass slots after the nine digit terms
  localparam integer SLOT_Q = 3 * HK_ENG_DIGITS;
  localparam integer SLOT_CHAIN = SLOT_Q + 1;

  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_END = HK_ENG_LAT + 4'd1;

  localparam integer W = HK_ENG_W;
  localparam integer SW = HK_ENG_SHIFT_W;
  localparam integer ACC_W = HK_ENG_ACC_W;

  // Bank fields
  wire [HK_ENG_CFG_ORDER_W-1:0] order_code;
  wire [FW-1:0] state_count;
  wire [HK_RES-1:0] res_active;
  wire [HK_STATES-1:0] state_mask;

  assign order_code  = reg_prep_cfg[HK_ENG_CFG_ORDER_W-1:0];
  assign state_count = {{(FW - HK_ENG_CFG_ORDER_W - 1) {1'b0}}, order_code, 1'b0} + 4'd2;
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
      case (resonator)
        2'd0: sigma_of = {cfg[SIGMA_HIGH], cfg[SIGMA_LSB+:HK_SIGMA_W]};
        2'd1: sigma_of = {cfg[SIGMA_HIGH+1], cfg[SIGMA_LSB+HK_SIGMA_W+:HK_SIGMA_W]};
        2'd2: sigma_of = {cfg[SIGMA_HIGH+2], cfg[SIGMA_LSB+2*HK_SIGMA_W+:HK_SIGMA_W]};
        default: sigma_of = {cfg[SIGMA_HIGH+3], cfg[SIGMA_LSB+3*HK_SIGMA_W+:HK_SIGMA_W]};
      endcase
    end
  endfunction

  // Word of one resonator, for the state and the coefficient buses
  function [W-1:0] state_of;
    input [HK_RES*W-1:0] words;
    input [1:0] resonator;
    begin
      case (resonator)
        2'd0: state_of = words[0+:W];
        2'd1: state_of = words[W+:W];
        2'd2: state_of = words[2*W+:W];
        default: state_of = words[3*W+:W];
      endcase
    end
  endfunction

  function [HK_CSD_W-1:0] coef_of;
    input [HK_RES*HK_CSD_W-1:0] words;
    input [1:0] resonator;
    begin
      case (resonator)
        2'd0: coef_of = words[0+:HK_CSD_W];
        2'd1: coef_of = words[HK_CSD_W+:HK_CSD_W];
        2'd2: coef_of = words[2*HK_CSD_W+:HK_CSD_W];
        default: coef_of = words[3*HK_CSD_W+:HK_CSD_W];
      endcase
    end
  endfunction

  // Position p weighs 2^(1-p), so the shift is p - 1 and negative shifts go left
  function [SW-1:0] digit_shift;
    input [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      digit_shift = position - 1'b1;
    end
  endfunction

  function word_reserved;
    input [HK_CSD_W-1:0] word;
    integer index;
    reg signed [HK_ENG_DIGIT_POS_W-1:0] position;
    begin
      word_reserved = 1'b0;
      for (index = 0; index < HK_ENG_DIGITS; index = index + 1) begin
        position = word[index*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_POS_W];
        word_reserved = word_reserved |
            (word[index*HK_ENG_DIGIT_W+HK_ENG_DIGIT_NZ] && position < HK_ENG_POS_MIN);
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

  // Slot words of the slot being prepared, sign-extended to the engine word
  reg [HK_OSC_K1_W-1:0] slot_k1;
  wire [W-1:0] slot_k1_word;
  wire [W-1:0] slot_k0_word;
  wire [W-1:0] slot_ic1_word;
  wire [W-1:0] slot_ic2_word;
  reg [HK_OSC_K0_W-1:0] slot_k0;
  reg [HK_OSC_IC_W-1:0] slot_ic1;
  reg [HK_OSC_IC_W-1:0] slot_ic2;

  always @(*) begin
    case (eng_slot)
      2'd1: begin
        slot_k0  = osc_prep_k0[HK_OSC_K0_W+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[HK_OSC_K1_W+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[HK_OSC_IC_W+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[HK_OSC_IC_W+:HK_OSC_IC_W];
      end
      2'd2: begin
        slot_k0  = osc_prep_k0[2*HK_OSC_K0_W+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[2*HK_OSC_K1_W+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[2*HK_OSC_IC_W+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[2*HK_OSC_IC_W+:HK_OSC_IC_W];
      end
      default: begin
        slot_k0  = osc_prep_k0[0+:HK_OSC_K0_W];
        slot_k1  = osc_prep_k1[0+:HK_OSC_K1_W];
        slot_ic1 = osc_prep_ic1[0+:HK_OSC_IC_W];
        slot_ic2 = osc_prep_ic2[0+:HK_OSC_IC_W];
      end
    endcase
  end

  assign slot_k1_word  = {{(W - HK_OSC_K1_W) {1'b0}}, slot_k1};
  assign slot_k0_word  = {{(W - HK_OSC_K0_W) {slot_k0[HK_OSC_K0_W-1]}}, slot_k0};
  assign slot_ic1_word = {{(W - HK_OSC_IC_W) {slot_ic1[HK_OSC_IC_W-1]}}, slot_ic1};
  assign slot_ic2_word = {{(W - HK_OSC_IC_W) {slot_ic2[HK_OSC_IC_W-1]}}, slot_ic2};

  // Radix-4 digits of K1 as {nonzero, negative, magnitude 2}, with K1 taken as 32 bits
  wire [HK_OSC_K1_W+2:0] k1_padded;
  wire [3*HK_ENG_K1_DIGITS-1:0] k1_digits;

  assign k1_padded = {2'b00, slot_k1, 1'b0};

  genvar digit_index;
  generate
    for (
        digit_index = 0; digit_index < HK_ENG_K1_DIGITS; digit_index = digit_index + 1
    ) begin : g_k1
      wire [2:0] bits;

      assign bits = k1_padded[2*digit_index+:3];
      assign k1_digits[3*digit_index+:3] = bits[2] ?
          {~(bits[1] & bits[0]), 1'b1, ~(bits[1] | bits[0])} :
          {bits[1] | bits[0], 1'b0, bits[1] & bits[0]};
    end
  endgenerate

  // Controller registers
  reg [2:0] eng_state;
  reg [1:0] run_kind;
  reg [FW-1:0] run_col;
  reg [1:0] step_index;
  reg [HK_ENG_SPHASE_W-1:0] phase;
  reg [ROWS_W-1:0] row_index;
  reg [DRAIN_W-1:0] drain_count;
  reg thr_start;
  reg thr_clear;

  wire [1:0] step_last;
  wire step_end;
  wire run_end;
  wire rows_end;

  assign step_last = run_kind == RUN_STATE ? 2'd3 : 2'd2;
  assign step_end  = eng_state == ST_RUN && phase == PH_END;
  assign run_end   = step_end && step_index == step_last;
  assign rows_end  = eng_state == ST_ROWS && row_index == ROWS_LAST;

  // Run that follows the current one
  reg [1:0] next_kind;
  reg [FW-1:0] next_col;

  always @(*) begin
    next_kind = RUN_STATE;
    next_col  = {FW{1'b0}};
    if (eng_state == ST_RUN) begin
      next_kind = run_kind;
      next_col  = run_col;
      case (run_kind)
        RUN_STATE: begin
          if (run_col == HK_ENG_OSC_COL + 4'd1) begin
            next_kind = RUN_INPUT;
          end else if (run_col == state_count - 4'd1) begin
            next_col = HK_ENG_OSC_COL;
          end else begin
            next_col = run_col + 4'd1;
          end
        end
        RUN_INPUT: next_kind = RUN_STOP;
        default:   next_kind = RUN_IC;
      endcase
    end
  end

  // Recorded words of this step
  wire rec_state;
  wire rec_out;

  assign rec_state = run_kind == RUN_STATE ? step_index == 2'd2 :
      run_kind == RUN_IC ? step_index == 2'd1 : step_index != 2'd2;
  assign rec_out = run_kind == RUN_STATE ? step_index >= 2'd2 :
      run_kind != RUN_IC || step_index != 2'd0;

  // State vector: p_i and q_i of resonator i in slot i-1, then o1 and o2
  reg [HK_RES*W-1:0] state_p;
  reg [HK_RES*W-1:0] state_q;
  reg [W-1:0] state_o1;
  reg [W-1:0] state_o2;
  reg [HK_RES*W-1:0] next_p;
  reg [W-1:0] next_o1;
  reg [W-1:0] next_o2;

  // Start vector of the next run
  reg [HK_RES*W-1:0] init_p;
  reg [HK_RES*W-1:0] init_q;
  reg [W-1:0] init_o1;
  reg [W-1:0] init_o2;

  localparam [W-1:0] ONE = {{(W - 1) {1'b0}}, 1'b1} << HK_ENG_FRAC;

  integer init_res;
  always @(*) begin
    init_p  = {(HK_RES * W) {1'b0}};
    init_q  = {(HK_RES * W) {1'b0}};
    init_o1 = {W{1'b0}};
    init_o2 = {W{1'b0}};
    case (next_kind)
      RUN_STATE: begin
        for (init_res = 0; init_res < HK_RES; init_res = init_res + 1) begin
          if ({28'd0, next_col} == 2 * init_res) init_p[init_res*W+:W] = ONE;
          if ({28'd0, next_col} == 2 * init_res + 1) init_q[init_res*W+:W] = ONE;
        end
        if (next_col == HK_ENG_OSC_COL) init_o1 = ONE;
        if (next_col == HK_ENG_OSC_COL + 4'd1) init_o2 = ONE;
      end
      RUN_INPUT, RUN_STOP: begin
        init_p[W-1:0] = ONE >> sigma_of(reg_prep_cfg, 2'd0);
        if (next_kind == RUN_INPUT) begin
          init_o1 = slot_k0_word << HK_ENG_K0_SHIFT;
          init_o2 = slot_k0_word << HK_ENG_K0_SHIFT;
        end
      end
      default: begin
        init_o1 = slot_ic1_word << HK_ENG_IC_SHIFT;
        init_o2 = slot_ic2_word << HK_ENG_IC_SHIFT;
      end
    endcase
  end

  // Pass results
  wire sum_valid;
  wire [TAG_W-1:0] sum_tag;
  wire [ACC_W-1:0] sum_value;
  wire sum_fits_wide;
  wire sum_fits_const;
  wire [KIND_W-1:0] sum_kind;
  wire [FW-1:0] sum_row;
  wire [FW-1:0] sum_col;
  wire sum_write;
  wire sum_narrow;

  assign sum_kind = sum_tag[TAG_W-1:2*FW];
  assign sum_row = sum_tag[2*FW-1:FW];
  assign sum_col = sum_tag[FW-1:0];
  assign sum_write = sum_valid && sum_kind[KIND_W-1];

  // Rows 8 and 9 of F and G and columns 8 and 9 of L are the wide oscillator words
  assign sum_narrow = !(((sum_kind[HK_ENG_SFAM_W-1:0] == HK_ENG_SFAM_F ||
      sum_kind[HK_ENG_SFAM_W-1:0] == HK_ENG_SFAM_G) && sum_row >= HK_ENG_OSC_COL) ||
      (sum_kind[HK_ENG_SFAM_W-1:0] == HK_ENG_SFAM_L && sum_col >= HK_ENG_OSC_COL));

  // Oscillator row passes
  wire [KIND_W-1:0] rows_kind;
  wire [FW-1:0] rows_row;
  wire [FW-1:0] rows_col;
  wire [HK_ENG_SLOTS*W-1:0] rows_src;
  wire [HK_ENG_SLOTS*SW-1:0] rows_shift;
  wire [HK_ENG_SLOTS-1:0] rows_neg;
  wire [HK_ENG_SLOTS-1:0] rows_en;
  wire [HK_ENG_SLOTS-1:0] rows_dbl;
  wire [ACC_W-1:0] rows_extra;

  hk_lf_eng_rows u_rows (
      .row_index    (row_index),
      .row_k1_digits(k1_digits),
      .row_k0       (slot_k0_word),
      .row_k1       (slot_k1_word),
      .row_ic1      (slot_ic1_word),
      .row_ic2      (slot_ic2_word),
      .sum_value    (sum_value),
      .rows_kind    (rows_kind),
      .rows_row     (rows_row),
      .rows_col     (rows_col),
      .rows_src     (rows_src),
      .rows_shift   (rows_shift),
      .rows_neg     (rows_neg),
      .rows_en      (rows_en),
      .rows_dbl     (rows_dbl),
      .rows_extra   (rows_extra)
  );

  // Pass issue
  reg issue_valid;
  reg [KIND_W-1:0] issue_kind;
  reg [FW-1:0] issue_row;
  reg [FW-1:0] issue_col;
  reg [HK_ENG_SLOTS*W-1:0] issue_src;
  reg [HK_ENG_SLOTS*SW-1:0] issue_shift;
  reg [HK_ENG_SLOTS-1:0] issue_neg;
  reg [HK_ENG_SLOTS-1:0] issue_en;
  reg [HK_ENG_SLOTS-1:0] issue_dbl;
  reg [ACC_W-1:0] issue_extra;
  reg issue_overflow;

  reg [1:0] res_sel;
  reg [1:0] res_prev;
  reg [2:0] entry_sel;
  reg [HK_CSD_W-1:0] coef_word;
  reg [HK_ENG_DIGIT_W-1:0] digit;
  reg [2:0] k1_fields;
  reg [W-1:0] entry_word;
  reg [2*HK_CSD_W-1:0] out_a;
  reg [2*HK_CSD_W-1:0] out_b;
  reg [2*W-1:0] out_p;
  reg [2*W-1:0] out_q;

  // One term of a pass
  task automatic put_term;
    input integer index;
    input [W-1:0] src;
    input [SW-1:0] shift;
    input neg;
    input dbl;
    begin
      issue_src[index*W+:W] = src;
      issue_shift[index*SW+:SW] = shift;
      issue_neg[index] = neg;
      issue_dbl[index] = dbl;
      issue_en[index] = 1'b1;
    end
  endtask

  // Digit d of K1 times rsh(src, shift), negated when negate is set
  task automatic put_k1_term;
    input [3*HK_ENG_K1_DIGITS-1:0] digits;
    input integer index;
    input integer d;
    input [W-1:0] src;
    input [SW-1:0] shift;
    input negate;
    begin
      k1_fields = digits[3*d+:3];
      if (k1_fields[2]) begin
        put_term(index, src, shift, k1_fields[1] ^ negate, k1_fields[0]);
      end
    end
  endtask

  integer slot;
  integer side;
  integer res;
  always @(*) begin
    slot = 0;
    side = 0;
    res = 0;
    issue_valid = 1'b0;
    issue_kind = KIND_NONE;
    issue_row = {FW{1'b0}};
    issue_col = {FW{1'b0}};
    issue_src = {(HK_ENG_SLOTS * W) {1'b0}};
    issue_shift = {(HK_ENG_SLOTS * SW) {1'b0}};
    issue_neg = {HK_ENG_SLOTS{1'b0}};
    issue_en = {HK_ENG_SLOTS{1'b0}};
    issue_dbl = {HK_ENG_SLOTS{1'b0}};
    issue_extra = {ACC_W{1'b0}};
    issue_overflow = 1'b0;
    res_sel = phase[1:0] - PH_STATE_FIRST[1:0];
    res_prev = res_sel - 2'd1;
    entry_sel = phase < PH_CONV_OUT ? phase[2:0] - PH_CONV_FIRST[2:0] :
        phase[2:0] - (PH_CONV_FIRST[2:0] + 3'd1);
    coef_word = {HK_CSD_W{1'b0}};
    digit = {HK_ENG_DIGIT_W{1'b0}};
    k1_fields = 3'b000;
    entry_word = entry_sel[0] ? state_of(state_q, entry_sel[2:1]) :
        state_of(state_p, entry_sel[2:1]);

    // Resonator pair of a c' s pass
    out_a = phase == PH_OUT_LOW ? reg_prep_a[0+:2*HK_CSD_W] : reg_prep_a[2*HK_CSD_W+:2*HK_CSD_W];
    out_b = phase == PH_OUT_LOW ? reg_prep_b[0+:2*HK_CSD_W] : reg_prep_b[2*HK_CSD_W+:2*HK_CSD_W];
    out_p = phase == PH_OUT_LOW ? state_p[0+:2*W] : state_p[2*W+:2*W];
    out_q = phase == PH_OUT_LOW ? state_q[0+:2*W] : state_q[2*W+:2*W];

    if (eng_state == ST_RUN) begin
      if (phase == PH_OSC_A || phase == PH_OSC_A2) begin
        // o1 - digits 4 to 15 of K1 on o2
        issue_valid = 1'b1;
        issue_kind  = KIND_PART;
        for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin
          put_k1_term(k1_digits, slot, slot + 4, state_o2, 6'd20 - {slot[4:0], 1'b0}, 1'b1);
        end
        issue_extra = {{(ACC_W - W) {state_o1[W-1]}}, state_o1};
      end else if (phase == PH_OSC_B || phase == PH_OSC_B2) begin
        // digits 0 to 3, giving o1', and o2' with o2 added
        issue_valid = 1'b1;
        issue_kind  = KIND_STATE;
        issue_row   = phase == PH_OSC_B ? 4'd4 : 4'd5;
        for (slot = 0; slot < 4; slot = slot + 1) begin
          put_k1_term(k1_digits, slot, slot, state_o2, 6'd28 - {slot[4:0], 1'b0}, 1'b1);
        end
        if (phase == PH_OSC_B2) begin
          put_term(4, state_o2, 6'd0, 1'b0, 1'b0);
        end
        issue_extra = sum_value;
      end else if (phase == PH_OUT_LOW || phase == PH_OUT_HIGH) begin
        // c' s over two resonators, A digits on p and B digits on q
        issue_valid = 1'b1;
        issue_kind  = KIND_OUT;
        for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin
          res = slot / (2 * HK_ENG_DIGITS);
          side = (slot / HK_ENG_DIGITS) % 2;
          coef_word = side == 1 ? out_b[res*HK_CSD_W+:HK_CSD_W] : out_a[res*HK_CSD_W+:HK_CSD_W];
          digit = coef_word[(slot%HK_ENG_DIGITS)*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W];
          issue_src[slot*W+:W] = side == 1 ? out_q[res*W+:W] : out_p[res*W+:W];
          issue_shift[slot*SW+:SW] = digit_shift(digit[HK_ENG_DIGIT_POS_W-1:0]);
          issue_neg[slot] = digit[HK_ENG_DIGIT_NEG];
          issue_en[slot] = digit[HK_ENG_DIGIT_NZ];
        end
        issue_extra = phase == PH_OUT_LOW ? {{(ACC_W - W) {state_o2[W-1]}}, state_o2} : sum_value;
      end else if (phase >= PH_STATE_FIRST && phase <= PH_STATE_LAST) begin
        // p' = -(K_c + D_i) p - q + rsh(p_(i-1), sigma_i - sigma_(i-1)), o2 into resonator 1
        issue_valid = 1'b1;
        issue_kind  = KIND_STATE;
        issue_row   = {{(FW - 2) {1'b0}}, res_sel};
        for (slot = 0; slot < 3 * HK_ENG_DIGITS; slot = slot + 1) begin
          case (slot / HK_ENG_DIGITS)
            0: coef_word = reg_prep_kc[0+:HK_CSD_W];
            1: coef_word = reg_prep_kc[HK_CSD_W+:HK_CSD_W];
            default: coef_word = coef_of(reg_prep_d, res_sel);
          endcase
          digit = coef_word[(slot%HK_ENG_DIGITS)*HK_ENG_DIGIT_W+:HK_ENG_DIGIT_W];
          issue_src[slot*W+:W] = state_of(state_p, res_sel);
          issue_shift[slot*SW+:SW] = digit_shift(digit[HK_ENG_DIGIT_POS_W-1:0]);
          issue_neg[slot] = ~digit[HK_ENG_DIGIT_NEG];
          issue_en[slot] = digit[HK_ENG_DIGIT_NZ] & res_active[res_sel];
        end
        issue_src[SLOT_Q*W+:W] = state_of(state_q, res_sel);
        issue_neg[SLOT_Q] = 1'b1;
        issue_en[SLOT_Q] = res_active[res_sel];
        if (res_sel != 2'd0) begin
          issue_src[SLOT_CHAIN*W+:W] = state_of(state_p, res_prev);
          issue_shift[SLOT_CHAIN*SW+:SW] = {1'b0, sigma_of(reg_prep_cfg, res_sel)} -
              {1'b0, sigma_of(reg_prep_cfg, res_prev)};
          issue_en[SLOT_CHAIN] = res_active[res_sel];
        end else begin
          put_term(SLOT_CHAIN, state_o2, {1'b0, sigma_of(reg_prep_cfg, 2'd0)}, 1'b0, 1'b0);
        end
      end else if (phase == PH_CONV_OUT) begin
        // c' s of this step to a constant word
        issue_valid = rec_out;
        case (run_kind)
          RUN_STATE: begin
            issue_kind = {1'b1, HK_ENG_SFAM_R};
            issue_row  = {{(FW - 1) {1'b0}}, step_index[0]};
            issue_col  = run_col;
          end
          RUN_IC: begin
            issue_kind = {1'b1, HK_ENG_SFAM_Z};
            issue_col  = {{(FW - 1) {1'b0}}, step_index[1]};
          end
          default: begin
            issue_kind = {1'b1, HK_ENG_SFAM_H};
            issue_row  = {{(FW - 1) {1'b0}}, run_kind == RUN_STOP};
            issue_col  = {{(FW - 2) {1'b0}}, step_index};
          end
        endcase
        put_term(0, sum_value[W-1:0], HK_ENG_CONST_SHIFT, 1'b0, 1'b0);
        issue_overflow = rec_out && !sum_fits_wide;
      end else if (phase >= PH_CONV_FIRST) begin
        // State entries to constant words
        issue_valid = rec_state && {1'b0, entry_sel} < state_count;
        case (run_kind)
          RUN_STATE: begin
            issue_kind = {1'b1, HK_ENG_SFAM_F};
            issue_row  = {1'b0, entry_sel};
            issue_col  = run_col;
          end
          RUN_IC: begin
            issue_kind = {1'b1, HK_ENG_SFAM_L};
            issue_col  = {1'b0, entry_sel};
          end
          default: begin
            issue_kind = {1'b1, HK_ENG_SFAM_G};
            issue_row  = {1'b0, entry_sel};
            issue_col  = {{(FW - 2) {1'b0}}, run_kind == RUN_STOP, ~step_index[0]};
          end
        endcase
        put_term(0, entry_word, HK_ENG_CONST_SHIFT, 1'b0, 1'b0);
      end
    end

    if (eng_state == ST_ROWS) begin
      issue_valid = 1'b1;
      issue_kind  = rows_kind;
      issue_row   = rows_row;
      issue_col   = rows_col;
      issue_src   = rows_src;
      issue_shift = rows_shift;
      issue_neg   = rows_neg;
      issue_en    = rows_en;
      issue_dbl   = rows_dbl;
      issue_extra = rows_extra;
    end
  end

  // Issue registers
  reg pass_valid_s0;
  reg [TAG_W-1:0] pass_tag_s0;
  reg [HK_ENG_SLOTS*W-1:0] pass_src_s0;
  reg [HK_ENG_SLOTS*SW-1:0] pass_shift_s0;
  reg [HK_ENG_SLOTS-1:0] pass_neg_s0;
  reg [HK_ENG_SLOTS-1:0] pass_en_s0;
  reg [HK_ENG_SLOTS-1:0] pass_dbl_s0;
  reg [ACC_W-1:0] pass_extra_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s0 <= 1'b0;
      pass_tag_s0 <= {TAG_W{1'b0}};
      pass_src_s0 <= {(HK_ENG_SLOTS * W) {1'b0}};
      pass_shift_s0 <= {(HK_ENG_SLOTS * SW) {1'b0}};
      pass_neg_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_en_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_dbl_s0 <= {HK_ENG_SLOTS{1'b0}};
      pass_extra_s0 <= {ACC_W{1'b0}};
    end else begin
      pass_valid_s0 <= issue_valid;
      pass_tag_s0 <= {issue_kind, issue_row, issue_col};
      pass_src_s0 <= issue_src;
      pass_shift_s0 <= issue_shift;
      pass_neg_s0 <= issue_neg;
      pass_en_s0 <= issue_en & {HK_ENG_SLOTS{issue_valid}};
      pass_dbl_s0 <= issue_dbl;
      pass_extra_s0 <= issue_valid ? issue_extra : {ACC_W{1'b0}};
    end
  end

  hk_lf_eng_sum #(
      .TAG_W(TAG_W)
  ) u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_valid_s0 (pass_valid_s0),
      .pass_tag_s0   (pass_tag_s0),
      .pass_src_s0   (pass_src_s0),
      .pass_shift_s0 (pass_shift_s0),
      .pass_neg_s0   (pass_neg_s0),
      .pass_en_s0    (pass_en_s0),
      .pass_dbl_s0   (pass_dbl_s0),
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

  assign state_result = sum_valid && sum_kind == KIND_STATE;
  assign error_event = issue_overflow || (sum_write && sum_narrow && !sum_fits_const) ||
      (state_result && !sum_fits_wide && step_index != step_last);

  // Write port
  assign eng_wr_en = sum_write;
  assign eng_wr_family = sum_kind[HK_ENG_SFAM_W-1:0];
  assign eng_wr_row = sum_row;
  assign eng_wr_col = sum_col;
  assign eng_wr_data = sum_value[HK_OSC_W-1:0];

  // Row sums and threshold of the slot
  wire thr_done;
  wire thr_found;

  hk_lf_eng_thr #(
      .LANES(1)
  ) u_thr (
      .clk          (clk),
      .rst_n        (rst_n),
      .thr_clear    (thr_clear),
      .thr_start    (thr_start),
      .eng_wr_en    (eng_wr_en),
      .eng_wr_family(eng_wr_family),
      .eng_wr_index ({HK_ENG_INDEX_W{1'b0}}),
      .eng_wr_row   (eng_wr_row),
      .eng_wr_col   (eng_wr_col),
      .eng_wr_data  (eng_wr_data),
      .thr_done     (thr_done),
      .thr_found    (thr_found),
      .eng_thr      (eng_thr)
  );

  assign eng_thr_en = eng_state == ST_THR && thr_done;
  assign eng_final  = eng_state == ST_FINAL;
  assign eng_mask   = state_mask;

  // Controller
  wire slot_begin;

  assign slot_begin = (eng_state == ST_IDLE && reg_prep_start) ||
      (eng_state == ST_THR && thr_done && eng_slot != SLOT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= ST_IDLE;
      eng_slot <= {HK_OSC_SLOT_W{1'b0}};
      run_kind <= RUN_STATE;
      run_col <= {FW{1'b0}};
      step_index <= 2'd0;
      phase <= {HK_ENG_SPHASE_W{1'b0}};
      row_index <= {ROWS_W{1'b0}};
      drain_count <= {DRAIN_W{1'b0}};
      thr_start <= 1'b0;
      thr_clear <= 1'b0;
      lf_prep_busy <= 1'b0;
      lf_prep_done <= 1'b0;
      lf_prep_error <= 1'b0;
      eng_clear <= 1'b0;
    end else begin
      lf_prep_done <= 1'b0;
      eng_clear <= 1'b0;
      thr_start <= 1'b0;
      thr_clear <= 1'b0;
      if (error_event) begin
        lf_prep_error <= 1'b1;
      end

      if (slot_begin) begin
        eng_state <= ST_RUN;
        run_kind <= RUN_STATE;
        run_col <= {FW{1'b0}};
        step_index <= 2'd0;
        phase <= {HK_ENG_SPHASE_W{1'b0}};
        thr_clear <= 1'b1;
      end

      case (eng_state)
        ST_IDLE: begin
          if (reg_prep_start) begin
            eng_slot <= {HK_OSC_SLOT_W{1'b0}};
            lf_prep_busy <= 1'b1;
            lf_prep_error <= bank_invalid;
            eng_clear <= 1'b1;
          end
        end

        ST_RUN: begin
          if (phase != PH_END) begin
            phase <= phase + 1'b1;
          end else begin
            phase <= {HK_ENG_SPHASE_W{1'b0}};
            if (step_index != step_last) begin
              step_index <= step_index + 1'b1;
            end else if (run_kind != RUN_IC) begin
              step_index <= 2'd0;
              run_kind   <= next_kind;
              run_col    <= next_col;
            end else begin
              eng_state <= ST_ROWS;
              row_index <= {ROWS_W{1'b0}};
            end
          end
        end

        ST_ROWS: begin
          row_index <= row_index + 1'b1;
          if (rows_end) begin
            eng_state   <= ST_DRAIN;
            drain_count <= {DRAIN_W{1'b0}};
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
            if (!thr_found) begin
              lf_prep_error <= 1'b1;
            end
            if (eng_slot == SLOT_LAST) begin
              eng_state <= ST_FINAL;
            end else begin
              eng_slot <= eng_slot + 1'b1;
            end
          end
        end

        default: begin
          eng_state <= ST_IDLE;
          lf_prep_busy <= 1'b0;
          lf_prep_done <= 1'b1;
        end
      endcase
    end
  end

  // State vector update at the end of a step, or the start vector of the next run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_p  <= {(HK_RES * W) {1'b0}};
      state_q  <= {(HK_RES * W) {1'b0}};
      state_o1 <= {W{1'b0}};
      state_o2 <= {W{1'b0}};
      next_p   <= {(HK_RES * W) {1'b0}};
      next_o1  <= {W{1'b0}};
      next_o2  <= {W{1'b0}};
    end else begin
      if (state_result) begin
        case (sum_row)
          4'd4: next_o1 <= sum_value[W-1:0];
          4'd5: next_o2 <= sum_value[W-1:0];
          default: begin
            case (sum_row[1:0])
              2'd0: next_p[0+:W] <= sum_value[W-1:0];
              2'd1: next_p[W+:W] <= sum_value[W-1:0];
              2'd2: next_p[2*W+:W] <= sum_value[W-1:0];
              default: next_p[3*W+:W] <= sum_value[W-1:0];
            endcase
          end
        endcase
      end

      if (slot_begin || run_end) begin
        state_p  <= init_p;
        state_q  <= init_q;
        state_o1 <= init_o1;
        state_o2 <= init_o2;
      end else if (step_end) begin
        state_p  <= next_p;
        state_q  <= state_p;
        state_o1 <= next_o1;
        state_o2 <= next_o2;
      end
    end
  end

endmodule
