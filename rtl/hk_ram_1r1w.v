// One-read one-write memory wrapper.
// Simulation uses a plain array with one cycle of read latency. With HK_ASAP7
// defined the 128x64 ASAP7 register-file macro is placed instead, which also
// returns read data one edge after the address.
module hk_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7,
    parameter integer WIDTH  = 64
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

`ifdef HK_ASAP7
  // The macro registers its read data, so no flop is added here
  wire [WIDTH-1:0] macro_rd_data;

  fakeregfile_128x64 u_macro (
      .wclk     (clk),
      .wen_in   (wr_en),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in ({WIDTH{1'b1}}),
      .rclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (rd_addr),
      .rdata_out(macro_rd_data)
  );

  always @(*) rd_data = macro_rd_data;
`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end
`endif

endmodule
