// Assertions for hk_lf_cset
module hk_lf_cset_sva (
    input logic clk,
    input logic rst_n,
    input logic reg_prep_start,
    input logic [31:0] reg_prep_cfg,
    input logic [47:0] reg_prep_kc,
    input logic [95:0] reg_prep_d,
    input logic [95:0] reg_prep_a,
    input logic [95:0] reg_prep_b,
    input logic lf_prep_busy,
    input logic lf_prep_done,
    input logic prep_set_q,
    input logic [2*64*24-1:0] cset_f,
    input logic [2*64*24-1:0] cset_r,
    input logic [2*64*24-1:0] cset_g,
    input logic [2*15*24-1:0] cset_h,
    input logic [2*26-1:0] cset_thr,
    input logic [15:0] cset_mask
);

  localparam int PREP_MAX_CYC = 4096;

  // Handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_prep_start |-> !lf_prep_busy);

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) reg_prep_start |=> lf_prep_busy);

  a_busy_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !lf_prep_busy ##1 lf_prep_busy |-> $past(
      reg_prep_start
  ));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_done |=> !lf_prep_done);

  a_done_end :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_done |-> !lf_prep_busy && $past(
      lf_prep_busy
  ));

  a_busy_end :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy ##1 !lf_prep_busy |->
      lf_prep_done);

  // Bank fields stable while busy
  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
      lf_prep_busy
  ) |-> $stable(
      reg_prep_cfg
  ) && $stable(
      reg_prep_kc
  ) && $stable(
      reg_prep_d
  ) && $stable(
      reg_prep_a
  ) && $stable(
      reg_prep_b
  ));

  // Preparation time
  int busy_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles <= 0;
    else if (lf_prep_busy) busy_cycles <= busy_cycles + 1;
    else busy_cycles <= 0;
  end

  a_prep_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < PREP_MAX_CYC);

  // The set not being prepared holds still
  localparam int SET_BITS = 3 * 64 * 24 + 15 * 24 + 26 + 8;

  wire [SET_BITS-1:0] set_0 = {
    cset_f[0+:64*24],
    cset_r[0+:64*24],
    cset_g[0+:64*24],
    cset_h[0+:15*24],
    cset_thr[0+:26],
    cset_mask[0+:8]
  };
  wire [SET_BITS-1:0] set_1 = {
    cset_f[64*24+:64*24],
    cset_r[64*24+:64*24],
    cset_g[64*24+:64*24],
    cset_h[15*24+:15*24],
    cset_thr[26+:26],
    cset_mask[8+:8]
  };
  wire [SET_BITS-1:0] other_set = prep_set_q ? set_0 : set_1;

  a_other_set :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
      lf_prep_busy
  ) |-> $stable(
      other_set
  ));

  // Threshold a power of two from 2^10 to 2^23, mask a run of resonator pairs
  for (genvar set = 0; set < 2; set++) begin : g_set
    a_thr_shape :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        cset_thr[set*26+:26]
    ) && cset_thr[set*26+:10] == '0 && cset_thr[set*26+24+:2] == '0);

    a_mask_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        cset_mask[set*8+:8] inside {8'h00, 8'h03, 8'h0F, 8'h3F, 8'hFF});
  end

endmodule
