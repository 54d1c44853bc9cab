// Bound assertions for hk_reg
module hk_reg_sva (
    clk,
    rst_n,
    time_restart,
    time_restart_early,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    seq_push_done,
    reg_cmd_push,
    reg_cmd_type,
    reg_cmd_time,
    reg_cmd_arg0,
    reg_cmd_arg1,
    seq_b_push_done,
    reg_b_cmd_push,
    reg_b_cmd_type,
    reg_b_cmd_time,
    reg_b_cmd_arg0,
    reg_b_cmd_arg1,
    reg_prep_start,
    seq_swap_done,
    active_q,
    irq_status_q,
    irq_enable_q,
    irq_set,
    irq_clear,
    irq,
    cnt_clear,
    cnt_value,
    reg_obs_start,
    reg_obs_ftw,
    reg_obs_ratio_log2,
    reg_obs_length,
    reg_osc_sel,
    osc_bank_write,
    ready_q,
    prep_error_q,
    prep_cause_q
);

  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  `include "hk_reg_map.vh"

  parameter int COUNTERS = HK_CNT_NUM;
  parameter int IRQS = HK_IRQ_NUM;
  // Band B push port of TX4D
  parameter bit BAND_B = 1'b0;

  input logic clk;
  input logic rst_n;
  input logic time_restart;
  input logic time_restart_early;
  input logic [HK_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [HK_DATA_W-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic [HK_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic seq_push_done;
  input logic reg_cmd_push;
  input logic [HK_CMD_TYPE_W-1:0] reg_cmd_type;
  input logic [HK_TIME_W-1:0] reg_cmd_time;
  input logic [HK_DATA_W-1:0] reg_cmd_arg0;
  input logic [HK_DATA_W-1:0] reg_cmd_arg1;
  input logic seq_b_push_done;
  input logic reg_b_cmd_push;
  input logic [HK_CMD_TYPE_W-1:0] reg_b_cmd_type;
  input logic [HK_TIME_W-1:0] reg_b_cmd_time;
  input logic [HK_DATA_W-1:0] reg_b_cmd_arg0;
  input logic [HK_DATA_W-1:0] reg_b_cmd_arg1;
  input logic reg_prep_start;
  input logic seq_swap_done;
  input logic active_q;
  input logic [IRQS-1:0] irq_status_q;
  input logic [IRQS-1:0] irq_enable_q;
  input logic [IRQS-1:0] irq_set;
  input logic [IRQS-1:0] irq_clear;
  input logic irq;
  input logic cnt_clear;
  input logic [COUNTERS*HK_CNT_W-1:0] cnt_value;
  input logic [HK_OBS_CHANNELS-1:0] reg_obs_start;
  input logic [HK_OBS_CHANNELS*HK_OBS_FTW_W-1:0] reg_obs_ftw;
  input logic [HK_OBS_CHANNELS*HK_OBS_RATIO_W-1:0] reg_obs_ratio_log2;
  input logic [HK_OBS_CHANNELS*HK_OBS_LENGTH_W-1:0] reg_obs_length;
  input logic reg_osc_sel;
  input logic osc_bank_write;
  input logic ready_q;
  input logic prep_error_q;
  input logic [HK_PREP_CAUSE_W-1:0] prep_cause_q;

  wire access = psel & penable;
  wire push_write = access & pwrite & (pstrb == 4'hF) &&
      ({paddr[HK_ADDR_W-1:2], 2'b00} == HK_REG_CMD_PUSH);
  wire push_b_write = BAND_B & access & pwrite & (pstrb == 4'hF) &&
      ({paddr[HK_ADDR_W-1:2], 2'b00} == HK_REG_CMD_B_PUSH);

  // Previous-cycle copies, kept explicit instead of $past in the consequent
  logic active_prev;
  logic ready_prev;
  logic swap_done_prev;
  logic [IRQS-1:0] irq_status_prev;
  logic [IRQS-1:0] irq_enable_prev;
  logic [IRQS-1:0] irq_set_prev;
  logic [IRQS-1:0] irq_clear_prev;
  logic rst_prev;
  logic access_prev;
  logic hold_prev;
  logic [HK_ADDR_W-1:0] paddr_prev;
  logic pwrite_prev;
  logic [HK_DATA_W-1:0] pwdata_prev;
  logic [3:0] pstrb_prev;
  logic [HK_CMD_TYPE_W+HK_TIME_W+2*HK_DATA_W-1:0] push_fields;
  logic [HK_CMD_TYPE_W+HK_TIME_W+2*HK_DATA_W-1:0] push_fields_prev;
  logic [HK_CMD_TYPE_W+HK_TIME_W+2*HK_DATA_W-1:0] push_b_fields;
  logic [HK_CMD_TYPE_W+HK_TIME_W+2*HK_DATA_W-1:0] push_b_fields_prev;

  assign push_fields   = {reg_cmd_type, reg_cmd_time, reg_cmd_arg0, reg_cmd_arg1};
  assign push_b_fields = {reg_b_cmd_type, reg_b_cmd_time, reg_b_cmd_arg0, reg_b_cmd_arg1};

  always @(posedge clk) begin
    active_prev <= active_q;
    ready_prev <= ready_q;
    swap_done_prev <= seq_swap_done;
    irq_status_prev <= irq_status_q;
    irq_enable_prev <= irq_enable_q;
    irq_set_prev <= irq_set;
    irq_clear_prev <= irq_clear;
    rst_prev <= rst_n;
    access_prev <= access;
    hold_prev <= psel & (!penable | !pready);
    paddr_prev <= paddr;
    pwrite_prev <= pwrite;
    pwdata_prev <= pwdata;
    pstrb_prev <= pstrb;
    push_fields_prev <= push_fields;
    push_b_fields_prev <= push_b_fields;
  end

  // Reset behaviour
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // Master sequencing, checked because the block relies on it
  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel & !penable |=> psel & penable);
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & hold_prev |-> psel & paddr == paddr_prev & pwrite == pwrite_prev
          & pwdata == pwdata_prev & pstrb == pstrb_prev);

  // Slave response
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready & access);
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access & pwrite & !push_write & !push_b_write |-> pready);
  a_read_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & access & !pwrite & !access_prev |-> !pready);
  a_read_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & access & !pwrite & access_prev |-> pready);
  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(access & !pwrite) |-> prdata == '0);

  // Command push
  a_push_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_push |-> push_write);
  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_push |=> !reg_cmd_push);
  a_push_raised :
  assert property (@(posedge clk) disable iff (!rst_n) push_write & !access_prev |-> reg_cmd_push);
  a_push_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & access_prev & push_write & !pready |-> push_fields == push_fields_prev);
  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_write |-> pready == seq_push_done);

  // Band B push, the same handshake on its own port
  a_push_b_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_b_cmd_push |-> push_b_write);
  a_push_b_single :
  assert property (@(posedge clk) disable iff (!rst_n) reg_b_cmd_push |=> !reg_b_cmd_push);
  a_push_b_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_b_write & !access_prev |-> reg_b_cmd_push);
  a_push_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & access_prev & push_b_write & !pready |-> push_b_fields == push_b_fields_prev);
  a_push_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_b_write |-> pready == seq_b_push_done);
  a_push_b_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !BAND_B |-> !reg_b_cmd_push);

  // Observation start, only from an accepted write of START
  wire [HK_ADDR_W-1:0] word_addr = {paddr[HK_ADDR_W-1:2], 2'b00};
  wire obs_ctrl_addr = (word_addr[HK_ADDR_W-1:7] == HK_REG_OBS_BASE[HK_ADDR_W-1:7]) &&
      (word_addr[5:0] == 6'h00);

  a_obs_start_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      |reg_obs_start |-> access & pwrite & (pstrb == 4'hF) & obs_ctrl_addr & pwdata[0] & !pslverr);
  a_obs_start_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      |reg_obs_start |-> reg_obs_start == (2'b01 << paddr[6]));

  // Observation setup writes, accepted also while a measurement runs
  wire obs_addr = (word_addr[HK_ADDR_W-1:7] == HK_REG_OBS_BASE[HK_ADDR_W-1:7]);
  wire obs_ftw_addr = obs_addr && (word_addr[5:2] == HK_OBS_FTW[3:0]);
  wire obs_setup_addr = obs_addr && (word_addr[5:2] == HK_OBS_SETUP[3:0]);
  wire [HK_OBS_RATIO_W-1:0] obs_ratio_wr = pwdata[HK_OBS_SETUP_RATIO_LSB+:HK_OBS_RATIO_W];
  wire obs_ratio_ok = (obs_ratio_wr >= HK_OBS_RATIO_MIN) && (obs_ratio_wr <= HK_OBS_RATIO_MAX);
  wire obs_setup_write = access & pwrite & (pstrb == 4'hF) &
      (obs_ftw_addr | (obs_setup_addr & obs_ratio_ok));

  logic obs_setup_write_prev;
  logic obs_ftw_addr_prev;
  logic obs_channel_prev;

  always @(posedge clk) begin
    obs_setup_write_prev <= obs_setup_write;
    obs_ftw_addr_prev <= obs_ftw_addr;
    obs_channel_prev <= paddr[6];
  end

  wire [HK_OBS_FTW_W-1:0] obs_ftw_now = reg_obs_ftw[obs_channel_prev*HK_OBS_FTW_W+:HK_OBS_FTW_W];
  wire [HK_OBS_RATIO_W-1:0] obs_ratio_now =
      reg_obs_ratio_log2[obs_channel_prev*HK_OBS_RATIO_W+:HK_OBS_RATIO_W];
  wire [HK_OBS_LENGTH_W-1:0] obs_length_now =
      reg_obs_length[obs_channel_prev*HK_OBS_LENGTH_W+:HK_OBS_LENGTH_W];

  a_obs_setup_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) obs_setup_write |-> !pslverr);
  a_obs_ftw_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & obs_setup_write_prev & obs_ftw_addr_prev |-> obs_ftw_now == pwdata_prev);
  a_obs_setup_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & obs_setup_write_prev & !obs_ftw_addr_prev |->
          obs_ratio_now == pwdata_prev[HK_OBS_SETUP_RATIO_LSB+:HK_OBS_RATIO_W] &&
          obs_length_now == pwdata_prev[HK_OBS_SETUP_LENGTH_LSB+:HK_OBS_LENGTH_W]);

  // Preparation and banks
  a_prep_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_prep_start |=> !reg_prep_start);
  a_active_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> active_q == (active_prev ^ swap_done_prev));
  a_cause_error :
  assert property (@(posedge clk) disable iff (!rst_n) (prep_cause_q != 0) == prep_error_q);
  a_cause_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev & !ready_prev & ready_q |-> prep_cause_q == 0);

  // Oscillator range: one select per access, in its first cycle, full strobes on writes
  wire osc_addr = {paddr[HK_ADDR_W-1:8], 8'h00} == HK_REG_OSC_BASE;

  a_osc_sel_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_osc_sel |-> access & osc_addr & (!pwrite | (pstrb == 4'hF)));
  a_osc_sel_first :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev & access_prev |-> !reg_osc_sel);
  a_osc_bank_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_osc_sel & osc_bank_write |=> !ready_q);

  // Interrupts
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> irq == |(irq_status_prev & irq_enable_prev));
  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> (irq_status_q & irq_set_prev) == irq_set_prev);
  a_irq_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> (irq_status_q & irq_status_prev & ~irq_clear_prev) ==
          (irq_status_prev & ~irq_clear_prev));
  a_irq_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev |-> (irq_status_q & irq_clear_prev & ~irq_set_prev) == '0);

  // Counters only rise, apart from a clear
  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
      wire [HK_CNT_W-1:0] count = cnt_value[index*HK_CNT_W+:HK_CNT_W];

      logic [HK_CNT_W-1:0] count_prev;
      logic clear_prev;

      always @(posedge clk) begin
        count_prev <= count;
        clear_prev <= cnt_clear;
      end

      a_cnt_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_prev & !clear_prev |-> count >= count_prev);
      a_cnt_clear :
      assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |=> count == '0);
    end
  endgenerate

  // Restart copy
  assert property (@(posedge clk) disable iff (!rst_n) time_restart == $past(time_restart_early));

endmodule
