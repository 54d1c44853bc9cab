// Controller of the one-lane expansion engine.
// A preparation walks the three slots in turn. Each slot runs its steps phase by
// phase and then issues the sixteen oscillator row passes. hk_lf_eng_ctl drains
// the pass datapath and waits for the threshold search before the next slot.
module hk_lf_eng_slot_ctl (
    clk,
    rst_n,
    reg_prep_start,
    bank_digit_low,
    bank_step_high,
    state_error,
    const_error,
    next_kind,
    next_col,
    thr_done,
    thr_found,
    thr_sg_over,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause,
    eng_clear,
    eng_slot,
    eng_thr_en,
    eng_final,
    run_active,
    rows_active,
    run_kind,
    run_col,
    step_index,
    step_last,
    phase,
    row_index,
    step_end,
    run_end,
    slot_begin,
    thr_start,
    thr_clear
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FW = HK_ENG_FIELD_W;
  localparam [HK_OSC_SLOT_W-1:0] SLOT_LAST = 2'd2;

  // Runs of a slot
  localparam [1:0] RUN_STATE = 2'd0;
  localparam [1:0] RUN_IC = 2'd3;

  localparam [HK_ENG_SPHASE_W-1:0] PH_END = HK_ENG_SPHASE_LAST;

  // Oscillator row passes
  localparam integer ROWS_W = 4;
  localparam [ROWS_W-1:0] ROWS_LAST = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire bank_digit_low;
  input wire bank_step_high;
  input wire state_error;
  input wire const_error;
  input wire [1:0] next_kind;
  input wire [FW-1:0] next_col;
  input wire thr_done;
  input wire thr_found;
  input wire thr_sg_over;
  output wire lf_prep_busy;
  output wire lf_prep_done;
  output wire lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output wire eng_clear;
  output reg [HK_OSC_SLOT_W-1:0] eng_slot;
  output wire eng_thr_en;
  output wire eng_final;
  output wire run_active;
  output reg rows_active;
  output reg [1:0] run_kind;
  output reg [FW-1:0] run_col;
  output reg [1:0] step_index;
  output wire [1:0] step_last;
  output reg [HK_ENG_SPHASE_W-1:0] phase;
  output reg [ROWS_W-1:0] row_index;
  output wire step_end;
  output wire run_end;
  output wire slot_begin;
  output wire thr_start;
  output reg thr_clear;

  wire work_active;
  wire rows_end;
  wire slot_more;

  assign run_active = work_active && !rows_active;
  assign step_last = run_kind == RUN_STATE ? 2'd3 : 2'd2;
  assign step_end = run_active && phase == PH_END;
  assign run_end = step_end && step_index == step_last;
  assign rows_end = rows_active && row_index == ROWS_LAST;
  assign slot_more = eng_slot != SLOT_LAST;

  // Preparation sequence
  hk_lf_eng_ctl u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_prep_start(reg_prep_start),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high),
      .state_error   (state_error),
      .const_error   (const_error),
      .work_end      (rows_end),
      .slot_more     (slot_more),
      .thr_done      (thr_done),
      .thr_found     (thr_found),
      .thr_sg_over   (thr_sg_over),
      .lf_prep_busy  (lf_prep_busy),
      .lf_prep_done  (lf_prep_done),
      .lf_prep_error (lf_prep_error),
      .lf_prep_cause (lf_prep_cause),
      .eng_clear     (eng_clear),
      .work_begin    (slot_begin),
      .work_active   (work_active),
      .thr_start     (thr_start),
      .eng_thr_en    (eng_thr_en),
      .eng_final     (eng_final)
  );

  // Slot, run, step, phase and row counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_slot <= {HK_OSC_SLOT_W{1'b0}};
      run_kind <= RUN_STATE;
      run_col <= {FW{1'b0}};
      step_index <= 2'd0;
      phase <= {HK_ENG_SPHASE_W{1'b0}};
      rows_active <= 1'b0;
      row_index <= {ROWS_W{1'b0}};
      thr_clear <= 1'b0;
    end else begin
      thr_clear <= slot_begin;

      // Busy is low only while the sequence is idle
      if (reg_prep_start && !lf_prep_busy) begin
        eng_slot <= {HK_OSC_SLOT_W{1'b0}};
      end else if (eng_thr_en && slot_more) begin
        eng_slot <= eng_slot + 1'b1;
      end

      if (slot_begin) begin
        run_kind <= RUN_STATE;
        run_col <= {FW{1'b0}};
        step_index <= 2'd0;
        phase <= {HK_ENG_SPHASE_W{1'b0}};
      end else if (run_active) begin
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
            rows_active <= 1'b1;
            row_index   <= {ROWS_W{1'b0}};
          end
        end
      end else if (rows_active) begin
        row_index <= row_index + 1'b1;
        if (rows_end) begin
          rows_active <= 1'b0;
        end
      end
    end
  end

endmodule
