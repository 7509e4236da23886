// Port shell of kn_top for compiling the system testbench
module kn_top_shell (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_mac_tvalid,
    output wire         s_mac_tready,
    input  wire [511:0] s_mac_tdata,
    input  wire [ 63:0] s_mac_tkeep,
    input  wire         s_mac_tlast,
    input  wire [ 63:0] s_mac_tuser,
    output wire         m_mac_tvalid,
    input  wire         m_mac_tready,
    output wire [511:0] m_mac_tdata,
    output wire [ 63:0] m_mac_tkeep,
    output wire         m_mac_tlast,
    output wire [ 63:0] m_mac_tuser,
    input  wire         s_host_tvalid,
    output wire         s_host_tready,
    input  wire [511:0] s_host_tdata,
    input  wire [ 63:0] s_host_tkeep,
    input  wire         s_host_tlast,
    input  wire [ 63:0] s_host_tuser,
    output wire         m_host_tvalid,
    input  wire         m_host_tready,
    output wire [511:0] m_host_tdata,
    output wire [ 63:0] m_host_tkeep,
    output wire         m_host_tlast,
    output wire [ 63:0] m_host_tuser,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  6:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  6:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  6:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  6:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire [ 19:0] s_axil_awaddr,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    output wire [  1:0] s_axil_bresp,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    input  wire [ 19:0] s_axil_araddr,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire         irq
);

  // Outputs at rest
  assign s_mac_tready = 1'b0;
  assign m_mac_tvalid = 1'b0;
  assign m_mac_tdata = 512'd0;
  assign m_mac_tkeep = 64'd0;
  assign m_mac_tlast = 1'b0;
  assign m_mac_tuser = 64'd0;
  assign s_host_tready = 1'b0;
  assign m_host_tvalid = 1'b0;
  assign m_host_tdata = 512'd0;
  assign m_host_tkeep = 64'd0;
  assign m_host_tlast = 1'b0;
  assign m_host_tuser = 64'd0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_awid = 7'd0;
  assign m_axi_awaddr = 40'd0;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'd1;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_wdata = 512'd0;
  assign m_axi_wstrb = 64'd0;
  assign m_axi_wlast = 1'b1;
  assign m_axi_bready = 1'b1;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid = 7'd0;
  assign m_axi_araddr = 40'd0;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'd1;
  assign m_axi_rready = 1'b1;
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = 2'd0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = 32'd0;
  assign s_axil_rresp = 2'd0;
  assign s_axil_rvalid = 1'b0;
  assign irq = 1'b0;

endmodule
