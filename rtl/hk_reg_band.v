// Band B rows of the TX4D register map, 0x400 above the band A rows.
// hk_reg hands over the access and folds our select, read data, push answer and
// interrupt bits into its own response, so every band B row follows the rules
// of the band A rows. The band B counters have their own hk_reg_cnt and share
// the clear of CTRL.CLEAR_COUNTERS.
module hk_reg_band (
    clk,
    rst_n,
    band_addr,
    band_wr_access,
    band_strb_ok,
    band_wdata,
    band_cnt_clear,
    seq_b_push_done,
    seq_b_push_error,
    seq_b_rej_late,
    seq_b_rej_order,
    seq_b_rej_spacing,
    seq_b_rej_full,
    seq_b_level,
    seq_b_flush_inc,
    ing_b_late_inc,
    ing_b_flush_inc,
    ing_b_underflow,
    ing_b_drop,
    band_wr_sel,
    band_rd_sel,
    band_push_access,
    band_push_wait,
    band_push_error,
    band_rd_data,
    band_irq_set,
    reg_b_cmd_push,
    reg_b_cmd_type,
    reg_b_cmd_time,
    reg_b_cmd_arg0,
    reg_b_cmd_arg1,
    reg_b_nco_phase0
);

  // Shared tables, most entries are for other units
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_INDEX_W = 4;
  localparam integer PULSE_PAD = HK_EV_INC_W - 1;
  localparam integer LEVEL_PAD = HK_EV_INC_W - HK_QLEVEL_W;
  localparam [CNT_INDEX_W-1:0] CNT_HOLE = HK_CNT_B_HOLE[CNT_INDEX_W-1:0];
  localparam [CNT_INDEX_W-1:0] CNT_END = HK_CNT_B_END[CNT_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;

  // Access from hk_reg
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes are cleared by hk_reg
  input wire [HK_ADDR_W-1:0] band_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire band_wr_access;
  input wire band_strb_ok;
  input wire [HK_DATA_W-1:0] band_wdata;
  input wire band_cnt_clear;

  // Band B units
  input wire seq_b_push_done;
  input wire seq_b_push_error;
  input wire seq_b_rej_late;
  input wire seq_b_rej_order;
  input wire seq_b_rej_spacing;
  input wire seq_b_rej_full;
  input wire [HK_QLEVEL_W-1:0] seq_b_level;
  input wire [HK_QLEVEL_W-1:0] seq_b_flush_inc;
  input wire [HK_EV_INC_W-1:0] ing_b_late_inc;
  input wire [HK_EV_INC_W-1:0] ing_b_flush_inc;
  input wire ing_b_underflow;
  input wire ing_b_drop;

  // Answer to hk_reg
  output wire band_wr_sel;
  output wire band_rd_sel;
  output wire band_push_access;
  output wire band_push_wait;
  output wire band_push_error;
  output reg [HK_DATA_W-1:0] band_rd_data;
  output wire [HK_IRQ_B_NUM-1:0] band_irq_set;

  // Band B settings and push
  output wire reg_b_cmd_push;
  output wire [HK_CMD_TYPE_W-1:0] reg_b_cmd_type;
  output wire [HK_TIME_W-1:0] reg_b_cmd_time;
  output wire [HK_DATA_W-1:0] reg_b_cmd_arg0;
  output wire [HK_DATA_W-1:0] reg_b_cmd_arg1;
  output wire [HK_PHASE_W-1:0] reg_b_nco_phase0;

  // Row decode
  wire in_band = (band_addr[HK_ADDR_W-1:8] == HK_REG_BAND_B[HK_ADDR_W-1:8]);
  wire sel_status = (band_addr == HK_REG_STATUS_B);
  wire sel_nco_phase0 = (band_addr == HK_REG_NCO_PHASE0_B);
  wire sel_cmd_time_lo = (band_addr == HK_REG_CMD_B_TIME_LO);
  wire sel_cmd_time_hi = (band_addr == HK_REG_CMD_B_TIME_HI);
  wire sel_cmd_arg0 = (band_addr == HK_REG_CMD_B_ARG0);
  wire sel_cmd_arg1 = (band_addr == HK_REG_CMD_B_ARG1);
  wire sel_cmd_push = (band_addr == HK_REG_CMD_B_PUSH);

  wire [CNT_INDEX_W-1:0] cnt_index = band_addr[CNT_INDEX_W+1:2];
  wire sel_cnt = in_band && (band_addr[7:6] == HK_REG_CNT_B_BASE[7:6]) &&
      (cnt_index < CNT_END) && (cnt_index != CNT_HOLE);

  wire sel_rw = sel_nco_phase0 | sel_cmd_time_lo | sel_cmd_time_hi | sel_cmd_arg0 | sel_cmd_arg1;

  assign band_wr_sel = sel_rw | sel_cmd_push;
  assign band_rd_sel = sel_rw | sel_cmd_push | sel_status | sel_cnt;

  // Settings
  reg [HK_PHASE_W-1:0] nco_phase0_q;
  reg [HK_DATA_W-1:0] cmd_time_lo_q;
  reg [HK_DATA_W-1:0] cmd_time_hi_q;
  reg [HK_DATA_W-1:0] cmd_arg0_q;
  reg [HK_DATA_W-1:0] cmd_arg1_q;

  wire wr_ok = band_wr_access & band_strb_ok & sel_rw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase0_q  <= {HK_PHASE_W{1'b0}};
      cmd_time_lo_q <= {HK_DATA_W{1'b0}};
      cmd_time_hi_q <= {HK_DATA_W{1'b0}};
      cmd_arg0_q    <= {HK_DATA_W{1'b0}};
      cmd_arg1_q    <= {HK_DATA_W{1'b0}};
    end else if (wr_ok) begin
      if (sel_nco_phase0) nco_phase0_q <= band_wdata;
      if (sel_cmd_time_lo) cmd_time_lo_q <= band_wdata;
      if (sel_cmd_time_hi) cmd_time_hi_q <= band_wdata;
      if (sel_cmd_arg0) cmd_arg0_q <= band_wdata;
      if (sel_cmd_arg1) cmd_arg1_q <= band_wdata;
    end
  end

  assign reg_b_nco_phase0 = nco_phase0_q;

  // Push handshake, as for band A
  reg push_busy_q;

  assign band_push_access = band_wr_access & band_strb_ok & sel_cmd_push;
  assign band_push_wait   = band_push_access & ~seq_b_push_done;
  assign band_push_error  = band_push_access & seq_b_push_done & seq_b_push_error;

  assign reg_b_cmd_push   = band_push_access & ~push_busy_q;
  assign reg_b_cmd_type   = band_wdata[HK_CMD_TYPE_W-1:0];
  assign reg_b_cmd_time   = {cmd_time_hi_q, cmd_time_lo_q};
  assign reg_b_cmd_arg0   = cmd_arg0_q;
  assign reg_b_cmd_arg1   = cmd_arg1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy_q <= 1'b0;
    end else begin
      push_busy_q <= band_push_access & ~seq_b_push_done;
    end
  end

  // Interrupt sources, bits 11 to 15 of IRQ_STATUS
  assign band_irq_set[HK_IRQ_B_CMD_REJECT-HK_IRQ_B_CMD_REJECT] = seq_b_rej_late |
      seq_b_rej_order | seq_b_rej_spacing | seq_b_rej_full;
  assign band_irq_set[HK_IRQ_B_SYNC_FLUSH-HK_IRQ_B_CMD_REJECT] = (|seq_b_flush_inc) |
      (|ing_b_flush_inc);
  assign band_irq_set[HK_IRQ_B_BURST_DROP-HK_IRQ_B_CMD_REJECT] = ing_b_drop;
  assign band_irq_set[HK_IRQ_B_LATE-HK_IRQ_B_CMD_REJECT] = |ing_b_late_inc;
  assign band_irq_set[HK_IRQ_B_UNDERFLOW-HK_IRQ_B_CMD_REJECT] = ing_b_underflow;

  // Counters, packed without the hole at 0x490
  wire [HK_CNT_B_NUM*HK_EV_INC_W-1:0] cnt_inc;
  wire [HK_CNT_B_NUM*HK_CNT_W-1:0] cnt_value;
  wire [HK_CNT_B_END*HK_CNT_W-1:0] cnt_rows;

  assign cnt_inc = {
    {{PULSE_PAD{1'b0}}, ing_b_underflow},
    ing_b_late_inc,
    {{PULSE_PAD{1'b0}}, ing_b_drop},
    ing_b_flush_inc,
    {{LEVEL_PAD{1'b0}}, seq_b_flush_inc},
    {{PULSE_PAD{1'b0}}, seq_b_rej_full},
    {{PULSE_PAD{1'b0}}, seq_b_rej_spacing},
    {{PULSE_PAD{1'b0}}, seq_b_rej_order},
    {{PULSE_PAD{1'b0}}, seq_b_rej_late}
  };

  hk_reg_cnt #(
      .COUNTERS(HK_CNT_B_NUM)
  ) u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(band_cnt_clear),
      .cnt_inc  (cnt_inc),
      .cnt_value(cnt_value)
  );

  assign cnt_rows = {
    cnt_value[HK_CNT_B_HOLE*HK_CNT_W+:(HK_CNT_B_NUM-HK_CNT_B_HOLE)*HK_CNT_W],
    {HK_CNT_W{1'b0}},
    cnt_value[0+:HK_CNT_B_HOLE*HK_CNT_W]
  };

  // Read mux
  wire [HK_DATA_W-1:0] status_word = {
    {(HK_DATA_W - HK_STATUS_LEVEL_LSB - HK_QLEVEL_W) {1'b0}},
    seq_b_level,
    {HK_STATUS_LEVEL_LSB{1'b0}}
  };

  always @(*) begin
    band_rd_data = {HK_DATA_W{1'b0}};
    case (1'b1)
      sel_status: band_rd_data = status_word;
      sel_nco_phase0: band_rd_data = nco_phase0_q;
      sel_cmd_time_lo: band_rd_data = cmd_time_lo_q;
      sel_cmd_time_hi: band_rd_data = cmd_time_hi_q;
      sel_cmd_arg0: band_rd_data = cmd_arg0_q;
      sel_cmd_arg1: band_rd_data = cmd_arg1_q;
      sel_cnt: band_rd_data = cnt_rows[cnt_index*HK_CNT_W+:HK_CNT_W];
      default: band_rd_data = {HK_DATA_W{1'b0}};
    endcase
  end

endmodule
