// Hakodate-DSM TX4 build: four-lane bandpass delta-sigma transmitter.
// Stream samples wait in hk_ing for their slot, are interpolated to four
// samples per cycle, upconverted by the NCO and noise-shaped by the block loop
// (hk_lf, hk_qz, hk_stab) into four bits per cycle. hk_time keeps the sample
// timebase, hk_seq applies timed commands on their exact sample, hk_obs
// measures the decisions in two bands, and hk_reg holds the APB registers,
// banks and counters.
module hk_tx4 (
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
    input  wire        sync_in,
    output wire [ 3:0] out_lane,
    output wire        out_marker,
    output wire        irq
);

  `include "hk_reg_map.vh"

  // Band B exists only in TX4D
  /* verilator lint_off UNUSEDSIGNAL */
  wire s_axis_b_tready;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_core #(
      .BUILD_TYPE(HK_BUILD_TX4)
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
      .s_axis_b_tvalid(1'b0),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (32'd0),
      .s_axis_b_tlast (1'b0),
      .s_axis_b_tuser (64'd0),
      .sync_in        (sync_in),
      .out_lane       (out_lane),
      .out_marker     (out_marker),
      .irq            (irq)
  );

endmodule
