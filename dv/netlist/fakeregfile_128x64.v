// Simulation model of the ASAP7 register-file macro fakeregfile_128x64
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam integer Depth = 128;
  localparam integer Width = 64;

  reg     [Width-1:0] mem [0:Depth-1];
  integer             row;

  // Write port
  // An unknown enable or address spoils every row it could reach, so an X in
  // the control of the memory shows up at its read port.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < Depth; row = row + 1) begin
        if (^waddr_in === 1'bx || waddr_in == row) mem[row] <= {Width{1'bx}};
      end
    end
  end

  // Read port
  // Data is registered on the clock edge after the address, as hk_ram_1r1w
  // expects, and a row written on the same edge reads its old contents.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {Width{1'bx}};
    end
  end

endmodule
