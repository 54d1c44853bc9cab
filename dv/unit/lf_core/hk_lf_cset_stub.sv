// Stand-in for hk_lf_cset: the testbench writes the constant sets directly
/* verilator lint_off DECLFILENAME */
module hk_lf_cset #(
    parameter int LANES = 4,
    parameter int RES = 4,
    localparam bit ONE_LANE = LANES == 1,
    localparam int SETS = ONE_LANE ? 6 : 2,
    localparam int F_WORDS = ONE_LANE ? 80 : 64,
    localparam int R_WORDS = ONE_LANE ? 20 : 64,
    localparam int G_WORDS = ONE_LANE ? 32 : 64,
    localparam int H_WORDS = ONE_LANE ? 6 : 15,
    // The one-lane buses are a single zero word at four lanes
    localparam int OSC_SETS = ONE_LANE ? SETS : 1,
    localparam int FO_WORDS = ONE_LANE ? 4 : 1,
    localparam int L_WORDS = ONE_LANE ? 8 : 1,
    localparam int PAIR_WORDS = ONE_LANE ? 2 : 1
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              reg_prep_start,
    input  wire                              reg_prep_set,
    input  wire [                      31:0] reg_prep_cfg,
    input  wire [                      47:0] reg_prep_kc,
    input  wire [                      47:0] reg_prep_kc_b,
    input  wire [                      95:0] reg_prep_d,
    input  wire [                       3:0] reg_prep_band,
    input  wire [                      95:0] reg_prep_a,
    input  wire [                      95:0] reg_prep_b,
    input  wire [                  3*32-1:0] osc_prep_k0,
    input  wire [                  3*30-1:0] osc_prep_k1,
    input  wire [                  3*20-1:0] osc_prep_ic1,
    input  wire [                  3*20-1:0] osc_prep_ic2,
    output wire                              lf_prep_busy,
    output wire                              lf_prep_done,
    output wire                              lf_prep_error,
    output wire [                       2:0] lf_prep_cause,
    output wire [       SETS*F_WORDS*24-1:0] cset_f,
    output wire [       SETS*R_WORDS*24-1:0] cset_r,
    output wire [       SETS*G_WORDS*24-1:0] cset_g,
    output wire [       SETS*H_WORDS*24-1:0] cset_h,
    output wire [               SETS*26-1:0] cset_thr,
    output wire [                   2*8-1:0] cset_mask,
    output wire [  OSC_SETS*FO_WORDS*62-1:0] cset_fo,
    output wire [  OSC_SETS*FO_WORDS*62-1:0] cset_go,
    output wire [   OSC_SETS*L_WORDS*24-1:0] cset_l,
    output wire [OSC_SETS*PAIR_WORDS*62-1:0] cset_lo,
    output wire [OSC_SETS*PAIR_WORDS*24-1:0] cset_z,
    output wire [OSC_SETS*PAIR_WORDS*20-1:0] cset_ic
);

  logic [23:0] f_word[SETS][F_WORDS];
  logic [61:0] fo_word[SETS][4];
  logic [23:0] r_word[SETS][R_WORDS];
  logic [23:0] g_word[SETS][G_WORDS];
  logic [61:0] go_word[SETS][4];
  logic [23:0] h_word[SETS][H_WORDS];
  logic [23:0] l_word[SETS][8];
  logic [61:0] lo_word[SETS][2];
  logic [23:0] z_word[SETS][2];
  logic [19:0] ic_word[SETS][2];
  logic [25:0] thr_word[SETS];
  logic [7:0] mask_word[2];

  initial begin
    for (int q = 0; q < SETS; q++) begin
      foreach (f_word[q][w]) f_word[q][w] = '0;
      foreach (fo_word[q][w]) fo_word[q][w] = '0;
      foreach (r_word[q][w]) r_word[q][w] = '0;
      foreach (g_word[q][w]) g_word[q][w] = '0;
      foreach (go_word[q][w]) go_word[q][w] = '0;
      foreach (h_word[q][w]) h_word[q][w] = '0;
      foreach (l_word[q][w]) l_word[q][w] = '0;
      foreach (lo_word[q][w]) lo_word[q][w] = '0;
      foreach (z_word[q][w]) z_word[q][w] = '0;
      foreach (ic_word[q][w]) ic_word[q][w] = '0;
      thr_word[q] = 26'd1 << 23;
    end
    mask_word[0] = '0;
    mask_word[1] = '0;
  end

  for (genvar q = 0; q < SETS; q++) begin : g_set
    for (genvar w = 0; w < F_WORDS; w++) begin : g_f
      assign cset_f[(F_WORDS*q+w)*24+:24] = f_word[q][w];
    end
    for (genvar w = 0; w < R_WORDS; w++) begin : g_r
      assign cset_r[(R_WORDS*q+w)*24+:24] = r_word[q][w];
    end
    for (genvar w = 0; w < G_WORDS; w++) begin : g_g
      assign cset_g[(G_WORDS*q+w)*24+:24] = g_word[q][w];
    end
    for (genvar w = 0; w < H_WORDS; w++) begin : g_h
      assign cset_h[(H_WORDS*q+w)*24+:24] = h_word[q][w];
    end
    assign cset_thr[26*q+:26] = thr_word[q];
  end

  if (ONE_LANE) begin : g_osc
    for (genvar q = 0; q < SETS; q++) begin : g_set
      for (genvar w = 0; w < 4; w++) begin : g_o
        assign cset_fo[(4*q+w)*62+:62] = fo_word[q][w];
        assign cset_go[(4*q+w)*62+:62] = go_word[q][w];
      end
      for (genvar w = 0; w < 8; w++) begin : g_l
        assign cset_l[(8*q+w)*24+:24] = l_word[q][w];
      end
      for (genvar w = 0; w < 2; w++) begin : g_two
        assign cset_lo[(2*q+w)*62+:62] = lo_word[q][w];
        assign cset_z[(2*q+w)*24+:24]  = z_word[q][w];
        assign cset_ic[(2*q+w)*20+:20] = ic_word[q][w];
      end
    end
  end else begin : g_no_osc
    assign cset_fo = '0;
    assign cset_go = '0;
    assign cset_l  = '0;
    assign cset_lo = '0;
    assign cset_z  = '0;
    assign cset_ic = '0;
  end

  assign cset_mask = {mask_word[1], mask_word[0]};

  assign lf_prep_busy = 1'b0;
  assign lf_prep_done = 1'b0;
  assign lf_prep_error = 1'b0;
  assign lf_prep_cause = 3'd0;

  wire unused = &{1'b0, clk, rst_n, reg_prep_start, reg_prep_set, reg_prep_cfg, reg_prep_kc,
                  reg_prep_d, reg_prep_a, reg_prep_b, osc_prep_k0, osc_prep_k1, osc_prep_ic1,
                  osc_prep_ic2, LANES[0]};

endmodule
