// Preparation sequence shared by the four-lane and the one-lane expansion engine.
// A request clears the engine and starts the work of the first slot, which the
// engine ends with work_end. We then drain the pass datapath and run the threshold
// search, and either start the next slot or raise done with the error and its cause.
module hk_lf_eng_ctl (
    clk,
    rst_n,
    reg_prep_start,
    bank_digit_low,
    bank_step_high,
    state_error,
    const_error,
    work_end,
    slot_more,
    thr_done,
    thr_found,
    thr_sg_over,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause,
    eng_clear,
    work_begin,
    work_active,
    thr_start,
    eng_thr_en,
    eng_final
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Controller states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WORK = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_THR = 3'd3;
  localparam [2:0] ST_FINAL = 3'd4;

  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_END = HK_ENG_LAT + 4'd1;

  input wire clk;
  input wire rst_n;
  input wire reg_prep_start;
  input wire bank_digit_low;
  input wire bank_step_high;
  input wire state_error;
  input wire const_error;
  input wire work_end;
  input wire slot_more;
  input wire thr_done;
  input wire thr_found;
  input wire thr_sg_over;
  output reg lf_prep_busy;
  output reg lf_prep_done;
  output reg lf_prep_error;
  output wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  output reg eng_clear;
  output wire work_begin;
  output wire work_active;
  output reg thr_start;
  output wire eng_thr_en;
  output wire eng_final;

  reg [2:0] eng_state;
  reg [DRAIN_W-1:0] drain_count;

  wire prep_accept;

  assign prep_accept = eng_state == ST_IDLE && reg_prep_start;
  assign work_begin  = prep_accept || (eng_thr_en && slot_more);
  assign work_active = eng_state == ST_WORK;
  assign eng_thr_en  = eng_state == ST_THR && thr_done;
  assign eng_final   = eng_state == ST_FINAL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= ST_IDLE;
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
      if (state_error || const_error) begin
        lf_prep_error <= 1'b1;
      end

      case (eng_state)
        ST_IDLE: begin
          if (reg_prep_start) begin
            eng_state <= ST_WORK;
            lf_prep_busy <= 1'b1;
            lf_prep_error <= bank_digit_low || bank_step_high;
            eng_clear <= 1'b1;
          end
        end

        ST_WORK: begin
          if (work_end) begin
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
            eng_state <= slot_more ? ST_WORK : ST_FINAL;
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

  // Error cause over all slots, taken with done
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
