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
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause,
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
  input wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  input wire [HK_RES-1:0] reg_prep_band;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  input wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output wire eng_clear;
  output wire eng_wr_en;
  output wire [HK_ENG_FAM_W-1:0] eng_wr_family;
  output wire [HK_ENG_INDEX_W-1:0] eng_wr_index;
  output wire [HK_K_W-1:0] eng_wr_data;
  output wire eng_final;
  output wire [HK_S_W-1:0] eng_thr;
  output wire [HK_STATES-1:0] eng_mask;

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

  // Bank fields and format check
  wire [HK_ENG_RUN_W-1:0] state_count;
  wire [HK_RES-1:0] res_active;
  wire [HK_STATES-1:0] state_mask;
  wire [HK_RES*HK_ENG_SIGMA_W-1:0] bank_sigma;
  wire bank_digit_low;
  wire bank_step_high;

  hk_lf_eng_bank u_bank (
      .reg_prep_cfg  (reg_prep_cfg),
      .reg_prep_kc   (reg_prep_kc),
      .reg_prep_kc_b (reg_prep_kc_b),
      .reg_prep_d    (reg_prep_d),
      .reg_prep_band (reg_prep_band),
      .reg_prep_a    (reg_prep_a),
      .reg_prep_b    (reg_prep_b),
      .bank_states   (state_count),
      .bank_active   (res_active),
      .bank_mask     (state_mask),
      .bank_sigma    (bank_sigma),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high)
  );

  // Run, step and phase counters
  reg [HK_ENG_RUN_W-1:0] run_index;
  reg [HK_ENG_STEP_W-1:0] step_index;
  reg [HK_ENG_PHASE_W-1:0] phase;

  wire work_begin;
  wire work_active;
  wire run_input;
  wire [HK_ENG_STEP_W-1:0] step_last;
  wire run_last;
  wire step_end;

  assign run_input = run_index == state_count;
  assign step_last = run_input ? HK_ENG_INPUT_STEP_LAST : HK_ENG_STATE_STEP_LAST;
  assign run_last  = run_input;
  assign step_end  = work_active && phase == PH_END;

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
          (HK_ENG_FRAC - {{(32 - HK_ENG_SIGMA_W) {1'b0}}, bank_sigma[0+:HK_ENG_SIGMA_W]});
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

  // Resonator of a state pass and state entry of a conversion
  wire [1:0] res_sel;
  wire [2:0] entry_sel;
  wire [HK_ENG_W-1:0] entry_word;

  assign res_sel = phase[1:0] - PH_STATE_FIRST[1:0];
  assign entry_sel = phase < PH_OUT_HIGH ? phase[2:0] - PH_CONV_EARLY[2:0] :
      phase[2:0] - (PH_CONV_LATE[2:0] - 3'd2);
  assign entry_word = entry_sel[0] ? state_q[entry_sel[2:1]*HK_ENG_W+:HK_ENG_W] :
      state_p[entry_sel[2:1]*HK_ENG_W+:HK_ENG_W];

  // c' s and state pass terms
  wire [HK_ENG_SLOTS*HK_ENG_W-1:0] out_src;
  wire [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] out_shift;
  wire [HK_ENG_SLOTS-1:0] out_neg;
  wire [HK_ENG_SLOTS-1:0] out_en;
  wire [HK_ENG_SLOTS*HK_ENG_W-1:0] state_src;
  wire [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] state_shift;
  wire [HK_ENG_SLOTS-1:0] state_neg;
  wire [HK_ENG_SLOTS-1:0] state_en;

  hk_lf_eng_terms u_terms (
      .reg_prep_kc  (reg_prep_kc),
      .reg_prep_kc_b(reg_prep_kc_b),
      .reg_prep_d   (reg_prep_d),
      .reg_prep_band(reg_prep_band),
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
  reg [HK_ENG_KIND_W-1:0] issue_kind;
  reg [HK_ENG_INDEX_W-1:0] issue_index;
  reg [HK_ENG_SLOTS*HK_ENG_W-1:0] issue_src;
  reg [HK_ENG_SLOTS*HK_ENG_SHIFT_W-1:0] issue_shift;
  reg [HK_ENG_SLOTS-1:0] issue_neg;
  reg [HK_ENG_SLOTS-1:0] issue_en;
  reg [HK_ENG_ACC_W-1:0] issue_extra;
  reg issue_overflow;

  always @(*) begin
    issue_valid = 1'b0;
    issue_kind = HK_ENG_KIND_NONE;
    issue_index = {HK_ENG_INDEX_W{1'b0}};
    issue_src = {(HK_ENG_SLOTS * HK_ENG_W) {1'b0}};
    issue_shift = {(HK_ENG_SLOTS * HK_ENG_SHIFT_W) {1'b0}};
    issue_neg = {HK_ENG_SLOTS{1'b0}};
    issue_en = {HK_ENG_SLOTS{1'b0}};
    issue_extra = {HK_ENG_ACC_W{1'b0}};
    issue_overflow = 1'b0;

    if (work_active) begin
      if (phase == PH_OUT_LOW || phase == PH_OUT_HIGH) begin
        // c' s over two resonators
        issue_valid = 1'b1;
        issue_kind = phase == PH_OUT_LOW ? HK_ENG_KIND_OUT_LOW : HK_ENG_KIND_OUT_HIGH;
        issue_src = out_src;
        issue_shift = out_shift;
        issue_neg = out_neg;
        issue_en = out_en;
        if (phase == PH_OUT_HIGH) begin
          issue_extra = sum_value;
        end
      end else if (phase >= PH_STATE_FIRST && phase <= PH_STATE_LAST) begin
        // p' of one resonator
        issue_valid = 1'b1;
        issue_kind = HK_ENG_KIND_STATE;
        issue_index = {{(HK_ENG_INDEX_W - 2) {1'b0}}, res_sel};
        issue_src = state_src;
        issue_shift = state_shift;
        issue_neg = state_neg;
        issue_en = state_en;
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
      end else begin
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

  hk_lf_eng_sum u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (issue_valid),
      .issue_tag     ({issue_kind, issue_index}),
      .issue_src     (issue_src),
      .issue_shift   (issue_shift),
      .issue_neg     (issue_neg),
      .issue_en      (issue_en),
      .issue_dbl     ({HK_ENG_SLOTS{1'b0}}),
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
  wire state_error;
  wire const_error;

  assign state_result = sum_valid && sum_kind == HK_ENG_KIND_STATE;
  assign state_error = state_result && !sum_fits_wide && step_index != step_last;
  assign const_error = issue_overflow || (sum_conv && !sum_fits_const);

  // Write port
  assign eng_wr_en = sum_conv;
  assign eng_wr_family = sum_kind[HK_ENG_FAM_W-1:0];
  assign eng_wr_index = sum_index;
  assign eng_wr_data = sum_value[HK_K_W-1:0];

  // Row sums and threshold
  wire thr_start;
  wire thr_done;
  wire thr_found;
  wire thr_sg_over;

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
      .thr_sg_over  (thr_sg_over),
      .eng_thr      (eng_thr)
  );

  assign eng_mask = state_mask;

  // Preparation sequence, a single slot
  wire work_end;
  // The end of the threshold search only moves the slot count of the one-lane engine
  /* verilator lint_off UNUSEDSIGNAL */
  wire thr_en;
  /* verilator lint_on UNUSEDSIGNAL */

  assign work_end = step_end && step_index == step_last && run_last;

  hk_lf_eng_ctl u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high),
      .state_error   (state_error),
      .const_error   (const_error),
      .work_end      (work_end),
      .slot_more     (1'b0),
      .thr_done      (thr_done),
      .thr_found     (thr_found),
      .thr_sg_over   (thr_sg_over),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .lf_prep_cause (lf_prep_cause),
      .eng_clear     (eng_clear),
      .work_begin    (work_begin),
      .work_active   (work_active),
      .thr_start     (thr_start),
      .eng_thr_en    (thr_en),
      .eng_final     (eng_final)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_index  <= {HK_ENG_RUN_W{1'b0}};
      step_index <= {HK_ENG_STEP_W{1'b0}};
      phase      <= {HK_ENG_PHASE_W{1'b0}};
    end else if (work_begin) begin
      run_index  <= {HK_ENG_RUN_W{1'b0}};
      step_index <= {HK_ENG_STEP_W{1'b0}};
      phase      <= {HK_ENG_PHASE_W{1'b0}};
    end else if (work_active) begin
      if (phase != PH_END) begin
        phase <= phase + 1'b1;
      end else begin
        phase <= {HK_ENG_PHASE_W{1'b0}};
        if (step_index != step_last) begin
          step_index <= step_index + 1'b1;
        end else if (!run_last) begin
          step_index <= {HK_ENG_STEP_W{1'b0}};
          run_index  <= run_index + 1'b1;
        end
      end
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

      if (work_begin || (step_end && step_index == step_last)) begin
        state_p <= init_p;
        state_q <= init_q;
      end else if (step_end) begin
        state_p <= next_p;
        state_q <= state_p;
      end
    end
  end

endmodule
