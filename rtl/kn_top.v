// Kalocsa-NPU top level
module kn_top (
    clk,
    rst_n,
    s_mac_tvalid,
    s_mac_tready,
    s_mac_tdata,
    s_mac_tkeep,
    s_mac_tlast,
    s_mac_tuser,
    m_mac_tvalid,
    m_mac_tready,
    m_mac_tdata,
    m_mac_tkeep,
    m_mac_tlast,
    m_mac_tuser,
    s_host_tvalid,
    s_host_tready,
    s_host_tdata,
    s_host_tkeep,
    s_host_tlast,
    s_host_tuser,
    m_host_tvalid,
    m_host_tready,
    m_host_tdata,
    m_host_tkeep,
    m_host_tlast,
    m_host_tuser,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  localparam integer PBUF_RD_LATENCY = 3;
  localparam integer ENTRY_W = KN_BUCKET_LOG2_MAX + 3;
  localparam integer ERR_SOURCES = KN_CTL_ERR_SOURCES;
  localparam integer AXIL_DATA_W = KN_CTL_DATA_W;
  localparam integer EV_WORD_W = KN_CTL_EV_WORD_W;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_RESP_W = 2;

  input wire clk;
  input wire rst_n;

  input wire s_mac_tvalid;
  output wire s_mac_tready;
  input wire [KN_DATA_W-1:0] s_mac_tdata;
  input wire [KN_KEEP_W-1:0] s_mac_tkeep;
  input wire s_mac_tlast;
  input wire [KN_TUSER_W-1:0] s_mac_tuser;

  output wire m_mac_tvalid;
  input wire m_mac_tready;
  output wire [KN_DATA_W-1:0] m_mac_tdata;
  output wire [KN_KEEP_W-1:0] m_mac_tkeep;
  output wire m_mac_tlast;
  output wire [KN_TUSER_W-1:0] m_mac_tuser;

  input wire s_host_tvalid;
  output wire s_host_tready;
  input wire [KN_DATA_W-1:0] s_host_tdata;
  input wire [KN_KEEP_W-1:0] s_host_tkeep;
  input wire s_host_tlast;
  input wire [KN_TUSER_W-1:0] s_host_tuser;

  output wire m_host_tvalid;
  input wire m_host_tready;
  output wire [KN_DATA_W-1:0] m_host_tdata;
  output wire [KN_KEEP_W-1:0] m_host_tkeep;
  output wire m_host_tlast;
  output wire [KN_TUSER_W-1:0] m_host_tuser;

  output wire [KN_AXI_ID_W-1:0] m_axi_awid;
  output wire [KN_DRAM_ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KN_LINE_W-1:0] m_axi_wdata;
  output wire [KN_LINE_BYTES-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [KN_AXI_ID_W-1:0] m_axi_bid;
  input wire [AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [KN_AXI_ID_W-1:0] m_axi_arid;
  output wire [KN_DRAM_ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KN_AXI_ID_W-1:0] m_axi_rid;
  input wire [KN_LINE_W-1:0] m_axi_rdata;
  input wire [AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  input wire [KN_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [KN_CTL_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [KN_CTL_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KN_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [KN_CTL_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  output wire irq;

  // Reset release
  wire rst_n_sync;

  kn_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Configuration and status
  wire cfg_rx_enable;
  wire cfg_auto_insert;
  wire cfg_table_init_start;
  wire [KN_ENGINES-1:0] cfg_quarantine;
  wire [KN_CTL_WATCHDOG_W-1:0] cfg_watchdog;
  wire [KN_HASH_W-1:0] cfg_seed;
  wire [KN_DRAM_ADDR_W-1:0] cfg_bucket_base;
  wire [KN_DRAM_ADDR_W-1:0] cfg_entry_base;
  wire [KN_CTL_BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  wire [KN_CTL_FRAME_W-1:0] cfg_min_frame;
  wire [KN_CTL_FRAME_W-1:0] cfg_max_frame;
  wire [KN_CTL_AGE_CTRL_W-1:0] cfg_age_ctrl;
  wire [KN_AGE_CLASSES*KN_CTL_AGE_TIMEOUT_W-1:0] cfg_age_timeout;
  wire [KN_CTL_SCRUB_CTRL_W-1:0] cfg_scrub_ctrl;
  wire [KN_CLASSES*KN_CTL_DISPATCH_W-1:0] cfg_dispatch;
  wire [2*KN_MAL_CODES-1:0] cfg_mal_action;
  wire status_init_done;
  wire [KN_ENGINES-1:0] err_quarantine_set;
  wire [KN_CTL_HOST_QUEUE_W-1:0] hif_queue_status;

  // Error manager registers
  wire [KN_CTL_IRQ_W-1:0] csr_err_cause_clear;
  wire csr_err_enable_we;
  wire [KN_CTL_IRQ_W-1:0] csr_err_enable_wdata;
  wire csr_err_log_pop;
  wire csr_err_table_init_done;
  wire [KN_CTL_IRQ_W-1:0] err_csr_cause;
  wire [KN_CTL_IRQ_W-1:0] err_csr_enable;
  wire [KN_CTL_LOG_COUNT_W-1:0] err_csr_log_count;
  wire [KN_CTL_LOG_W-1:0] err_csr_log_data;

  // Load windows
  wire csr_ucode_we;
  wire csr_ucode_re;
  wire [KN_UCODE_ADDR_W-1:0] csr_ucode_addr;
  wire [KN_UCODE_W-1:0] csr_ucode_wdata;
  wire fex_csr_rvalid;
  wire [KN_UCODE_W-1:0] fex_csr_rdata;
  wire csr_imem_we;
  wire csr_imem_re;
  wire [KN_ENG_W-1:0] csr_imem_engine;
  wire csr_imem_all;
  wire [KN_IMEM_ADDR_W-1:0] csr_imem_addr;
  wire [KN_CTL_DATA_W-1:0] csr_imem_wdata;
  wire csr_dmem_we;
  wire csr_dmem_re;
  wire [KN_ENG_W-1:0] csr_dmem_engine;
  wire csr_dmem_all;
  wire [KN_IMEM_ADDR_W-1:0] csr_dmem_addr;
  wire [KN_CTL_DATA_W-1:0] csr_dmem_wdata;
  wire cl_csr_rvalid;
  wire [KN_CTL_DATA_W-1:0] cl_csr_rdata;
  wire csr_mtr_valid;
  wire csr_mtr_ready;
  wire csr_mtr_write;
  wire csr_mtr_aware;
  wire [KN_METER_W-1:0] csr_mtr_index;
  wire [KN_RATE_W-1:0] csr_mtr_cir;
  wire [KN_BURST_W-1:0] csr_mtr_cbs;
  wire [KN_BURST_W-1:0] csr_mtr_ebs;
  wire mtr_csr_rvalid;
  wire [KN_TOKEN_W-1:0] mtr_csr_tc;
  wire [KN_TOKEN_W-1:0] mtr_csr_te;
  wire [KN_TS_W-1:0] mtr_csr_last;

  // Host queues
  wire tx_hif_tvalid;
  wire tx_hif_tready;
  wire [KN_DATA_W-1:0] tx_hif_tdata;
  wire [KN_KEEP_W-1:0] tx_hif_tkeep;
  wire tx_hif_tlast;
  wire [KN_TUSER_W-1:0] tx_hif_tuser;
  wire [KN_LEN_W-1:0] tx_hif_tlen;
  wire s_inj_tvalid;
  wire s_inj_tready;
  wire [KN_DATA_W-1:0] s_inj_tdata;
  wire [KN_KEEP_W-1:0] s_inj_tkeep;
  wire s_inj_tlast;
  wire [KN_TUSER_W-1:0] s_inj_tuser;
  wire [KN_CNT_NUM-1:0] hif_cnt_event;
  wire hif_ev_valid;
  wire [KN_CTL_EV_CODE_W-1:0] hif_ev_code;
  wire [KN_CTL_UNIT_W-1:0] hif_ev_unit;
  wire [EV_WORD_W-1:0] hif_ev_addr;
  wire [EV_WORD_W-1:0] hif_ev_syndrome;

  kn_hif u_hif (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .init_done       (status_init_done),
      .tx_hif_tvalid   (tx_hif_tvalid),
      .tx_hif_tready   (tx_hif_tready),
      .tx_hif_tdata    (tx_hif_tdata),
      .tx_hif_tkeep    (tx_hif_tkeep),
      .tx_hif_tlast    (tx_hif_tlast),
      .tx_hif_tuser    (tx_hif_tuser),
      .tx_hif_tlen     (tx_hif_tlen),
      .m_host_tvalid   (m_host_tvalid),
      .m_host_tready   (m_host_tready),
      .m_host_tdata    (m_host_tdata),
      .m_host_tkeep    (m_host_tkeep),
      .m_host_tlast    (m_host_tlast),
      .m_host_tuser    (m_host_tuser),
      .s_host_tvalid   (s_host_tvalid),
      .s_host_tready   (s_host_tready),
      .s_host_tdata    (s_host_tdata),
      .s_host_tkeep    (s_host_tkeep),
      .s_host_tlast    (s_host_tlast),
      .s_host_tuser    (s_host_tuser),
      .s_inj_tvalid    (s_inj_tvalid),
      .s_inj_tready    (s_inj_tready),
      .s_inj_tdata     (s_inj_tdata),
      .s_inj_tkeep     (s_inj_tkeep),
      .s_inj_tlast     (s_inj_tlast),
      .s_inj_tuser     (s_inj_tuser),
      .cnt_event       (hif_cnt_event),
      .hif_ev_valid    (hif_ev_valid),
      .hif_ev_code     (hif_ev_code),
      .hif_ev_unit     (hif_ev_unit),
      .hif_ev_addr     (hif_ev_addr),
      .hif_ev_syndrome (hif_ev_syndrome),
      .hif_queue_status(hif_queue_status)
  );

  // Receive
  wire ord_rx_release;
  wire rx_fex_valid;
  wire rx_fex_ready;
  wire [KN_DESC_W-1:0] rx_fex_desc;
  wire [KN_HDR_W-1:0] rx_fex_hdr;
  wire pbuf_init_done;
  wire pbuf_rx_alloc_valid;
  wire [KN_CELL_IDX_W-1:0] pbuf_rx_alloc_cell;
  wire rx_pbuf_alloc_ready;
  wire rx_pbuf_wr_valid;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_cell;
  wire [KN_CELL_W-1:0] rx_pbuf_wr_data;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_next;
  wire rx_pbuf_free_valid;
  wire rx_pbuf_free_ready;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_free_head;
  wire [7:0] rx_pbuf_free_cells;
  wire rx_init_done;
  wire [KN_CNT_NUM-1:0] rx_cnt_event;
  wire rx_idle;
  wire [KN_STAMP_W-1:0] rx_age_now;

  kn_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cfg_rx_enable      (cfg_rx_enable),
      .cfg_min_frame      (cfg_min_frame),
      .cfg_max_frame      (cfg_max_frame),
      .s_mac_tvalid       (s_mac_tvalid),
      .s_mac_tready       (s_mac_tready),
      .s_mac_tdata        (s_mac_tdata),
      .s_mac_tkeep        (s_mac_tkeep),
      .s_mac_tlast        (s_mac_tlast),
      .s_mac_tuser        (s_mac_tuser),
      .s_inj_tvalid       (s_inj_tvalid),
      .s_inj_tready       (s_inj_tready),
      .s_inj_tdata        (s_inj_tdata),
      .s_inj_tkeep        (s_inj_tkeep),
      .s_inj_tlast        (s_inj_tlast),
      .s_inj_tuser        (s_inj_tuser),
      .ord_rx_release     (ord_rx_release),
      .rx_fex_valid       (rx_fex_valid),
      .rx_fex_ready       (rx_fex_ready),
      .rx_fex_desc        (rx_fex_desc),
      .rx_fex_hdr         (rx_fex_hdr),
      .pbuf_init_done     (pbuf_init_done),
      .pbuf_rx_alloc_valid(pbuf_rx_alloc_valid),
      .pbuf_rx_alloc_cell (pbuf_rx_alloc_cell),
      .rx_pbuf_alloc_ready(rx_pbuf_alloc_ready),
      .rx_pbuf_wr_valid   (rx_pbuf_wr_valid),
      .rx_pbuf_wr_cell    (rx_pbuf_wr_cell),
      .rx_pbuf_wr_data    (rx_pbuf_wr_data),
      .rx_pbuf_wr_next    (rx_pbuf_wr_next),
      .rx_pbuf_free_valid (rx_pbuf_free_valid),
      .rx_pbuf_free_ready (rx_pbuf_free_ready),
      .rx_pbuf_free_head  (rx_pbuf_free_head),
      .rx_pbuf_free_cells (rx_pbuf_free_cells),
      .rx_init_done       (rx_init_done),
      .cnt_event          (rx_cnt_event),
      .rx_idle            (rx_idle),
      .rx_age_now         (rx_age_now)
  );

  // Packet buffer
  wire tx_pbuf_rd_valid;
  wire tx_pbuf_rd_ready;
  wire [KN_CELL_IDX_W-1:0] tx_pbuf_rd_cell;
  wire pbuf_tx_rd_valid;
  wire [KN_CELL_W-1:0] pbuf_tx_rd_data;
  wire [KN_CELL_IDX_W-1:0] pbuf_tx_rd_next;
  wire [1:0] pbuf_tx_rd_uncorr;
  wire fex_pbuf_rd_valid;
  wire fex_pbuf_rd_ready;
  wire [KN_CELL_IDX_W-1:0] fex_pbuf_rd_cell;
  wire pbuf_fex_rd_valid;
  wire [KN_CELL_W-1:0] pbuf_fex_rd_data;
  wire [KN_CELL_IDX_W-1:0] pbuf_fex_rd_next;
  wire [1:0] pbuf_fex_rd_uncorr;
  wire tx_pbuf_free_valid;
  wire tx_pbuf_free_ready;
  wire [KN_CELL_IDX_W-1:0] tx_pbuf_free_head;
  wire [7:0] tx_pbuf_free_cells;
  wire [KN_CELL_IDX_W:0] pbuf_free_count;
  wire pbuf_err_valid;
  wire [4:0] pbuf_err_code;
  wire [KN_CELL_IDX_W-1:0] pbuf_err_row;
  wire [31:0] pbuf_err_syndrome;
  wire [KN_CNT_NUM-1:0] pbuf_cnt_event;

  wire age_pbuf_scrub_valid;
  wire [KN_CELL_IDX_W:0] age_pbuf_scrub_row;
  wire age_pbuf_scrub_ready;

  kn_pbuf u_pbuf (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .rx_pbuf_wr_valid   (rx_pbuf_wr_valid),
      .rx_pbuf_wr_cell    (rx_pbuf_wr_cell),
      .rx_pbuf_wr_data    (rx_pbuf_wr_data),
      .rx_pbuf_wr_next    (rx_pbuf_wr_next),
      .pbuf_rx_alloc_valid(pbuf_rx_alloc_valid),
      .pbuf_rx_alloc_cell (pbuf_rx_alloc_cell),
      .rx_pbuf_alloc_ready(rx_pbuf_alloc_ready),
      .rx_pbuf_free_valid (rx_pbuf_free_valid),
      .rx_pbuf_free_ready (rx_pbuf_free_ready),
      .rx_pbuf_free_head  (rx_pbuf_free_head),
      .rx_pbuf_free_cells (rx_pbuf_free_cells),
      .tx_pbuf_rd_valid   (tx_pbuf_rd_valid),
      .tx_pbuf_rd_ready   (tx_pbuf_rd_ready),
      .tx_pbuf_rd_cell    (tx_pbuf_rd_cell),
      .pbuf_tx_rd_valid   (pbuf_tx_rd_valid),
      .pbuf_tx_rd_data    (pbuf_tx_rd_data),
      .pbuf_tx_rd_next    (pbuf_tx_rd_next),
      .pbuf_tx_rd_uncorr  (pbuf_tx_rd_uncorr),
      .fex_pbuf_rd_valid  (fex_pbuf_rd_valid),
      .fex_pbuf_rd_ready  (fex_pbuf_rd_ready),
      .fex_pbuf_rd_cell   (fex_pbuf_rd_cell),
      .pbuf_fex_rd_valid  (pbuf_fex_rd_valid),
      .pbuf_fex_rd_data   (pbuf_fex_rd_data),
      .pbuf_fex_rd_next   (pbuf_fex_rd_next),
      .pbuf_fex_rd_uncorr (pbuf_fex_rd_uncorr),
      .tx_pbuf_free_valid (tx_pbuf_free_valid),
      .tx_pbuf_free_ready (tx_pbuf_free_ready),
      .tx_pbuf_free_head  (tx_pbuf_free_head),
      .tx_pbuf_free_cells (tx_pbuf_free_cells),
      .age_pbuf_scrub_valid(age_pbuf_scrub_valid),
      .age_pbuf_scrub_ready(age_pbuf_scrub_ready),
      .age_pbuf_scrub_row (age_pbuf_scrub_row),
      .pbuf_init_done     (pbuf_init_done),
      .pbuf_free_count    (pbuf_free_count),
      .pbuf_err_valid     (pbuf_err_valid),
      .pbuf_err_code      (pbuf_err_code),
      .pbuf_err_row       (pbuf_err_row),
      .pbuf_err_syndrome  (pbuf_err_syndrome),
      .cnt_event          (pbuf_cnt_event)
  );

  // Parser
  wire dsp_fex_ctx_valid;
  wire dsp_fex_ctx_ready;
  wire [KN_CTX_W-1:0] dsp_fex_ctx;
  wire dsp_fex_rei_valid;
  wire dsp_fex_rei_ready;
  wire [KN_CTX_W-1:0] dsp_fex_rei_ctx;
  wire [KN_DESC_W-1:0] dsp_fex_rei_desc;
  wire fex_dsp_valid;
  wire fex_dsp_ready;
  wire [KN_CTX_W-1:0] fex_dsp_ctx;
  wire [KN_DESC_W-1:0] fex_dsp_desc;
  wire [KN_DATA_W-1:0] fex_dsp_fields;
  wire [KN_KEY_W-1:0] fex_dsp_key;
  wire [KN_HASH_W-1:0] fex_dsp_hash;
  wire fex_dsp_reissue;
  wire [KN_CNT_NUM-1:0] fex_cnt_event;
  wire fex_idle;

  kn_fex #(
      .PBUF_RD_LATENCY(PBUF_RD_LATENCY)
  ) u_fex (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .cfg_seed          (cfg_seed),
      .cfg_mal_action    (cfg_mal_action),
      .rx_fex_valid      (rx_fex_valid),
      .rx_fex_ready      (rx_fex_ready),
      .rx_fex_desc       (rx_fex_desc),
      .rx_fex_hdr        (rx_fex_hdr),
      .dsp_fex_ctx_valid (dsp_fex_ctx_valid),
      .dsp_fex_ctx_ready (dsp_fex_ctx_ready),
      .dsp_fex_ctx       (dsp_fex_ctx),
      .dsp_fex_rei_valid (dsp_fex_rei_valid),
      .dsp_fex_rei_ready (dsp_fex_rei_ready),
      .dsp_fex_rei_ctx   (dsp_fex_rei_ctx),
      .dsp_fex_rei_desc  (dsp_fex_rei_desc),
      .fex_pbuf_rd_valid (fex_pbuf_rd_valid),
      .fex_pbuf_rd_ready (fex_pbuf_rd_ready),
      .fex_pbuf_rd_cell  (fex_pbuf_rd_cell),
      .pbuf_fex_rd_valid (pbuf_fex_rd_valid),
      .pbuf_fex_rd_data  (pbuf_fex_rd_data),
      .pbuf_fex_rd_next  (pbuf_fex_rd_next),
      .pbuf_fex_rd_uncorr(pbuf_fex_rd_uncorr),
      .fex_dsp_valid     (fex_dsp_valid),
      .fex_dsp_ready     (fex_dsp_ready),
      .fex_dsp_ctx       (fex_dsp_ctx),
      .fex_dsp_desc      (fex_dsp_desc),
      .fex_dsp_fields    (fex_dsp_fields),
      .fex_dsp_key       (fex_dsp_key),
      .fex_dsp_hash      (fex_dsp_hash),
      .fex_dsp_reissue   (fex_dsp_reissue),
      .csr_ucode_we      (csr_ucode_we),
      .csr_ucode_re      (csr_ucode_re),
      .csr_ucode_addr    (csr_ucode_addr),
      .csr_ucode_wdata   (csr_ucode_wdata),
      .fex_csr_rdata     (fex_csr_rdata),
      .fex_csr_rvalid    (fex_csr_rvalid),
      .cnt_event         (fex_cnt_event),
      .fex_idle          (fex_idle)
  );

  // Dispatcher
  wire dsp_fsc_valid;
  wire dsp_fsc_ready;
  wire [1:0] dsp_fsc_op;
  wire [KN_CTX_W-1:0] dsp_fsc_ctx;
  wire [KN_HASH_W-1:0] dsp_fsc_hash;
  wire [KN_KEY_W-1:0] dsp_fsc_key;
  wire [KN_STAMP_W-1:0] dsp_fsc_stamp;
  wire [KN_AGE_CLASS_W-1:0] dsp_fsc_class;
  wire dsp_fsc_syn;
  wire [2:0] dsp_fsc_disp;
  wire [KN_LINE_W-1:0] dsp_fsc_line;
  wire dsp_fsc_unlock;
  wire [ENTRY_W:0] dsp_fsc_entry;
  wire fsc_dsp_valid;
  wire [1:0] fsc_dsp_op;
  wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  wire [KN_STATUS_W-1:0] fsc_dsp_status;
  wire [KN_LINE_W-1:0] fsc_dsp_line;
  wire [ENTRY_W:0] fsc_dsp_entry;

  wire dsp_cl_valid;
  wire [KN_THREAD_W-1:0] dsp_cl_thread;
  wire dsp_cl_beat;
  wire [KN_DATA_W-1:0] dsp_cl_data;
  wire [12:0] dsp_cl_entry;
  wire [KN_CTX_W-1:0] dsp_cl_ctx;
  wire [KN_SEQ_W-1:0] dsp_cl_seq;
  wire cl_dsp_valid;
  wire [KN_THREAD_W-1:0] cl_dsp_thread;
  wire cl_dsp_beat;
  wire [KN_DATA_W-1:0] cl_dsp_data;
  wire [31:0] cl_dsp_done;
  wire [31:0] cl_dsp_result0;
  wire [31:0] cl_dsp_result1;
  wire [1:0] cl_dsp_results;
  wire [3:0] cl_dsp_fault;
  wire [KN_THREADS-1:0] cl_dsp_idle;
  wire [KN_ENGINES-1:0] cl_dsp_failed;
  wire dsp_ord_valid;
  wire [KN_SEQ_W-1:0] dsp_ord_seq;
  wire [KN_DESC_W-1:0] dsp_ord_desc;
  wire [1:0] dsp_ord_results;
  wire [31:0] dsp_ord_result0;
  wire [31:0] dsp_ord_result1;
  wire [KN_DATA_W-1:0] dsp_ord_edit;
  wire [31:0] dsp_ord_hdr_info;
  wire [7:0] dsp_ord_punt_reason;
  wire dsp_drained;
  wire age_dsp_valid;
  wire age_dsp_ready;
  wire [KN_HASH_W-1:0] age_dsp_hash;
  wire [KN_KEY_W-1:0] age_dsp_key;
  wire [ENTRY_W-1:0] age_dsp_entry;
  wire [KN_STAMP_W-1:0] age_dsp_now;
  wire dsp_age_valid;
  wire [1:0] dsp_age_result;
  wire dsp_fsc_partner;
  wire [KN_SEQ_W-1:0] dsp_fsc_seq;
  wire [KN_CTX_W:0] dsp_free_contexts;
  wire [KN_CTX_W:0] dsp_free_locks;
  wire [KN_CNT_NUM-1:0] dsp_cnt_event;
  wire dsp_ev_valid;
  wire [KN_CTL_EV_CODE_W-1:0] dsp_ev_code;
  wire [KN_SEQ_W-1:0] dsp_ev_seq;
  wire [EV_WORD_W-1:0] dsp_ev_addr;
  wire [EV_WORD_W-1:0] dsp_ev_syndrome;

  kn_dsp u_dsp (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cfg_dispatch       (cfg_dispatch),
      .cfg_mal_action     (cfg_mal_action),
      .cfg_quarantine     (cfg_quarantine),
      .cfg_auto_insert    (cfg_auto_insert),
      .cfg_seed           (cfg_seed),
      .cfg_bucket_log2    (cfg_bucket_log2),
      .dsp_fex_ctx_valid  (dsp_fex_ctx_valid),
      .dsp_fex_ctx_ready  (dsp_fex_ctx_ready),
      .dsp_fex_ctx        (dsp_fex_ctx),
      .dsp_fex_rei_valid  (dsp_fex_rei_valid),
      .dsp_fex_rei_ready  (dsp_fex_rei_ready),
      .dsp_fex_rei_ctx    (dsp_fex_rei_ctx),
      .dsp_fex_rei_desc   (dsp_fex_rei_desc),
      .fex_dsp_valid      (fex_dsp_valid),
      .fex_dsp_ready      (fex_dsp_ready),
      .fex_dsp_ctx        (fex_dsp_ctx),
      .fex_dsp_desc       (fex_dsp_desc),
      .fex_dsp_fields     (fex_dsp_fields),
      .fex_dsp_key        (fex_dsp_key),
      .fex_dsp_hash       (fex_dsp_hash),
      .fex_dsp_reissue    (fex_dsp_reissue),
      .dsp_fsc_valid      (dsp_fsc_valid),
      .dsp_fsc_ready      (dsp_fsc_ready),
      .dsp_fsc_op         (dsp_fsc_op),
      .dsp_fsc_ctx        (dsp_fsc_ctx),
      .dsp_fsc_hash       (dsp_fsc_hash),
      .dsp_fsc_key        (dsp_fsc_key),
      .dsp_fsc_stamp      (dsp_fsc_stamp),
      .dsp_fsc_class      (dsp_fsc_class),
      .dsp_fsc_syn        (dsp_fsc_syn),
      .dsp_fsc_disp       (dsp_fsc_disp),
      .dsp_fsc_line       (dsp_fsc_line),
      .dsp_fsc_unlock     (dsp_fsc_unlock),
      .dsp_fsc_entry      (dsp_fsc_entry),
      .dsp_fsc_partner    (dsp_fsc_partner),
      .dsp_fsc_seq        (dsp_fsc_seq),
      .fsc_dsp_valid      (fsc_dsp_valid),
      .fsc_dsp_op         (fsc_dsp_op),
      .fsc_dsp_ctx        (fsc_dsp_ctx),
      .fsc_dsp_status     (fsc_dsp_status),
      .fsc_dsp_line       (fsc_dsp_line),
      .fsc_dsp_entry      (fsc_dsp_entry),
      .dsp_cl_valid       (dsp_cl_valid),
      .dsp_cl_thread      (dsp_cl_thread),
      .dsp_cl_beat        (dsp_cl_beat),
      .dsp_cl_data        (dsp_cl_data),
      .dsp_cl_entry       (dsp_cl_entry),
      .dsp_cl_ctx         (dsp_cl_ctx),
      .dsp_cl_seq         (dsp_cl_seq),
      .cl_dsp_valid       (cl_dsp_valid),
      .cl_dsp_thread      (cl_dsp_thread),
      .cl_dsp_beat        (cl_dsp_beat),
      .cl_dsp_data        (cl_dsp_data),
      .cl_dsp_done        (cl_dsp_done),
      .cl_dsp_result0     (cl_dsp_result0),
      .cl_dsp_result1     (cl_dsp_result1),
      .cl_dsp_results     (cl_dsp_results),
      .cl_dsp_fault       (cl_dsp_fault),
      .cl_dsp_idle        (cl_dsp_idle),
      .cl_dsp_failed      (cl_dsp_failed),
      .dsp_ord_valid      (dsp_ord_valid),
      .dsp_ord_seq        (dsp_ord_seq),
      .dsp_ord_desc       (dsp_ord_desc),
      .dsp_ord_results    (dsp_ord_results),
      .dsp_ord_result0    (dsp_ord_result0),
      .dsp_ord_result1    (dsp_ord_result1),
      .dsp_ord_edit       (dsp_ord_edit),
      .dsp_ord_hdr_info   (dsp_ord_hdr_info),
      .dsp_ord_punt_reason(dsp_ord_punt_reason),
      .cfg_age_timeout    (cfg_age_timeout),
      .age_dsp_valid      (age_dsp_valid),
      .age_dsp_ready      (age_dsp_ready),
      .age_dsp_hash       (age_dsp_hash),
      .age_dsp_key        (age_dsp_key),
      .age_dsp_entry      (age_dsp_entry),
      .age_dsp_now        (age_dsp_now),
      .dsp_age_valid      (dsp_age_valid),
      .dsp_age_result     (dsp_age_result),
      .cnt_event          (dsp_cnt_event),
      .ev_valid           (dsp_ev_valid),
      .ev_code            (dsp_ev_code),
      .ev_seq             (dsp_ev_seq),
      .ev_addr            (dsp_ev_addr),
      .ev_syndrome        (dsp_ev_syndrome),
      .dsp_free_contexts  (dsp_free_contexts),
      .dsp_free_locks     (dsp_free_locks),
      .status_drained     (dsp_drained)
  );

  // Flow-state cache
  wire fsc_flk_miss_valid;
  wire fsc_flk_miss_ready;
  wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  wire fsc_flk_miss_syn;
  wire fsc_flk_miss_age;
  wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  wire flk_fsc_poison_done;
  wire fsc_flk_wr_valid;
  wire fsc_flk_wr_ready;
  wire [1:0] fsc_flk_wr_kind;
  // Scrub requests come from kn_age, which is not built yet
  wire age_fsc_scrub_valid;
  wire [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] age_fsc_scrub_row;
  wire age_fsc_scrub_ready;
  wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  wire [ENTRY_W-1:0] fsc_flk_wr_entry;
  wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  wire [KN_LINE_W-1:0] fsc_flk_wr_line;
  wire flk_fsc_fill_valid;
  wire flk_fsc_fill_ready;
  wire [KN_CTX_W-1:0] flk_fsc_fill_ctx;
  wire [KN_STATUS_W-1:0] flk_fsc_fill_status;
  wire [ENTRY_W-1:0] flk_fsc_fill_entry;
  wire [KN_HASH_W-1:0] flk_fsc_fill_hash;
  wire [KN_LINE_W-1:0] flk_fsc_fill_line;
  wire flk_fsc_ins_valid;
  wire flk_fsc_ins_ready;
  wire [KN_CTX_W-1:0] flk_fsc_ins_ctx;
  wire flk_fsc_ins_ok;
  wire [ENTRY_W-1:0] flk_fsc_ins_entry;
  wire [KN_CNT_NUM-1:0] fsc_cnt_event;
  wire fsc_ev_valid;
  wire [4:0] fsc_ev_code;
  wire [31:0] fsc_ev_addr;
  wire [31:0] fsc_ev_syndrome;
  wire [KN_SEQ_W-1:0] fsc_ev_seq;
  wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;

  kn_fsc u_fsc (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cfg_table_init_start(cfg_table_init_start),
      .dsp_fsc_valid       (dsp_fsc_valid),
      .dsp_fsc_ready       (dsp_fsc_ready),
      .dsp_fsc_op          (dsp_fsc_op),
      .dsp_fsc_ctx         (dsp_fsc_ctx),
      .dsp_fsc_hash        (dsp_fsc_hash),
      .dsp_fsc_key         (dsp_fsc_key),
      .dsp_fsc_stamp       (dsp_fsc_stamp),
      .dsp_fsc_class       (dsp_fsc_class),
      .dsp_fsc_syn         (dsp_fsc_syn),
      .dsp_fsc_disp        (dsp_fsc_disp),
      .dsp_fsc_line        (dsp_fsc_line),
      .dsp_fsc_unlock      (dsp_fsc_unlock),
      .dsp_fsc_entry       (dsp_fsc_entry),
      .dsp_fsc_partner     (dsp_fsc_partner),
      .dsp_fsc_seq         (dsp_fsc_seq),
      .fsc_dsp_valid       (fsc_dsp_valid),
      .fsc_dsp_op          (fsc_dsp_op),
      .fsc_dsp_ctx         (fsc_dsp_ctx),
      .fsc_dsp_status      (fsc_dsp_status),
      .fsc_dsp_line        (fsc_dsp_line),
      .fsc_dsp_entry       (fsc_dsp_entry),
      .fsc_flk_miss_valid  (fsc_flk_miss_valid),
      .fsc_flk_miss_ready  (fsc_flk_miss_ready),
      .fsc_flk_miss_ctx    (fsc_flk_miss_ctx),
      .fsc_flk_miss_hash   (fsc_flk_miss_hash),
      .fsc_flk_miss_key    (fsc_flk_miss_key),
      .fsc_flk_miss_syn    (fsc_flk_miss_syn),
      .fsc_flk_miss_age    (fsc_flk_miss_age),
      .fsc_flk_miss_stamp  (fsc_flk_miss_stamp),
      .fsc_flk_miss_seq    (fsc_flk_miss_seq),
      .fsc_flk_wr_valid    (fsc_flk_wr_valid),
      .fsc_flk_wr_ready    (fsc_flk_wr_ready),
      .fsc_flk_wr_kind     (fsc_flk_wr_kind),
      .fsc_flk_wr_ctx      (fsc_flk_wr_ctx),
      .fsc_flk_wr_entry    (fsc_flk_wr_entry),
      .fsc_flk_wr_hash     (fsc_flk_wr_hash),
      .fsc_flk_wr_line     (fsc_flk_wr_line),
      .flk_fsc_fill_valid  (flk_fsc_fill_valid),
      .flk_fsc_fill_ready  (flk_fsc_fill_ready),
      .flk_fsc_fill_ctx    (flk_fsc_fill_ctx),
      .flk_fsc_fill_status (flk_fsc_fill_status),
      .flk_fsc_fill_entry  (flk_fsc_fill_entry),
      .flk_fsc_fill_hash   (flk_fsc_fill_hash),
      .flk_fsc_fill_line   (flk_fsc_fill_line),
      .flk_fsc_ins_valid   (flk_fsc_ins_valid),
      .flk_fsc_ins_ready   (flk_fsc_ins_ready),
      .flk_fsc_ins_ctx     (flk_fsc_ins_ctx),
      .flk_fsc_ins_ok      (flk_fsc_ins_ok),
      .flk_fsc_ins_entry   (flk_fsc_ins_entry),
      .flk_fsc_poison_done (flk_fsc_poison_done),
      .age_fsc_scrub_valid (age_fsc_scrub_valid),
      .age_fsc_scrub_ready (age_fsc_scrub_ready),
      .age_fsc_scrub_row   (age_fsc_scrub_row),
      .cnt_event           (fsc_cnt_event),
      .ev_valid            (fsc_ev_valid),
      .ev_code             (fsc_ev_code),
      .ev_addr             (fsc_ev_addr),
      .ev_syndrome         (fsc_ev_syndrome),
      .ev_seq              (fsc_ev_seq)
  );

  // Flow lookup and DRAM master
  wire flk_init_busy;
  wire flk_idle;
  wire [KN_CNT_NUM-1:0] flk_cnt_event;
  wire flk_ev_valid;
  wire [4:0] flk_ev_code;
  wire [31:0] flk_ev_addr;
  wire [31:0] flk_ev_syndrome;
  wire age_flk_rd_valid;
  wire age_flk_rd_kind;
  wire [ENTRY_W-1:0] age_flk_rd_index;
  wire flk_age_rd_ready;
  wire age_flk_rd_ready;
  wire flk_age_rd_valid;
  wire [KN_LINE_W-1:0] flk_age_rd_line;
  wire flk_age_rd_error;
  wire [KN_SEQ_W-1:0] flk_ev_seq;
  wire [KN_AXI_ID_W:0] flk_free_slots;

  kn_flk u_flk (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cfg_seed            (cfg_seed),
      .flk_fsc_poison_done (flk_fsc_poison_done),
      .age_flk_rd_valid    (age_flk_rd_valid),
      .age_flk_rd_ready    (age_flk_rd_ready),
      .age_flk_rd_kind     (age_flk_rd_kind),
      .age_flk_rd_index    (age_flk_rd_index),
      .flk_age_rd_valid    (flk_age_rd_valid),
      .flk_age_rd_ready    (flk_age_rd_ready),
      .flk_age_rd_line     (flk_age_rd_line),
      .flk_age_rd_error    (flk_age_rd_error),
      .flk_free_slots      (flk_free_slots),
      .cfg_bucket_base     (cfg_bucket_base),
      .cfg_entry_base      (cfg_entry_base),
      .cfg_bucket_log2     (cfg_bucket_log2),
      .cfg_auto_insert     (cfg_auto_insert),
      .cfg_table_init_start(cfg_table_init_start),
      .flk_init_busy       (flk_init_busy),
      .flk_idle            (flk_idle),
      .fsc_flk_miss_valid  (fsc_flk_miss_valid),
      .fsc_flk_miss_ready  (fsc_flk_miss_ready),
      .fsc_flk_miss_ctx    (fsc_flk_miss_ctx),
      .fsc_flk_miss_hash   (fsc_flk_miss_hash),
      .fsc_flk_miss_key    (fsc_flk_miss_key),
      .fsc_flk_miss_syn    (fsc_flk_miss_syn),
      .fsc_flk_miss_age    (fsc_flk_miss_age),
      .fsc_flk_miss_stamp  (fsc_flk_miss_stamp),
      .fsc_flk_miss_seq    (fsc_flk_miss_seq),
      .fsc_flk_wr_valid    (fsc_flk_wr_valid),
      .fsc_flk_wr_ready    (fsc_flk_wr_ready),
      .fsc_flk_wr_kind     (fsc_flk_wr_kind),
      .fsc_flk_wr_ctx      (fsc_flk_wr_ctx),
      .fsc_flk_wr_entry    (fsc_flk_wr_entry),
      .fsc_flk_wr_hash     (fsc_flk_wr_hash),
      .fsc_flk_wr_line     (fsc_flk_wr_line),
      .flk_fsc_fill_valid  (flk_fsc_fill_valid),
      .flk_fsc_fill_ready  (flk_fsc_fill_ready),
      .flk_fsc_fill_ctx    (flk_fsc_fill_ctx),
      .flk_fsc_fill_status (flk_fsc_fill_status),
      .flk_fsc_fill_entry  (flk_fsc_fill_entry),
      .flk_fsc_fill_hash   (flk_fsc_fill_hash),
      .flk_fsc_fill_line   (flk_fsc_fill_line),
      .flk_fsc_ins_valid   (flk_fsc_ins_valid),
      .flk_fsc_ins_ready   (flk_fsc_ins_ready),
      .flk_fsc_ins_ctx     (flk_fsc_ins_ctx),
      .flk_fsc_ins_ok      (flk_fsc_ins_ok),
      .flk_fsc_ins_entry   (flk_fsc_ins_entry),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .cnt_event           (flk_cnt_event),
      .ev_valid            (flk_ev_valid),
      .ev_code             (flk_ev_code),
      .ev_addr             (flk_ev_addr),
      .ev_syndrome         (flk_ev_syndrome),
      .ev_seq              (flk_ev_seq)
  );

  // Engine cluster
  wire cl_mtr_valid;
  wire cl_mtr_ready;
  wire [KN_THREAD_W-1:0] cl_mtr_thread;
  wire [KN_METER_W-1:0] cl_mtr_index;
  wire [15:0] cl_mtr_bytes;
  wire [1:0] cl_mtr_color;
  wire [KN_TS_W-1:0] cl_mtr_ts;
  wire [KN_CTX_W-1:0] cl_mtr_ctx;
  wire [KN_SEQ_W-1:0] cl_mtr_seq;
  wire [KN_METER_CALL_W-1:0] cl_mtr_call;
  wire cl_mtr_reissue;
  wire mtr_cl_valid;
  wire [KN_THREAD_W-1:0] mtr_cl_thread;
  wire [1:0] mtr_cl_color;
  wire [KN_CNT_NUM-1:0] cl_cnt_event;
  wire cl_err_valid;
  wire [4:0] cl_err_code;
  wire [KN_ENG_W-1:0] cl_err_engine;
  wire [KN_TID_W-1:0] cl_err_thread;
  wire [3:0] cl_err_fault;
  wire [KN_SEQ_W-1:0] cl_err_seq;

  wire [KN_ENGINES-1:0] cl_trace_valid;
  wire [KN_ENGINES*KN_TID_W-1:0] cl_trace_tid;
  wire [KN_ENGINES*32-1:0] cl_trace_pc;
  wire [KN_ENGINES*32-1:0] cl_trace_insn;
  wire [KN_ENGINES*5-1:0] cl_trace_rd;
  wire [KN_ENGINES*32-1:0] cl_trace_rd_data;
  wire [KN_ENGINES-1:0] cl_trace_mem_we;
  wire [KN_ENGINES*32-1:0] cl_trace_mem_addr;
  wire [KN_ENGINES*32-1:0] cl_trace_mem_data;
  wire [KN_ENGINES*2-1:0] cl_trace_mem_size;

  kn_cluster u_cluster (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .cfg_watchdog     (cfg_watchdog),
      .cfg_quarantine   (cfg_quarantine),
      .dsp_cl_valid     (dsp_cl_valid),
      .dsp_cl_thread    (dsp_cl_thread),
      .dsp_cl_beat      (dsp_cl_beat),
      .dsp_cl_data      (dsp_cl_data),
      .dsp_cl_entry     (dsp_cl_entry),
      .dsp_cl_ctx       (dsp_cl_ctx),
      .dsp_cl_seq       (dsp_cl_seq),
      .cl_dsp_valid     (cl_dsp_valid),
      .cl_dsp_thread    (cl_dsp_thread),
      .cl_dsp_beat      (cl_dsp_beat),
      .cl_dsp_data      (cl_dsp_data),
      .cl_dsp_done      (cl_dsp_done),
      .cl_dsp_result0   (cl_dsp_result0),
      .cl_dsp_result1   (cl_dsp_result1),
      .cl_dsp_results   (cl_dsp_results),
      .cl_dsp_fault     (cl_dsp_fault),
      .cl_dsp_idle      (cl_dsp_idle),
      .cl_dsp_failed    (cl_dsp_failed),
      .cl_mtr_valid     (cl_mtr_valid),
      .cl_mtr_ready     (cl_mtr_ready),
      .cl_mtr_thread    (cl_mtr_thread),
      .cl_mtr_index     (cl_mtr_index),
      .cl_mtr_bytes     (cl_mtr_bytes),
      .cl_mtr_color     (cl_mtr_color),
      .cl_mtr_ts        (cl_mtr_ts),
      .cl_mtr_ctx       (cl_mtr_ctx),
      .cl_mtr_seq       (cl_mtr_seq),
      .cl_mtr_call      (cl_mtr_call),
      .cl_mtr_reissue   (cl_mtr_reissue),
      .mtr_cl_valid     (mtr_cl_valid),
      .mtr_cl_thread    (mtr_cl_thread),
      .mtr_cl_color     (mtr_cl_color),
      .csr_imem_we      (csr_imem_we),
      .csr_imem_re      (csr_imem_re),
      .csr_imem_engine  (csr_imem_engine),
      .csr_imem_all     (csr_imem_all),
      .csr_imem_addr    (csr_imem_addr),
      .csr_imem_wdata   (csr_imem_wdata),
      .csr_dmem_we      (csr_dmem_we),
      .csr_dmem_re      (csr_dmem_re),
      .csr_dmem_engine  (csr_dmem_engine),
      .csr_dmem_all     (csr_dmem_all),
      .csr_dmem_addr    (csr_dmem_addr),
      .csr_dmem_wdata   (csr_dmem_wdata),
      .cl_csr_rvalid    (cl_csr_rvalid),
      .cl_csr_rdata     (cl_csr_rdata),
      .cnt_event        (cl_cnt_event),
      .cl_err_valid     (cl_err_valid),
      .cl_err_code      (cl_err_code),
      .cl_err_engine    (cl_err_engine),
      .cl_err_thread    (cl_err_thread),
      .cl_err_fault     (cl_err_fault),
      .cl_err_seq       (cl_err_seq),
      .cl_trace_valid   (cl_trace_valid),
      .cl_trace_tid     (cl_trace_tid),
      .cl_trace_pc      (cl_trace_pc),
      .cl_trace_insn    (cl_trace_insn),
      .cl_trace_rd      (cl_trace_rd),
      .cl_trace_rd_data (cl_trace_rd_data),
      .cl_trace_mem_we  (cl_trace_mem_we),
      .cl_trace_mem_addr(cl_trace_mem_addr),
      .cl_trace_mem_data(cl_trace_mem_data),
      .cl_trace_mem_size(cl_trace_mem_size)
  );

  // Meter unit
  wire mtr_init_busy;

  wire age_mtr_scrub_valid;
  wire [KN_METER_W-1:0] age_mtr_scrub_row;
  wire age_mtr_scrub_ready;
  wire mtr_err_valid;
  wire [4:0] mtr_err_code;
  wire [KN_METER_W-1:0] mtr_err_row;
  wire [7:0] mtr_err_syndrome;
  wire [KN_SEQ_W-1:0] mtr_err_seq;
  wire mtr_cnt_ops;
  wire mtr_cnt_corrected;
  wire mtr_cnt_uncorrected;
  wire mtr_cnt_refused;

  kn_mtr u_mtr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cl_mtr_valid       (cl_mtr_valid),
      .cl_mtr_ready       (cl_mtr_ready),
      .cl_mtr_thread      (cl_mtr_thread),
      .cl_mtr_index       (cl_mtr_index),
      .cl_mtr_bytes       (cl_mtr_bytes),
      .cl_mtr_color       (cl_mtr_color),
      .cl_mtr_ts          (cl_mtr_ts),
      .cl_mtr_ctx         (cl_mtr_ctx),
      .cl_mtr_seq         (cl_mtr_seq),
      .cl_mtr_call        (cl_mtr_call),
      .cl_mtr_reissue     (cl_mtr_reissue),
      .dsp_mtr_valid      (dsp_cl_valid),
      .dsp_mtr_beat       (dsp_cl_beat),
      .dsp_mtr_ctx        (dsp_cl_ctx),
      .dsp_mtr_reissue    (dsp_cl_data[KN_BW_INFO*32+KN_INFO_REISSUED]),
      .mtr_cl_valid       (mtr_cl_valid),
      .mtr_cl_thread      (mtr_cl_thread),
      .mtr_cl_color       (mtr_cl_color),
      .csr_mtr_valid      (csr_mtr_valid),
      .csr_mtr_ready      (csr_mtr_ready),
      .csr_mtr_write      (csr_mtr_write),
      .csr_mtr_index      (csr_mtr_index),
      .csr_mtr_cir        (csr_mtr_cir),
      .csr_mtr_cbs        (csr_mtr_cbs),
      .csr_mtr_ebs        (csr_mtr_ebs),
      .csr_mtr_aware      (csr_mtr_aware),
      .mtr_csr_rvalid     (mtr_csr_rvalid),
      .mtr_csr_tc         (mtr_csr_tc),
      .mtr_csr_te         (mtr_csr_te),
      .mtr_csr_last       (mtr_csr_last),
      .mtr_init_start     (cfg_table_init_start),
      .mtr_init_busy      (mtr_init_busy),
      .age_mtr_scrub_valid(age_mtr_scrub_valid),
      .age_mtr_scrub_ready(age_mtr_scrub_ready),
      .age_mtr_scrub_row  (age_mtr_scrub_row),
      .mtr_err_valid      (mtr_err_valid),
      .mtr_err_code       (mtr_err_code),
      .mtr_err_row        (mtr_err_row),
      .mtr_err_syndrome   (mtr_err_syndrome),
      .mtr_err_seq        (mtr_err_seq),
      .mtr_cnt_ops        (mtr_cnt_ops),
      .mtr_cnt_corrected  (mtr_cnt_corrected),
      .mtr_cnt_uncorrected(mtr_cnt_uncorrected),
      .mtr_cnt_refused    (mtr_cnt_refused)
  );

  // Reorder buffer
  wire ord_fmo_valid;
  wire ord_fmo_ready;
  wire [KN_DESC_W-1:0] ord_fmo_desc;
  wire [1:0] ord_fmo_results;
  wire [31:0] ord_fmo_result0;
  wire [31:0] ord_fmo_result1;
  wire [KN_DATA_W-1:0] ord_fmo_edit;
  wire [31:0] ord_fmo_hdr_info;
  wire [7:0] ord_fmo_punt_reason;
  wire ord_idle;
  wire [KN_SEQ_W:0] ord_free_slots;

  kn_ord u_ord (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .dsp_ord_valid      (dsp_ord_valid),
      .dsp_ord_seq        (dsp_ord_seq),
      .dsp_ord_desc       (dsp_ord_desc),
      .dsp_ord_results    (dsp_ord_results),
      .dsp_ord_result0    (dsp_ord_result0),
      .dsp_ord_result1    (dsp_ord_result1),
      .dsp_ord_edit       (dsp_ord_edit),
      .dsp_ord_hdr_info   (dsp_ord_hdr_info),
      .dsp_ord_punt_reason(dsp_ord_punt_reason),
      .ord_rx_release     (ord_rx_release),
      .ord_fmo_valid      (ord_fmo_valid),
      .ord_fmo_ready      (ord_fmo_ready),
      .ord_fmo_desc       (ord_fmo_desc),
      .ord_fmo_results    (ord_fmo_results),
      .ord_fmo_result0    (ord_fmo_result0),
      .ord_fmo_result1    (ord_fmo_result1),
      .ord_fmo_edit       (ord_fmo_edit),
      .ord_fmo_hdr_info   (ord_fmo_hdr_info),
      .ord_fmo_punt_reason(ord_fmo_punt_reason),
      .ord_idle           (ord_idle),
      .ord_free_slots     (ord_free_slots)
  );

  // Editor
  wire fmo_tx_rd_valid;
  wire fmo_tx_rd_ready;
  wire [KN_CELL_IDX_W-1:0] fmo_tx_rd_cell;
  wire tx_fmo_rd_valid;
  wire [KN_CELL_W-1:0] tx_fmo_rd_data;
  wire [KN_CELL_IDX_W-1:0] tx_fmo_rd_next;
  wire [1:0] tx_fmo_rd_uncorr;
  wire fmo_tx_valid;
  wire fmo_tx_ready;
  wire fmo_tx_send;
  wire fmo_tx_free;
  wire fmo_tx_host;
  wire [KN_TUSER_W-1:0] fmo_tx_tuser;
  wire [KN_LEN_W-1:0] fmo_tx_len;
  wire [KN_CELL_IDX_W-1:0] fmo_tx_head;
  wire [KN_CELL_IDX_W-1:0] fmo_tx_next;
  wire [7:0] fmo_tx_cells;
  wire [1:0] fmo_tx_uncorr;
  wire [KN_SEQ_W-1:0] fmo_tx_seq;
  wire [1:0] fmo_tx_shift;
  wire [KN_CELL_W-1:0] fmo_tx_data;
  wire [31:0] fmo_tx_residue;
  wire [KN_CNT_NUM-1:0] fmo_cnt_event;

  kn_fmo u_fmo (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ord_fmo_valid      (ord_fmo_valid),
      .ord_fmo_ready      (ord_fmo_ready),
      .ord_fmo_desc       (ord_fmo_desc),
      .ord_fmo_results    (ord_fmo_results),
      .ord_fmo_result0    (ord_fmo_result0),
      .ord_fmo_result1    (ord_fmo_result1),
      .ord_fmo_edit       (ord_fmo_edit),
      .ord_fmo_hdr_info   (ord_fmo_hdr_info),
      .ord_fmo_punt_reason(ord_fmo_punt_reason),
      .fmo_tx_rd_valid    (fmo_tx_rd_valid),
      .fmo_tx_rd_ready    (fmo_tx_rd_ready),
      .fmo_tx_rd_cell     (fmo_tx_rd_cell),
      .tx_fmo_rd_valid    (tx_fmo_rd_valid),
      .tx_fmo_rd_data     (tx_fmo_rd_data),
      .tx_fmo_rd_next     (tx_fmo_rd_next),
      .tx_fmo_rd_uncorr   (tx_fmo_rd_uncorr),
      .fmo_tx_valid       (fmo_tx_valid),
      .fmo_tx_ready       (fmo_tx_ready),
      .fmo_tx_send        (fmo_tx_send),
      .fmo_tx_free        (fmo_tx_free),
      .fmo_tx_host        (fmo_tx_host),
      .fmo_tx_tuser       (fmo_tx_tuser),
      .fmo_tx_len         (fmo_tx_len),
      .fmo_tx_head        (fmo_tx_head),
      .fmo_tx_next        (fmo_tx_next),
      .fmo_tx_cells       (fmo_tx_cells),
      .fmo_tx_uncorr      (fmo_tx_uncorr),
      .fmo_tx_seq         (fmo_tx_seq),
      .fmo_tx_shift       (fmo_tx_shift),
      .fmo_tx_data        (fmo_tx_data),
      .fmo_tx_residue     (fmo_tx_residue),
      .cnt_event          (fmo_cnt_event)
  );

  // Transmit
  wire tx_idle;
  wire [KN_CNT_NUM-1:0] tx_cnt_event;
  wire tx_ev_valid;
  wire [KN_CTL_EV_CODE_W-1:0] tx_ev_code;
  wire [KN_SEQ_W-1:0] tx_ev_seq;
  wire [EV_WORD_W-1:0] tx_ev_addr;
  wire [EV_WORD_W-1:0] tx_ev_syndrome;

  kn_tx #(
      .PBUF_RD_LATENCY(PBUF_RD_LATENCY)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .fmo_tx_valid      (fmo_tx_valid),
      .fmo_tx_ready      (fmo_tx_ready),
      .fmo_tx_send       (fmo_tx_send),
      .fmo_tx_free       (fmo_tx_free),
      .fmo_tx_host       (fmo_tx_host),
      .fmo_tx_tuser      (fmo_tx_tuser),
      .fmo_tx_len        (fmo_tx_len),
      .fmo_tx_head       (fmo_tx_head),
      .fmo_tx_next       (fmo_tx_next),
      .fmo_tx_cells      (fmo_tx_cells),
      .fmo_tx_uncorr     (fmo_tx_uncorr),
      .fmo_tx_seq        (fmo_tx_seq),
      .fmo_tx_shift      (fmo_tx_shift),
      .fmo_tx_data       (fmo_tx_data),
      .fmo_tx_residue    (fmo_tx_residue),
      .fmo_tx_rd_valid   (fmo_tx_rd_valid),
      .fmo_tx_rd_ready   (fmo_tx_rd_ready),
      .fmo_tx_rd_cell    (fmo_tx_rd_cell),
      .tx_fmo_rd_valid   (tx_fmo_rd_valid),
      .tx_fmo_rd_data    (tx_fmo_rd_data),
      .tx_fmo_rd_next    (tx_fmo_rd_next),
      .tx_fmo_rd_uncorr  (tx_fmo_rd_uncorr),
      .tx_pbuf_rd_valid  (tx_pbuf_rd_valid),
      .tx_pbuf_rd_ready  (tx_pbuf_rd_ready),
      .tx_pbuf_rd_cell   (tx_pbuf_rd_cell),
      .pbuf_tx_rd_valid  (pbuf_tx_rd_valid),
      .pbuf_tx_rd_data   (pbuf_tx_rd_data),
      .pbuf_tx_rd_next   (pbuf_tx_rd_next),
      .pbuf_tx_rd_uncorr (pbuf_tx_rd_uncorr),
      .tx_pbuf_free_valid(tx_pbuf_free_valid),
      .tx_pbuf_free_ready(tx_pbuf_free_ready),
      .tx_pbuf_free_head (tx_pbuf_free_head),
      .tx_pbuf_free_cells(tx_pbuf_free_cells),
      .m_mac_tvalid      (m_mac_tvalid),
      .m_mac_tready      (m_mac_tready),
      .m_mac_tdata       (m_mac_tdata),
      .m_mac_tkeep       (m_mac_tkeep),
      .m_mac_tlast       (m_mac_tlast),
      .m_mac_tuser       (m_mac_tuser),
      .tx_hif_tvalid     (tx_hif_tvalid),
      .tx_hif_tready     (tx_hif_tready),
      .tx_hif_tdata      (tx_hif_tdata),
      .tx_hif_tkeep      (tx_hif_tkeep),
      .tx_hif_tlast      (tx_hif_tlast),
      .tx_hif_tuser      (tx_hif_tuser),
      .tx_hif_tlen       (tx_hif_tlen),
      .tx_idle           (tx_idle),
      .cnt_event         (tx_cnt_event),
      .tx_ev_valid       (tx_ev_valid),
      .tx_ev_code        (tx_ev_code),
      .tx_ev_seq         (tx_ev_seq),
      .tx_ev_addr        (tx_ev_addr),
      .tx_ev_syndrome    (tx_ev_syndrome)
  );

  assign status_init_done = rx_init_done;

  // Aging and scrub
  wire age_busy;
  wire [KN_CNT_NUM-1:0] age_cnt_event;
  wire csr_table_init_busy;

  kn_age u_age (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cfg_age_ctrl        (cfg_age_ctrl),
      .cfg_scrub_ctrl      (cfg_scrub_ctrl),
      .cfg_bucket_log2     (cfg_bucket_log2),
      .cfg_seed            (cfg_seed),
      .table_init_busy     (csr_table_init_busy),
      .rx_age_now          (rx_age_now),
      .age_flk_rd_valid    (age_flk_rd_valid),
      .age_flk_rd_ready    (age_flk_rd_ready),
      .age_flk_rd_kind     (age_flk_rd_kind),
      .age_flk_rd_index    (age_flk_rd_index),
      .flk_age_rd_valid    (flk_age_rd_valid),
      .flk_age_rd_ready    (flk_age_rd_ready),
      .flk_age_rd_line     (flk_age_rd_line),
      .flk_age_rd_error    (flk_age_rd_error),
      .age_dsp_valid       (age_dsp_valid),
      .age_dsp_ready       (age_dsp_ready),
      .age_dsp_hash        (age_dsp_hash),
      .age_dsp_key         (age_dsp_key),
      .age_dsp_entry       (age_dsp_entry),
      .age_dsp_now         (age_dsp_now),
      .dsp_age_valid       (dsp_age_valid),
      .dsp_age_result      (dsp_age_result),
      .age_pbuf_scrub_valid(age_pbuf_scrub_valid),
      .age_pbuf_scrub_ready(age_pbuf_scrub_ready),
      .age_pbuf_scrub_row  (age_pbuf_scrub_row),
      .age_fsc_scrub_valid (age_fsc_scrub_valid),
      .age_fsc_scrub_ready (age_fsc_scrub_ready),
      .age_fsc_scrub_row   (age_fsc_scrub_row),
      .age_mtr_scrub_valid (age_mtr_scrub_valid),
      .age_mtr_scrub_ready (age_mtr_scrub_ready),
      .age_mtr_scrub_row   (age_mtr_scrub_row),
      .age_busy            (age_busy),
      .cnt_event           (age_cnt_event)
  );


  // Register file
  kn_csr u_csr (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .cfg_rx_enable          (cfg_rx_enable),
      .cfg_auto_insert        (cfg_auto_insert),
      .cfg_table_init_start   (cfg_table_init_start),
      .cfg_quarantine         (cfg_quarantine),
      .cfg_watchdog           (cfg_watchdog),
      .cfg_seed               (cfg_seed),
      .cfg_bucket_base        (cfg_bucket_base),
      .cfg_entry_base         (cfg_entry_base),
      .cfg_bucket_log2        (cfg_bucket_log2),
      .cfg_min_frame          (cfg_min_frame),
      .cfg_max_frame          (cfg_max_frame),
      .cfg_age_ctrl           (cfg_age_ctrl),
      .cfg_age_timeout        (cfg_age_timeout),
      .cfg_scrub_ctrl         (cfg_scrub_ctrl),
      .cfg_dispatch           (cfg_dispatch),
      .cfg_mal_action         (cfg_mal_action),
      .status_init_done       (status_init_done),
      .status_rx_enable       (cfg_rx_enable),
      .rx_idle                (rx_idle),
      .fex_idle               (fex_idle),
      .dsp_drained            (dsp_drained),
      .flk_idle               (flk_idle),
      .ord_idle               (ord_idle),
      .tx_idle                (tx_idle),
      .age_busy               (age_busy),
      .flk_init_busy          (flk_init_busy),
      .mtr_init_busy          (mtr_init_busy),
      .csr_table_init_busy    (csr_table_init_busy),
      .rx_cnt_event           (rx_cnt_event),
      .pbuf_cnt_event         (pbuf_cnt_event),
      .fex_cnt_event          (fex_cnt_event),
      .dsp_cnt_event          (dsp_cnt_event),
      .fsc_cnt_event          (fsc_cnt_event),
      .flk_cnt_event          (flk_cnt_event),
      .cl_cnt_event           (cl_cnt_event),
      .fmo_cnt_event          (fmo_cnt_event),
      .tx_cnt_event           (tx_cnt_event),
      .hif_cnt_event          (hif_cnt_event),
      .age_cnt_event          (age_cnt_event),
      .mtr_cnt_ops            (mtr_cnt_ops),
      .mtr_cnt_corrected      (mtr_cnt_corrected),
      .mtr_cnt_uncorrected    (mtr_cnt_uncorrected),
      .mtr_cnt_refused        (mtr_cnt_refused),
      .err_quarantine_set     (err_quarantine_set),
      .hif_queue_status       (hif_queue_status),
      .csr_err_cause_clear    (csr_err_cause_clear),
      .csr_err_enable_we      (csr_err_enable_we),
      .csr_err_enable_wdata   (csr_err_enable_wdata),
      .csr_err_log_pop        (csr_err_log_pop),
      .csr_err_table_init_done(csr_err_table_init_done),
      .err_csr_cause          (err_csr_cause),
      .err_csr_enable         (err_csr_enable),
      .err_csr_log_count      (err_csr_log_count),
      .err_csr_log_data       (err_csr_log_data),
      .csr_ucode_we           (csr_ucode_we),
      .csr_ucode_re           (csr_ucode_re),
      .csr_ucode_addr         (csr_ucode_addr),
      .csr_ucode_wdata        (csr_ucode_wdata),
      .fex_csr_rvalid         (fex_csr_rvalid),
      .fex_csr_rdata          (fex_csr_rdata),
      .csr_imem_we            (csr_imem_we),
      .csr_imem_re            (csr_imem_re),
      .csr_imem_engine        (csr_imem_engine),
      .csr_imem_all           (csr_imem_all),
      .csr_imem_addr          (csr_imem_addr),
      .csr_imem_wdata         (csr_imem_wdata),
      .csr_dmem_we            (csr_dmem_we),
      .csr_dmem_re            (csr_dmem_re),
      .csr_dmem_engine        (csr_dmem_engine),
      .csr_dmem_all           (csr_dmem_all),
      .csr_dmem_addr          (csr_dmem_addr),
      .csr_dmem_wdata         (csr_dmem_wdata),
      .cl_csr_rvalid          (cl_csr_rvalid),
      .cl_csr_rdata           (cl_csr_rdata),
      .csr_mtr_valid          (csr_mtr_valid),
      .csr_mtr_ready          (csr_mtr_ready),
      .csr_mtr_write          (csr_mtr_write),
      .csr_mtr_aware          (csr_mtr_aware),
      .csr_mtr_index          (csr_mtr_index),
      .csr_mtr_cir            (csr_mtr_cir),
      .csr_mtr_cbs            (csr_mtr_cbs),
      .csr_mtr_ebs            (csr_mtr_ebs),
      .mtr_csr_rvalid         (mtr_csr_rvalid),
      .mtr_csr_tc             (mtr_csr_tc),
      .mtr_csr_te             (mtr_csr_te),
      .mtr_csr_last           (mtr_csr_last),
      .pbuf_free_count        (pbuf_free_count),
      .dsp_free_contexts      (dsp_free_contexts),
      .dsp_free_locks         (dsp_free_locks),
      .flk_free_slots         (flk_free_slots),
      .cl_dsp_idle            (cl_dsp_idle),
      .ord_free_slots         (ord_free_slots)
  );

  // Error source fields, one set of wires per unit
  wire [KN_CTL_UNIT_W-1:0] pbuf_ev_unit = KN_UNIT_PBUF;
  wire [KN_ENG_W-1:0] pbuf_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] pbuf_ev_thread = {KN_TID_W{1'b0}};
  wire [KN_SEQ_W-1:0] pbuf_ev_seq = {KN_SEQ_W{1'b0}};
  wire [EV_WORD_W-1:0] pbuf_ev_addr = {{(EV_WORD_W - KN_CELL_IDX_W) {1'b0}}, pbuf_err_row};

  wire [KN_CTL_UNIT_W-1:0] fsc_ev_unit = KN_UNIT_FSC;
  wire [KN_ENG_W-1:0] fsc_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] fsc_ev_thread = {KN_TID_W{1'b0}};

  wire [KN_CTL_UNIT_W-1:0] flk_ev_unit = KN_UNIT_FLK;
  wire [KN_ENG_W-1:0] flk_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] flk_ev_thread = {KN_TID_W{1'b0}};

  wire [KN_CTL_UNIT_W-1:0] cl_ev_unit = KN_UNIT_ENG;
  wire [KN_SEQ_W-1:0] cl_ev_seq = cl_err_seq;
  wire [EV_WORD_W-1:0] cl_ev_addr = {EV_WORD_W{1'b0}};
  wire [EV_WORD_W-1:0] cl_ev_syndrome = {{(EV_WORD_W - 4) {1'b0}}, cl_err_fault};

  wire [KN_CTL_UNIT_W-1:0] mtr_ev_unit = KN_UNIT_MTR;
  wire [KN_ENG_W-1:0] mtr_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] mtr_ev_thread = {KN_TID_W{1'b0}};
  wire [KN_SEQ_W-1:0] mtr_ev_seq = mtr_err_seq;
  wire [EV_WORD_W-1:0] mtr_ev_addr = {{(EV_WORD_W - KN_METER_W) {1'b0}}, mtr_err_row};
  wire [EV_WORD_W-1:0] mtr_ev_syndrome = {{(EV_WORD_W - 8) {1'b0}}, mtr_err_syndrome};

  wire [KN_CTL_UNIT_W-1:0] tx_ev_unit = KN_UNIT_TX;
  wire [KN_ENG_W-1:0] tx_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] tx_ev_thread = {KN_TID_W{1'b0}};

  wire [KN_ENG_W-1:0] hif_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] hif_ev_thread = {KN_TID_W{1'b0}};
  wire [KN_SEQ_W-1:0] hif_ev_seq = {KN_SEQ_W{1'b0}};

  wire age_ev_valid = 1'b0;
  wire [KN_CTL_EV_CODE_W-1:0] age_ev_code = KN_EV_ECC_CORR;
  wire [KN_CTL_UNIT_W-1:0] age_ev_unit = KN_UNIT_AGE;
  wire [KN_ENG_W-1:0] age_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] age_ev_thread = {KN_TID_W{1'b0}};
  wire [KN_SEQ_W-1:0] age_ev_seq = {KN_SEQ_W{1'b0}};
  wire [EV_WORD_W-1:0] age_ev_addr = {EV_WORD_W{1'b0}};
  wire [EV_WORD_W-1:0] age_ev_syndrome = {EV_WORD_W{1'b0}};

  wire [KN_CTL_UNIT_W-1:0] dsp_ev_unit = KN_UNIT_DSP;
  wire [KN_ENG_W-1:0] dsp_ev_engine = {KN_ENG_W{1'b0}};
  wire [KN_TID_W-1:0] dsp_ev_thread = {KN_TID_W{1'b0}};

  // Error manager, sources in log port order
  kn_err #(
      .SOURCES(ERR_SOURCES)
  ) u_err (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .ev_valid            ({
        dsp_ev_valid,
        age_ev_valid,
        hif_ev_valid,
        tx_ev_valid,
        mtr_err_valid,
        cl_err_valid,
        flk_ev_valid,
        fsc_ev_valid,
        pbuf_err_valid
      }),
      .ev_code             ({
        dsp_ev_code,
        age_ev_code,
        hif_ev_code,
        tx_ev_code,
        mtr_err_code,
        cl_err_code,
        flk_ev_code,
        fsc_ev_code,
        pbuf_err_code
      }),
      .ev_unit             ({
        dsp_ev_unit,
        age_ev_unit,
        hif_ev_unit,
        tx_ev_unit,
        mtr_ev_unit,
        cl_ev_unit,
        flk_ev_unit,
        fsc_ev_unit,
        pbuf_ev_unit
      }),
      .ev_engine           ({
        dsp_ev_engine,
        age_ev_engine,
        hif_ev_engine,
        tx_ev_engine,
        mtr_ev_engine,
        cl_err_engine,
        flk_ev_engine,
        fsc_ev_engine,
        pbuf_ev_engine
      }),
      .ev_thread           ({
        dsp_ev_thread,
        age_ev_thread,
        hif_ev_thread,
        tx_ev_thread,
        mtr_ev_thread,
        cl_err_thread,
        flk_ev_thread,
        fsc_ev_thread,
        pbuf_ev_thread
      }),
      .ev_seq              ({
        dsp_ev_seq,
        age_ev_seq,
        hif_ev_seq,
        tx_ev_seq,
        mtr_ev_seq,
        cl_ev_seq,
        flk_ev_seq,
        fsc_ev_seq,
        pbuf_ev_seq
      }),
      .ev_addr             ({
        dsp_ev_addr,
        age_ev_addr,
        hif_ev_addr,
        tx_ev_addr,
        mtr_ev_addr,
        cl_ev_addr,
        flk_ev_addr,
        fsc_ev_addr,
        pbuf_ev_addr
      }),
      .ev_syndrome         ({
        dsp_ev_syndrome,
        age_ev_syndrome,
        hif_ev_syndrome,
        tx_ev_syndrome,
        mtr_ev_syndrome,
        cl_ev_syndrome,
        flk_ev_syndrome,
        fsc_ev_syndrome,
        pbuf_err_syndrome
      }),
      .table_init_done     (csr_err_table_init_done),
      .csr_err_cause_clear (csr_err_cause_clear),
      .csr_err_enable_we   (csr_err_enable_we),
      .csr_err_enable_wdata(csr_err_enable_wdata),
      .csr_err_log_pop     (csr_err_log_pop),
      .err_csr_cause       (err_csr_cause),
      .err_csr_enable      (err_csr_enable),
      .err_csr_log_count   (err_csr_log_count),
      .err_csr_log_data    (err_csr_log_data),
      .quarantine_set      (err_quarantine_set),
      .irq                 (irq)
  );

  wire unused_ok = ^{
    cl_trace_valid,
    cl_trace_tid,
    cl_trace_pc,
    cl_trace_insn,
    cl_trace_rd,
    cl_trace_rd_data,
    cl_trace_mem_we,
    cl_trace_mem_addr,
    cl_trace_mem_data,
    cl_trace_mem_size
  };

endmodule
