// Hakodate-DSM OSC1 build: one-lane multitone stimulus generator.
// Up to three delta-sigma oscillators in hk_osc take turns on the one-lane
// loop (hk_lf, hk_qz, hk_stab), one output sample per cycle. hk_time, hk_seq,
// hk_out and hk_obs are the TX4 units at one lane, and hk_reg runs its OSC1
// map, in which hk_osc decodes the oscillator range and screens every push.
module hk_osc1 (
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
    input  wire        sync_in,
    output wire        out_lane,
    output wire        out_marker,
    output wire        irq
);

  `include "hk_reg_map.vh"

  // The stream pins of hk_core are tied off, as OSC1 has no stream
  /* verilator lint_off UNUSEDSIGNAL */
  wire s_axis_tready;
  wire s_axis_b_tready;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_core #(
      .BUILD_TYPE(HK_BUILD_OSC1)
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
      .s_axis_tvalid  (1'b0),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (32'd0),
      .s_axis_tlast   (1'b0),
      .s_axis_tuser   (64'd0),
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
