// Assertions for hk_lf_cset
module hk_lf_cset_sva #(
    parameter int LANES = 4,
    localparam int SETS = LANES == 1 ? 6 : 2,
    localparam int BANK_SETS = SETS / 2,
    localparam int F_WORDS = LANES == 1 ? 80 : 64,
    localparam int R_WORDS = LANES == 1 ? 20 : 64,
    localparam int G_WORDS = LANES == 1 ? 32 : 64,
    localparam int H_WORDS = LANES == 1 ? 6 : 15,
    localparam int FO_BITS = LANES == 1 ? 6 * 4 * 62 : 62,
    localparam int L_BITS = LANES == 1 ? 6 * 8 * 24 : 24,
    localparam int LO_BITS = LANES == 1 ? 6 * 2 * 62 : 62,
    localparam int Z_BITS = LANES == 1 ? 6 * 2 * 24 : 24,
    localparam int IC_BITS = LANES == 1 ? 6 * 2 * 20 : 20
) (
    input logic clk,
    input logic rst_n,
    input logic reg_prep_start,
    input logic [31:0] reg_prep_cfg,
    input logic [47:0] reg_prep_kc,
    input logic [47:0] reg_prep_kc_b,
    input logic [95:0] reg_prep_d,
    input logic [3:0] reg_prep_band,
    input logic [95:0] reg_prep_a,
    input logic [95:0] reg_prep_b,
    input logic [95:0] osc_prep_k0,
    input logic [89:0] osc_prep_k1,
    input logic [59:0] osc_prep_ic1,
    input logic [59:0] osc_prep_ic2,
    input logic lf_prep_busy,
    input logic lf_prep_done,
    input logic lf_prep_error,
    input logic [2:0] lf_prep_cause,
    input logic prep_set_q,
    input logic [SETS*F_WORDS*24-1:0] cset_f,
    input logic [SETS*R_WORDS*24-1:0] cset_r,
    input logic [SETS*G_WORDS*24-1:0] cset_g,
    input logic [SETS*H_WORDS*24-1:0] cset_h,
    input logic [FO_BITS-1:0] cset_fo,
    input logic [FO_BITS-1:0] cset_go,
    input logic [L_BITS-1:0] cset_l,
    input logic [LO_BITS-1:0] cset_lo,
    input logic [Z_BITS-1:0] cset_z,
    input logic [IC_BITS-1:0] cset_ic,
    input logic [SETS*26-1:0] cset_thr,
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

  // Error cause: cleared at the request, set with done, nonzero exactly with an error
  localparam int CAUSE_LAST = 6;

  a_cause_clear :
  assert property (@(posedge clk) disable iff (!rst_n) reg_prep_start |=> lf_prep_cause == 0);

  a_cause_error :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_done |->
      (lf_prep_cause != 0) == lf_prep_error && lf_prep_cause <= CAUSE_LAST);

  a_cause_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      lf_prep_cause
  ) |-> lf_prep_done || $past(
      reg_prep_start
  ));

  // Bank fields and slot words stable while busy
  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
      lf_prep_busy
  ) |-> $stable(
      reg_prep_cfg
  ) && $stable(
      reg_prep_kc
  ) && $stable(
      reg_prep_kc_b
  ) && $stable(
      reg_prep_d
  ) && $stable(
      reg_prep_band
  ) && $stable(
      reg_prep_a
  ) && $stable(
      reg_prep_b
  ));

  if (LANES == 1) begin : g_slot_words
    a_slot_words_stable :
    assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
        lf_prep_busy
    ) |-> $stable(
        osc_prep_k0
    ) && $stable(
        osc_prep_k1
    ) && $stable(
        osc_prep_ic1
    ) && $stable(
        osc_prep_ic2
    ));
  end

  // Preparation time
  int busy_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles <= 0;
    else if (lf_prep_busy) busy_cycles <= busy_cycles + 1;
    else busy_cycles <= 0;
  end

  a_prep_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < PREP_MAX_CYC);

  // The bank set not being prepared holds still
  localparam int BANK_BITS = BANK_SETS * ((F_WORDS + R_WORDS + G_WORDS + H_WORDS) * 24 + 26) + 8;

  function automatic logic [BANK_BITS-1:0] bank_bits(input int bank);
    return {
      cset_f[bank*BANK_SETS*F_WORDS*24+:BANK_SETS*F_WORDS*24],
      cset_r[bank*BANK_SETS*R_WORDS*24+:BANK_SETS*R_WORDS*24],
      cset_g[bank*BANK_SETS*G_WORDS*24+:BANK_SETS*G_WORDS*24],
      cset_h[bank*BANK_SETS*H_WORDS*24+:BANK_SETS*H_WORDS*24],
      cset_thr[bank*BANK_SETS*26+:BANK_SETS*26],
      cset_mask[bank*8+:8]
    };
  endfunction

  wire [BANK_BITS-1:0] other_set = prep_set_q ? bank_bits(0) : bank_bits(1);

  a_other_set :
  assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
      lf_prep_busy
  ) |-> $stable(
      other_set
  ));

  if (LANES == 1) begin : g_slot_other
    localparam int OSC_BITS = (FO_BITS * 2 + L_BITS + LO_BITS + Z_BITS + IC_BITS) / 2;

    wire [OSC_BITS-1:0] bank_0 = {
      cset_fo[0+:FO_BITS/2],
      cset_go[0+:FO_BITS/2],
      cset_l[0+:L_BITS/2],
      cset_lo[0+:LO_BITS/2],
      cset_z[0+:Z_BITS/2],
      cset_ic[0+:IC_BITS/2]
    };
    wire [OSC_BITS-1:0] bank_1 = {
      cset_fo[FO_BITS/2+:FO_BITS/2],
      cset_go[FO_BITS/2+:FO_BITS/2],
      cset_l[L_BITS/2+:L_BITS/2],
      cset_lo[LO_BITS/2+:LO_BITS/2],
      cset_z[Z_BITS/2+:Z_BITS/2],
      cset_ic[IC_BITS/2+:IC_BITS/2]
    };

    a_other_slot_words :
    assert property (@(posedge clk) disable iff (!rst_n) lf_prep_busy && $past(
        lf_prep_busy
    ) |-> $stable(
        prep_set_q ? bank_0 : bank_1
    ));
  end else begin : g_block_zero
    a_slot_buses_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        cset_fo == '0 && cset_go == '0 && cset_l == '0 && cset_lo == '0 && cset_z == '0 &&
        cset_ic == '0);
  end

  // Threshold a power of two from 2^10 to 2^23, mask a run of resonator pairs
  for (genvar set = 0; set < SETS; set++) begin : g_set
    a_thr_shape :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        cset_thr[set*26+:26]
    ) && cset_thr[set*26+:10] == '0 && cset_thr[set*26+24+:2] == '0);
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_mask_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        cset_mask[bank*8+:8] inside {8'h00, 8'h03, 8'h0F, 8'h3F, 8'hFF});
  end

endmodule
