// Stand-in for hk_lf_cset: the testbench writes both constant sets directly
/* verilator lint_off DECLFILENAME */
module hk_lf_cset #(
    parameter int LANES = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               reg_prep_start,
    input  wire               reg_prep_set,
    input  wire [       31:0] reg_prep_cfg,
    input  wire [       47:0] reg_prep_kc,
    input  wire [       95:0] reg_prep_d,
    input  wire [       95:0] reg_prep_a,
    input  wire [       95:0] reg_prep_b,
    input  wire [       95:0] osc_prep_k0,
    input  wire [       89:0] osc_prep_k1,
    input  wire [       59:0] osc_prep_ic1,
    input  wire [       59:0] osc_prep_ic2,
    output wire               lf_prep_busy,
    output wire               lf_prep_done,
    output wire               lf_prep_error,
    output wire [2*64*24-1:0] cset_f,
    output wire [2*64*24-1:0] cset_r,
    output wire [2*64*24-1:0] cset_g,
    output wire [2*15*24-1:0] cset_h,
    output wire [   2*26-1:0] cset_thr,
    output wire [    2*8-1:0] cset_mask,
    output wire [       61:0] cset_fo,
    output wire [       61:0] cset_go,
    output wire [       23:0] cset_l,
    output wire [       61:0] cset_lo,
    output wire [       23:0] cset_z,
    output wire [       19:0] cset_ic
);

  logic [23:0] f_word[2][64];
  logic [23:0] r_word[2][64];
  logic [23:0] g_word[2][64];
  logic [23:0] h_word[2][15];
  logic [25:0] thr_word[2];
  logic [7:0] mask_word[2];

  task automatic clear_set(input bit s);
    for (int w = 0; w < 64; w++) begin
      f_word[s][w] = '0;
      r_word[s][w] = '0;
      g_word[s][w] = '0;
    end
    for (int t = 0; t < 15; t++) h_word[s][t] = '0;
    thr_word[s]  = 26'd1 << 23;
    mask_word[s] = '0;
  endtask

  initial begin
    clear_set(0);
    clear_set(1);
  end

  for (genvar s = 0; s < 2; s++) begin : g_set
    for (genvar w = 0; w < 64; w++) begin : g_slot
      assign cset_f[(64*s+w)*24+:24] = f_word[s][w];
      assign cset_r[(64*s+w)*24+:24] = r_word[s][w];
      assign cset_g[(64*s+w)*24+:24] = g_word[s][w];
    end
    for (genvar t = 0; t < 15; t++) begin : g_tap
      assign cset_h[(15*s+t)*24+:24] = h_word[s][t];
    end
    assign cset_thr[26*s+:26] = thr_word[s];
    assign cset_mask[8*s+:8]  = mask_word[s];
  end

  // The one-lane buses are one zero word at four lanes
  assign cset_fo       = '0;
  assign cset_go       = '0;
  assign cset_l        = '0;
  assign cset_lo       = '0;
  assign cset_z        = '0;
  assign cset_ic       = '0;

  assign lf_prep_busy  = 1'b0;
  assign lf_prep_done  = 1'b0;
  assign lf_prep_error = 1'b0;

  wire unused = &{1'b0, clk, rst_n, reg_prep_start, reg_prep_set, reg_prep_cfg, reg_prep_kc,
                  reg_prep_d, reg_prep_a, reg_prep_b, osc_prep_k0, osc_prep_k1, osc_prep_ic1,
                  osc_prep_ic2, LANES[0]};

endmodule
