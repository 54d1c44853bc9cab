// Passes of the exact oscillator rows of a slot set, one per value of row_index.
// Passes 0 to 5 sum the low twelve K1 digits of k1*k1, -k0*k1 and -k1*IC2, each
// twice because two words need it. Passes 7 to 12 take that sum from the sum port
// as their extra word and add the top four digits and the other terms.
module hk_lf_eng_rows (
    row_index,
    row_k1_digits,
    row_k0,
    row_k1,
    row_ic1,
    row_ic2,
    sum_value,
    rows_kind,
    rows_row,
    rows_col,
    rows_src,
    rows_shift,
    rows_neg,
    rows_en,
    rows_dbl,
    rows_extra
);

  // Shared constants, most of them unused in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_eng_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = HK_ENG_W;
  localparam integer SW = HK_ENG_SHIFT_W;
  localparam integer FW = HK_ENG_FIELD_W;
  localparam [W-1:0] ONE = {{(W - 1) {1'b0}}, 1'b1} << HK_ENG_K1_FRAC;

  input wire [3:0] row_index;
  input wire [3*HK_ENG_K1_DIGITS-1:0] row_k1_digits;
  input wire [W-1:0] row_k0;
  input wire [W-1:0] row_k1;
  input wire [W-1:0] row_ic1;
  input wire [W-1:0] row_ic2;
  input wire [HK_ENG_ACC_W-1:0] sum_value;
  output reg [HK_ENG_SKIND_W-1:0] rows_kind;
  output reg [FW-1:0] rows_row;
  output reg [FW-1:0] rows_col;
  output reg [HK_ENG_SLOTS*W-1:0] rows_src;
  output reg [HK_ENG_SLOTS*SW-1:0] rows_shift;
  output reg [HK_ENG_SLOTS-1:0] rows_neg;
  output reg [HK_ENG_SLOTS-1:0] rows_en;
  output reg [HK_ENG_SLOTS-1:0] rows_dbl;
  output reg [HK_ENG_ACC_W-1:0] rows_extra;

  // IC2 and IC1 enter 10 bits up so that every shift fits the 6-bit field
  wire [W-1:0] ic1_up;
  wire [W-1:0] ic2_up;

  assign ic1_up = row_ic1 << 10;
  assign ic2_up = row_ic2 << 10;

  reg [W-1:0] multiplicand;
  reg negate;
  reg [2:0] fields;

  task automatic put_term;
    input integer index;
    input [W-1:0] src;
    input [SW-1:0] shift;
    input neg;
    input dbl;
    begin
      rows_src[index*W+:W] = src;
      rows_shift[index*SW+:SW] = shift;
      rows_neg[index] = neg;
      rows_dbl[index] = dbl;
      rows_en[index] = 1'b1;
    end
  endtask

  integer slot;
  always @(*) begin
    rows_kind = HK_ENG_SKIND_PART;
    rows_row = {FW{1'b0}};
    rows_col = {FW{1'b0}};
    rows_src = {(HK_ENG_SLOTS * W) {1'b0}};
    rows_shift = {(HK_ENG_SLOTS * SW) {1'b0}};
    rows_neg = {HK_ENG_SLOTS{1'b0}};
    rows_en = {HK_ENG_SLOTS{1'b0}};
    rows_dbl = {HK_ENG_SLOTS{1'b0}};
    rows_extra = {HK_ENG_ACC_W{1'b0}};
    fields = 3'b000;

    case (row_index)
      4'd0, 4'd1, 4'd7, 4'd8: multiplicand = row_k1;
      4'd2, 4'd3, 4'd9, 4'd10: multiplicand = row_k0;
      default: multiplicand = ic2_up;
    endcase
    negate = row_index > 4'd1 && row_index != 4'd7 && row_index != 4'd8;

    // Digit products
    if (row_index < 4'd6) begin
      for (slot = 0; slot < HK_ENG_SLOTS; slot = slot + 1) begin
        fields = row_k1_digits[3*slot+:3];
        if (fields[2]) begin
          put_term(slot, multiplicand, 6'd0 - {slot[4:0], 1'b0}, fields[1] ^ negate, fields[0]);
        end
      end
    end else if (row_index > 4'd6 && row_index < 4'd13) begin
      for (slot = 0; slot < 4; slot = slot + 1) begin
        fields = row_k1_digits[3*(slot+12)+:3];
        if (fields[2]) begin
          put_term(slot, multiplicand, 6'd40 - {slot[4:0], 1'b0}, fields[1] ^ negate, fields[0]);
        end
      end
      rows_extra = sum_value;
    end

    // Words
    case (row_index)
      4'd6: begin
        // F[8][8] = 1 - k1
        rows_kind = {1'b1, HK_ENG_SFAM_F};
        rows_row  = 4'd8;
        rows_col  = 4'd8;
        put_term(0, ONE, -6'sd28, 1'b0, 1'b0);
        put_term(1, row_k1, -6'sd28, 1'b1, 1'b0);
      end
      4'd7: begin
        // F[8][9] = k1^2 - 2 k1
        rows_kind = {1'b1, HK_ENG_SFAM_F};
        rows_row  = 4'd8;
        rows_col  = 4'd9;
        put_term(4, row_k1, -6'sd29, 1'b1, 1'b0);
      end
      4'd8: begin
        // F[9][9] = 1 - 3 k1 + k1^2
        rows_kind = {1'b1, HK_ENG_SFAM_F};
        rows_row  = 4'd9;
        rows_col  = 4'd9;
        put_term(4, ONE, -6'sd28, 1'b0, 1'b0);
        put_term(5, row_k1, -6'sd28, 1'b1, 1'b1);
        put_term(6, row_k1, -6'sd28, 1'b1, 1'b0);
      end
      4'd9, 4'd10: begin
        // G_0[8] = k0 (1 - k1) and G_0[9] = k0 (2 - k1)
        rows_kind = {1'b1, HK_ENG_SFAM_G};
        rows_row  = row_index == 4'd9 ? 4'd8 : 4'd9;
        put_term(4, row_k0, row_index == 4'd9 ? -6'sd28 : -6'sd29, 1'b0, 1'b0);
      end
      4'd11, 4'd12: begin
        // L[8] = IC1 - k1 IC2 and L[9] = IC1 + (1 - k1) IC2
        rows_kind = {1'b1, HK_ENG_SFAM_L};
        rows_col  = row_index == 4'd11 ? 4'd8 : 4'd9;
        put_term(4, ic1_up, -6'sd28, 1'b0, 1'b0);
        if (row_index == 4'd12) begin
          put_term(5, ic2_up, -6'sd28, 1'b0, 1'b0);
        end
      end
      4'd13: begin
        // F[9][8] = 2 - k1
        rows_kind = {1'b1, HK_ENG_SFAM_F};
        rows_row  = 4'd9;
        rows_col  = 4'd8;
        put_term(0, ONE, -6'sd29, 1'b0, 1'b0);
        put_term(1, row_k1, -6'sd28, 1'b1, 1'b0);
      end
      4'd14, 4'd15: begin
        // G_1[8] = G_1[9] = k0
        rows_kind = {1'b1, HK_ENG_SFAM_G};
        rows_row  = row_index == 4'd14 ? 4'd8 : 4'd9;
        rows_col  = 4'd1;
        put_term(0, row_k0, -6'sd28, 1'b0, 1'b0);
      end
      default: ;
    endcase
  end

endmodule
