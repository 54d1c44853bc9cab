// Tree rows of one product prod(c, s) for any state and target width
// The module is kept in synthesis, because flattened copies of the state would
// be merged into one register again.
(* keep_hierarchy *)
module hk_lf_slot_prod (
    clk,
    rst_n,
    prod_load,
    prod_digits,
    prod_state,
    prod_rows
);

  parameter integer W = 26;
  parameter integer SW = 26;
  parameter integer SHIFT0 = 18;
  parameter integer DIGITS = 12;

  localparam integer DIGIT_W = 3;
  localparam integer ROUNDED = (SHIFT0 / 2 < DIGITS) ? SHIFT0 / 2 : DIGITS;
  localparam integer ROWS = DIGITS + ROUNDED;
  localparam integer EXT_W = ((SW > W) ? SW : W) + 2;

  input wire clk;
  input wire rst_n;
  input wire prod_load;
  input wire [DIGITS*DIGIT_W-1:0] prod_digits;
  input wire [SW-1:0] prod_state;
  output wire [ROWS*W-1:0] prod_rows;

  // Own copy of the state word
  // Every product loads its own copy, because the hierarchical synthesis does
  // not buffer a net that leaves its module and one tree register would drive
  // each state bit into every tree. State bits that no row reads are removed.
  reg [SW-1:0] state_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_copy <= {SW{1'b0}};
    else if (prod_load) state_copy <= prod_state;
  end

  wire signed [EXT_W-1:0] state_ext = {{(EXT_W - SW) {state_copy[SW-1]}}, state_copy};

  // One word per digit, and a correction word for each rounded digit
  // rsh(s, k) is the truncated shift plus bit k-1 of s. A negative digit
  // inverts the word, and -(t + r) = ~t + !r puts its one into the same
  // correction bit. Digits that shift left have no rounding bit, so the
  // caller adds their negation ones.
  genvar d;
  generate
    for (d = 0; d < DIGITS; d = d + 1) begin : digit
      localparam integer SHIFT = SHIFT0 - 2 * d;
      wire negative = prod_digits[DIGIT_W*d+2];
      wire two = prod_digits[DIGIT_W*d+1];
      wire one = prod_digits[DIGIT_W*d];
      // Bits of the moved word above the target only matter modulo 2^W
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_W-1:0] moved;
      /* verilator lint_on UNUSEDSIGNAL */

      if (SHIFT > 0) begin : right
        assign moved = state_ext >>> SHIFT;
      end else begin : left
        assign moved = state_ext <<< (-SHIFT);
      end

      wire [W-1:0] flipped = negative ? ~moved[W-1:0] : moved[W-1:0];
      assign prod_rows[d*W+:W] = two ? {flipped[W-2:0], 1'b0} : (one ? flipped : {W{1'b0}});

      if (SHIFT > 0) begin : rounded
        wire correction = negative ? ~state_copy[SHIFT-1] : state_copy[SHIFT-1];
        assign prod_rows[(DIGITS+d)*W+:W] = {{(W - 2) {1'b0}}, two & correction, one & correction};
      end
    end
  endgenerate

endmodule
