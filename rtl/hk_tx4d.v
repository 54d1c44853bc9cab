// Hakodate-DSM TX4D build: the TX4 transmitter with a second stream channel.
// Band A and band B each have their own ingress, interpolator, NCO and command
// queue, and the two NCO outputs are added and clamped into the one loop, whose
// dual-band banks place noise zeros at both carriers.
module hk_tx4d (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire [63:0] s_axis_tuser,
    input  wire        s_axis_b_tvalid,
    output wire        s_axis_b_tready,
    input  wire [31:0] s_axis_b_tdata,
    input  wire        s_axis_b_tlast,
    input  wire [63:0] s_axis_b_tuser,
    input  wire        sync_in,
    output wire [ 3:0] out_lane,
    output wire        out_marker,
    output wire        irq
);

  `include "hk_defs.vh"
  `include "hk_reg_map.vh"

hk_core #(
      .BUILD_TYPE(HK_BUILD_TX4D),
      .BANDS     (HK_BANDS_TX4D)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_b_tvalid(s_axis_b_tvalid),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (s_axis_b_tdata),
      .s_axis_b_tlast (s_axis_b_tlast),
      .s_axis_b_tuser (s_axis_b_tuser),
      .sync_in        (sync_in),
      .out_lane       (out_lane),
      .out_marker     (out_marker),
      .irq            (irq)
  );

endmodule
