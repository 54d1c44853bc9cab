// Register copy with a load enable, kept as its own module so synthesis cannot
// merge it with another copy of the same signal
module hk_copy_en #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             copy_load,
    input  wire [WIDTH-1:0] copy_d,
    output reg  [WIDTH-1:0] copy_q
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_q <= {WIDTH{1'b0}};
    else if (copy_load) copy_q <= copy_d;
  end

endmodule
