// Operands of the x-term products. The h and G constants of every product slot
// are picked at D = 7 from the set and swap of the source block, and a constant
// that must be left out is zeroed, so its product is zero. The x words are
// registered beside them and recoded into radix-4 digits once per lane.
module hk_lf_xselect (
    clk,
    rst_n,
    time_phase,
    nco_x,
    seq_swap_valid,
    seq_swap_lane,
    seg_set_d7,
    cset_h,
    cset_g,
    x_d6,
    x_digits,
    kh_d6,
    kg_d6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_lf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RES = HK_RES;

  // Source block distance 0 to 3, times target lane and source lane
  localparam integer STATES = 2 * RES;
  localparam integer TAP_WORDS = 2 * HK_LANES * STATES;
  localparam integer HSLOTS = LF_XAHEAD * HK_LANES * HK_LANES;
  localparam integer GSLOTS = STATES * HK_LANES;
  localparam integer XBLOCK_W = HK_LANES * HK_X_W;
  localparam integer X_DIGITS = HK_X_W / 2;
  localparam integer G_HALF = HK_LANES;

  input wire clk;
  input wire rst_n;
  input wire time_phase;
  input wire [XBLOCK_W-1:0] nco_x;
  input wire seq_swap_valid;
  input wire [HK_LANE_W-1:0] seq_swap_lane;
  input wire seg_set_d7;
  input wire [2*HK_HTAPS*HK_K_W-1:0] cset_h;
  input wire [2*TAP_WORDS*HK_K_W-1:0] cset_g;
  output reg [XBLOCK_W-1:0] x_d6;
  output wire [HK_LANES*X_DIGITS*3-1:0] x_digits;
  output reg [HSLOTS*HK_K_W-1:0] kh_d6;
  output reg [GSLOTS*HK_K_W-1:0] kg_d6;

  wire set_after = seg_set_d7 ^ seq_swap_valid;
  wire [HK_LANES-1:0] swap_from = {HK_LANES{1'b1}} << seq_swap_lane;

  // Constant selection at D = 7
  wire [HSLOTS*HK_K_W-1:0] kh_next;
  wire [GSLOTS*HK_K_W-1:0] kg_next;

  genvar q, k, i, e, d;
  generate
    for (q = 0; q < LF_XAHEAD; q = q + 1) begin : h_ahead
      for (k = 0; k < HK_LANES; k = k + 1) begin : h_target
        for (i = 0; i < HK_LANES; i = i + 1) begin : h_source
          localparam integer SLOT = (q * HK_LANES + k) * HK_LANES + i;
          if (q > 0 || i < k) begin : used
            localparam integer TAP = 4 * q + k - 1 - i;
            wire cut = seq_swap_valid & (q > 0 || swap_from[k]);
            wire keep = ~(cut & ~swap_from[i]);
            wire set = cut ? set_after : seg_set_d7;
            wire [HK_K_W-1:0] word = set ? cset_h[(HK_HTAPS+TAP)*HK_K_W+:HK_K_W]
                                         : cset_h[TAP*HK_K_W+:HK_K_W];
            assign kh_next[SLOT*HK_K_W+:HK_K_W] = keep ? word : {HK_K_W{1'b0}};
          end else begin : unused
            assign kh_next[SLOT*HK_K_W+:HK_K_W] = {HK_K_W{1'b0}};
          end
        end
      end
    end

    // Block m of S(m+2) takes G_0..G_3, block m+1 takes G_4..G_7
    for (e = 0; e < STATES; e = e + 1) begin : g_entry
      for (i = 0; i < HK_LANES; i = i + 1) begin : g_source
        localparam integer SLOT = e * HK_LANES + i;
        wire keep = ~(seq_swap_valid & ~swap_from[i]);
        wire [HK_K_W-1:0] even_word = set_after ?
            cset_g[(TAP_WORDS+STATES*i+e)*HK_K_W+:HK_K_W] : cset_g[(STATES*i+e)*HK_K_W+:HK_K_W];
        wire [HK_K_W-1:0] odd_word = set_after ?
            cset_g[(TAP_WORDS+STATES*(i+G_HALF)+e)*HK_K_W+:HK_K_W] :
            cset_g[(STATES*(i+G_HALF)+e)*HK_K_W+:HK_K_W];
        wire [HK_K_W-1:0] word = time_phase ? even_word : odd_word;
        assign kg_next[SLOT*HK_K_W+:HK_K_W] = keep ? word : {HK_K_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_d6  <= {XBLOCK_W{1'b0}};
      kh_d6 <= {HSLOTS * HK_K_W{1'b0}};
      kg_d6 <= {GSLOTS * HK_K_W{1'b0}};
    end else begin
      x_d6  <= nco_x;
      kh_d6 <= kh_next;
      kg_d6 <= kg_next;
    end
  end

  // Radix-4 digits of each lane at D = 6
  generate
    for (k = 0; k < HK_LANES; k = k + 1) begin : x_recode
      wire [HK_X_W:0] padded = {x_d6[k*HK_X_W+:HK_X_W], 1'b0};
      for (d = 0; d < X_DIGITS; d = d + 1) begin : digit
        wire b2 = padded[2*d+2];
        wire b1 = padded[2*d+1];
        wire b0 = padded[2*d];
        assign x_digits[(k*X_DIGITS+d)*3+2] = b2 & ~(b1 & b0);
        assign x_digits[(k*X_DIGITS+d)*3+1] = (b2 & ~b1 & ~b0) | (~b2 & b1 & b0);
        assign x_digits[(k*X_DIGITS+d)*3]   = b1 ^ b0;
      end
    end
  endgenerate

endmodule
