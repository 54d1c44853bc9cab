// Pins of one hk_tx4 or hk_tx4d instance, the band B stream only in hk_tx4d

interface hk_tb_if (
    input logic clk
);
  logic        rst_n;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tlast;
  logic [63:0] s_axis_tuser;
  logic        s_axis_b_tvalid;
  logic        s_axis_b_tready;
  logic [31:0] s_axis_b_tdata;
  logic        s_axis_b_tlast;
  logic [63:0] s_axis_b_tuser;
  logic        sync_in;
  logic [ 3:0] out_lane;
  logic        out_marker;
  logic        irq;
endinterface
