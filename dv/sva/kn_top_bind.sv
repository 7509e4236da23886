// Top-level port checker
module kn_top_bind (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         s_mac_tready,
    input logic         s_host_tready,
    input logic         m_mac_tvalid,
    input logic         m_mac_tready,
    input logic [511:0] m_mac_tdata,
    input logic [ 63:0] m_mac_tkeep,
    input logic         m_mac_tlast,
    input logic [ 63:0] m_mac_tuser,
    input logic         m_host_tvalid,
    input logic         m_host_tready,
    input logic [511:0] m_host_tdata,
    input logic [ 63:0] m_host_tkeep,
    input logic         m_host_tlast,
    input logic [ 63:0] m_host_tuser,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  6:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  6:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_rvalid,
    input logic         irq
);

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_mac_tready && !s_host_tready && !m_mac_tvalid && !m_host_tvalid && !m_axi_awvalid &&
      !m_axi_wvalid && !m_axi_arvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !irq);

  // Receive is never held off once initialized
  a_receive_open :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> s_mac_tready);

  // Output beats held until taken
  a_mac_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && !m_mac_tready |=>
      m_mac_tvalid && $stable(
      m_mac_tdata
  ) && $stable(
      m_mac_tkeep
  ) && $stable(
      m_mac_tlast
  ) && $stable(
      m_mac_tuser
  ));

  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_tvalid && !m_host_tready |=>
      m_host_tvalid && $stable(
      m_host_tdata
  ) && $stable(
      m_host_tkeep
  ) && $stable(
      m_host_tlast
  ) && $stable(
      m_host_tuser
  ));

  // Single aligned 64-byte beats on the DRAM master
  a_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'd1 &&
      m_axi_araddr[5:0] == 6'd0);

  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'd1 &&
      m_axi_awaddr[5:0] == 6'd0);

  a_write_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast);

  // DRAM requests held until taken
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  a_write_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));

endmodule

bind kn_top kn_top_bind u_kn_top_bind (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .init_done     (status_init_done),
    .s_mac_tready  (s_mac_tready),
    .s_host_tready (s_host_tready),
    .m_mac_tvalid  (m_mac_tvalid),
    .m_mac_tready  (m_mac_tready),
    .m_mac_tdata   (m_mac_tdata),
    .m_mac_tkeep   (m_mac_tkeep),
    .m_mac_tlast   (m_mac_tlast),
    .m_mac_tuser   (m_mac_tuser),
    .m_host_tvalid (m_host_tvalid),
    .m_host_tready (m_host_tready),
    .m_host_tdata  (m_host_tdata),
    .m_host_tkeep  (m_host_tkeep),
    .m_host_tlast  (m_host_tlast),
    .m_host_tuser  (m_host_tuser),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);
