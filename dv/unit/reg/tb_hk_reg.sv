// Unit testbench for hk_reg
module tb_hk_reg;

  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

  // Build under test, set with -GBUILD_TYPE
  parameter int BUILD_TYPE = HK_BUILD_TX4;

  localparam bit OSC1 = BUILD_TYPE == HK_BUILD_OSC1;
  localparam bit TX4D = BUILD_TYPE == HK_BUILD_TX4D;
  localparam int NCNT = OSC1 ? HK_CNT_NUM_OSC1 : TX4D ? HK_CNT_NUM_TX4D : HK_CNT_NUM;
  localparam bit [31:0] BUILD_WORD = OSC1 ? 32'h01000101 : TX4D ? 32'h01000204 : 32'h01000004;
  // IRQ bits 16 to 11 and the band bit of D words, from the TX4D build section
  localparam bit [16:0] IRQ_MASK = TX4D ? 17'h1FFFF : 17'h007FF;
  localparam bit [31:0] D_MASK = OSC1 ? 32'h00FFFFFF : 32'h01FFFFFF;
  localparam int MAX_CYCLES = 200_000;
  localparam int PERIOD = 10;

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(PERIOD / 2) clk = ~clk;

  logic [63:0] time_out;
  logic [63:0] time_jump_value;
  logic time_jump = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_out <= '0;
    else if (time_jump) time_out <= time_jump_value;
    else time_out <= time_out + 64'd4;
  end

  // APB and unit events
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  logic time_restart;
  logic time_restart_early = 1'b0;
  logic time_arm_clear;
  logic time_sync_unarmed;
  logic seq_push_done;
  logic seq_push_error;
  logic seq_rej_late;
  logic seq_rej_order;
  logic seq_rej_spacing;
  logic seq_rej_full;
  logic [5:0] seq_level;
  logic seq_swap_pending;
  logic seq_swap_reject;
  logic seq_swap_done;
  logic [5:0] seq_flush_inc;
  logic [7:0] ing_late_inc;
  logic [7:0] ing_flush_inc;
  logic ing_underflow;
  logic ing_drop;
  logic lf_prep_busy;
  logic lf_prep_done;
  logic lf_prep_error;
  logic [2:0] lf_prep_cause;
  logic stab_overload;
  logic out_muted;
  logic [1:0] obs_busy = '0;
  logic [1:0] obs_done = '0;
  logic [1:0] obs_aborted = '0;
  logic [1:0] obs_end = '0;
  logic [127:0] obs_power = '0;
  logic osc_rej_slot;
  logic seq_b_push_done;
  logic seq_b_push_error;
  logic seq_b_rej_late;
  logic seq_b_rej_order;
  logic seq_b_rej_spacing;
  logic seq_b_rej_full;
  logic [5:0] seq_b_level = '0;
  logic [5:0] seq_b_flush_inc;
  logic [7:0] ing_b_late_inc;
  logic [7:0] ing_b_flush_inc;
  logic ing_b_underflow;
  logic ing_b_drop;
  logic [7:0] sum_clamp_inc;
  wire [31:0] osc_rdata;
  wire osc_error;
  wire osc_bank_write;

  wire reg_sync_arm;
  wire [63:0] reg_sync_load;
  wire [31:0] reg_nco_phase0;
  wire [30:0] reg_dither_seed;
  wire [3:0] reg_mute_pattern;
  wire [4:0] reg_marker_log2;
  wire reg_cmd_push;
  wire [2:0] reg_cmd_type;
  wire [63:0] reg_cmd_time;
  wire [31:0] reg_cmd_arg0;
  wire [31:0] reg_cmd_arg1;
  wire reg_ready;
  wire reg_prep_start;
  wire reg_prep_set;
  wire [31:0] reg_prep_cfg;
  wire [47:0] reg_prep_kc;
  wire [95:0] reg_prep_d;
  wire [95:0] reg_prep_a;
  wire [95:0] reg_prep_b;
  wire [47:0] reg_prep_kc_b;
  wire [3:0] reg_prep_band;
  wire reg_b_cmd_push;
  wire [2:0] reg_b_cmd_type;
  wire [63:0] reg_b_cmd_time;
  wire [31:0] reg_b_cmd_arg0;
  wire [31:0] reg_b_cmd_arg1;
  wire [31:0] reg_b_nco_phase0;
  wire [1:0] reg_obs_start;
  wire [63:0] reg_obs_ftw;
  wire [7:0] reg_obs_ratio_log2;
  wire [31:0] reg_obs_length;
  wire reg_active;
  wire reg_prep_busy;
  wire reg_osc_sel;
  wire reg_osc_write;
  wire [5:0] reg_osc_addr;
  wire [31:0] reg_osc_wdata;
  wire irq;

  hk_reg #(
      .BUILD_TYPE(BUILD_TYPE)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .time_out          (time_out),
      .time_restart_early(time_restart_early),
      .time_arm_clear    (time_arm_clear),
      .time_sync_unarmed (time_sync_unarmed),
      .seq_push_done     (seq_push_done),
      .seq_push_error    (seq_push_error),
      .seq_rej_late      (seq_rej_late),
      .seq_rej_order     (seq_rej_order),
      .seq_rej_spacing   (seq_rej_spacing),
      .seq_rej_full      (seq_rej_full),
      .seq_level         (seq_level),
      .seq_swap_pending  (seq_swap_pending),
      .seq_swap_reject   (seq_swap_reject),
      .seq_swap_done     (seq_swap_done),
      .seq_flush_inc     (seq_flush_inc),
      .osc_rdata         (osc_rdata),
      .osc_error         (osc_error),
      .osc_bank_write    (osc_bank_write),
      .osc_rej_slot      (osc_rej_slot),
      .ing_late_inc      (ing_late_inc),
      .ing_flush_inc     (ing_flush_inc),
      .ing_underflow     (ing_underflow),
      .ing_drop          (ing_drop),
      .lf_prep_busy      (lf_prep_busy),
      .lf_prep_done      (lf_prep_done),
      .lf_prep_error     (lf_prep_error),
      .lf_prep_cause     (lf_prep_cause),
      .stab_overload     (stab_overload),
      .out_muted         (out_muted),
      .obs_busy          (obs_busy),
      .obs_done          (obs_done),
      .obs_aborted       (obs_aborted),
      .obs_end           (obs_end),
      .obs_power         (obs_power),
      .reg_obs_start     (reg_obs_start),
      .reg_obs_ftw       (reg_obs_ftw),
      .reg_obs_ratio_log2(reg_obs_ratio_log2),
      .reg_obs_length    (reg_obs_length),
      .reg_sync_arm      (reg_sync_arm),
      .reg_sync_load     (reg_sync_load),
      .reg_nco_phase0    (reg_nco_phase0),
      .reg_dither_seed   (reg_dither_seed),
      .reg_mute_pattern  (reg_mute_pattern),
      .reg_marker_log2   (reg_marker_log2),
      .reg_cmd_push      (reg_cmd_push),
      .reg_cmd_type      (reg_cmd_type),
      .reg_cmd_time      (reg_cmd_time),
      .reg_cmd_arg0      (reg_cmd_arg0),
      .reg_cmd_arg1      (reg_cmd_arg1),
      .reg_ready         (reg_ready),
      .reg_active        (reg_active),
      .reg_prep_busy     (reg_prep_busy),
      .reg_prep_start    (reg_prep_start),
      .reg_prep_set      (reg_prep_set),
      .reg_prep_cfg      (reg_prep_cfg),
      .reg_prep_kc       (reg_prep_kc),
      .reg_prep_d        (reg_prep_d),
      .reg_prep_a        (reg_prep_a),
      .reg_prep_b        (reg_prep_b),
      .reg_osc_sel       (reg_osc_sel),
      .reg_osc_write     (reg_osc_write),
      .reg_osc_addr      (reg_osc_addr),
      .reg_osc_wdata     (reg_osc_wdata),
      .seq_b_push_done   (seq_b_push_done),
      .seq_b_push_error  (seq_b_push_error),
      .seq_b_rej_late    (seq_b_rej_late),
      .seq_b_rej_order   (seq_b_rej_order),
      .seq_b_rej_spacing (seq_b_rej_spacing),
      .seq_b_rej_full    (seq_b_rej_full),
      .seq_b_level       (seq_b_level),
      .seq_b_flush_inc   (seq_b_flush_inc),
      .ing_b_late_inc    (ing_b_late_inc),
      .ing_b_flush_inc   (ing_b_flush_inc),
      .ing_b_underflow   (ing_b_underflow),
      .ing_b_drop        (ing_b_drop),
      .sum_clamp_inc     (sum_clamp_inc),
      .reg_b_cmd_push    (reg_b_cmd_push),
      .reg_b_cmd_type    (reg_b_cmd_type),
      .reg_b_cmd_time    (reg_b_cmd_time),
      .reg_b_cmd_arg0    (reg_b_cmd_arg0),
      .reg_b_cmd_arg1    (reg_b_cmd_arg1),
      .reg_b_nco_phase0  (reg_b_nco_phase0),
      .reg_prep_kc_b     (reg_prep_kc_b),
      .reg_prep_band     (reg_prep_band),
      .irq               (irq)
  );

  // Oscillator range stand-in. Each word index has its own refusal and bank
  // flags, so hk_reg must pass on whatever hk_osc answers.
  bit [31:0] osc_mem[64];
  bit osc_refuse[64];
  bit osc_bank[64];

  assign osc_rdata = osc_mem[reg_osc_addr];
  assign osc_error = reg_osc_sel & osc_refuse[reg_osc_addr];
  assign osc_bank_write = reg_osc_sel & reg_osc_write & !osc_refuse[reg_osc_addr] &
      osc_bank[reg_osc_addr];

  task automatic osc_flags_draw(input int refuse_pct, input int bank_pct);
    foreach (osc_refuse[i]) begin
      osc_refuse[i] = $urandom_range(0, 99) < refuse_pct;
      osc_bank[i]   = $urandom_range(0, 99) < bank_pct;
    end
  endtask

  // Preload of the OSC1 counter, which only exists in that build
  event osc_cnt_poke;
  bit [31:0] osc_cnt_poke_value;
  if (OSC1) begin : g_osc_cnt_poke
    always @(osc_cnt_poke) dut.u_cnt.g_cnt[HK_CNT_OSC_SLOT].count_q = osc_cnt_poke_value;
  end

  // Preload of CNT_CLAMP and the band B counters (packed without the hole), TX4D only
  event band_cnt_poke;
  bit [31:0] band_cnt_poke_value[10];
  if (TX4D) begin : g_band_cnt_poke
    always @(band_cnt_poke) dut.u_cnt.g_cnt[HK_CNT_CLAMP].count_q = band_cnt_poke_value[4];
    for (genvar c = 0; c < 9; c++) begin : g_cnt
      localparam int ROW = c < 4 ? c : c + 1;
      always @(band_cnt_poke) dut.g_band.u_band.u_cnt.g_cnt[c].count_q = band_cnt_poke_value[ROW];
    end
  end

  // Failure reporting
  int checks = 0;
  string test_name;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  // Stimulus knobs
  int ev_rate = 0;  // random event chance per cycle in 1/1000
  bit lf_auto = 1'b1;
  int lf_error_rate = 0;  // percent
  bit swap_auto = 1'b0;
  int push_error_rate = 50;  // percent
  int band_ev_rate = 0;  // band B and clamp events in 1/1000, ev_rate counts in TX4D

  // Scoreboard model, written from the register map
  bit m_sync_arm;
  bit [31:0] m_sync_lo, m_sync_hi, m_phase0, m_cmd_tlo, m_cmd_thi, m_arg0, m_arg1, m_time_hi;
  bit [30:0] m_seed;
  bit [ 3:0] m_pattern;
  bit [ 4:0] m_marker;
  bit [16:0] m_irq_status, m_irq_enable;
  bit [31:0] m_obs_ftw[2], m_obs_power_hi[2];
  bit [3:0] m_obs_ratio[2];
  bit [15:0] m_obs_length[2];
  bit m_irq;
  bit m_active, m_ready, m_prep_error, m_prep_flag;
  bit [2:0] m_prep_cause;
  bit [31:0] m_cnt[NCNT];
  bit [31:0] m_bank[2][17];
  bit [31:0] m_phase0_b, m_cmd_b_tlo, m_cmd_b_thi, m_arg0_b, m_arg1_b;
  bit [31:0] m_cnt_b[10];

  // PREP_BUSY falls only once the outcome bits are set
  function automatic bit m_prep_busy();
    return m_prep_flag | lf_prep_busy | lf_prep_done;
  endfunction

  task automatic model_reset();
    m_sync_arm = 0;
    m_sync_lo = 0;
    m_sync_hi = 0;
    m_phase0 = 0;
    m_cmd_tlo = 0;
    m_cmd_thi = 0;
    m_arg0 = 0;
    m_arg1 = 0;
    m_time_hi = 0;
    m_seed = 31'd1;
    m_pattern = 4'h5;
    m_marker = 5'd8;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq = 0;
    m_active = 0;
    m_ready = 0;
    m_prep_error = 0;
    m_prep_cause = 0;
    m_prep_flag = 0;
    foreach (m_cnt[i]) m_cnt[i] = 0;
    foreach (m_cnt_b[i]) m_cnt_b[i] = 0;
    m_phase0_b = 0;
    m_cmd_b_tlo = 0;
    m_cmd_b_thi = 0;
    m_arg0_b = 0;
    m_arg1_b = 0;
    foreach (m_obs_ftw[c]) begin
      m_obs_ftw[c] = 0;
      m_obs_power_hi[c] = 0;
      m_obs_ratio[c] = 4'd4;
      m_obs_length[c] = 0;
    end
    foreach (m_bank[b, i]) m_bank[b][i] = 0;
    foreach (osc_mem[i]) osc_mem[i] = 0;
  endtask

  // Register lookup: read value, error and whether a write is stored
  typedef enum {
    K_NONE,
    K_RO,
    K_RW,
    K_WO,
    K_BANK,
    K_CNT,
    K_OSC
  } kind_t;

  function automatic kind_t reg_kind(input bit [11:0] a);
    bit [11:0] w = {a[11:2], 2'b00};
    case (w)
      12'h000, 12'h004, 12'h00C, 12'h018, 12'h01C: return K_RO;
      12'h008, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034: return K_RW;
      12'h040, 12'h044, 12'h048, 12'h04C: return K_RW;
      12'h050: return K_WO;
      default: ;
    endcase
    if (TX4D) begin
      case (w)
        12'h40C: return K_RO;
        12'h428, 12'h440, 12'h444, 12'h448, 12'h44C: return K_RW;
        12'h450: return K_WO;
        default: ;
      endcase
      if (w >= 12'h480 && w <= 12'h4A4 && w != 12'h490) return K_CNT;
    end
    if (w >= 12'h080 && w <= ((OSC1 || TX4D) ? 12'h0B4 : 12'h0B0)) return K_CNT;
    if (OSC1 && w >= 12'h300 && w <= 12'h3FC) return K_OSC;
    if (w >= 12'h100 && w <= 12'h138) return K_BANK;
    if (w >= 12'h140 && w <= 12'h178) return K_BANK;
    if (!OSC1 && (w == 12'h180 || w == 12'h184 || w == 12'h1C0 || w == 12'h1C4)) return K_BANK;
    if (w >= 12'h200 && w <= 12'h27C) begin
      case (w[5:2])
        4'd0, 4'd2, 4'd3: return K_RW;
        4'd1, 4'd4, 4'd5: return K_RO;
        default: return K_NONE;
      endcase
    end
    return K_NONE;
  endfunction

  // Bank word of an address: 15 words, then KC2 and KC3
  function automatic int bank_word(input bit [11:0] w);
    return w[7] ? 15 + w[2] : w[5:2];
  endfunction

  function automatic bit [31:0] bank_mask(input int word);
    if (word == 0) return 32'h0FFFFF03;
    if (word >= 3 && word <= 6) return D_MASK;
    return 32'h00FFFFFF;
  endfunction

  function automatic bit [31:0] model_read(input bit [11:0] a);
    bit [11:0] w = {a[11:2], 2'b00};
    case (w)
      12'h000: return 32'h484B4453;
      12'h004: return BUILD_WORD;
      12'h008: return {31'd0, m_sync_arm};
      12'h00C:
      return {
        13'd0,
        m_prep_cause,
        2'd0,
        seq_level,
        2'd0,
        out_muted,
        seq_swap_pending,
        m_prep_error,
        m_ready,
        m_prep_busy(),
        m_active
      };
      12'h010: return {15'd0, m_irq_status};
      12'h014: return {15'd0, m_irq_enable};
      12'h018: return time_out[31:0];
      12'h01C: return m_time_hi;
      12'h020: return m_sync_lo;
      12'h024: return m_sync_hi;
      12'h028: return m_phase0;
      12'h02C: return {1'b0, m_seed};
      12'h030: return {28'd0, m_pattern};
      12'h034: return {27'd0, m_marker};
      12'h040: return m_cmd_tlo;
      12'h044: return m_cmd_thi;
      12'h048: return m_arg0;
      12'h04C: return m_arg1;
      default: ;
    endcase
    if (reg_kind(a) == K_CNT && w[10]) return m_cnt_b[(w-12'h480)>>2];
    if (reg_kind(a) == K_CNT) return m_cnt[(w-12'h080)>>2];
    if (reg_kind(a) == K_BANK) return m_bank[w[6]][bank_word(w)];
    if (reg_kind(a) != K_NONE) begin
      case (w)
        12'h40C: return {18'd0, seq_b_level, 8'd0};
        12'h428: return m_phase0_b;
        12'h440: return m_cmd_b_tlo;
        12'h444: return m_cmd_b_thi;
        12'h448: return m_arg0_b;
        12'h44C: return m_arg1_b;
        default: ;
      endcase
    end
    if (reg_kind(a) == K_OSC) return osc_mem[w[7:2]];
    if (w >= 12'h200 && w <= 12'h27C) begin
      case (w[5:2])
        4'd1: return {29'd0, obs_aborted[w[6]], obs_done[w[6]], obs_busy[w[6]]};
        4'd2: return m_obs_ftw[w[6]];
        4'd3: return {m_obs_length[w[6]], 12'd0, m_obs_ratio[w[6]]};
        4'd4: return obs_power[64*w[6]+:32];
        4'd5: return m_obs_power_hi[w[6]];
        default: return 32'd0;
      endcase
    end
    return 32'd0;
  endfunction

  // Refused writes per register
  function automatic bit model_refused(input bit [11:0] a, input bit [31:0] d);
    bit [11:0] w = {a[11:2], 2'b00};
    if (w == 12'h008) return d[1] && (m_prep_busy() || seq_swap_pending);
    if (w == 12'h020) return d[3:0] != 0;
    if (w == 12'h02C) return d[30:0] == 0;
    if (w == 12'h034) return d[4:0] < 2;
    if (reg_kind(a) == K_BANK) return (w[6] == m_active) || m_prep_busy() || seq_swap_pending;
    if (w >= 12'h200 && w <= 12'h27C && w[5:2] == 3) return d[3:0] < 4 || d[3:0] > 10;
    return 0;
  endfunction

  function automatic bit model_error(input bit wr, input bit [11:0] a, input bit [31:0] d,
                                     input bit [3:0] s);
    kind_t k = reg_kind(a);
    if (k == K_NONE) return 1;
    if (!wr) return (k == K_OSC) && osc_refuse[a[7:2]];
    if (s != 4'hF) return 1;
    if (k == K_OSC) return osc_refuse[a[7:2]];
    if (k == K_RO || k == K_CNT) return 1;
    return model_refused(a, d);
  endfunction

  // Test-side view of completed accesses
  bit [31:0] last_rdata;
  bit last_error;
  int push_cycles;
  int push_delay_plan = 1;
  int push_delay = 0;
  bit push_error_plan;
  int push_reason_plan;
  int pushes_seen = 0;
  int push_b_cycles;
  int push_b_delay_plan = 1;
  int push_b_delay = 0;
  bit push_b_error_plan = 0;
  int push_b_reason_plan = 0;
  int pushes_b_seen = 0;
  int prep_req = -1;
  bit rd_pending = 0;
  bit rd_first;
  bit [31:0] rd_expect_data;
  bit rd_expect_error;

  function automatic bit [31:0] sat_add(input bit [31:0] c, input int inc);
    longint s = longint'(c) + inc;
    return (s > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : s[31:0];
  endfunction

  // Compare and advance the model at every edge
  always @(posedge clk) begin
    bit acc, wr, err, accepted;
    bit [11:0] w;
    bit [31:0] exp_rd;
    bit [16:0] set, clr;
    bit [1:0] obs_start_expect;
    int inc[NCNT];
    int inc_b[10];
    bit push_b_expect;
    bit osc_sel_expect;
    bit clear_cnt, prep_go;

    if (!rst_n) begin
      model_reset();
      if (pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
      push_cycles = 0;
      push_b_cycles = 0;
      prep_req = -1;
      rd_pending = 0;
    end else begin
      // Outputs against the model
      if (reg_sync_arm !== m_sync_arm) fail("reg_sync_arm");
      if (reg_sync_load !== {m_sync_hi, m_sync_lo}) fail("reg_sync_load");
      if (reg_nco_phase0 !== m_phase0) fail("reg_nco_phase0");
      if (reg_dither_seed !== m_seed) fail("reg_dither_seed");
      if (reg_mute_pattern !== m_pattern) fail("reg_mute_pattern");
      if (reg_marker_log2 !== m_marker) fail("reg_marker_log2");
      if (reg_ready !== m_ready) fail("reg_ready");
      if (reg_prep_set !== !m_active) fail("reg_prep_set");
      if (reg_active !== m_active) fail("reg_active");
      if (reg_prep_busy !== m_prep_busy()) fail("reg_prep_busy");
      if (irq !== m_irq) fail("irq");
      if (reg_prep_cfg !== m_bank[!m_active][0]) fail("reg_prep_cfg");
      for (int c = 0; c < 2; c++) begin
        if (reg_obs_ftw[32*c+:32] !== m_obs_ftw[c]) fail("reg_obs_ftw");
        if (reg_obs_ratio_log2[4*c+:4] !== m_obs_ratio[c]) fail("reg_obs_ratio_log2");
        if (reg_obs_length[16*c+:16] !== m_obs_length[c]) fail("reg_obs_length");
      end
      if (reg_prep_kc !== {m_bank[!m_active][2][23:0], m_bank[!m_active][1][23:0]})
        fail("reg_prep_kc");
      if (reg_prep_kc_b !== {m_bank[!m_active][16][23:0], m_bank[!m_active][15][23:0]})
        fail("reg_prep_kc_b");
      if (reg_b_nco_phase0 !== m_phase0_b) fail("reg_b_nco_phase0");
      if (!TX4D && {reg_b_cmd_type, reg_b_cmd_time, reg_b_cmd_arg0, reg_b_cmd_arg1} !== '0)
        fail("band B command outputs outside TX4D");
      for (int r = 0; r < 4; r++) begin
        if (reg_prep_band[r] !== m_bank[!m_active][3+r][24]) fail("reg_prep_band");
        if (reg_prep_d[24*r+:24] !== m_bank[!m_active][3+r][23:0]) fail("reg_prep_d");
        if (reg_prep_a[24*r+:24] !== m_bank[!m_active][7+r][23:0]) fail("reg_prep_a");
        if (reg_prep_b[24*r+:24] !== m_bank[!m_active][11+r][23:0]) fail("reg_prep_b");
      end
      checks++;

      // APB access
      acc = psel && penable;
      wr = pwrite;
      w = {paddr[11:2], 2'b00};
      accepted = 0;
      rd_first = 0;

      // Band B push: first access cycle of a full-strobe CMD_B_PUSH write in TX4D
      push_b_expect = TX4D && acc && wr && w == 12'h450 && pstrb == 4'hF && push_b_cycles == 0;
      if (reg_b_cmd_push !== push_b_expect) fail("reg_b_cmd_push");
      if (push_b_expect) begin
        if (reg_b_cmd_type !== pwdata[2:0]) fail("reg_b_cmd_type");
        if (reg_b_cmd_time !== {m_cmd_b_thi, m_cmd_b_tlo}) fail("reg_b_cmd_time");
        if (reg_b_cmd_arg0 !== m_arg0_b || reg_b_cmd_arg1 !== m_arg1_b) fail("reg_b_cmd_arg");
        push_b_delay = push_b_delay_plan;
        pushes_b_seen++;
      end

      // Oscillator select: first access cycle, full strobes on a write
      osc_sel_expect = acc && reg_kind(paddr) == K_OSC && (wr ? pstrb == 4'hF : !rd_pending);
      if (reg_osc_sel !== osc_sel_expect) fail("reg_osc_sel");
      if (osc_sel_expect) begin
        if (reg_osc_write !== wr) fail("reg_osc_write");
        if (reg_osc_addr !== w[7:2]) fail("reg_osc_addr");
        if (reg_osc_wdata !== pwdata) fail("reg_osc_wdata");
      end

      if (acc && !wr) begin
        // A read waits one cycle and returns what the first cycle saw
        if (reg_cmd_push !== 1'b0) fail("reg_cmd_push outside a push");
        push_cycles = 0;
        if (!rd_pending) begin
          if (pready !== 1'b0) fail("read without its wait cycle");
          if (pslverr !== 1'b0 || prdata !== 32'd0) fail("read response in the wait cycle");
          rd_expect_data = model_read(paddr);
          rd_expect_error = model_error(0, paddr, pwdata, pstrb);
          rd_first = 1;
          rd_pending = 1;
        end else begin
          if (pready !== 1'b1) fail("read not ready in its second cycle");
          if (pslverr !== rd_expect_error)
            fail($sformatf("pslverr %0b at %h read", pslverr, paddr));
          if (prdata !== rd_expect_data)
            fail($sformatf("prdata %h, expected %h at %h", prdata, rd_expect_data, paddr));
          last_error = pslverr;
          last_rdata = prdata;
          rd_pending = 0;
        end
      end else if (acc && wr && w == 12'h050 && pstrb == 4'hF) begin
        // Push: raised in the first access cycle only, done decides the end
        if (reg_cmd_push !== (push_cycles == 0)) fail("reg_cmd_push timing");
        if (reg_cmd_push) begin
          if (reg_cmd_type !== pwdata[2:0]) fail("reg_cmd_type");
          if (reg_cmd_time !== {m_cmd_thi, m_cmd_tlo}) fail("reg_cmd_time");
          if (reg_cmd_arg0 !== m_arg0 || reg_cmd_arg1 !== m_arg1) fail("reg_cmd_arg");
          push_delay = push_delay_plan;
          pushes_seen++;
        end
        if (pready !== seq_push_done) fail("push pready");
        if (pready) begin
          if (pslverr !== seq_push_error) fail("push pslverr");
          if (push_cycles > 2) fail("push took more than 3 cycles");
          last_error  = pslverr;
          last_rdata  = prdata;
          push_cycles = 0;
        end else begin
          push_cycles++;
        end
      end else if (TX4D && acc && wr && w == 12'h450 && pstrb == 4'hF) begin
        // Band B push, held until seq_b_push_done
        if (reg_cmd_push !== 1'b0) fail("reg_cmd_push in a band B push");
        push_cycles = 0;
        if (pready !== seq_b_push_done) fail("band B push pready");
        if (pready) begin
          if (pslverr !== seq_b_push_error) fail("band B push pslverr");
          if (push_b_cycles > 2) fail("band B push took more than 3 cycles");
          last_error = pslverr;
          last_rdata = prdata;
          push_b_cycles = 0;
        end else begin
          push_b_cycles++;
        end
      end else begin
        if (reg_cmd_push !== 1'b0) fail("reg_cmd_push outside a push");
        push_cycles   = 0;
        push_b_cycles = 0;
        if (acc) begin
          if (pready !== 1'b1) fail("wait state on a write");
          err = model_error(wr, paddr, pwdata, pstrb);
          exp_rd = 32'd0;
          if (pslverr !== err) fail($sformatf("pslverr %0b at %h write %0b", pslverr, paddr, wr));
          if (prdata !== exp_rd)
            fail($sformatf("prdata %h, expected %h at %h", prdata, exp_rd, paddr));
          last_error = pslverr;
          last_rdata = prdata;
          accepted   = wr && !err;
        end else if (pslverr !== 1'b0) begin
          fail("pslverr outside an access");
        end
      end

      // Events of this cycle
      set = 0;
      set[0] = seq_rej_late | seq_rej_order | seq_rej_spacing | seq_rej_full |
          (OSC1 & osc_rej_slot);
      set[1] = seq_swap_reject;
      set[2] = time_restart;
      set[3] = time_sync_unarmed;
      set[4] = (seq_flush_inc != 0) || (ing_flush_inc != 0);
      set[5] = ing_drop;
      set[6] = ing_late_inc != 0;
      set[7] = ing_underflow;
      set[8] = stab_overload;
      set[9] = lf_prep_done;
      set[10] = |obs_end;
      set[11] = seq_b_rej_late | seq_b_rej_order | seq_b_rej_spacing | seq_b_rej_full;
      set[12] = (seq_b_flush_inc != 0) || (ing_b_flush_inc != 0);
      set[13] = ing_b_drop;
      set[14] = ing_b_late_inc != 0;
      set[15] = ing_b_underflow;
      set[16] = sum_clamp_inc != 0;
      set &= IRQ_MASK;
      inc_b = '{
          seq_b_rej_late,
          seq_b_rej_order,
          seq_b_rej_spacing,
          seq_b_rej_full,
          0,
          seq_b_flush_inc,
          ing_b_flush_inc,
          ing_b_drop,
          ing_b_late_inc,
          ing_b_underflow
      };
      inc[HK_CNT_CMD_LATE] = seq_rej_late;
      inc[HK_CNT_CMD_ORDER] = seq_rej_order;
      inc[HK_CNT_CMD_SPACING] = seq_rej_spacing;
      inc[HK_CNT_CMD_FULL] = seq_rej_full;
      inc[HK_CNT_SWAP_REJECT] = seq_swap_reject;
      inc[HK_CNT_CMD_FLUSH] = seq_flush_inc;
      inc[HK_CNT_ING_FLUSH] = ing_flush_inc;
      inc[HK_CNT_BURST_DROP] = ing_drop;
      inc[HK_CNT_LATE] = ing_late_inc;
      inc[HK_CNT_UNDERFLOW] = ing_underflow;
      inc[HK_CNT_OVERLOAD] = stab_overload;
      inc[HK_CNT_SYNC_UNARMED] = time_sync_unarmed;
      inc[HK_CNT_SYNC_LOAD] = time_restart;
      if (OSC1) inc[HK_CNT_OSC_SLOT] = osc_rej_slot;
      if (TX4D) inc[HK_CNT_CLAMP] = sum_clamp_inc;
      clr = 0;
      clear_cnt = 0;
      prep_go = 0;

      // Register updates
      m_irq = |(m_irq_status & m_irq_enable);
      if (rd_first && w == 12'h018) m_time_hi = time_out[63:32];
      if (rd_first && w >= 12'h200 && w <= 12'h27C && w[5:2] == 4)
        m_obs_power_hi[w[6]] = obs_power[64*w[6]+32+:32];
      obs_start_expect = 0;
      if (accepted && w >= 12'h200 && w <= 12'h27C && w[5:2] == 0 && pwdata[0])
        obs_start_expect[w[6]] = 1;
      if (reg_obs_start !== obs_start_expect) fail("reg_obs_start");
      if (time_arm_clear) m_sync_arm = 0;
      if (accepted) begin
        case (w)
          12'h008: begin
            m_sync_arm = pwdata[0];
            prep_go = pwdata[1];
            clear_cnt = pwdata[2];
          end
          12'h010: clr = pwdata[16:0] & IRQ_MASK;
          12'h014: m_irq_enable = pwdata[16:0] & IRQ_MASK;
          12'h020: m_sync_lo = pwdata;
          12'h024: m_sync_hi = pwdata;
          12'h028: m_phase0 = pwdata;
          12'h02C: m_seed = pwdata[30:0];
          12'h030: m_pattern = pwdata[3:0];
          12'h034: m_marker = pwdata[4:0];
          12'h040: m_cmd_tlo = pwdata;
          12'h044: m_cmd_thi = pwdata;
          12'h048: m_arg0 = pwdata;
          12'h04C: m_arg1 = pwdata;
          12'h428: m_phase0_b = pwdata;
          12'h440: m_cmd_b_tlo = pwdata;
          12'h444: m_cmd_b_thi = pwdata;
          12'h448: m_arg0_b = pwdata;
          12'h44C: m_arg1_b = pwdata;
          default: ;
        endcase
        if (reg_kind(paddr) == K_BANK)
          m_bank[w[6]][bank_word(w)] = pwdata & bank_mask(bank_word(w));
        if (w >= 12'h200 && w <= 12'h27C && w[5:2] == 2) m_obs_ftw[w[6]] = pwdata;
        if (w >= 12'h200 && w <= 12'h27C && w[5:2] == 3) begin
          m_obs_ratio[w[6]]  = pwdata[3:0];
          m_obs_length[w[6]] = pwdata[31:16];
        end
      end
      m_irq_status = (m_irq_status & ~clr) | set;
      for (int c = 0; c < NCNT; c++) m_cnt[c] = clear_cnt ? 32'd0 : sat_add(m_cnt[c], inc[c]);
      if (TX4D)
        for (int c = 0; c < 10; c++)
        m_cnt_b[c] = (clear_cnt || c == 4) ? 32'd0 : sat_add(m_cnt_b[c], inc_b[c]);
      if (accepted && reg_kind(paddr) == K_OSC) osc_mem[w[7:2]] = pwdata;

      // Bank bookkeeping
      if (prep_go) begin
        if (reg_prep_start !== 1'b0) fail("reg_prep_start early");
        prep_req = 0;
      end else begin
        if (reg_prep_start !== (prep_req == 0)) fail("reg_prep_start");
        if (prep_req >= 0) prep_req--;
      end
      if (seq_swap_done || (accepted && reg_kind(paddr) == K_BANK) || prep_go) m_ready = 0;
      else if (accepted && reg_kind(paddr) == K_OSC && osc_bank[w[7:2]]) m_ready = 0;
      else if (lf_prep_done && !lf_prep_error) m_ready = 1;
      if (prep_go) m_prep_error = 0;
      else if (lf_prep_done) m_prep_error = lf_prep_error;
      if (prep_go) m_prep_cause = 0;
      else if (lf_prep_done) m_prep_cause = lf_prep_cause;
      if (prep_go) m_prep_flag = 1;
      else if (lf_prep_busy || lf_prep_done) m_prep_flag = 0;
      if (seq_swap_done) m_active = !m_active;
    end
  end

  // Unit models: push completion, preparation engine, random events
  int lf_wait = -1;
  int lf_left = 0;
  int swap_left = 0;

  always @(posedge clk) begin
    #1;
    // The unit registers the early restart, so a restart follows it by one cycle
    time_restart = rst_n && time_restart_early;
    time_restart_early = 0;
    time_arm_clear = 0;
    time_sync_unarmed = 0;
    seq_push_done = 0;
    seq_push_error = 0;
    seq_rej_late = 0;
    seq_rej_order = 0;
    seq_rej_spacing = 0;
    seq_rej_full = 0;
    seq_swap_reject = 0;
    seq_swap_done = 0;
    seq_flush_inc = 0;
    ing_late_inc = 0;
    ing_flush_inc = 0;
    ing_underflow = 0;
    ing_drop = 0;
    stab_overload = 0;
    obs_end = 0;
    osc_rej_slot = 0;
    seq_b_push_done = 0;
    seq_b_push_error = 0;
    seq_b_rej_late = 0;
    seq_b_rej_order = 0;
    seq_b_rej_spacing = 0;
    seq_b_rej_full = 0;
    seq_b_flush_inc = 0;
    ing_b_late_inc = 0;
    ing_b_flush_inc = 0;
    ing_b_underflow = 0;
    ing_b_drop = 0;
    sum_clamp_inc = 0;
    time_jump = 0;
    if (lf_auto) lf_prep_done = 0;

    if (!rst_n) begin
      lf_wait = -1;
      lf_left = 0;
      lf_prep_busy = 0;
      lf_prep_error = 0;
      lf_prep_cause = 0;
      push_delay = 0;
      push_b_delay = 0;
      swap_left = 0;
      if (swap_auto) seq_swap_pending = 0;
    end else begin
      // Push outcome after one or two cycles
      if (push_delay == 1) begin
        seq_push_done  = 1;
        seq_push_error = push_error_plan;
        if (push_error_plan) begin
          case (push_reason_plan)
            1: seq_rej_late = 1;
            2: seq_rej_order = 1;
            3: seq_rej_spacing = 1;
            4: seq_rej_full = 1;
            5: osc_rej_slot = 1;
            default: ;
          endcase
        end
        push_delay = 0;
      end else if (push_delay > 1) begin
        push_delay--;
      end

      // Band B queue stand-in, the same answer rules
      if (push_b_delay == 1) begin
        seq_b_push_done  = 1;
        seq_b_push_error = push_b_error_plan;
        if (push_b_error_plan) begin
          case (push_b_reason_plan)
            1: seq_b_rej_late = 1;
            2: seq_b_rej_order = 1;
            3: seq_b_rej_spacing = 1;
            4: seq_b_rej_full = 1;
            default: ;
          endcase
        end
        push_b_delay = 0;
      end else if (push_b_delay > 1) begin
        push_b_delay--;
      end

      // Preparation engine
      if (lf_auto) begin
        if (reg_prep_start) lf_wait = $urandom_range(0, 2);
        if (lf_left > 0) begin
          lf_left--;
          if (lf_left == 0) begin
            lf_prep_busy  = 0;
            lf_prep_done  = 1;
            lf_prep_error = ($urandom_range(0, 99) < lf_error_rate);
            lf_prep_cause = lf_prep_error ? 3'($urandom_range(1, 6)) : 3'd0;
          end
        end else if (lf_wait == 0) begin
          lf_prep_busy = 1;
          lf_left = $urandom_range(1, 12);
          lf_wait = -1;
        end else if (lf_wait > 0) begin
          lf_wait--;
        end
      end

      // Swap bookkeeping of hk_seq
      if (swap_auto) begin
        if (swap_left > 0) begin
          swap_left--;
          if (swap_left == 0) begin
            seq_swap_pending = 0;
            if ($urandom_range(0, 1)) seq_swap_done = 1;
            else seq_swap_reject = 1;
          end
        end else if ($urandom_range(0, 999) < 5) begin
          seq_swap_pending = 1;
          swap_left = $urandom_range(2, 40);
        end
      end

      // Random events
      if (ev_rate > 0) begin
        if ($urandom_range(0, 999) < ev_rate) time_restart_early = 1;
        if ($urandom_range(0, 999) < ev_rate) time_arm_clear = 1;
        if ($urandom_range(0, 999) < ev_rate) time_sync_unarmed = 1;
        if (!swap_auto && $urandom_range(0, 999) < ev_rate) seq_swap_reject = 1;
        if ($urandom_range(0, 999) < ev_rate) seq_flush_inc = $urandom_range(1, 32);
        if ($urandom_range(0, 999) < ev_rate) ing_late_inc = $urandom_range(1, 255);
        if ($urandom_range(0, 999) < ev_rate) ing_flush_inc = $urandom_range(1, 255);
        if ($urandom_range(0, 999) < ev_rate) ing_underflow = 1;
        if ($urandom_range(0, 999) < ev_rate) obs_busy = 2'($urandom);
        if ($urandom_range(0, 999) < ev_rate) obs_done = 2'($urandom);
        if ($urandom_range(0, 999) < ev_rate) obs_aborted = 2'($urandom);
        if ($urandom_range(0, 999) < ev_rate) begin
          obs_end   = 2'($urandom_range(1, 3));
          obs_power = {$urandom, $urandom, $urandom, $urandom};
        end
        if ($urandom_range(0, 999) < ev_rate) ing_drop = 1;
        if ($urandom_range(0, 999) < ev_rate) stab_overload = 1;
        if ($urandom_range(0, 999) < ev_rate) osc_rej_slot = 1;
        if ($urandom_range(0, 999) < ev_rate) out_muted = !out_muted;
        if ($urandom_range(0, 999) < ev_rate) seq_level = $urandom_range(0, 32);
      end

      // Band B and clamp events, also offered to TX4 and OSC1, which must ignore them
      if (band_ev_rate > 0 || (TX4D && ev_rate > 0)) begin
        int rate;
        rate = (band_ev_rate > 0) ? band_ev_rate : ev_rate;
        if ($urandom_range(0, 999) < rate) seq_b_flush_inc = $urandom_range(1, 32);
        if ($urandom_range(0, 999) < rate) ing_b_late_inc = $urandom_range(1, 255);
        if ($urandom_range(0, 999) < rate) ing_b_flush_inc = $urandom_range(1, 255);
        if ($urandom_range(0, 999) < rate) ing_b_underflow = 1;
        if ($urandom_range(0, 999) < rate) ing_b_drop = 1;
        if ($urandom_range(0, 999) < rate) sum_clamp_inc = $urandom_range(1, 4);
        if ($urandom_range(0, 999) < rate) seq_b_level = $urandom_range(0, 32);
        if ($urandom_range(0, 999) < rate / 4) begin
          case ($urandom_range(
              0, 3
          ))
            0: seq_b_rej_late = 1;
            1: seq_b_rej_order = 1;
            2: seq_b_rej_spacing = 1;
            default: seq_b_rej_full = 1;
          endcase
        end
      end
    end
  end

  // APB master
  task automatic apb(input bit wr, input bit [11:0] a, input bit [31:0] d,
                     input bit [3:0] s = 4'hF);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? s : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1;
    do @(posedge clk); while (!pready);
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwdata = $urandom;
    paddr = 12'($urandom);
    pwrite = $urandom;
  endtask

  task automatic wr(input bit [11:0] a, input bit [31:0] d, input bit expect_err = 0);
    apb(1, a, d);
    if (last_error !== expect_err)
      fail($sformatf("write %h to %h, error %0b expected %0b", d, a, last_error, expect_err));
  endtask

  task automatic rd(input bit [11:0] a, output bit [31:0] d);
    apb(0, a, 0);
    d = last_rdata;
  endtask

  task automatic rd_expect(input bit [11:0] a, input bit [31:0] exp);
    bit [31:0] d;
    rd(a, d);
    if (d !== exp) fail($sformatf("read %h: %h, expected %h", a, d, exp));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 0;
    wait_cycles(3);
    @(posedge clk);
    #1 rst_n = 1;
  endtask

  // Event pulse for the next cycle, placed after the unit models
  task automatic pulse(ref logic sig);
    @(posedge clk);
    #2 sig = 1;
  endtask

  // Directed cases
  bit [11:0] rw_regs[] = '{
      12'h008,
      12'h014,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h040,
      12'h044,
      12'h048,
      12'h04C
  };

  task automatic test_access();
    bit [31:0] d;
    // Reset values of the whole map
    for (int a = 0; a < 12'h180; a += 4) apb(0, a[11:0], 0);
    rd_expect(12'h000, 32'h484B4453);
    rd_expect(12'h004, BUILD_WORD);
    rd_expect(12'h02C, 32'h1);
    rd_expect(12'h030, 32'h5);
    rd_expect(12'h034, 32'h8);
    rd_expect(12'h050, 32'h0);

    // Read back of every RW register
    foreach (rw_regs[i]) begin
      repeat (4) begin
        d = $urandom;
        if (rw_regs[i] == 12'h008) d[1] = 0;
        apb(1, rw_regs[i], d);
        apb(0, rw_regs[i], 0);
      end
    end

    // Read-only, strobes and unmapped ranges
    foreach (rw_regs[i]) apb(1, rw_regs[i], $urandom, 4'($urandom_range(0, 14)));
    for (int a = 12'h000; a <= 12'h01C; a += 4) apb(1, a[11:0], $urandom);
    for (int a = 12'h080; a <= 12'h0B0; a += 4) apb(1, a[11:0], $urandom);
    for (int a = 12'h038; a < 12'h040; a += 4) apb($urandom, a[11:0], $urandom);
    for (int a = 12'h054; a < 12'h080; a += 4) apb($urandom, a[11:0], $urandom);
    for (int a = 12'h0B4; a < 12'h100; a += 4) apb($urandom, a[11:0], $urandom);
    apb(0, 12'h13C, 0);
    apb(1, 12'h13C, 1);
    apb(0, 12'h17C, 0);
    apb(1, 12'h17C, 1);
    for (int a = 12'h180; a < 12'h200; a += 4) apb($urandom, a[11:0], $urandom);
    for (int a = 12'h200; a <= 12'h2FC; a += 4) begin
      apb(0, a[11:0], 0);
      if (last_error != (reg_kind(a[11:0]) == K_NONE)) fail("observation range read");
      apb(1, a[11:0], 32'h4);
    end

    // Observation setup, results and the POWER_HI copy
    for (int c = 0; c < 2; c++) begin
      wr(12'h208 + 12'h40 * c, 32'h8765_4321 + c);
      rd_expect(12'h208 + 12'h40 * c, 32'h8765_4321 + c);
      wr(12'h20C + 12'h40 * c, 32'hABCD_FFF7);
      rd_expect(12'h20C + 12'h40 * c, 32'hABCD_0007);
      @(negedge clk) obs_power = {32'h1111_0000 + c, 32'h2222_0000, 32'h3333_0000, 32'h4444_0000};
      rd_expect(12'h214 + 12'h40 * c, 32'h0);
      rd_expect(12'h210 + 12'h40 * c, c ? 32'h2222_0000 : 32'h4444_0000);
      @(negedge clk) obs_power = '0;
      rd_expect(12'h214 + 12'h40 * c, c ? 32'h1111_0001 : 32'h3333_0000);
      @(negedge clk) obs_busy[c] = 1'b1;
      rd_expect(12'h204 + 12'h40 * c, 32'h1);
      wr(12'h200 + 12'h40 * c, 32'h1);
      @(negedge clk) obs_busy = '0;
    end
    for (int a = 12'h300; a <= 12'h3FC; a += 4) begin
      apb(0, a[11:0], 0);
      if (last_error != (OSC1 ? osc_refuse[a[7:2]] : 1'b1)) fail("oscillator range read");
      apb(1, a[11:0], 0);
    end
    for (int a = 12'h400; a <= 12'hFFC; a += 4)
      if ($urandom_range(0, 7) == 0) apb($urandom, a[11:0], 0);

    // Byte offsets are ignored
    wr(12'h049, 32'h1234_5678);
    rd_expect(12'h04B, 32'h1234_5678);

    // TIME_LO and TIME_HI
    @(negedge clk);
    time_jump_value = 64'hDEAD_BEEF_0000_0100;
    time_jump = 1;
    @(posedge clk);
    #2 time_jump = 0;
    rd(12'h018, d);
    rd_expect(12'h01C, 32'hDEAD_BEEF);
    wait_cycles(3);
    rd(12'h01C, d);
    if (d !== 32'hDEAD_BEEF) fail("TIME_HI changed without a TIME_LO read");
  endtask

  task automatic test_refused();
    rd_expect(12'h020, 32'h0);
    for (int n = 1; n < 16; n++) wr(12'h020, 32'hABCD_0000 | n, 1);
    wr(12'h020, 32'hABCD_0010);
    rd_expect(12'h020, 32'hABCD_0010);
    wr(12'h02C, 32'h0, 1);
    wr(12'h02C, 32'h8000_0000, 1);
    wr(12'h02C, 32'h8000_0003);
    rd_expect(12'h02C, 32'h3);
    wr(12'h034, 32'h0, 1);
    wr(12'h034, 32'h1, 1);
    wr(12'h034, 32'h20, 1);
    wr(12'h034, 32'h2);
    wr(12'h034, 32'h1F);
    rd_expect(12'h034, 32'h1F);

    // Observation setup is refused out of range, and accepted while its channel is busy
    for (int r = 0; r < 16; r++) wr(12'h24C, 32'h0003_0000 | r, r < 4 || r > 10);
    rd_expect(12'h24C, 32'h0003_000A);
    @(negedge clk) obs_busy = 2'b10;
    wr(12'h248, 32'h5);
    wr(12'h24C, 32'h5);
    wr(12'h24C, 32'h3, 1);
    wr(12'h20C, 32'h5);
    wr(12'h208, 32'h5);
    wr(12'h240, 32'h1);
    rd_expect(12'h248, 32'h5);
    rd_expect(12'h24C, 32'h5);
    @(negedge clk) obs_busy = 2'b00;
    wr(12'h248, 32'h6);
    wr(12'h24C, 32'h0003_000A);
    rd_expect(12'h248, 32'h6);

    // Bank 0 is active, bank 1 is inactive
    wr(12'h100, 32'h1, 1);
    wr(12'h138, 32'h1, 1);
    wr(12'h140, 32'hFFFF_FFFF);
    rd_expect(12'h140, 32'h0FFF_FF03);
    wr(12'h178, 32'hFFFF_FFFF);
    rd_expect(12'h178, 32'h00FF_FFFF);

    // PREPARE while busy, then bank writes while busy
    lf_auto = 0;
    wr(12'h008, 32'h2);
    wr(12'h008, 32'h2, 1);
    wr(12'h144, 32'h5, 1);
    @(negedge clk) lf_prep_busy = 1;
    wr(12'h008, 32'h3, 1);
    wr(12'h150, 32'h5, 1);
    rd_expect(12'h008, 32'h0);
    @(negedge clk) begin
      lf_prep_busy = 0;
      lf_prep_done = 1;
    end
    @(negedge clk) lf_prep_done = 0;
    rd_expect(12'h00C, {18'd0, seq_level, 2'd0, out_muted, 5'b00100});

    // PREPARE and bank writes while a swap is pending
    @(negedge clk) seq_swap_pending = 1;
    wr(12'h008, 32'h2, 1);
    wr(12'h148, 32'h7, 1);
    wr(12'h008, 32'h1);
    rd_expect(12'h008, 32'h1);
    @(negedge clk) seq_swap_pending = 0;
    wr(12'h148, 32'h7);
    lf_auto = 1;
  endtask

  task automatic test_irq();
    bit [31:0] d;
    wr(12'h014, 32'h7FF);
    // Raise every source once
    fork
      pulse(seq_rej_order);
      pulse(seq_swap_reject);
      pulse(time_restart_early);
      pulse(time_sync_unarmed);
      pulse(ing_drop);
      pulse(ing_underflow);
      pulse(stab_overload);
    join
    @(posedge clk) #2 seq_flush_inc = 6'd3;
    @(posedge clk) #2 ing_late_inc = 8'd9;
    @(posedge clk) #2 lf_auto = 0;
    @(posedge clk) #2 lf_prep_done = 1;
    @(posedge clk) #2 lf_prep_done = 0;
    @(posedge clk) #2 obs_end = 2'b10;
    lf_auto = 1;
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low with every source set");
    rd_expect(12'h010, 32'h7FF);

    // Clear one at a time, irq falls one cycle after the last bit
    for (int b = 0; b < 11; b++) wr(12'h010, 32'h1 << b);
    rd_expect(12'h010, 32'h0);
    if (irq !== 1'b0) fail("irq stays high");

    // Set and clear in one cycle, the set wins
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h010;
    pwdata = 32'h3FF;
    pstrb = 4'hF;
    @(negedge clk) begin
      penable = 1;
      ing_drop = 1;
      stab_overload = 1;
    end
    @(negedge clk) begin
      psel = 0;
      penable = 0;
    end
    rd_expect(12'h010, 32'h120);

    // Enable mask
    wr(12'h014, 32'h0);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq with mask clear");
    wr(12'h014, 32'h20);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq with mask set");
    wr(12'h010, 32'hFFFF_FFFF);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq after clear");

    // Random event load against the model
    ev_rate = 200;
    repeat (300) begin
      d = $urandom;
      case ($urandom_range(
          0, 3
      ))
        0: apb(1, 12'h010, d);
        1: apb(1, 12'h014, d);
        default: apb(0, 12'h010, 0);
      endcase
    end
    ev_rate = 0;
  endtask

  task automatic test_counters();
    bit [31:0] d;
    // Clear beats a same-cycle event
    ev_rate = 300;
    repeat (200) begin
      apb(0, 12'h080 + 4 * $urandom_range(0, 12), 0);
      if ($urandom_range(0, 9) == 0) apb(1, 12'h008, 32'h4);
    end
    ev_rate = 0;

    // Multi-count inputs at their largest step run into saturation. The
    // preload waits until the last random event has reached the counters.
    wait_cycles(4);
    @(negedge clk);
    m_cnt[HK_CNT_CMD_FLUSH] = 32'hFFFF_F000;
    m_cnt[HK_CNT_ING_FLUSH] = 32'hFFFF_0000;
    m_cnt[HK_CNT_LATE] = 32'hFFFF_0000;
    dut.u_cnt.g_cnt[5].count_q = 32'hFFFF_F000;
    dut.u_cnt.g_cnt[6].count_q = 32'hFFFF_0000;
    dut.u_cnt.g_cnt[8].count_q = 32'hFFFF_0000;
    force ing_late_inc = 8'hFF;
    force ing_flush_inc = 8'hFF;
    force seq_flush_inc = 6'h3F;
    wait_cycles(200);
    rd(12'h0A0, d);
    if (d == 32'hFFFF_FFFF) fail("CNT_LATE saturated early");
    wait_cycles(100);
    release ing_late_inc;
    release ing_flush_inc;
    release seq_flush_inc;
    rd_expect(12'h0A0, 32'hFFFF_FFFF);
    rd_expect(12'h098, 32'hFFFF_FFFF);
    rd_expect(12'h094, 32'hFFFF_FFFF);

    // Preload the single-step counters near the top, the three saturated
    // counters are left alone
    @(negedge clk);
    for (int c = 0; c < 13; c++) begin
      if (c != HK_CNT_CMD_FLUSH && c != HK_CNT_ING_FLUSH && c != HK_CNT_LATE)
        m_cnt[c] = 32'hFFFF_FFF0 + c;
    end
    dut.u_cnt.g_cnt[0].count_q  = 32'hFFFF_FFF0;
    dut.u_cnt.g_cnt[1].count_q  = 32'hFFFF_FFF1;
    dut.u_cnt.g_cnt[2].count_q  = 32'hFFFF_FFF2;
    dut.u_cnt.g_cnt[3].count_q  = 32'hFFFF_FFF3;
    dut.u_cnt.g_cnt[4].count_q  = 32'hFFFF_FFF4;
    dut.u_cnt.g_cnt[7].count_q  = 32'hFFFF_FFF7;
    dut.u_cnt.g_cnt[9].count_q  = 32'hFFFF_FFF9;
    dut.u_cnt.g_cnt[10].count_q = 32'hFFFF_FFFA;
    dut.u_cnt.g_cnt[11].count_q = 32'hFFFF_FFFB;
    dut.u_cnt.g_cnt[12].count_q = 32'hFFFF_FFFC;
    if (OSC1) begin
      m_cnt[HK_CNT_OSC_SLOT] = 32'hFFFF_FFFD;
      osc_cnt_poke_value = 32'hFFFF_FFFD;
      ->osc_cnt_poke;
    end
    if (TX4D) begin
      foreach (m_cnt_b[r]) band_cnt_poke_value[r] = m_cnt_b[r];
      band_cnt_poke_value[4] = 32'hFFFF_FFFD;
      m_cnt[HK_CNT_CLAMP] = 32'hFFFF_FFFD;
      ->band_cnt_poke;
    end
    ev_rate = 500;
    for (int n = 0; n < 400; n++) begin
      if (n % 2 == 0) push(3'($urandom), 1, 1, 1 + n % (OSC1 ? 10 : 8) / 2);
      else apb(0, 12'h080 + 4 * $urandom_range(0, 12), 0);
    end
    ev_rate = 0;
    for (int c = 0; c < NCNT; c++) rd_expect(12'h080 + 4 * c, 32'hFFFF_FFFF);
    wr(12'h008, 32'h4);
    for (int c = 0; c < NCNT; c++) rd_expect(12'h080 + 4 * c, 32'h0);
    rd(12'h008, d);
  endtask

  task automatic prep_and_wait();
    bit [31:0] d;
    wr(12'h008, 32'h2);
    do rd(12'h00C, d); while (d[1]);
  endtask

  task automatic swap_now();
    @(negedge clk) seq_swap_pending = 1;
    wait_cycles($urandom_range(1, 5));
    @(negedge clk) begin
      seq_swap_done = 1;
      seq_swap_pending = 0;
    end
    @(negedge clk) seq_swap_done = 0;
  endtask

  task automatic test_bank();
    bit [31:0] d;
    bit [11:0] base;
    for (int round = 0; round < 6; round++) begin
      rd(12'h00C, d);
      if (d[0] !== round[0]) fail("ACTIVE");
      base = d[0] ? 12'h100 : 12'h140;

      // Write the inactive bank, the active one is locked
      for (int i = 0; i < 15; i++) wr(base + 4 * i, $urandom);
      for (int i = 0; i < 15; i++) wr((base ^ 12'h040) + 4 * i, $urandom, 1);
      rd(12'h00C, d);
      if (d[2]) fail("READY after a bank write");

      // Prepare, sometimes with an error, then a write clears READY again
      lf_error_rate = (round == 2) ? 100 : 0;
      prep_and_wait();
      rd(12'h00C, d);
      if (d[2] === (round == 2) || d[3] !== (round == 2)) fail("READY or PREP_ERROR after prep");
      if (round == 3) begin
        wr(base, 32'h3);
        rd(12'h00C, d);
        if (d[2]) fail("READY after a write to a prepared bank");
        prep_and_wait();
      end
      lf_error_rate = 0;
      if (round == 2) prep_and_wait();

      // Swap makes the prepared bank active
      swap_now();
      rd(12'h00C, d);
      if (d[2] || d[0] === round[0]) fail("swap bookkeeping");
    end

    // Random traffic with swaps and preparations
    swap_auto = 1;
    lf_error_rate = 20;
    ev_rate = 20;
    repeat (1500) begin
      case ($urandom_range(
          0, 5
      ))
        0: apb(1, 12'h008, {29'd0, 1'b1, 1'b0, 1'($urandom)});
        1: apb(1, 12'h100 + 4 * $urandom_range(0, 31), $urandom);
        2: apb(0, 12'h100 + 4 * $urandom_range(0, 31), 0);
        default: apb(0, 12'h00C, 0);
      endcase
    end
    swap_auto = 0;
    ev_rate = 0;
    lf_error_rate = 0;
    wait_cycles(50);
  endtask

  task automatic push(input bit [2:0] t, input int delay, input bit err, input int reason);
    push_delay_plan  = delay;
    push_error_plan  = err;
    push_reason_plan = reason;
    apb(1, 12'h050, {29'($urandom), t});
    if (last_error !== err) fail("push outcome");
  endtask

  task automatic test_push();
    int seen;
    wr(12'h040, 32'h0000_1000);
    wr(12'h044, 32'h0000_0002);
    wr(12'h048, 32'hA5A5_0001);
    wr(12'h04C, 32'h0001_1234);
    seen = pushes_seen;
    push(3'd0, 1, 0, 0);
    push(3'd1, 2, 0, 0);
    push(3'd5, 1, 1, 0);
    push(3'd2, 2, 1, 1);
    push(3'd3, 1, 1, 2);
    push(3'd4, 2, 1, 3);
    push(3'd4, 1, 1, 4);
    if (pushes_seen != seen + 7) fail("push count");

    // Strobe error never reaches hk_seq
    apb(1, 12'h050, 32'h1, 4'h7);
    if (!last_error || pushes_seen != seen + 7) fail("push with partial strobes");
    apb(0, 12'h050, 0);
    if (last_error || last_rdata != 0) fail("CMD_PUSH read");

    // Random pushes between field writes
    repeat (400) begin
      case ($urandom_range(
          0, 4
      ))
        0: wr(12'h040 + 4 * $urandom_range(0, 3), $urandom);
        default:
        push(3'($urandom), $urandom_range(1, 2), ($urandom_range(0, 99) < push_error_rate),
             $urandom_range(0, OSC1 ? 5 : 4));
      endcase
    end
    rd_expect(12'h080, m_cnt[0]);
  endtask

  task automatic test_reset();
    bit [31:0] d;
    // Access phase in the first cycle after reset
    rst_n = 0;
    wait_cycles(3);
    @(negedge clk) begin
      psel = 1;
      penable = 0;
      pwrite = 0;
      paddr = 12'h000;
    end
    @(posedge clk) #1 rst_n = 1;
    @(negedge clk) penable = 1;
    @(posedge clk);
    if (pready) fail("read ready in its first cycle");
    @(posedge clk);
    if (!pready || pslverr || prdata !== 32'h484B4453) fail("access in the first cycle");
    @(negedge clk) begin
      psel = 0;
      penable = 0;
    end

    // Setup phase in the first cycle after reset
    rst_n = 0;
    wait_cycles(2);
    @(posedge clk) #1 rst_n = 1;
    wr(12'h030, 32'hA);
    rd_expect(12'h030, 32'hA);

    // Reset in the middle of a write access, then a clean access
    for (int round = 0; round < 4; round++) begin
      @(negedge clk) begin
        psel = 1;
        penable = 0;
        pwrite = 1;
        paddr = (round < 2) ? 12'h048 : 12'h050;
        pwdata = 32'h7777_0003;
        pstrb = 4'hF;
        push_delay_plan = 2;
        push_error_plan = 0;
      end
      @(negedge clk) penable = 1;
      if (round[0]) @(posedge clk);
      #2 rst_n = 0;
      #1 if (pready !== 1'b0) fail("pready while in reset");
      @(negedge clk) begin
        psel = 0;
        penable = 0;
      end
      wait_cycles($urandom_range(1, 4));
      @(posedge clk) #1 rst_n = 1;
      rd_expect(12'h048, 32'h0);
      rd_expect(12'h030, 32'h5);
      wr(12'h048, 32'h1);
      push(3'd1, 1, 0, 0);
    end
  endtask

  task automatic test_random();
    bit [11:0] a;
    swap_auto = 1;
    lf_error_rate = 10;
    ev_rate = 50;
    repeat (6000) begin
      a = 12'($urandom_range(0, 12'h2FF) & 12'hFFC);
      case ($urandom_range(
          0, 9
      ))
        0: apb(1, 12'h008, $urandom & 32'h7);
        1: apb(1, 12'h010, $urandom);
        2: push(3'($urandom), $urandom_range(1, 2), $urandom, $urandom_range(0, OSC1 ? 5 : 4));
        3, 4: apb(1, a, $urandom, ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF);
        default: apb(0, a, 0);
      endcase
      if ($urandom_range(0, 999) == 0) do_reset();
    end
  endtask

  // Oscillator range, READY, NCO_PHASE0 and CNT_OSC_SLOT of the OSC1 build
  function automatic int osc_word_find(input bit refuse, input bit bank);
    int hits[$];
    foreach (osc_refuse[i]) if (osc_refuse[i] == refuse && osc_bank[i] == bank) hits.push_back(i);
    if (hits.size() == 0) return -1;
    return hits[$urandom_range(0, hits.size()-1)];
  endfunction

  task automatic test_osc();
    bit [31:0] d;
    int index;
    if (!OSC1) fail("the osc test needs the OSC1 build");

    // Every word read and written, refusals and bank flags drawn per word
    osc_flags_draw(25, 50);
    for (int a = 12'h300; a <= 12'h3FC; a += 4) begin
      apb(1, a[11:0], $urandom);
      apb(0, a[11:0], 0);
      apb(0, a[11:0] | 12'($urandom_range(1, 3)), 0);
    end

    // Partial strobes never reach hk_osc
    repeat (40)
      apb(1, 12'h300 + 12'(4 * $urandom_range(0, 63)), $urandom, 4'($urandom_range(0, 14)));

    // A stored bank word clears READY, a refused or non-bank write does not
    osc_flags_draw(30, 50);
    for (int round = 0; round < 6; round++) begin
      prep_and_wait();
      rd(12'h00C, d);
      if (!d[2]) fail("READY after preparation");
      index = osc_word_find(1'b0, 1'b0);
      if (index >= 0) wr(12'h300 + 12'(4 * index), $urandom);
      index = osc_word_find(1'b1, 1'b1);
      if (index >= 0) wr(12'h300 + 12'(4 * index), $urandom, 1);
      rd(12'h00C, d);
      if (!d[2]) fail("READY cleared without a stored bank word");
      index = osc_word_find(1'b0, 1'b1);
      if (index < 0) fail("no bank word drawn");
      wr(12'h300 + 12'(4 * index), $urandom);
      rd(12'h00C, d);
      if (d[2]) fail("READY after an oscillator bank write");
      osc_flags_draw(30, 50);
    end

    // Flushed commands, oscillator starts among them, come from the queue's count
    wr(12'h008, 32'h4);
    wr(12'h010, 32'h7FF);
    @(posedge clk) #2 seq_flush_inc = 6'd3;
    wait_cycles(2);
    rd_expect(12'h094, 32'd3);
    rd_expect(12'h010, 32'h10);

    // NCO_PHASE0 is kept and read back
    wr(12'h028, 32'hCAFE_F00D);
    rd_expect(12'h028, 32'hCAFE_F00D);

    // Off-slot starts count in CNT_OSC_SLOT and raise CMD_REJECT
    wr(12'h010, 32'h7FF);
    rd_expect(12'h010, 32'h0);
    push(3'd5, 1, 1, 5);
    push(3'd5, 1, 1, 0);
    push(3'd5, 2, 1, 5);
    rd_expect(12'h0B4, 32'd2);
    rd_expect(12'h010, 32'h1);
    wr(12'h008, 32'h4);
    rd_expect(12'h0B4, 32'd0);

    // Random traffic over the whole map, flags redrawn now and then
    swap_auto = 1;
    ev_rate   = 30;
    repeat (3000) begin
      if ($urandom_range(0, 199) == 0)
        osc_flags_draw($urandom_range(0, 60), $urandom_range(0, 100));
      case ($urandom_range(
          0, 7
      ))
        0: apb(1, 12'h008, $urandom & 32'h7);
        1: push(3'($urandom), $urandom_range(1, 2), $urandom, $urandom_range(0, 5));
        2, 3:
        apb(1, 12'h300 + 12'(4 * $urandom_range(0, 63)), $urandom, ($urandom_range(0, 9
            ) == 0) ? 4'($urandom) : 4'hF);
        4: apb(1, 12'($urandom_range(0, 12'h3FF) & 12'hFFC), $urandom);
        default: apb(0, 12'($urandom_range(0, 12'h3FF) & 12'hFFC), 0);
      endcase
    end
    swap_auto = 0;
    ev_rate   = 0;
    wait_cycles(50);
  endtask

  // Band B rows, CNT_CLAMP and IRQ bits 11 to 16, and their absence in TX4 and OSC1
  task automatic push_b(input bit [2:0] t, input int delay, input bit err, input int reason);
    push_b_delay_plan  = delay;
    push_b_error_plan  = err;
    push_b_reason_plan = reason;
    apb(1, 12'h450, {29'($urandom), t});
    if (last_error !== (TX4D ? err : 1'b1)) fail("band B push outcome");
  endtask

  task automatic band_quiet();
    ev_rate = 0;
    band_ev_rate = 0;
    wait_cycles(3);
  endtask

  task automatic band_rw_write(input bit [11:0] a, input bit [31:0] d);
    wr(a, d, !TX4D);
    rd_expect(a, TX4D ? d : 32'h0);
  endtask

  task automatic test_band();
    bit [31:0] d;
    int seen_a, seen_b;
    bit [11:0] band_rw[] = '{12'h428, 12'h440, 12'h444, 12'h448, 12'h44C};
    bit [11:0] band_holes[] = '{
        12'h400,
        12'h404,
        12'h408,
        12'h410,
        12'h424,
        12'h42C,
        12'h43C,
        12'h454,
        12'h47C,
        12'h490,
        12'h4A8,
        12'h4FC,
        12'h800,
        12'hFFC
    };

    // Every address of the band B range, reset values first
    rd_expect(12'h004, BUILD_WORD);
    rd_expect(12'h0B4, 32'h0);
    if (last_error !== (!TX4D && !OSC1)) fail("CNT_CLAMP address");
    for (int a = 12'h400; a <= 12'h4FC; a += 4) begin
      apb(0, a[11:0], 0);
      if (last_error !== (reg_kind(a[11:0]) == K_NONE)) fail("band B range read");
      if (last_rdata !== 32'h0) fail("band B reset value");
    end
    foreach (band_holes[i]) begin
      apb(0, band_holes[i], 0);
      if (!last_error) fail("read of a hole");
      apb(1, band_holes[i], 32'h1);
      if (!last_error) fail("write to a hole");
    end
    for (int a = 12'h400; a <= 12'h4FC; a += 4) if (a != 12'h450) apb(1, a[11:0], $urandom);
    for (int a = 12'h500; a <= 12'hFFC; a += 4)
      if ($urandom_range(0, 7) == 0) apb($urandom, a[11:0], $urandom);

    // Read-write rows, refused strobes, read-only rows and the write-only push
    foreach (band_rw[i]) begin
      band_rw_write(band_rw[i], 32'hA5A5_0000 + i);
      band_rw_write(band_rw[i], $urandom);
      apb(1, band_rw[i], $urandom, 4'($urandom_range(0, 14)));
      if (!last_error) fail("band B write with partial strobes");
    end
    wr(12'h40C, 32'hFFFF_FFFF, 1);
    for (int a = 12'h480; a <= 12'h4A4; a += 4) wr(a[11:0], 32'hFFFF_FFFF, 1);
    wr(12'h0B4, 32'h1, 1);
    apb(0, 12'h450, 0);
    if (last_error !== !TX4D || last_rdata !== 32'h0) fail("CMD_B_PUSH read");

    // STATUS_B carries band B's queue level only
    for (int level = 0; level <= 32; level += 8) begin
      @(negedge clk) seq_b_level = 6'(level);
      rd_expect(12'h40C, TX4D ? level << 8 : 0);
    end
    rd(12'h00C, d);
    if (d[13:8] !== seq_level) fail("STATUS level follows band B");

    // NCO_PHASE0_B beside NCO_PHASE0
    band_rw_write(12'h428, 32'hCAFE_0428);
    wr(12'h028, 32'h1234_0028);
    rd_expect(12'h428, TX4D ? 32'hCAFE_0428 : 32'h0);
    rd_expect(12'h028, 32'h1234_0028);

    // Pushes to both queues take the words of their own registers
    wr(12'h440, 32'h0000_2000, !TX4D);
    wr(12'h040, 32'h0000_1000);
    wr(12'h444, 32'h0000_0003, !TX4D);
    wr(12'h044, 32'h0000_0002);
    wr(12'h448, 32'hB5B5_0002, !TX4D);
    wr(12'h048, 32'hA5A5_0001);
    wr(12'h44C, 32'h0001_4321, !TX4D);
    wr(12'h04C, 32'h0001_1234);
    wr(12'h008, 32'h4);
    wr(12'h010, 32'hFFFF_FFFF);
    seen_a = pushes_seen;
    seen_b = pushes_b_seen;
    push_b(3'd0, 1, 0, 0);
    push(3'd1, 1, 0, 0);
    push_b(3'd1, 2, 0, 0);
    push_b(3'd2, 1, 1, 0);
    push_b(3'd0, 1, 1, 1);
    push_b(3'd1, 2, 1, 2);
    push_b(3'd0, 1, 1, 3);
    push_b(3'd1, 2, 1, 4);
    push_b(3'd4, 2, 1, 0);
    if (pushes_seen != seen_a + 1) fail("band A push count");
    if (pushes_b_seen != seen_b + (TX4D ? 8 : 0)) fail("band B push count");
    apb(1, 12'h450, 32'h1, 4'h7);
    if (!last_error || pushes_b_seen != seen_b + (TX4D ? 8 : 0))
      fail("band B push with partial strobes");
    for (int a = 12'h480; a <= 12'h48C; a += 4) rd_expect(a[11:0], TX4D ? 32'd1 : 32'd0);
    for (int a = 12'h080; a <= 12'h08C; a += 4) rd_expect(a[11:0], 32'd0);
    rd_expect(12'h010, TX4D ? 32'h0000_0800 : 32'h0);
    wr(12'h010, 32'h0000_0800);
    rd_expect(12'h010, 32'h0);

    // Band B and clamp counters run into saturation, then CLEAR_COUNTERS
    band_quiet();
    @(negedge clk);
    for (int r = 0; r < 10; r++) band_cnt_poke_value[r] = (r == 4) ? 32'hFFFF_FF00 : 32'hFFFF_F000;
    band_cnt_poke_value[0] = 32'hFFFF_FFFE;
    band_cnt_poke_value[7] = 32'hFFFF_FFFD;
    band_cnt_poke_value[9] = 32'hFFFF_FFFE;
    if (TX4D) begin
      for (int r = 0; r < 10; r++) if (r != 4) m_cnt_b[r] = band_cnt_poke_value[r];
      m_cnt[HK_CNT_CLAMP] = band_cnt_poke_value[4];
    end
    ->band_cnt_poke;
    force ing_b_late_inc = 8'hFF;
    force ing_b_flush_inc = 8'hFF;
    force seq_b_flush_inc = 6'h20;
    force sum_clamp_inc = 8'd4;
    wait_cycles(170);
    release ing_b_late_inc;
    release ing_b_flush_inc;
    release seq_b_flush_inc;
    release sum_clamp_inc;
    repeat (3) begin
      pulse(seq_b_rej_late);
      pulse(ing_b_drop);
      pulse(ing_b_underflow);
    end
    wait_cycles(2);
    for (int a = 12'h494; a <= 12'h4A4; a += 4) rd_expect(a[11:0], TX4D ? 32'hFFFF_FFFF : 32'h0);
    rd_expect(12'h480, TX4D ? 32'hFFFF_FFFF : 32'h0);
    rd_expect(12'h0B4, TX4D ? 32'hFFFF_FFFF : 32'h0);
    wr(12'h008, 32'h4);
    for (int a = 12'h480; a <= 12'h4A4; a += 4) rd_expect(a[11:0], 32'h0);
    rd_expect(12'h0B4, 32'h0);

    // A counter event in the cycle of CLEAR_COUNTERS is lost, its IRQ bit is not
    wr(12'h010, 32'hFFFF_FFFF);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h008;
    pwdata = 32'h4;
    pstrb = 4'hF;
    @(negedge clk) begin
      penable = 1;
      ing_b_drop = 1;
      sum_clamp_inc = 8'd3;
      seq_b_rej_full = 1;
    end
    @(negedge clk) begin
      psel = 0;
      penable = 0;
    end
    rd_expect(12'h49C, 32'h0);
    rd_expect(12'h48C, 32'h0);
    rd_expect(12'h0B4, 32'h0);
    rd_expect(12'h010, TX4D ? 32'h0001_2800 : 32'h0);

    // Each source of bits 11 to 16, then W1C one at a time
    wr(12'h010, 32'hFFFF_FFFF);
    wr(12'h014, 32'hFFFF_FFFF);
    rd_expect(12'h014, {15'd0, IRQ_MASK});
    pulse(seq_b_rej_spacing);
    @(posedge clk) #2 seq_b_flush_inc = 6'd2;
    pulse(ing_b_drop);
    @(posedge clk) #2 ing_b_late_inc = 8'd7;
    pulse(ing_b_underflow);
    @(posedge clk) #2 sum_clamp_inc = 8'd1;
    wait_cycles(3);
    if (irq !== TX4D) fail("irq from the band B sources");
    rd_expect(12'h010, TX4D ? 32'h0001_F800 : 32'h0);
    @(posedge clk) #2 ing_b_flush_inc = 8'd9;
    wait_cycles(2);
    rd_expect(12'h010, TX4D ? 32'h0001_F800 : 32'h0);
    for (int b = 11; b < 17; b++) begin
      wr(12'h010, 32'h1 << b);
      rd_expect(12'h010, TX4D ? 32'h0001_F800 & ~((32'h2 << b) - 32'h800) : 32'h0);
    end
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq after the band B bits cleared");

    // A band B event and a write of one to its bit in one cycle leave it set
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h010;
    pwdata = 32'h0001_F800;
    pstrb = 4'hF;
    @(negedge clk) begin
      penable = 1;
      ing_b_underflow = 1;
      sum_clamp_inc = 8'd2;
    end
    @(negedge clk) begin
      psel = 0;
      penable = 0;
    end
    rd_expect(12'h010, TX4D ? 32'h0001_8000 : 32'h0);

    // Enable mask of the new bits
    wr(12'h014, 32'h0000_07FF);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq with the band B bits masked");
    wr(12'h014, 32'h0001_0000);
    wait_cycles(2);
    if (irq !== TX4D) fail("irq with CLAMP enabled");
    wr(12'h014, 32'h0000_0800);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq with only B_CMD_REJECT enabled");
    wr(12'h014, 32'h0000_8000);
    wait_cycles(2);
    if (irq !== TX4D) fail("irq with B_UNDERFLOW enabled");
    wr(12'h010, 32'hFFFF_FFFF);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq after clear");

    // Random traffic over both bands with events
    band_ev_rate = 40;
    ev_rate = 20;
    swap_auto = 1;
    repeat (4000) begin
      case ($urandom_range(
          0, 11
      ))
        0: apb(1, 12'h008, $urandom & 32'h7);
        1: apb(1, 12'h010, $urandom);
        2: apb(1, 12'h014, $urandom);
        3: push(3'($urandom), $urandom_range(1, 2), $urandom, $urandom_range(0, OSC1 ? 5 : 4));
        4: push_b(3'($urandom), $urandom_range(1, 2), $urandom, $urandom_range(0, 4));
        5:
        apb(1, 12'h400 + 12'(4 * $urandom_range(0, 63)), $urandom, ($urandom_range(0, 9
            ) == 0) ? 4'($urandom) : 4'hF);
        6, 7: apb(0, 12'h400 + 12'(4 * $urandom_range(0, 63)), 0);
        8: apb(0, 12'h080 + 12'(4 * $urandom_range(0, 15)), 0);
        default: apb($urandom, 12'($urandom_range(0, 12'h4FF) & 12'hFFC), $urandom);
      endcase
    end
    swap_auto = 0;
    band_quiet();
    wait_cycles(50);
  endtask

  // Second center words and band bits of the banks, unmapped and unstored in OSC1
  task automatic test_dual();
    bit [31:0] d;
    bit [11:0] kc_holes[] = '{12'h188, 12'h18C, 12'h1BC, 12'h1C8, 12'h1E0, 12'h1FC};

    // Bank 0 is active after reset, so only bank 1 takes writes
    wr(12'h180, 32'h0012_3456, 1);
    wr(12'h184, 32'h0012_3456, 1);
    wr(12'h1C0, 32'hFFAB_CDEF, OSC1);
    wr(12'h1C4, 32'h1234_5678, OSC1);
    rd_expect(12'h1C0, OSC1 ? 32'h0 : 32'h00AB_CDEF);
    if (last_error !== OSC1) fail("KC2 read");
    rd_expect(12'h1C4, OSC1 ? 32'h0 : 32'h0034_5678);
    rd_expect(12'h180, 32'h0);
    if (last_error !== OSC1) fail("KC2 read of the active bank");
    foreach (kc_holes[i]) begin
      apb(0, kc_holes[i], 0);
      if (!last_error) fail("read of a bank hole");
      apb(1, kc_holes[i], 32'h1);
      if (!last_error) fail("write to a bank hole");
    end

    // Bit 24 of D words is the band bit, a 24-bit write clears it
    for (int i = 0; i < 4; i++) begin
      wr(12'h14C + 12'(4 * i), 32'hFF00_0011 + i);
      rd_expect(12'h14C + 12'(4 * i), (OSC1 ? 32'h0000_0011 : 32'h0100_0011) + i);
    end
    wr(12'h150, 32'h0000_0022);
    rd_expect(12'h150, 32'h0000_0022);
    wr(12'h15C, 32'h0100_0003);
    rd_expect(12'h15C, 32'h0000_0003);
    wr(12'h16C, 32'h0100_0004);
    rd_expect(12'h16C, 32'h0000_0004);
    wr(12'h144, 32'h0100_0005);
    rd_expect(12'h144, 32'h0000_0005);

    // A write of KC2, KC3 or a band bit clears READY
    for (int round = 0; round < 4; round++) begin
      prep_and_wait();
      rd(12'h00C, d);
      if (!d[2]) fail("READY after preparation");
      case (round)
        0: wr(12'h1C0, 32'h0000_0101, OSC1);
        1: wr(12'h1C4, 32'h0000_0202, OSC1);
        2: wr(12'h154, 32'h0100_0000);
        default: wr(12'h154, 32'h0000_0000);
      endcase
      rd(12'h00C, d);
      if (d[2] !== (OSC1 && round < 2)) fail("READY after a second center or band write");
    end

    // Locked while preparing and while a swap is pending
    lf_auto = 0;
    wr(12'h008, 32'h2);
    wr(12'h1C0, 32'h1, 1);
    wr(12'h14C, 32'h0100_0000, 1);
    @(negedge clk) lf_prep_busy = 1;
    wr(12'h1C4, 32'h1, 1);
    wr(12'h150, 32'h0100_0000, 1);
    @(negedge clk) begin
      lf_prep_busy = 0;
      lf_prep_done = 1;
    end
    @(negedge clk) lf_prep_done = 0;
    @(negedge clk) seq_swap_pending = 1;
    wr(12'h1C0, 32'h7, 1);
    wr(12'h158, 32'h0100_0000, 1);
    @(negedge clk) seq_swap_pending = 0;
    lf_auto = 1;
    rd_expect(12'h1C0, OSC1 ? 32'h0 : 32'h0000_0101);
    rd_expect(12'h1C4, OSC1 ? 32'h0 : 32'h0000_0202);

    // After a swap bank 0 takes the writes and feeds preparation
    swap_now();
    wr(12'h1C0, 32'h5, 1);
    wr(12'h180, 32'h000A_0B0C, OSC1);
    wr(12'h184, 32'h0F0D_0E0F, OSC1);
    wr(12'h118, 32'h0100_0042);
    rd_expect(12'h180, OSC1 ? 32'h0 : 32'h000A_0B0C);
    rd_expect(12'h184, OSC1 ? 32'h0 : 32'h000D_0E0F);
    rd_expect(12'h118, OSC1 ? 32'h0000_0042 : 32'h0100_0042);
    swap_now();

    // Random traffic on both word groups with swaps and preparations
    swap_auto = 1;
    lf_error_rate = 20;
    ev_rate = 20;
    repeat (2000) begin
      case ($urandom_range(
          0, 6
      ))
        0: apb(1, 12'h008, {29'd0, 1'b1, 1'b0, 1'($urandom)});
        1: apb(1, 12'h100 + 4 * $urandom_range(0, 31), $urandom);
        2: apb(1, 12'h180 + 4 * $urandom_range(0, 31), $urandom);
        3: apb(0, 12'h100 + 4 * $urandom_range(0, 31), 0);
        4: apb(0, 12'h180 + 4 * $urandom_range(0, 31), 0);
        default: apb(0, 12'h00C, 0);
      endcase
    end
    swap_auto = 0;
    ev_rate = 0;
    lf_error_rate = 0;
    wait_cycles(50);
  endtask

  // Test selection
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "access";
    seq_level = 0;
    seq_swap_pending = 0;
    out_muted = 1;
    lf_prep_busy = 0;
    lf_prep_done = 0;
    lf_prep_error = 0;
    lf_prep_cause = 0;
    // Start high so the first assertion is a real falling edge
    #1 do_reset();
    case (test_name)
      "access": test_access();
      "refused": test_refused();
      "irq": test_irq();
      "counters": test_counters();
      "bank": test_bank();
      "push": test_push();
      "reset": test_reset();
      "random": test_random();
      "osc": test_osc();
      "band": test_band();
      "dual": test_dual();
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(5);
    $display("%0d model checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
