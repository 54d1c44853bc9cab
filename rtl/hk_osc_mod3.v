// Residue modulo 3 of a word, by a balanced tree over its base-4 digits
module hk_osc_mod3 (
    value,
    residue
);

  // A power of two, at least 4
  parameter integer WIDTH = 64;

  localparam integer DIGITS = WIDTH / 2;
  localparam integer LEVELS = $clog2(DIGITS);

  input wire [WIDTH-1:0] value;
  output wire [1:0] residue;

  // Sum of two residues, reduced again
  function [1:0] add_mod3;
    input [1:0] first;
    input [1:0] second;
    reg [2:0] sum;
    begin
      sum = {1'b0, first} + {1'b0, second};
      add_mod3 = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  // Level 0 holds the digits, which all weigh 1 because 4 is 1 modulo 3.
  // Each later level adds pairs of the one before.
  genvar level;
  genvar index;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = DIGITS >> level;
      wire [2*COUNT-1:0] residues;
      for (index = 0; index < COUNT; index = index + 1) begin : g_node
        if (level == 0) begin : g_digit
          wire [1:0] digit = value[2*index+:2];
          assign residues[2*index+:2] = (digit == 2'd3) ? 2'd0 : digit;
        end else begin : g_pair
          assign residues[2*index+:2] = add_mod3(
              g_level[level-1].residues[4*index+:2], g_level[level-1].residues[4*index+2+:2]
          );
        end
      end
    end
  endgenerate

  assign residue = g_level[LEVELS].residues;

endmodule
