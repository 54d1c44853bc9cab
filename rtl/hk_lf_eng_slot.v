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
    lf_prep_cause,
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
  localparam integer TAG_W = KIND_W + 2 * HK_ENG_FIELD_W;
  localparam integer FW = HK_ENG_FIELD_W;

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
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output wire eng_clear;
  output wire [HK_OSC_SLOT_W-1:0] eng_slot;
  output wire eng_wr_en;
  output wire [HK_ENG_SFAM_W-1:0] eng_wr_family;
  output wire [FW-1:0] eng_wr_row;
  output wire [FW-1:0] eng_wr_col;
  output wire [HK_OSC_W-1:0] eng_wr_data;
  output wire eng_thr_en;
  output wire [HK_S_W-1:0] eng_thr;
  output wire eng_final;
  output wire [HK_STATES-1:0] eng_mask;

  // Runs of a slot
  localparam [1:0] RUN_STATE = 2'd0;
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

  // Chain slot of a state pass, after the nine digit terms and q
  localparam integer SLOT_CHAIN = 3 * HK_ENG_DIGITS + 1;

  localparam integer W = HK_ENG_W;
  localparam integer SW = HK_ENG_SHIFT_W;
  localparam integer ACC_W = HK_ENG_ACC_W;

  // Bank fields and format check. OSC1 has no second center, so its words and
  // the band bits are tied to zero here and below.
  wire [FW-1:0] state_count;
  wire [HK_RES-1:0] res_active;
  wire [HK_STATES-1:0] state_mask;
  wire [HK_RES*HK_ENG_SIGMA_W-1:0] bank_sigma;
  wire bank_digit_low;
  wire bank_step_high;

  hk_lf_eng_bank u_bank (
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_kc_b ({(2 * HK_CSD_W) {1'b0}}),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band ({HK_RES{1'b0}}),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .bank_states   (state_count),
      .bank_active   (res_active),
      .bank_mask     (state_mask),
      .bank_sigma    (bank_sigma),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high)
  );

  // Slot words and K1 digits
  wire [W-1:0] slot_k0_word;
  wire [W-1:0] slot_k1_word;
  wire [W-1:0] slot_ic1_word;
  wire [W-1:0] slot_ic2_word;
  wire [3*HK_ENG_K1_DIGITS-1:0] k1_digits;

  hk_lf_eng_slot_osc u_osc (
      .eng_slot      (eng_slot),
      .osc_prep_k0   (osc_prep_k0),
      .osc_prep_k1   (osc_prep_k1),
      .osc_prep_ic1  (osc_prep_ic1),
      .osc_prep_ic2  (osc_prep_ic2),
      .slot_k0_word  (slot_k0_word),
      .slot_k1_word  (slot_k1_word),
      .slot_ic1_word (slot_ic1_word),
      .slot_ic2_word (slot_ic2_word),
      .slot_k1_digits(k1_digits)
  );

  // Controller
  wire state_error;
  wire const_error;
  wire thr_done;
  wire thr_found;
  wire thr_sg_over;
  wire run_active;
  wire rows_active;
  wire [1:0] run_kind;
  wire [FW-1:0] run_col;
  wire [1:0] step_index;
  wire [1:0] step_last;
  wire [HK_ENG_SPHASE_W-1:0] phase;
  wire [3:0] row_index;
  wire step_end;
  wire run_end;
  wire slot_begin;
  wire thr_start;
  wire thr_clear;
  wire [1:0] next_kind;
  wire [FW-1:0] next_col;

  hk_lf_eng_slot_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high),
      .state_error   (state_error),
      .const_error   (const_error),
      .next_kind     (next_kind),
      .next_col      (next_col),
      .thr_done      (thr_done),
      .thr_found     (thr_found),
      .thr_sg_over   (thr_sg_over),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .lf_prep_cause (lf_prep_cause),
      .eng_clear     (eng_clear),
      .eng_slot      (eng_slot),
      .eng_thr_en    (eng_thr_en),
      .eng_final     (eng_final),
      .run_active    (run_active),
      .rows_active   (rows_active),
      .run_kind      (run_kind),
      .run_col       (run_col),
      .step_index    (step_index),
      .step_last     (step_last),
      .phase         (phase),
      .row_index     (row_index),
      .step_end      (step_end),
      .run_end       (run_end),
      .slot_begin    (slot_begin),
      .thr_start     (thr_start),
      .thr_clear     (thr_clear)
  );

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

  // Run that follows the current one, and its start vector
  wire [HK_RES*W-1:0] init_p;
  wire [HK_RES*W-1:0] init_q;
  wire [W-1:0] init_o1;
  wire [W-1:0] init_o2;

  hk_lf_eng_slot_next u_next (
      .run_active   (run_active),
      .run_kind     (run_kind),
      .run_col      (run_col),
      .state_count  (state_count),
      .sigma_first  (bank_sigma[0+:HK_ENG_SIGMA_W]),
      .slot_k0_word (slot_k0_word),
      .slot_ic1_word(slot_ic1_word),
      .slot_ic2_word(slot_ic2_word),
      .next_kind    (next_kind),
      .next_col     (next_col),
      .init_p       (init_p),
      .init_q       (init_q),
      .init_o1      (init_o1),
      .init_o2      (init_o2)
  );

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

  // Resonator of a state pass and state entry of a conversion
  wire [  1:0] res_sel;
  wire [  2:0] entry_sel;
  wire [W-1:0] entry_word;

  assign res_sel = phase[1:0] - PH_STATE_FIRST[1:0];
  assign entry_sel = phase < PH_CONV_OUT ? phase[2:0] - PH_CONV_FIRST[2:0] :
      phase[2:0] - (PH_CONV_FIRST[2:0] + 3'd1);
  assign entry_word = entry_sel[0] ? state_q[entry_sel[2:1]*W+:W] : state_p[entry_sel[2:1]*W+:W];

  // c' s and state pass terms
  wire [HK_ENG_SLOTS*W-1:0] out_src;
  wire [HK_ENG_SLOTS*SW-1:0] out_shift;
  wire [HK_ENG_SLOTS-1:0] out_neg;
  wire [HK_ENG_SLOTS-1:0] out_en;
  wire [HK_ENG_SLOTS*W-1:0] state_src;
  wire [HK_ENG_SLOTS*SW-1:0] state_shift;
  wire [HK_ENG_SLOTS-1:0] state_neg;
  wire [HK_ENG_SLOTS-1:0] state_en;

  hk_lf_eng_terms u_terms (
      .reg_prep_kc  (reg_prep_kc),
      .reg_prep_kc_b({(2 * HK_CSD_W) {1'b0}}),
      .reg_prep_d   (reg_prep_d),
      .reg_prep_band({HK_RES{1'b0}}),
      .reg_prep_a   (reg_prep_a),
      .reg_prep_b   (reg_prep_b),
      .bank_active  (res_active),
      .bank_sigma   (bank_sigma),
      .state_p      (state_p),
      .state_q      (state_q),
      .out_high     (phase != PH_OUT_LOW),
      .res_sel      (res_sel),
      .out_src      (out_src),
      .out_shift    (out_shift),
      .out_neg      (out_neg),
      .out_en       (out_en),
      .state_src    (state_src),
      .state_shift  (state_shift),
      .state_neg    (state_neg),
      .state_en     (state_en)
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
  reg [2:0] k1_fields;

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
  always @(*) begin
    slot = 0;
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
    k1_fields = 3'b000;

    if (run_active) begin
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
        // c' s over two resonators
        issue_valid = 1'b1;
        issue_kind  = KIND_OUT;
        issue_src   = out_src;
        issue_shift = out_shift;
        issue_neg   = out_neg;
        issue_en    = out_en;
        issue_extra = phase == PH_OUT_LOW ? {{(ACC_W - W) {state_o2[W-1]}}, state_o2} : sum_value;
      end else if (phase >= PH_STATE_FIRST && phase <= PH_STATE_LAST) begin
        // p' of one resonator, o2 into resonator 1
        issue_valid = 1'b1;
        issue_kind  = KIND_STATE;
        issue_row   = {{(FW - 2) {1'b0}}, res_sel};
        issue_src   = state_src;
        issue_shift = state_shift;
        issue_neg   = state_neg;
        issue_en    = state_en;
        if (res_sel == 2'd0) begin
          put_term(SLOT_CHAIN, state_o2, {1'b0, bank_sigma[0+:HK_ENG_SIGMA_W]}, 1'b0, 1'b0);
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

    if (rows_active) begin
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

  hk_lf_eng_sum #(
      .TAG_W(TAG_W)
  ) u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (issue_valid),
      .issue_tag     ({issue_kind, issue_row, issue_col}),
      .issue_src     (issue_src),
      .issue_shift   (issue_shift),
      .issue_neg     (issue_neg),
      .issue_en      (issue_en),
      .issue_dbl     (issue_dbl),
      .issue_extra   (issue_extra),
      .sum_valid     (sum_valid),
      .sum_tag       (sum_tag),
      .sum_value     (sum_value),
      .sum_fits_wide (sum_fits_wide),
      .sum_fits_const(sum_fits_const)
  );

  // Error events. A state word past 48 bits only counts while later steps of
  // the run still read it, so the last step of a run is exempt.
  wire state_result;

  assign state_result = sum_valid && sum_kind == KIND_STATE;
  assign state_error = state_result && !sum_fits_wide && step_index != step_last;
  assign const_error = issue_overflow || (sum_write && sum_narrow && !sum_fits_const);

  // Write port
  assign eng_wr_en = sum_write;
  assign eng_wr_family = sum_kind[HK_ENG_SFAM_W-1:0];
  assign eng_wr_row = sum_row;
  assign eng_wr_col = sum_col;
  assign eng_wr_data = sum_value[HK_OSC_W-1:0];

  // Row sums and threshold of the slot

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
      .thr_sg_over  (thr_sg_over),
      .eng_thr      (eng_thr)
  );

  assign eng_mask = state_mask;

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
