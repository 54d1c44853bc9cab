// One-lane loop closure of OSC1, for a layout: slot core, quantizer and
// overload detector as in hk_loop at one lane, with RES resonators. The slot
// core alone has about 26,000 constant input bits, more than the pins its die
// can hold, so the constant sets are one register chain loaded a word at a
// time, which stands in for the word registers of hk_lf_cset.
module hk_slot_closure (
    clk,
    rst_n,
    time_restart_early,
    seq_swap_valid,
    osc_slot_next,
    osc_round_odd_next,
    osc_running,
    osc_load_valid,
    osc_clear,
    seq_dith_valid,
    seq_dith_enable,
    seq_dith_level,
    reg_dither_seed,
    const_shift,
    const_word,
    qz_dec,
    stab_overload
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_qz_defs.vh"
  `include "hk_osc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  localparam integer STATES = 2 * RES;
  localparam integer COLS = STATES + HK_OSC_STATES;
  localparam integer SBLOCK_W = STATES * HK_S_W;
  localparam integer OBLOCK_W = HK_OSC_STATES * HK_OSC_W;
  localparam integer SLOTS = HK_OSC_SLOTS;
  localparam integer SLOT_W = HK_OSC_SLOT_W;
  localparam integer SETS = HK_OSC_SETS;

  // Constant set buses of hk_lf_slot at RES resonators
  localparam integer F_BUS_W = SETS * STATES * COLS * HK_K_W;
  localparam integer FO_BUS_W = SETS * HK_OSC_FO_WORDS * HK_OSC_W;
  localparam integer R_BUS_W = SETS * 2 * COLS * HK_K_W;
  localparam integer G_BUS_W = SETS * HK_OSC_VARIANTS * 2 * STATES * HK_K_W;
  localparam integer GO_BUS_W = SETS * HK_OSC_GO_WORDS * HK_OSC_W;
  localparam integer H_BUS_W = SETS * HK_OSC_H_WORDS * HK_K_W;
  localparam integer L_BUS_W = SETS * STATES * HK_K_W;
  localparam integer LO_BUS_W = SETS * HK_OSC_LO_WORDS * HK_OSC_W;
  localparam integer Z_BUS_W = SETS * HK_OSC_Z_WORDS * HK_K_W;
  localparam integer IC_BUS_W = SETS * HK_OSC_IC_WORDS * HK_OSC_IC_W;
  localparam integer THR_BUS_W = SETS * HK_S_W;
  localparam integer MASK_BUS_W = HK_OSC_BANKS * STATES;

  // Constant chain
  localparam integer F_LSB = 0;
  localparam integer FO_LSB = F_LSB + F_BUS_W;
  localparam integer R_LSB = FO_LSB + FO_BUS_W;
  localparam integer G_LSB = R_LSB + R_BUS_W;
  localparam integer GO_LSB = G_LSB + G_BUS_W;
  localparam integer H_LSB = GO_LSB + GO_BUS_W;
  localparam integer L_LSB = H_LSB + H_BUS_W;
  localparam integer LO_LSB = L_LSB + L_BUS_W;
  localparam integer Z_LSB = LO_LSB + LO_BUS_W;
  localparam integer IC_LSB = Z_LSB + Z_BUS_W;
  localparam integer THR_LSB = IC_LSB + IC_BUS_W;
  localparam integer MASK_LSB = THR_LSB + THR_BUS_W;
  localparam integer CONST_W = MASK_LSB + MASK_BUS_W;

  input wire clk;
  input wire rst_n;
  input wire time_restart_early;
  input wire seq_swap_valid;
  input wire [SLOT_W-1:0] osc_slot_next;
  input wire osc_round_odd_next;
  input wire [SLOTS-1:0] osc_running;
  input wire osc_load_valid;
  input wire osc_clear;
  input wire seq_dith_valid;
  input wire seq_dith_enable;
  input wire [HK_QZ_LEVEL_W-1:0] seq_dith_level;
  input wire [HK_QZ_SEED_W-1:0] reg_dither_seed;
  input wire const_shift;
  input wire [HK_K_W-1:0] const_word;
  output wire qz_dec;
  output wire stab_overload;

  // Input registers
  reg time_restart_early_q;
  reg seq_swap_valid_q;
  reg [SLOT_W-1:0] osc_slot_next_q;
  reg osc_round_odd_next_q;
  reg [SLOTS-1:0] osc_running_q;
  reg osc_load_valid_q;
  reg osc_clear_q;
  reg seq_dith_valid_q;
  reg seq_dith_enable_q;
  reg [HK_QZ_LEVEL_W-1:0] seq_dith_level_q;
  reg [HK_QZ_SEED_W-1:0] reg_dither_seed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_restart_early_q <= 1'b0;
      seq_swap_valid_q     <= 1'b0;
      osc_slot_next_q      <= {SLOT_W{1'b0}};
      osc_round_odd_next_q <= 1'b0;
      osc_running_q        <= {SLOTS{1'b0}};
      osc_load_valid_q     <= 1'b0;
      osc_clear_q          <= 1'b0;
      seq_dith_valid_q     <= 1'b0;
      seq_dith_enable_q    <= 1'b0;
      seq_dith_level_q     <= {HK_QZ_LEVEL_W{1'b0}};
      reg_dither_seed_q    <= HK_QZ_SEED_RESET;
    end else begin
      time_restart_early_q <= time_restart_early;
      seq_swap_valid_q     <= seq_swap_valid;
      osc_slot_next_q      <= osc_slot_next;
      osc_round_odd_next_q <= osc_round_odd_next;
      osc_running_q        <= osc_running;
      osc_load_valid_q     <= osc_load_valid;
      osc_clear_q          <= osc_clear;
      seq_dith_valid_q     <= seq_dith_valid;
      seq_dith_enable_q    <= seq_dith_enable;
      seq_dith_level_q     <= seq_dith_level;
      reg_dither_seed_q    <= reg_dither_seed;
    end
  end

  // Constant sets
  reg [CONST_W-1:0] const_q;

  /* verilator lint_off WIDTHCONCAT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_q <= {CONST_W{1'b0}};
    end else if (const_shift) begin
      const_q <= {const_q[CONST_W-HK_K_W-1:0], const_word};
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // Slot core
  wire qz_y;
  wire [HK_DITH_W-1:0] qz_dither;
  wire stab_restart;
  wire [HK_B_W-1:0] lf_base_sum;
  wire [HK_B_W-1:0] lf_base_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBLOCK_W-1:0] lf_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SBLOCK_W-1:0] lf_state_sum;
  wire [SBLOCK_W-1:0] lf_state_carry;
  wire lf_state_valid;
  wire [HK_S_W-1:0] lf_state_thr;
  wire [STATES-1:0] lf_state_mask;
  wire [OBLOCK_W-1:0] lf_osc_sum;
  wire [OBLOCK_W-1:0] lf_osc_carry;

  hk_lf_slot #(
      .RES(RES)
  ) u_slot (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_restart_early(time_restart_early_q),
      .seq_swap_valid    (seq_swap_valid_q),
      .osc_slot_next     (osc_slot_next_q),
      .osc_round_odd_next(osc_round_odd_next_q),
      .osc_running       (osc_running_q),
      .osc_load_valid    (osc_load_valid_q),
      .osc_clear         (osc_clear_q),
      .qz_y              (qz_y),
      .qz_dither         (qz_dither),
      .stab_restart      (stab_restart),
      .cset_f            (const_q[F_LSB+:F_BUS_W]),
      .cset_fo           (const_q[FO_LSB+:FO_BUS_W]),
      .cset_r            (const_q[R_LSB+:R_BUS_W]),
      .cset_g            (const_q[G_LSB+:G_BUS_W]),
      .cset_go           (const_q[GO_LSB+:GO_BUS_W]),
      .cset_h            (const_q[H_LSB+:H_BUS_W]),
      .cset_l            (const_q[L_LSB+:L_BUS_W]),
      .cset_lo           (const_q[LO_LSB+:LO_BUS_W]),
      .cset_z            (const_q[Z_LSB+:Z_BUS_W]),
      .cset_ic           (const_q[IC_LSB+:IC_BUS_W]),
      .cset_thr          (const_q[THR_LSB+:THR_BUS_W]),
      .cset_mask         (const_q[MASK_LSB+:MASK_BUS_W]),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_state          (lf_state),
      .lf_state_sum      (lf_state_sum),
      .lf_state_carry    (lf_state_carry),
      .lf_state_valid    (lf_state_valid),
      .lf_state_thr      (lf_state_thr),
      .lf_state_mask     (lf_state_mask),
      .lf_osc_sum        (lf_osc_sum),
      .lf_osc_carry      (lf_osc_carry)
  );

  // Quantizer, with no candidates at one lane
  hk_qz #(
      .LANES(1)
  ) u_qz (
      .clk               (clk),
      .rst_n             (rst_n),
      .lf_base_sum       (lf_base_sum),
      .lf_base_carry     (lf_base_carry),
      .lf_offset         ({HK_B_W{1'b0}}),
      .seq_dith_valid    (seq_dith_valid_q),
      .seq_dith_lane     (1'b0),
      .seq_dith_enable   (seq_dith_enable_q),
      .seq_dith_level    (seq_dith_level_q),
      .reg_dither_seed   (reg_dither_seed_q),
      .time_restart_early(time_restart_early_q),
      .qz_y              (qz_y),
      .qz_dec            (qz_dec),
      .qz_dither         (qz_dither)
  );

  // Overload detector
  hk_stab #(
      .LANES(1),
      .RES  (RES)
  ) u_stab (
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
      .time_restart_early(time_restart_early_q),
      .stab_restart      (stab_restart),
      .stab_overload     (stab_overload)
  );

endmodule
