// Run that follows the current one in a slot, and its start vector.
// A slot runs the state impulses column by column, with the two oscillator
// columns after the last resonator column, then the input run, the stopped input
// run and last the run from the initial conditions.
module hk_lf_eng_slot_next (
    run_active,
    run_kind,
    run_col,
    state_count,
    sigma_first,
    slot_k0_word,
    slot_ic1_word,
    slot_ic2_word,
    next_kind,
    next_col,
    init_p,
    init_q,
    init_o1,
    init_o2
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = HK_ENG_W;
  localparam integer FW = HK_ENG_FIELD_W;
  localparam [W-1:0] ONE = {{(W - 1) {1'b0}}, 1'b1} << HK_ENG_FRAC;

  // Runs of a slot
  localparam [1:0] RUN_STATE = 2'd0;
  localparam [1:0] RUN_INPUT = 2'd1;
  localparam [1:0] RUN_STOP = 2'd2;
  localparam [1:0] RUN_IC = 2'd3;

  input wire run_active;
  input wire [1:0] run_kind;
  input wire [FW-1:0] run_col;
  input wire [FW-1:0] state_count;
  input wire [HK_ENG_SIGMA_W-1:0] sigma_first;
  input wire [W-1:0] slot_k0_word;
  input wire [W-1:0] slot_ic1_word;
  input wire [W-1:0] slot_ic2_word;
  output reg [1:0] next_kind;
  output reg [FW-1:0] next_col;
  output reg [HK_RES*W-1:0] init_p;
  output reg [HK_RES*W-1:0] init_q;
  output reg [W-1:0] init_o1;
  output reg [W-1:0] init_o2;

  // Next run
  always @(*) begin
    next_kind = RUN_STATE;
    next_col  = {FW{1'b0}};
    if (run_active) begin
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

  // Start vector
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
        init_p[W-1:0] = ONE >> sigma_first;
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

endmodule
