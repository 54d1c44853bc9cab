// Cause of a preparation error, shared by both expansion engines.
// We keep one flag per condition of the error list from the request on and, at
// the end of the preparation, report the format conditions first and then the
// first run condition that held, whatever the order in which they were seen.
module hk_lf_eng_cause (
    clk,
    rst_n,
    cause_clear,
    bank_digit_low,
    bank_step_high,
    state_error,
    const_error,
    thr_check,
    thr_found,
    thr_sg_over,
    cause_final,
    lf_prep_cause
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cause_clear;
  input wire bank_digit_low;
  input wire bank_step_high;
  input wire state_error;
  input wire const_error;
  input wire thr_check;
  input wire thr_found;
  input wire thr_sg_over;
  input wire cause_final;
  output reg [HK_PREP_CAUSE_W-1:0] lf_prep_cause;

  reg  seen_state;
  reg  seen_digit;
  reg  seen_step;
  reg  seen_const;
  reg  seen_no_exponent;
  reg  seen_sg_over;

  // Flags including this cycle's events
  wire state_next;
  wire const_next;
  wire no_exponent_next;
  wire sg_over_next;

  assign state_next = seen_state || state_error;
  assign const_next = seen_const || const_error;
  assign no_exponent_next = seen_no_exponent || (thr_check && !thr_found);
  assign sg_over_next = seen_sg_over || (thr_check && thr_found && thr_sg_over);

  // Format conditions, then the run conditions in list order
  reg [HK_PREP_CAUSE_W-1:0] cause_next;

  always @(*) begin
    if (seen_digit) begin
      cause_next = HK_ENG_CAUSE_DIGIT_LOW;
    end else if (seen_step) begin
      cause_next = HK_ENG_CAUSE_SCALE_STEP;
    end else if (state_next) begin
      cause_next = HK_ENG_CAUSE_STATE_RANGE;
    end else if (const_next) begin
      cause_next = HK_ENG_CAUSE_CONST_RANGE;
    end else if (no_exponent_next) begin
      cause_next = HK_ENG_CAUSE_NO_EXPONENT;
    end else if (sg_over_next) begin
      cause_next = HK_ENG_CAUSE_INPUT_SUM;
    end else begin
      cause_next = HK_ENG_CAUSE_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_state <= 1'b0;
      seen_digit <= 1'b0;
      seen_step <= 1'b0;
      seen_const <= 1'b0;
      seen_no_exponent <= 1'b0;
      seen_sg_over <= 1'b0;
      lf_prep_cause <= HK_ENG_CAUSE_NONE;
    end else if (cause_clear) begin
      seen_state <= 1'b0;
      seen_digit <= bank_digit_low;
      seen_step <= bank_step_high;
      seen_const <= 1'b0;
      seen_no_exponent <= 1'b0;
      seen_sg_over <= 1'b0;
      lf_prep_cause <= HK_ENG_CAUSE_NONE;
    end else begin
      seen_state <= state_next;
      seen_const <= const_next;
      seen_no_exponent <= no_exponent_next;
      seen_sg_over <= sg_over_next;
      if (cause_final) begin
        lf_prep_cause <= cause_next;
      end
    end
  end

endmodule
