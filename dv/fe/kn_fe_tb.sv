// Receive and parser testbench top
module kn_fe_tb (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          cfg_rx_enable,
    input  wire [  15:0] cfg_min_frame,
    input  wire [  15:0] cfg_max_frame,
    input  wire [  63:0] cfg_seed,
    input  wire [  63:0] cfg_mal_action,
    input  wire          s_mac_tvalid,
    output wire          s_mac_tready,
    input  wire [ 511:0] s_mac_tdata,
    input  wire [  63:0] s_mac_tkeep,
    input  wire          s_mac_tlast,
    input  wire [  63:0] s_mac_tuser,
    input  wire          s_inj_tvalid,
    output wire          s_inj_tready,
    input  wire [ 511:0] s_inj_tdata,
    input  wire [  63:0] s_inj_tkeep,
    input  wire          s_inj_tlast,
    input  wire [  63:0] s_inj_tuser,
    input  wire          csr_ucode_we,
    input  wire          csr_ucode_re,
    input  wire [   5:0] csr_ucode_addr,
    input  wire [  31:0] csr_ucode_wdata,
    output wire [  31:0] fex_csr_rdata,
    output wire          fex_csr_rvalid,
    input  wire          dsp_fex_ctx_valid,
    output wire          dsp_fex_ctx_ready,
    input  wire [   7:0] dsp_fex_ctx,
    input  wire          dsp_fex_rei_valid,
    output wire          dsp_fex_rei_ready,
    input  wire [   7:0] dsp_fex_rei_ctx,
    input  wire [ 102:0] dsp_fex_rei_desc,
    output wire          fex_dsp_valid,
    input  wire          fex_dsp_ready,
    output wire [   7:0] fex_dsp_ctx,
    output wire [ 102:0] fex_dsp_desc,
    output wire [ 511:0] fex_dsp_fields,
    output wire [ 319:0] fex_dsp_key,
    output wire [  63:0] fex_dsp_hash,
    output wire          fex_dsp_reissue,
    input  wire          tx_pbuf_rd_valid,
    output wire          tx_pbuf_rd_ready,
    input  wire [  10:0] tx_pbuf_rd_cell,
    output wire          pbuf_tx_rd_valid,
    output wire [1023:0] pbuf_tx_rd_data,
    output wire [  10:0] pbuf_tx_rd_next,
    output wire [   1:0] pbuf_tx_rd_uncorr,
    input  wire          tx_pbuf_free_valid,
    output wire          tx_pbuf_free_ready,
    input  wire [  10:0] tx_pbuf_free_head,
    input  wire [   7:0] tx_pbuf_free_cells,
    input  wire          ord_rx_release,
    output wire          init_done,
    output wire          pbuf_init_done,
    output wire [  11:0] pbuf_free_count,
    output wire          pbuf_err_valid,
    output wire [   4:0] pbuf_err_code,
    output wire [  10:0] pbuf_err_row,
    output wire [  31:0] rx_cnt_event,
    output wire [  31:0] pbuf_cnt_event,
    output wire [  31:0] fex_cnt_event,
    output wire          rx_idle,
    output wire [  31:0] rx_age_now,
    output wire          fex_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                     rx_fex_valid;
  wire                     rx_fex_ready;
  wire [    KN_DESC_W-1:0] rx_fex_desc;
  wire [     KN_HDR_W-1:0] rx_fex_hdr;
  wire                     pbuf_rx_alloc_valid;
  wire [KN_CELL_IDX_W-1:0] pbuf_rx_alloc_cell;
  wire                     rx_pbuf_alloc_ready;
  wire                     rx_pbuf_wr_valid;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_cell;
  wire [    KN_CELL_W-1:0] rx_pbuf_wr_data;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_next;
  wire                     rx_pbuf_free_valid;
  wire                     rx_pbuf_free_ready;
  wire [KN_CELL_IDX_W-1:0] rx_pbuf_free_head;
  wire [              7:0] rx_pbuf_free_cells;
  wire                     fex_pbuf_rd_valid;
  wire                     fex_pbuf_rd_ready;
  wire [KN_CELL_IDX_W-1:0] fex_pbuf_rd_cell;
  wire                     pbuf_fex_rd_valid;
  wire [    KN_CELL_W-1:0] pbuf_fex_rd_data;
  wire [KN_CELL_IDX_W-1:0] pbuf_fex_rd_next;
  wire [              1:0] pbuf_fex_rd_uncorr;
  wire [             31:0] pbuf_err_syndrome;
  wire                     age_pbuf_scrub_ready;

  kn_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .rx_init_done       (init_done),
      .cnt_event          (rx_cnt_event),
      .rx_idle            (rx_idle),
      .rx_age_now         (rx_age_now)
  );

  kn_pbuf u_pbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .age_pbuf_scrub_valid(1'b0),
      .age_pbuf_scrub_ready(age_pbuf_scrub_ready),
      .age_pbuf_scrub_row (12'd0),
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
      .pbuf_init_done     (pbuf_init_done),
      .pbuf_free_count    (pbuf_free_count),
      .pbuf_err_valid     (pbuf_err_valid),
      .pbuf_err_code      (pbuf_err_code),
      .pbuf_err_row       (pbuf_err_row),
      .pbuf_err_syndrome  (pbuf_err_syndrome),
      .cnt_event          (pbuf_cnt_event)
  );

  kn_fex u_fex (
      .clk               (clk),
      .rst_n             (rst_n),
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

  wire unused_pbuf_err = ^pbuf_err_syndrome;

endmodule
