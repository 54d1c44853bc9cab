// Formal harness of the overload detector against whole-value compares
`include "hk_defs.vh"
`include "hk_osc_defs.vh"

module hk_stab_fv #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic [HK_STATES*HK_S_W-1:0] lf_state_sum,
    input logic [HK_STATES*HK_S_W-1:0] lf_state_carry,
    input logic lf_state_valid,
    input logic [HK_S_W-1:0] lf_state_thr,
    input logic [HK_STATES-1:0] lf_state_mask,
    input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_sum,
    input logic [HK_OSC_STATES*HK_OSC_W-1:0] lf_osc_carry,
    input logic [LANES*HK_B_W-1:0] lf_base_sum,
    input logic [LANES*HK_B_W-1:0] lf_base_carry,
    input logic time_restart_early,
    input logic time_phase,
    input logic seq_swap_valid,
    input logic [HK_LANE_W-1:0] seq_swap_lane,
    input logic [HK_OSC_SLOT_W-1:0] osc_slot_next,
    input logic osc_round_odd_next,
    input logic [HK_OSC_SLOTS-1:0] osc_running,
    input logic osc_load_valid,
    input logic osc_clear
);

  localparam int THR_MIN_LOG2 = 10;
  localparam int THR_MAX_LOG2 = 23;
  localparam int BASE_LIMIT_LOG2 = 27;
  localparam int SPLIT_LOG2 = 24;

  // Reset for the first cycle only
  logic rst_n = 1'b0;
  logic past_run = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    past_run <= rst_n;
  end

  // Restart as the units register it
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  // Thresholds are 2^(18+e) for e from -8 to 5 while the state is valid
  wire thr_power = lf_state_thr != '0 && (lf_state_thr & (lf_state_thr - 1'b1)) == '0;
  wire thr_legal = thr_power && lf_state_thr >= (HK_S_W'(1) << THR_MIN_LOG2) &&
      lf_state_thr <= (HK_S_W'(1) << THR_MAX_LOG2);

  always_comb begin
    assume (!lf_state_valid || thr_legal);
  end

  // Reference compares on resolved values
  logic [HK_STATES-1:0] state_over;
  logic [HK_STATES-1:0] state_split;
  logic [HK_STATES-1:0] state_zero_pair;
  logic [HK_OSC_STATES-1:0] osc_beyond;
  logic [LANES-1:0] base_over;

  localparam logic signed [HK_B_W:0] BASE_LIMIT = (HK_B_W + 1)'(1) << BASE_LIMIT_LOG2;
  localparam logic signed [HK_OSC_W:0] OSC_LIMIT = (HK_OSC_W + 1)'(1) << HK_OSC_LIMIT_LOG2;

  always_comb begin
    for (int i = 0; i < HK_STATES; i++) begin
      logic [HK_S_W-1:0] sum;
      logic [HK_S_W-1:0] carry;
      logic signed [HK_S_W-1:0] resolved;
      logic signed [HK_S_W:0] value;
      logic signed [HK_S_W:0] thr;

      sum = lf_state_sum[i*HK_S_W+:HK_S_W];
      carry = lf_state_carry[i*HK_S_W+:HK_S_W];
      resolved = sum + carry;
      value = resolved;
      thr = $signed({1'b0, lf_state_thr});
      state_over[i] = value > thr || value < -thr;

      // Halves of opposite sign, each at least 2^24 in magnitude
      state_split[i] = sum[HK_S_W-1] != carry[HK_S_W-1] &&
          sum[HK_S_W-1:SPLIT_LOG2] != {(HK_S_W - SPLIT_LOG2) {sum[HK_S_W-1]}} &&
          carry[HK_S_W-1:SPLIT_LOG2] != {(HK_S_W - SPLIT_LOG2) {carry[HK_S_W-1]}};

      // Zero as two most negative halves
      state_zero_pair[i] = sum == {1'b1, {(HK_S_W - 1) {1'b0}}} && carry == sum;
    end

    for (int k = 0; k < LANES; k++) begin
      logic signed [HK_B_W-1:0] resolved;
      logic signed [  HK_B_W:0] value;

      resolved = lf_base_sum[k*HK_B_W+:HK_B_W] + lf_base_carry[k*HK_B_W+:HK_B_W];
      value = resolved;
      base_over[k] = value >= BASE_LIMIT || value < -BASE_LIMIT;
    end

    // Oscillator entries against 2.0
    for (int i = 0; i < HK_OSC_STATES; i++) begin
      logic signed [HK_OSC_W-1:0] resolved;
      logic signed [  HK_OSC_W:0] value;

      resolved = lf_osc_sum[i*HK_OSC_W+:HK_OSC_W] + lf_osc_carry[i*HK_OSC_W+:HK_OSC_W];
      value = resolved;
      osc_beyond[i] = value > OSC_LIMIT || value < -OSC_LIMIT;
    end
  end

  wire  state_flag = |(state_over & lf_state_mask);
  wire  base_flag = |base_over;
  wire  osc_flag = LANES == 1 && |osc_beyond;
  wire  flag = base_flag || (lf_state_valid && (state_flag || osc_flag));

  // Previous cycle
  logic flag_q;
  logic base_flag_q;
  logic state_flag_q;
  logic osc_flag_q;
  logic valid_q;
  logic restart_q;
  logic split_flag_q;
  logic split_quiet_q;
  logic masked_over_q;
  logic zero_pair_q;

  always_ff @(posedge clk) begin
    flag_q <= flag;
    base_flag_q <= base_flag;
    state_flag_q <= state_flag;
    osc_flag_q <= osc_flag;
    valid_q <= lf_state_valid;
    restart_q <= time_restart;
    split_flag_q <= |(state_split & state_over & lf_state_mask);
    split_quiet_q <= |(state_split & ~state_over & lf_state_mask);
    masked_over_q <= |(state_over & ~lf_state_mask);
    zero_pair_q <= &(state_zero_pair | ~lf_state_mask) && lf_state_mask != '0;
  end

  // Unit under proof
  wire stab_restart;
  wire stab_overload;

  hk_stab #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_osc_sum        (lf_osc_sum),
      .lf_osc_carry      (lf_osc_carry),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .time_restart_early(time_restart_early),
      .stab_restart      (stab_restart),
      .stab_overload     (stab_overload)
  );

  // Restart and flag
  always_comb begin
    if (rst_n) begin
      a_overload_pulse : assert (stab_overload == (stab_restart && !time_restart));
      a_restart_source : assert (!stab_restart || (past_run && flag_q && !restart_q));
      if (past_run) begin
        a_restart_after_flag : assert (restart_q || stab_restart == flag_q);
        a_restart_cleared : assert (!restart_q || !stab_restart);
        a_invalid_ignored : assert (valid_q || base_flag_q || !stab_restart);
        a_masked_ignored : assert (base_flag_q || state_flag_q || osc_flag_q || !stab_restart);
      end
    end
  end

  // Reachability of each case
  always_comb begin
    if (rst_n && past_run) begin
      c_state_restart : cover (stab_restart && valid_q && state_flag_q && !base_flag_q);
      c_split_restart : cover (stab_restart && valid_q && split_flag_q && !base_flag_q);
      c_split_quiet : cover (!stab_restart && valid_q && split_quiet_q && !restart_q);
      c_zero_pair_quiet : cover (!stab_restart && valid_q && zero_pair_q && !base_flag_q);
      c_base_restart : cover (stab_restart && !valid_q && base_flag_q);
      c_invalid_quiet : cover (!stab_restart && !valid_q && state_flag_q && !restart_q);
      c_masked_quiet : cover (!stab_restart && valid_q && masked_over_q && !restart_q);
      c_cleared : cover (!stab_restart && flag_q && restart_q);
    end
  end

  // Oscillator entries count at one lane and are ignored at four
  generate
    if (LANES == 1) begin : g_one_lane
      always_comb begin
        if (rst_n && past_run) begin
          c_osc_restart :
          cover (stab_restart && valid_q && osc_flag_q && !state_flag_q && !base_flag_q);
        end
      end
    end else begin : g_lanes
      logic osc_raw_q;

      always_ff @(posedge clk) begin
        osc_raw_q <= |osc_beyond;
      end

      always_comb begin
        if (rst_n && past_run) begin
          c_osc_ignored : cover (!stab_restart && valid_q && osc_raw_q && !restart_q);
        end
      end
    end
  endgenerate

  // Restart lane of the block at D = 3, four lanes
  generate
    if (LANES == HK_LANES) begin : g_lane
      wire seg_swap_d3;
      wire [HK_LANES-1:0] seg_rv_d3;

      hk_lf_seg u_seg (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_phase        (time_phase),
          .time_restart_early(time_restart_early),
          .seq_swap_valid    (seq_swap_valid),
          .seq_swap_lane     (seq_swap_lane),
          .stab_restart      (stab_restart),
          .seg_set_d7        (),
          .seg_sel_set       (),
          .seg_sel_swap      (),
          .seg_sel_lane      (),
          .seg_sel_odd       (),
          .seg_swap_d3       (seg_swap_d3),
          .seg_lane_d3       (),
          .seg_rv_d3         (seg_rv_d3),
          .seg_rv_d2         (),
          .seg_rv_d1         (),
          .seg_set_d2        ()
      );

      always_comb begin
        if (rst_n) begin
          a_restart_lane : assert (!stab_restart || seg_rv_d3[0]);
          a_restart_lane_only : assert (seg_swap_d3 || seg_rv_d3[HK_LANES-1:1] == '0);
          if (past_run) begin
            c_restart_lane : cover (stab_restart && !seg_swap_d3);
          end
        end
      end
    end
  endgenerate

  // Restart of every slot at its next sample, one lane
  // A slot is owed a restart from the overload restart until its next sample
  // reaches D = 3. The pending bits of the slot control must cover the owed
  // ones, which keeps the induction to a few steps.
  generate
    if (LANES == 1) begin : g_slots
      wire [HK_OSC_SLOT_W-1:0] ctl_slot_d3;
      wire ctl_restart_d3;
      logic [HK_OSC_SLOTS-1:0] owed = '0;

      always_comb begin
        assume (osc_slot_next < HK_OSC_SLOT_W'(HK_OSC_SLOTS));
      end

      hk_lf_slot_ctl u_ctl (
          .clk               (clk),
          .rst_n             (rst_n),
          .time_restart      (time_restart),
          .seq_swap_valid    (seq_swap_valid),
          .osc_slot_next     (osc_slot_next),
          .osc_round_odd_next(osc_round_odd_next),
          .osc_running       (osc_running),
          .osc_load_valid    (osc_load_valid),
          .osc_clear         (osc_clear),
          .stab_restart      (stab_restart),
          .ctl_set_d4        (),
          .ctl_run_d4        (),
          .ctl_keep_d4       (),
          .ctl_init_d4       (),
          .ctl_even_d4       (),
          .ctl_slot_d4       (),
          .ctl_bypass_d4     (),
          .ctl_slot_d3       (ctl_slot_d3),
          .ctl_even_d3       (),
          .ctl_set_d3        (),
          .ctl_run_d3        (),
          .ctl_restart_d3    (ctl_restart_d3),
          .ctl_same_d3       (),
          .ctl_slot_d2       (),
          .ctl_valid_d2      (),
          .ctl_bank_d3       ()
      );

      wire [HK_OSC_SLOTS-1:0] slot_d3_onehot = HK_OSC_SLOTS'(1) << ctl_slot_d3;

      always_ff @(posedge clk) begin
        owed <= (owed | {HK_OSC_SLOTS{stab_restart}}) & ~slot_d3_onehot;
      end

      always_comb begin
        if (rst_n) begin
          a_slot_legal : assert (ctl_slot_d3 < HK_OSC_SLOT_W'(HK_OSC_SLOTS));
          a_restart_sample : assert (!stab_restart || ctl_restart_d3);
          a_restart_slots : assert (!owed[ctl_slot_d3] || ctl_restart_d3);
          a_owed_pending : assert ((owed & ~u_ctl.pending) == '0);
          if (past_run) begin
            c_restart_slots : cover (owed == 3'b110 && ctl_slot_d3 == 2'd2 && ctl_restart_d3);
          end
        end
      end
    end
  endgenerate

endmodule
