// Register file checker
module kn_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [19:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [19:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        cfg_rx_enable,
    input logic        cfg_table_init_start,
    input logic [15:0] cfg_quarantine,
    input logic        csr_ucode_we,
    input logic        csr_imem_we,
    input logic [ 3:0] csr_imem_engine,
    input logic        csr_imem_all,
    input logic        csr_dmem_we,
    input logic [ 3:0] csr_dmem_engine,
    input logic        csr_dmem_all,
    input logic        csr_mtr_valid,
    input logic        csr_mtr_ready,
    input logic        csr_mtr_write,
    input logic        csr_mtr_aware,
    input logic [13:0] csr_mtr_index,
    input logic        age_busy,
    input logic        rx_idle,
    input logic        fex_idle,
    input logic        dsp_drained,
    input logic        flk_idle,
    input logic        ord_idle,
    input logic        tx_idle
);

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic aw_open;
  logic w_open;
  logic ar_open;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Track accepted and unanswered requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_fire) aw_open <= 1'b1;
      else if (b_fire) aw_open <= 1'b0;
      if (w_fire) w_open <= 1'b1;
      else if (b_fire) w_open <= 1'b0;
      if (ar_fire) ar_open <= 1'b1;
      else if (r_fire) ar_open <= 1'b0;
    end
  end

  // Nothing accepted or answered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Master holds a request until it is taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave holds a response until it is taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // One transaction at a time
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open |-> !aw_fire);

  a_one_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_open |-> !w_fire);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !ar_fire);

  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_open || w_open) |-> !ar_fire);

  a_no_write_during_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !aw_fire && !w_fire);

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_awvalid || s_axil_wvalid) |-> !ar_fire);

  // Responses follow requests
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  a_b_okay_or_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_bresp[0]);

  a_r_okay_or_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_rresp[0]);

  // Load windows write only what is out of service
  a_ucode_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ucode_we |-> !cfg_rx_enable);

  a_imem_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_imem_we |-> (csr_imem_all ? (&cfg_quarantine) : cfg_quarantine[csr_imem_engine]));

  a_dmem_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dmem_we |-> (csr_dmem_all ? (&cfg_quarantine) : cfg_quarantine[csr_dmem_engine]));

  a_table_init_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_table_init_start |-> !cfg_rx_enable);

  // Table initialization starts only on a drained block with no age check in flight
  a_table_init_no_age :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_table_init_start |-> !$past(age_busy));

  a_table_init_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_table_init_start |-> $past(
      rx_idle && fex_idle && dsp_drained && flk_idle && ord_idle && tx_idle, 2
  ));

  // Meter requests stay put until taken
  a_mtr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_mtr_valid && !csr_mtr_ready |=>
      csr_mtr_valid && $stable(
      csr_mtr_write
  ) && $stable(
      csr_mtr_aware
  ) && $stable(
      csr_mtr_index
  ));

endmodule

bind kn_csr kn_csr_chk u_kn_csr_chk (.*);
