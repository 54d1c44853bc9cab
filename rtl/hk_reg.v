// APB4 register block of the TX4, OSC1 and TX4D builds.
// Writes other than a command push complete in their first access cycle, with
// refused writes answered by PSLVERR and no state change. Reads hold pready low
// for one cycle and return data registered from the first access cycle. A push
// is handed on and its access is held until seq_push_done returns the outcome.
// In OSC1 the oscillator range 0x300 to 0x3FC is decoded by hk_osc, which
// answers in the same cycle, and one more counter counts off-slot starts. In
// TX4D hk_reg_band decodes the band B rows and we add the clamp counter.
module hk_reg (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    time_out,
    time_restart_early,
    time_arm_clear,
    time_sync_unarmed,
    seq_push_done,
    seq_push_error,
    seq_rej_late,
    seq_rej_order,
    seq_rej_spacing,
    seq_rej_full,
    seq_level,
    seq_swap_pending,
    seq_swap_reject,
    seq_swap_done,
    seq_flush_inc,
    seq_b_push_done,
    seq_b_push_error,
    seq_b_rej_late,
    seq_b_rej_order,
    seq_b_rej_spacing,
    seq_b_rej_full,
    seq_b_level,
    seq_b_flush_inc,
    osc_rdata,
    osc_error,
    osc_bank_write,
    osc_rej_slot,
    ing_late_inc,
    ing_flush_inc,
    ing_underflow,
    ing_drop,
    ing_b_late_inc,
    ing_b_flush_inc,
    ing_b_underflow,
    ing_b_drop,
    sum_clamp_inc,
    lf_prep_busy,
    lf_prep_done,
    lf_prep_error,
    lf_prep_cause,
    stab_overload,
    out_muted,
    obs_busy,
    obs_done,
    obs_aborted,
    obs_end,
    obs_power,
    reg_sync_arm,
    reg_sync_load,
    reg_nco_phase0,
    reg_dither_seed,
    reg_mute_pattern,
    reg_marker_log2,
    reg_cmd_push,
    reg_cmd_type,
    reg_cmd_time,
    reg_cmd_arg0,
    reg_cmd_arg1,
    reg_b_cmd_push,
    reg_b_cmd_type,
    reg_b_cmd_time,
    reg_b_cmd_arg0,
    reg_b_cmd_arg1,
    reg_b_nco_phase0,
    reg_ready,
    reg_active,
    reg_prep_busy,
    reg_prep_start,
    reg_prep_set,
    reg_prep_cfg,
    reg_prep_kc,
    reg_prep_kc_b,
    reg_prep_d,
    reg_prep_band,
    reg_prep_a,
    reg_prep_b,
    reg_obs_start,
    reg_obs_ftw,
    reg_obs_ratio_log2,
    reg_obs_length,
    reg_osc_sel,
    reg_osc_write,
    reg_osc_addr,
    reg_osc_wdata,
    irq
);

  // Shared tables, most entries are for other units
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  `include "hk_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Build of the enclosing top, coded as BUILD[15:8]
  parameter integer BUILD_TYPE = HK_BUILD_TX4;

  localparam [0:0] OSC1 = BUILD_TYPE == HK_BUILD_OSC1;
  localparam [0:0] TX4D = BUILD_TYPE == HK_BUILD_TX4D;
  localparam integer CNT_NUM = OSC1 ? HK_CNT_NUM_OSC1 : TX4D ? HK_CNT_NUM_TX4D : HK_CNT_NUM;
  localparam integer IRQ_NUM = TX4D ? HK_IRQ_NUM_TX4D : HK_IRQ_NUM;
  localparam [HK_DATA_W-1:0] BUILD_VALUE = OSC1 ? HK_BUILD_OSC1_VALUE :
      TX4D ? HK_BUILD_TX4D_VALUE : HK_BUILD_VALUE;
  localparam integer OSC_ADDR_W = 6;
  localparam integer BANK_INDEX_W = 5;
  localparam [3:0] BANK_INDEX_HOLE = 4'd15;
  localparam [3:0] STRB_ALL = 4'hF;
  localparam [4:0] CNT_INDEX_END = CNT_NUM[4:0];
  localparam [HK_MARKER_W-1:0] MARKER_MIN = 5'd2;
  localparam integer OBS_INDEX_W = 4;
  localparam integer CH = HK_OBS_CHANNELS;
  localparam [HK_OBS_RATIO_W-1:0] OBS_RATIO_MIN = 4'd4;
  localparam [HK_OBS_RATIO_W-1:0] OBS_RATIO_MAX = 4'd10;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes of the address are ignored
  input wire [HK_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [HK_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection is accepted and ignored
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [HK_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Unit events
  input wire [HK_TIME_W-1:0] time_out;
  input wire time_restart_early;
  input wire time_arm_clear;
  input wire time_sync_unarmed;
  input wire seq_push_done;
  input wire seq_push_error;
  input wire seq_rej_late;
  input wire seq_rej_order;
  input wire seq_rej_spacing;
  input wire seq_rej_full;
  input wire [HK_QLEVEL_W-1:0] seq_level;
  input wire seq_swap_pending;
  input wire seq_swap_reject;
  input wire seq_swap_done;
  input wire [HK_QLEVEL_W-1:0] seq_flush_inc;
  // Band B and the clamp are ignored outside TX4D
  /* verilator lint_off UNUSEDSIGNAL */
  input wire seq_b_push_done;
  input wire seq_b_push_error;
  input wire seq_b_rej_late;
  input wire seq_b_rej_order;
  input wire seq_b_rej_spacing;
  input wire seq_b_rej_full;
  input wire [HK_QLEVEL_W-1:0] seq_b_level;
  input wire [HK_QLEVEL_W-1:0] seq_b_flush_inc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HK_DATA_W-1:0] osc_rdata;
  input wire osc_error;
  input wire osc_bank_write;
  input wire osc_rej_slot;
  input wire [HK_EV_INC_W-1:0] ing_late_inc;
  input wire [HK_EV_INC_W-1:0] ing_flush_inc;
  input wire ing_underflow;
  input wire ing_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HK_EV_INC_W-1:0] ing_b_late_inc;
  input wire [HK_EV_INC_W-1:0] ing_b_flush_inc;
  input wire ing_b_underflow;
  input wire ing_b_drop;
  input wire [HK_EV_INC_W-1:0] sum_clamp_inc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lf_prep_busy;
  input wire lf_prep_done;
  input wire lf_prep_error;
  input wire [HK_PREP_CAUSE_W-1:0] lf_prep_cause;
  input wire stab_overload;
  input wire out_muted;
  input wire [CH-1:0] obs_busy;
  input wire [CH-1:0] obs_done;
  input wire [CH-1:0] obs_aborted;
  input wire [CH-1:0] obs_end;
  input wire [CH*HK_OBS_POWER_W-1:0] obs_power;

  // Settings
  output wire reg_sync_arm;
  output wire [HK_TIME_W-1:0] reg_sync_load;
  output wire [HK_PHASE_W-1:0] reg_nco_phase0;
  output wire [HK_SEED_W-1:0] reg_dither_seed;
  output wire [HK_PATTERN_W-1:0] reg_mute_pattern;
  output wire [HK_MARKER_W-1:0] reg_marker_log2;

  // Command push
  output wire reg_cmd_push;
  output wire [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  output wire [HK_TIME_W-1:0] reg_cmd_time;
  output wire [HK_DATA_W-1:0] reg_cmd_arg0;
  output wire [HK_DATA_W-1:0] reg_cmd_arg1;

  // Band B push and phase
  output wire reg_b_cmd_push;
  output wire [HK_CMD_TYPE_W-1:0] reg_b_cmd_type;
  output wire [HK_TIME_W-1:0] reg_b_cmd_time;
  output wire [HK_DATA_W-1:0] reg_b_cmd_arg0;
  output wire [HK_DATA_W-1:0] reg_b_cmd_arg1;
  output wire [HK_PHASE_W-1:0] reg_b_nco_phase0;

  // Preparation
  output wire reg_ready;
  output wire reg_active;
  output wire reg_prep_busy;
  output reg reg_prep_start;
  output wire reg_prep_set;
  output wire [HK_DATA_W-1:0] reg_prep_cfg;
  output wire [2*HK_CSD_W-1:0] reg_prep_kc;
  output wire [2*HK_CSD_W-1:0] reg_prep_kc_b;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_d;
  output wire [HK_RES-1:0] reg_prep_band;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_a;
  output wire [HK_RES*HK_CSD_W-1:0] reg_prep_b;

  // Observation setup
  output wire [CH-1:0] reg_obs_start;
  output wire [CH*HK_OBS_FTW_W-1:0] reg_obs_ftw;
  output wire [CH*HK_OBS_RATIO_W-1:0] reg_obs_ratio_log2;
  output wire [CH*HK_OBS_LENGTH_W-1:0] reg_obs_length;

  // Oscillator range
  output wire reg_osc_sel;
  output wire reg_osc_write;
  output wire [OSC_ADDR_W-1:0] reg_osc_addr;
  output wire [HK_DATA_W-1:0] reg_osc_wdata;

  output reg irq;

  // Restart copy
  wire time_restart;

  hk_copy_reg u_restart (
      .clk   (clk),
      .rst_n (rst_n),
      .copy_d(time_restart_early),
      .copy_q(time_restart)
  );

  // Register state
  reg sync_arm_q;
  reg [HK_DATA_W-1:0] sync_load_lo_q;
  reg [HK_DATA_W-1:0] sync_load_hi_q;
  reg [HK_PHASE_W-1:0] nco_phase0_q;
  reg [HK_SEED_W-1:0] dither_seed_q;
  reg [HK_PATTERN_W-1:0] mute_pattern_q;
  reg [HK_MARKER_W-1:0] marker_log2_q;
  reg [HK_DATA_W-1:0] cmd_time_lo_q;
  reg [HK_DATA_W-1:0] cmd_time_hi_q;
  reg [HK_DATA_W-1:0] cmd_arg0_q;
  reg [HK_DATA_W-1:0] cmd_arg1_q;
  reg [HK_DATA_W-1:0] time_hi_q;
  reg [IRQ_NUM-1:0] irq_status_q;
  reg [IRQ_NUM-1:0] irq_enable_q;
  reg active_q;
  reg ready_q;
  reg prep_error_q;
  reg [HK_PREP_CAUSE_W-1:0] prep_cause_q;
  reg prep_pending_q;
  reg push_busy_q;
  reg rd_wait_q;
  reg [HK_DATA_W-1:0] prdata_q;
  reg rd_error_q;
  reg [HK_OBS_FTW_W-1:0] obs_ftw_q[0:CH-1];
  reg [HK_OBS_RATIO_W-1:0] obs_ratio_q[0:CH-1];
  reg [HK_OBS_LENGTH_W-1:0] obs_length_q[0:CH-1];
  reg [HK_DATA_W-1:0] obs_power_hi_q[0:CH-1];

  // Access decode
  wire [HK_ADDR_W-1:0] word_addr;
  wire access;
  wire wr_access;
  wire rd_access;
  wire rd_first;
  wire strb_ok;

  assign word_addr = {paddr[HK_ADDR_W-1:2], 2'b00};
  assign access = rst_n & psel & penable;
  assign wr_access = access & pwrite;
  assign rd_access = access & ~pwrite;
  assign rd_first = rd_access & ~rd_wait_q;
  assign strb_ok = (pstrb == STRB_ALL);

  wire sel_id = (word_addr == HK_REG_ID);
  wire sel_build = (word_addr == HK_REG_BUILD);
  wire sel_ctrl = (word_addr == HK_REG_CTRL);
  wire sel_status = (word_addr == HK_REG_STATUS);
  wire sel_irq_status = (word_addr == HK_REG_IRQ_STATUS);
  wire sel_irq_enable = (word_addr == HK_REG_IRQ_ENABLE);
  wire sel_time_lo = (word_addr == HK_REG_TIME_LO);
  wire sel_time_hi = (word_addr == HK_REG_TIME_HI);
  wire sel_sync_load_lo = (word_addr == HK_REG_SYNC_LOAD_LO);
  wire sel_sync_load_hi = (word_addr == HK_REG_SYNC_LOAD_HI);
  wire sel_nco_phase0 = (word_addr == HK_REG_NCO_PHASE0);
  wire sel_dither_seed = (word_addr == HK_REG_DITHER_SEED);
  wire sel_mute_pattern = (word_addr == HK_REG_MUTE_PATTERN);
  wire sel_marker = (word_addr == HK_REG_MARKER);
  wire sel_cmd_time_lo = (word_addr == HK_REG_CMD_TIME_LO);
  wire sel_cmd_time_hi = (word_addr == HK_REG_CMD_TIME_HI);
  wire sel_cmd_arg0 = (word_addr == HK_REG_CMD_ARG0);
  wire sel_cmd_arg1 = (word_addr == HK_REG_CMD_ARG1);
  wire sel_cmd_push = (word_addr == HK_REG_CMD_PUSH);

  // Counters and banks, the last word of each bank is a hole. Address bit 7
  // picks the second center words, which OSC1 leaves unmapped.
  wire [4:0] cnt_index = word_addr[6:2];
  wire sel_cnt = (word_addr[HK_ADDR_W-1:7] == HK_REG_CNT_BASE[HK_ADDR_W-1:7]) &&
      (cnt_index < CNT_INDEX_END);
  wire bank_addr_sel = word_addr[6];
  wire [BANK_INDEX_W-1:0] bank_index = {word_addr[7], word_addr[5:2]};
  wire sel_bank_main = (word_addr[HK_ADDR_W-1:7] == HK_REG_BANK0[HK_ADDR_W-1:7]) &&
      (bank_index[3:0] != BANK_INDEX_HOLE);
  wire sel_bank_kc_b = !OSC1 && (word_addr[HK_ADDR_W-1:7] == HK_REG_BANK0_KC2[HK_ADDR_W-1:7]) &&
      (word_addr[5:3] == 3'd0);
  wire sel_bank = sel_bank_main | sel_bank_kc_b;

  // Observation channels, six words each
  wire obs_channel = word_addr[6];
  wire [OBS_INDEX_W-1:0] obs_index = word_addr[5:2];
  wire sel_obs = (word_addr[HK_ADDR_W-1:7] == HK_REG_OBS_BASE[HK_ADDR_W-1:7]) &&
      (obs_index < HK_OBS_REGS[OBS_INDEX_W-1:0]);
  wire sel_obs_ctrl = sel_obs && (obs_index == HK_OBS_CTRL[OBS_INDEX_W-1:0]);
  wire sel_obs_status = sel_obs && (obs_index == HK_OBS_STATUS[OBS_INDEX_W-1:0]);
  wire sel_obs_ftw = sel_obs && (obs_index == HK_OBS_FTW[OBS_INDEX_W-1:0]);
  wire sel_obs_setup = sel_obs && (obs_index == HK_OBS_SETUP[OBS_INDEX_W-1:0]);
  wire sel_obs_power_lo = sel_obs && (obs_index == HK_OBS_POWER_LO[OBS_INDEX_W-1:0]);
  wire sel_obs_power_hi = sel_obs && (obs_index == HK_OBS_POWER_HI[OBS_INDEX_W-1:0]);

  // Oscillator range, decoded by hk_osc in OSC1
  wire sel_osc = OSC1 && (word_addr[HK_ADDR_W-1:8] == HK_REG_OSC_BASE[HK_ADDR_W-1:8]);

  wire sel_rw = sel_ctrl | sel_irq_status | sel_irq_enable | sel_sync_load_lo |
      sel_sync_load_hi | sel_nco_phase0 | sel_dither_seed | sel_mute_pattern | sel_marker |
      sel_cmd_time_lo | sel_cmd_time_hi | sel_cmd_arg0 | sel_cmd_arg1 | sel_bank | sel_obs_ctrl |
      sel_obs_ftw | sel_obs_setup;
  wire sel_ro = sel_id | sel_build | sel_status | sel_time_lo | sel_time_hi | sel_cnt |
      sel_obs_status | sel_obs_power_lo | sel_obs_power_hi;

  // Refused writes
  // The engine drops its busy flag in the cycle it reports the outcome, and
  // the outcome registers load at the end of that cycle. Busy therefore holds
  // through the done cycle, so no read sees neither busy nor an outcome.
  wire prep_busy = prep_pending_q | lf_prep_busy | lf_prep_done;
  wire bank_locked = (bank_addr_sel == active_q) | prep_busy | seq_swap_pending;
  wire ctrl_refused = pwdata[HK_CTRL_PREPARE] & (prep_busy | seq_swap_pending);
  wire sync_lo_refused = |pwdata[HK_SYNC_LOAD_ALIGN-1:0];
  wire seed_refused = ~|pwdata[HK_SEED_W-1:0];
  wire marker_refused = pwdata[HK_MARKER_W-1:0] < MARKER_MIN;
  wire [HK_OBS_RATIO_W-1:0] obs_ratio_wr = pwdata[HK_OBS_SETUP_RATIO_LSB+:HK_OBS_RATIO_W];
  wire obs_ratio_refused = (obs_ratio_wr < OBS_RATIO_MIN) | (obs_ratio_wr > OBS_RATIO_MAX);

  wire wr_refused = (sel_ctrl & ctrl_refused) | (sel_sync_load_lo & sync_lo_refused) |
      (sel_dither_seed & seed_refused) | (sel_marker & marker_refused) |
      (sel_bank & bank_locked) | (sel_obs_setup & obs_ratio_refused);
  wire wr_ok = wr_access & strb_ok & sel_rw & ~wr_refused;
  wire osc_refused = sel_osc & osc_error;
  wire band_wr_sel;
  wire band_rd_sel;
  wire wr_error = ~strb_ok | ~(sel_rw | sel_cmd_push | sel_osc | band_wr_sel) | wr_refused |
      osc_refused;
  wire rd_error = ~(sel_rw | sel_ro | sel_cmd_push | sel_osc | band_rd_sel) | osc_refused;

  wire wr_ctrl = wr_ok & sel_ctrl;
  wire prep_accept = wr_ctrl & pwdata[HK_CTRL_PREPARE];
  wire cnt_clear = wr_ctrl & pwdata[HK_CTRL_CLEAR_COUNTERS];
  wire bank_wr_en = wr_ok & sel_bank;
  wire osc_bank_wr = OSC1 & osc_bank_write;

  // Oscillator access, held back from writes with partial strobes
  assign reg_osc_sel   = sel_osc & ((wr_access & strb_ok) | rd_first);
  assign reg_osc_write = pwrite;
  assign reg_osc_addr  = word_addr[OSC_ADDR_W+1:2];
  assign reg_osc_wdata = pwdata;

  // Command push handshake
  wire push_access = wr_access & strb_ok & sel_cmd_push;

  assign reg_cmd_push = push_access & ~push_busy_q;
  assign reg_cmd_type = pwdata[HK_CMD_TYPE_W-1:0];
  assign reg_cmd_time = {cmd_time_hi_q, cmd_time_lo_q};
  assign reg_cmd_arg0 = cmd_arg0_q;
  assign reg_cmd_arg1 = cmd_arg1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy_q <= 1'b0;
    end else begin
      push_busy_q <= push_access & ~seq_push_done;
    end
  end

  // Band B rows
  wire band_push_access;
  wire band_push_wait;
  wire band_push_error;
  wire [HK_DATA_W-1:0] band_rd_data;
  // Taken by IRQ_STATUS only in TX4D
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HK_IRQ_B_NUM-1:0] band_irq_set;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (TX4D) begin : g_band
      hk_reg_band u_band (
          .clk              (clk),
          .rst_n            (rst_n),
          .band_addr        (word_addr),
          .band_wr_access   (wr_access),
          .band_strb_ok     (strb_ok),
          .band_wdata       (pwdata),
          .band_cnt_clear   (cnt_clear),
          .seq_b_push_done  (seq_b_push_done),
          .seq_b_push_error (seq_b_push_error),
          .seq_b_rej_late   (seq_b_rej_late),
          .seq_b_rej_order  (seq_b_rej_order),
          .seq_b_rej_spacing(seq_b_rej_spacing),
          .seq_b_rej_full   (seq_b_rej_full),
          .seq_b_level      (seq_b_level),
          .seq_b_flush_inc  (seq_b_flush_inc),
          .ing_b_late_inc   (ing_b_late_inc),
          .ing_b_flush_inc  (ing_b_flush_inc),
          .ing_b_underflow  (ing_b_underflow),
          .ing_b_drop       (ing_b_drop),
          .band_wr_sel      (band_wr_sel),
          .band_rd_sel      (band_rd_sel),
          .band_push_access (band_push_access),
          .band_push_wait   (band_push_wait),
          .band_push_error  (band_push_error),
          .band_rd_data     (band_rd_data),
          .band_irq_set     (band_irq_set),
          .reg_b_cmd_push   (reg_b_cmd_push),
          .reg_b_cmd_type   (reg_b_cmd_type),
          .reg_b_cmd_time   (reg_b_cmd_time),
          .reg_b_cmd_arg0   (reg_b_cmd_arg0),
          .reg_b_cmd_arg1   (reg_b_cmd_arg1),
          .reg_b_nco_phase0 (reg_b_nco_phase0)
      );
    end else begin : g_no_band
      assign band_wr_sel = 1'b0;
      assign band_rd_sel = 1'b0;
      assign band_push_access = 1'b0;
      assign band_push_wait = 1'b0;
      assign band_push_error = 1'b0;
      assign band_rd_data = {HK_DATA_W{1'b0}};
      assign band_irq_set = {HK_IRQ_B_NUM{1'b0}};
      assign reg_b_cmd_push = 1'b0;
      assign reg_b_cmd_type = {HK_CMD_TYPE_W{1'b0}};
      assign reg_b_cmd_time = {HK_TIME_W{1'b0}};
      assign reg_b_cmd_arg0 = {HK_DATA_W{1'b0}};
      assign reg_b_cmd_arg1 = {HK_DATA_W{1'b0}};
      assign reg_b_nco_phase0 = {HK_PHASE_W{1'b0}};
    end
  endgenerate

  // APB response
  wire [HK_DATA_W-1:0] rd_data;
  wire push_any = push_access | band_push_access;
  wire push_wait = (push_access & ~seq_push_done) | band_push_wait;
  wire push_error = (push_access & seq_push_done & seq_push_error) | band_push_error;

  // Read data is registered in the first access cycle and returned in the second
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q  <= 1'b0;
      prdata_q   <= {HK_DATA_W{1'b0}};
      rd_error_q <= 1'b0;
    end else begin
      rd_wait_q  <= rd_first;
      prdata_q   <= rd_first ? rd_data : {HK_DATA_W{1'b0}};
      rd_error_q <= rd_first & rd_error;
    end
  end

  assign pready  = rst_n & (rd_access ? rd_wait_q : ~push_wait);
  assign pslverr = access & (push_any ? push_error : (pwrite ? wr_error : rd_error_q));
  assign prdata  = prdata_q;

  // Plain settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_load_lo_q <= {HK_DATA_W{1'b0}};
      sync_load_hi_q <= {HK_DATA_W{1'b0}};
      nco_phase0_q <= {HK_PHASE_W{1'b0}};
      dither_seed_q <= HK_DITHER_SEED_RESET[HK_SEED_W-1:0];
      mute_pattern_q <= HK_MUTE_PATTERN_RESET[HK_PATTERN_W-1:0];
      marker_log2_q <= HK_MARKER_RESET[HK_MARKER_W-1:0];
      cmd_time_lo_q <= {HK_DATA_W{1'b0}};
      cmd_time_hi_q <= {HK_DATA_W{1'b0}};
      cmd_arg0_q <= {HK_DATA_W{1'b0}};
      cmd_arg1_q <= {HK_DATA_W{1'b0}};
      irq_enable_q <= {IRQ_NUM{1'b0}};
    end else if (wr_ok) begin
      if (sel_sync_load_lo) sync_load_lo_q <= pwdata;
      if (sel_sync_load_hi) sync_load_hi_q <= pwdata;
      if (sel_nco_phase0) nco_phase0_q <= pwdata;
      if (sel_dither_seed) dither_seed_q <= pwdata[HK_SEED_W-1:0];
      if (sel_mute_pattern) mute_pattern_q <= pwdata[HK_PATTERN_W-1:0];
      if (sel_marker) marker_log2_q <= pwdata[HK_MARKER_W-1:0];
      if (sel_cmd_time_lo) cmd_time_lo_q <= pwdata;
      if (sel_cmd_time_hi) cmd_time_hi_q <= pwdata;
      if (sel_cmd_arg0) cmd_arg0_q <= pwdata;
      if (sel_cmd_arg1) cmd_arg1_q <= pwdata;
      if (sel_irq_enable) irq_enable_q <= pwdata[IRQ_NUM-1:0];
    end
  end

  assign reg_sync_load = {sync_load_hi_q, sync_load_lo_q};
  assign reg_nco_phase0 = nco_phase0_q;
  assign reg_dither_seed = dither_seed_q;
  assign reg_mute_pattern = mute_pattern_q;
  assign reg_marker_log2 = marker_log2_q;

  // Sync arm and time capture
  // A write in the cycle of time_arm_clear lands after the clear, so software
  // can rearm for the next pulse without a gap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_arm_q <= 1'b0;
    end else if (wr_ctrl) begin
      sync_arm_q <= pwdata[HK_CTRL_SYNC_ARM];
    end else if (time_arm_clear) begin
      sync_arm_q <= 1'b0;
    end
  end

  assign reg_sync_arm = sync_arm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi_q <= {HK_DATA_W{1'b0}};
    end else if (rd_first & sel_time_lo) begin
      time_hi_q <= time_out[HK_TIME_W-1:HK_DATA_W];
    end
  end

  // Bank bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ready_q <= 1'b0;
      prep_error_q <= 1'b0;
      prep_cause_q <= {HK_PREP_CAUSE_W{1'b0}};
      prep_pending_q <= 1'b0;
      reg_prep_start <= 1'b0;
    end else begin
      reg_prep_start <= prep_accept;

      if (seq_swap_done) begin
        active_q <= ~active_q;
      end

      if (seq_swap_done | bank_wr_en | osc_bank_wr | prep_accept) begin
        ready_q <= 1'b0;
      end else if (lf_prep_done & ~lf_prep_error) begin
        ready_q <= 1'b1;
      end

      if (prep_accept) begin
        prep_error_q <= 1'b0;
        prep_cause_q <= {HK_PREP_CAUSE_W{1'b0}};
      end else if (lf_prep_done) begin
        prep_error_q <= lf_prep_error;
        prep_cause_q <= lf_prep_cause;
      end

      // Cover the gap until hk_lf raises its own busy flag
      if (prep_accept) begin
        prep_pending_q <= 1'b1;
      end else if (lf_prep_busy | lf_prep_done) begin
        prep_pending_q <= 1'b0;
      end
    end
  end

  assign reg_ready = ready_q;
  assign reg_active = active_q;
  assign reg_prep_busy = prep_busy;
  assign reg_prep_set = ~active_q;

  wire [HK_DATA_W-1:0] bank_rd_data;

  hk_reg_bank #(
      .DUAL_BAND(!OSC1)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr_en   (bank_wr_en),
      .bank_wr_sel  (bank_addr_sel),
      .bank_wr_index(bank_index),
      .bank_wr_data (pwdata),
      .bank_rd_sel  (bank_addr_sel),
      .bank_rd_index(bank_index),
      .bank_rd_data (bank_rd_data),
      .bank_prep_sel(~active_q),
      .reg_prep_cfg (reg_prep_cfg),
      .reg_prep_kc  (reg_prep_kc),
      .reg_prep_kc_b(reg_prep_kc_b),
      .reg_prep_d   (reg_prep_d),
      .reg_prep_band(reg_prep_band),
      .reg_prep_a   (reg_prep_a),
      .reg_prep_b   (reg_prep_b)
  );

  // Interrupts
  wire [IRQ_NUM-1:0] irq_set;
  wire [IRQ_NUM-1:0] irq_clear;

  wire rej_slot = OSC1 & osc_rej_slot;

  assign irq_set[HK_IRQ_CMD_REJECT] = seq_rej_late | seq_rej_order | seq_rej_spacing |
      seq_rej_full | rej_slot;
  assign irq_set[HK_IRQ_SWAP_REJECT] = seq_swap_reject;
  assign irq_set[HK_IRQ_SYNC_LOAD] = time_restart;
  assign irq_set[HK_IRQ_SYNC_UNARMED] = time_sync_unarmed;
  assign irq_set[HK_IRQ_SYNC_FLUSH] = (|seq_flush_inc) | (|ing_flush_inc);
  assign irq_set[HK_IRQ_BURST_DROP] = ing_drop;
  assign irq_set[HK_IRQ_LATE] = |ing_late_inc;
  assign irq_set[HK_IRQ_UNDERFLOW] = ing_underflow;
  assign irq_set[HK_IRQ_OVERLOAD] = stab_overload;
  assign irq_set[HK_IRQ_PREP_DONE] = lf_prep_done;
  assign irq_set[HK_IRQ_OBS_DONE] = |obs_end;
  assign irq_clear = (wr_ok & sel_irq_status) ? pwdata[IRQ_NUM-1:0] : {IRQ_NUM{1'b0}};

  generate
    if (TX4D) begin : g_irq_band
      assign irq_set[HK_IRQ_B_CMD_REJECT+:HK_IRQ_B_NUM] = band_irq_set;
      assign irq_set[HK_IRQ_CLAMP] = |sum_clamp_inc;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_NUM{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Event counters
  wire [CNT_NUM*HK_EV_INC_W-1:0] cnt_inc;
  wire [CNT_NUM*HK_CNT_W-1:0] cnt_value;
  localparam integer PULSE_PAD = HK_EV_INC_W - 1;
  localparam integer LEVEL_PAD = HK_EV_INC_W - HK_QLEVEL_W;

  assign cnt_inc[HK_CNT_CMD_LATE*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, seq_rej_late};
  assign cnt_inc[HK_CNT_CMD_ORDER*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, seq_rej_order};
  assign cnt_inc[HK_CNT_CMD_SPACING*HK_EV_INC_W+:HK_EV_INC_W] = {
    {PULSE_PAD{1'b0}}, seq_rej_spacing
  };
  assign cnt_inc[HK_CNT_CMD_FULL*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, seq_rej_full};
  assign cnt_inc[HK_CNT_SWAP_REJECT*HK_EV_INC_W+:HK_EV_INC_W] = {
    {PULSE_PAD{1'b0}}, seq_swap_reject
  };

  assign cnt_inc[HK_CNT_CMD_FLUSH*HK_EV_INC_W+:HK_EV_INC_W] = {{LEVEL_PAD{1'b0}}, seq_flush_inc};
  assign cnt_inc[HK_CNT_ING_FLUSH*HK_EV_INC_W+:HK_EV_INC_W] = ing_flush_inc;
  assign cnt_inc[HK_CNT_BURST_DROP*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, ing_drop};
  assign cnt_inc[HK_CNT_LATE*HK_EV_INC_W+:HK_EV_INC_W] = ing_late_inc;
  assign cnt_inc[HK_CNT_UNDERFLOW*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, ing_underflow};
  assign cnt_inc[HK_CNT_OVERLOAD*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, stab_overload};
  assign cnt_inc[HK_CNT_SYNC_UNARMED*HK_EV_INC_W+:HK_EV_INC_W] = {
    {PULSE_PAD{1'b0}}, time_sync_unarmed
  };
  assign cnt_inc[HK_CNT_SYNC_LOAD*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, time_restart};

  generate
    if (OSC1) begin : g_osc_cnt
      assign cnt_inc[HK_CNT_OSC_SLOT*HK_EV_INC_W+:HK_EV_INC_W] = {{PULSE_PAD{1'b0}}, rej_slot};
    end
    if (TX4D) begin : g_clamp_cnt
      assign cnt_inc[HK_CNT_CLAMP*HK_EV_INC_W+:HK_EV_INC_W] = sum_clamp_inc;
    end
  endgenerate

  hk_reg_cnt #(
      .COUNTERS(CNT_NUM)
  ) u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(cnt_clear),
      .cnt_inc  (cnt_inc),
      .cnt_value(cnt_value)
  );

  // Observation setup and results
  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_obs
      wire wr_here = wr_ok & (obs_channel == channel);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          obs_ftw_q[channel] <= {HK_OBS_FTW_W{1'b0}};
          obs_ratio_q[channel] <= HK_OBS_SETUP_RESET[HK_OBS_SETUP_RATIO_LSB+:HK_OBS_RATIO_W];
          obs_length_q[channel] <= {HK_OBS_LENGTH_W{1'b0}};
        end else if (wr_here) begin
          if (sel_obs_ftw) obs_ftw_q[channel] <= pwdata;
          if (sel_obs_setup) begin
            obs_ratio_q[channel]  <= pwdata[HK_OBS_SETUP_RATIO_LSB+:HK_OBS_RATIO_W];
            obs_length_q[channel] <= pwdata[HK_OBS_SETUP_LENGTH_LSB+:HK_OBS_LENGTH_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          obs_power_hi_q[channel] <= {HK_DATA_W{1'b0}};
        end else if (rd_first & sel_obs_power_lo & (obs_channel == channel)) begin
          obs_power_hi_q[channel] <= obs_power[channel*HK_OBS_POWER_W+HK_DATA_W+:HK_DATA_W];
        end
      end

      assign reg_obs_start[channel] = wr_here & sel_obs_ctrl & pwdata[HK_OBS_CTRL_START];
      assign reg_obs_ftw[channel*HK_OBS_FTW_W+:HK_OBS_FTW_W] = obs_ftw_q[channel];
      assign reg_obs_ratio_log2[channel*HK_OBS_RATIO_W+:HK_OBS_RATIO_W] = obs_ratio_q[channel];
      assign reg_obs_length[channel*HK_OBS_LENGTH_W+:HK_OBS_LENGTH_W] = obs_length_q[channel];
    end
  endgenerate

  wire [HK_DATA_W-1:0] obs_status_word;
  wire [HK_DATA_W-1:0] obs_setup_word;
  wire [HK_DATA_W-1:0] obs_power_lo;

  assign obs_status_word = {
    {(HK_DATA_W - 3) {1'b0}}, obs_aborted[obs_channel], obs_done[obs_channel], obs_busy[obs_channel]
  };
  assign obs_setup_word = {
    obs_length_q[obs_channel],
    {(HK_OBS_SETUP_LENGTH_LSB - HK_OBS_RATIO_W) {1'b0}},
    obs_ratio_q[obs_channel]
  };
  assign obs_power_lo = obs_power[obs_channel*HK_OBS_POWER_W+:HK_DATA_W];

  // Read mux
  wire [HK_DATA_W-1:0] status_word;
  reg  [HK_DATA_W-1:0] rd_mux;

  assign status_word = {
    {(HK_DATA_W - HK_STATUS_CAUSE_LSB - HK_PREP_CAUSE_W) {1'b0}},
    prep_cause_q,
    {(HK_STATUS_CAUSE_LSB - HK_STATUS_LEVEL_LSB - HK_QLEVEL_W) {1'b0}},
    seq_level,
    2'b00,
    out_muted,
    seq_swap_pending,
    prep_error_q,
    ready_q,
    prep_busy,
    active_q
  };

  always @(*) begin
    rd_mux = {HK_DATA_W{1'b0}};
    case (1'b1)
      sel_id: rd_mux = HK_ID_VALUE;
      sel_build: rd_mux = BUILD_VALUE;
      sel_ctrl: rd_mux[HK_CTRL_SYNC_ARM] = sync_arm_q;
      sel_status: rd_mux = status_word;
      sel_irq_status: rd_mux[IRQ_NUM-1:0] = irq_status_q;
      sel_irq_enable: rd_mux[IRQ_NUM-1:0] = irq_enable_q;
      sel_time_lo: rd_mux = time_out[HK_DATA_W-1:0];
      sel_time_hi: rd_mux = time_hi_q;
      sel_sync_load_lo: rd_mux = sync_load_lo_q;
      sel_sync_load_hi: rd_mux = sync_load_hi_q;
      sel_nco_phase0: rd_mux = nco_phase0_q;
      sel_dither_seed: rd_mux[HK_SEED_W-1:0] = dither_seed_q;
      sel_mute_pattern: rd_mux[HK_PATTERN_W-1:0] = mute_pattern_q;
      sel_marker: rd_mux[HK_MARKER_W-1:0] = marker_log2_q;
      sel_cmd_time_lo: rd_mux = cmd_time_lo_q;
      sel_cmd_time_hi: rd_mux = cmd_time_hi_q;
      sel_cmd_arg0: rd_mux = cmd_arg0_q;
      sel_cmd_arg1: rd_mux = cmd_arg1_q;
      sel_cnt: rd_mux = cnt_value[cnt_index*HK_CNT_W+:HK_CNT_W];
      sel_bank: rd_mux = bank_rd_data;
      sel_obs_status: rd_mux = obs_status_word;
      sel_obs_ftw: rd_mux = obs_ftw_q[obs_channel];
      sel_obs_setup: rd_mux = obs_setup_word;
      sel_obs_power_lo: rd_mux = obs_power_lo;
      sel_obs_power_hi: rd_mux = obs_power_hi_q[obs_channel];
      sel_osc: rd_mux = osc_rdata;
      band_rd_sel: rd_mux = band_rd_data;
      default: rd_mux = {HK_DATA_W{1'b0}};
    endcase
  end

  assign rd_data = rd_mux;

endmodule
