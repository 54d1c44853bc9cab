// Kogge-Stone carry-propagate adder, sum of two W-bit words modulo 2^W
module hk_lf_cpa (
    cpa_a,
    cpa_b,
    cpa_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // 2 to 64
  parameter integer W = HK_S_W;

  localparam integer LEVELS = $clog2(W);

  input wire [W-1:0] cpa_a;
  input wire [W-1:0] cpa_b;
  output wire [W-1:0] cpa_sum;

  // Bit generate and propagate
  wire [W-1:0] bit_gen;
  wire [W-1:0] bit_prop;

  assign bit_gen  = cpa_a & cpa_b;
  assign bit_prop = cpa_a ^ cpa_b;

  // Prefix tree, span doubling per level
  genvar level;
  genvar index;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer SPAN = (level > 0) ? (1 << (level - 1)) : 0;

      // The last level's propagates and its top generate have no reader,
      // synthesis trims them
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-1:0] group_gen;
      wire [W-1:0] group_prop;
      /* verilator lint_on UNUSEDSIGNAL */

      for (index = 0; index < W; index = index + 1) begin : g_bit
        if (level == 0) begin : g_input
          assign group_gen[index]  = bit_gen[index];
          assign group_prop[index] = bit_prop[index];
        end else if (index >= SPAN) begin : g_merge
          assign group_gen[index] = g_level[level-1].group_gen[index] |
              (g_level[level-1].group_prop[index] & g_level[level-1].group_gen[index-SPAN]);
          assign group_prop[index] = g_level[level-1].group_prop[index] &
              g_level[level-1].group_prop[index-SPAN];
        end else begin : g_pass
          assign group_gen[index]  = g_level[level-1].group_gen[index];
          assign group_prop[index] = g_level[level-1].group_prop[index];
        end
      end
    end
  endgenerate

  // Carry into each bit
  wire [W-1:0] carry;

  assign carry   = {g_level[LEVELS].group_gen[W-2:0], 1'b0};

  assign cpa_sum = bit_prop ^ carry;

endmodule
