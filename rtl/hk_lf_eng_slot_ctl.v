// Controller of the one-lane expansion engine.
// A preparation walks the three slots in turn. Each slot runs its steps phase by
// phase, then issues the sixteen oscillator row passes, drains the pass
// datapath and waits for the threshold search before it moves to the next slot.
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

  // Controller states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_ROWS = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_THR = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;

  // Runs of a slot
  localparam [1:0] RUN_STATE = 2'd0;
  localparam [1:0] RUN_IC = 2'd3;

  localparam [HK_ENG_SPHASE_W-1:0] PH_END = HK_ENG_SPHASE_LAST;

  // Oscillator row passes
  localparam integer ROWS_W = 4;
  localparam [ROWS_W-1:0] ROWS_LAST = 4'd15;

  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_END = HK_ENG_LAT + 4'd1;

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
  output reg lf_prep_busy;
  output reg lf_prep_done;
  output reg lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output reg eng_clear;
  output reg [HK_OSC_SLOT_W-1:0] eng_slot;
  output wire eng_thr_en;
  output wire eng_final;
  output wire run_active;
  output wire rows_active;
  output reg [1:0] run_kind;
  output reg [FW-1:0] run_col;
  output reg [1:0] step_index;
  output wire [1:0] step_last;
  output reg [HK_ENG_SPHASE_W-1:0] phase;
  output reg [ROWS_W-1:0] row_index;
  output wire step_end;
  output wire run_end;
  output wire slot_begin;
  output reg thr_start;
  output reg thr_clear;

  reg [2:0] eng_state;
  reg [DRAIN_W-1:0] drain_count;

  wire rows_end;

  assign run_active = eng_state == ST_RUN;
  assign rows_active = eng_state == ST_ROWS;
  assign eng_thr_en = eng_state == ST_THR && thr_done;
  assign eng_final = eng_state == ST_FINAL;

  assign step_last = run_kind == RUN_STATE ? 2'd3 : 2'd2;
  assign step_end = eng_state == ST_RUN && phase == PH_END;
  assign run_end = step_end && step_index == step_last;
  assign rows_end = eng_state == ST_ROWS && row_index == ROWS_LAST;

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
      if (state_error || const_error) begin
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
            lf_prep_error <= bank_digit_low || bank_step_high;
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
            if (!thr_found || thr_sg_over) begin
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

  // Error cause over the three slots, taken with done
  wire prep_accept;

  assign prep_accept = eng_state == ST_IDLE && reg_prep_start;

  hk_lf_eng_cause u_cause (
      .clk           (clk),
      .rst_n         (rst_n),
      .cause_clear   (prep_accept),
      .bank_digit_low(bank_digit_low),
      .bank_step_high(bank_step_high),
      .state_error   (state_error),
      .const_error   (const_error),
      .thr_check     (eng_thr_en),
      .thr_found     (thr_found),
      .thr_sg_over   (thr_sg_over),
      .cause_final   (eng_final),
      .lf_prep_cause (lf_prep_cause)
  );

endmodule
