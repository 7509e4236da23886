// Receive and packet buffer smoke harness
module kn_rx_smoke_top (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          cfg_rx_enable,
    input  logic [  15:0] cfg_min_frame,
    input  logic [  15:0] cfg_max_frame,
    input  logic          s_mac_tvalid,
    output logic          s_mac_tready,
    input  logic [ 511:0] s_mac_tdata,
    input  logic [  63:0] s_mac_tkeep,
    input  logic          s_mac_tlast,
    input  logic [  63:0] s_mac_tuser,
    input  logic          s_inj_tvalid,
    output logic          s_inj_tready,
    input  logic [ 511:0] s_inj_tdata,
    input  logic [  63:0] s_inj_tkeep,
    input  logic          s_inj_tlast,
    input  logic [  63:0] s_inj_tuser,
    input  logic          ord_rx_release,
    output logic          rx_fex_valid,
    input  logic          rx_fex_ready,
    output logic [ 102:0] rx_fex_desc,
    output logic [1023:0] rx_fex_hdr,
    input  logic          tx_pbuf_rd_valid,
    output logic          tx_pbuf_rd_ready,
    input  logic [  10:0] tx_pbuf_rd_cell,
    output logic          pbuf_tx_rd_valid,
    output logic [1023:0] pbuf_tx_rd_data,
    output logic [  10:0] pbuf_tx_rd_next,
    output logic [   1:0] pbuf_tx_rd_uncorr,
    input  logic          fex_pbuf_rd_valid,
    output logic          fex_pbuf_rd_ready,
    input  logic [  10:0] fex_pbuf_rd_cell,
    output logic          pbuf_fex_rd_valid,
    output logic [1023:0] pbuf_fex_rd_data,
    output logic [  10:0] pbuf_fex_rd_next,
    output logic [   1:0] pbuf_fex_rd_uncorr,
    input  logic          tx_pbuf_free_valid,
    output logic          tx_pbuf_free_ready,
    input  logic [  10:0] tx_pbuf_free_head,
    input  logic [   7:0] tx_pbuf_free_cells,
    input  logic          age_pbuf_scrub_valid,
    output logic          age_pbuf_scrub_ready,
    input  logic [  11:0] age_pbuf_scrub_row,
    output logic          alloc_taken,
    output logic [  10:0] alloc_cell,
    output logic [  10:0] list_tail,
    output logic          rx_init_done,
    output logic          rx_idle,
    output logic [  31:0] rx_age_now,
    output logic [  11:0] pbuf_free_count,
    output logic          pbuf_err_valid,
    output logic [   4:0] pbuf_err_code,
    output logic [  10:0] pbuf_err_row,
    output logic [  31:0] pbuf_err_syndrome,
    output logic [  31:0] cnt_event
);

  logic          pbuf_init_done;
  logic          pbuf_rx_alloc_valid;
  logic [  10:0] pbuf_rx_alloc_cell;
  logic          rx_pbuf_alloc_ready;
  logic          rx_pbuf_wr_valid;
  logic [  10:0] rx_pbuf_wr_cell;
  logic [1023:0] rx_pbuf_wr_data;
  logic [  10:0] rx_pbuf_wr_next;
  logic          rx_pbuf_free_valid;
  logic          rx_pbuf_free_ready;
  logic [  10:0] rx_pbuf_free_head;
  logic [   7:0] rx_pbuf_free_cells;
  logic [  31:0] rx_cnt_event;
  logic [  31:0] pbuf_cnt_event;

  assign cnt_event = rx_cnt_event | pbuf_cnt_event;

  // Cells as receive takes them, so the test can time a write
  assign alloc_taken = pbuf_rx_alloc_valid & rx_pbuf_alloc_ready;
  assign alloc_cell  = pbuf_rx_alloc_cell;
  assign list_tail   = u_pbuf.u_free.list_tail;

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
      .rx_init_done       (rx_init_done),
      .cnt_event          (rx_cnt_event),
      .rx_idle            (rx_idle),
      .rx_age_now         (rx_age_now)
  );

  kn_pbuf u_pbuf (
      .clk                (clk),
      .rst_n              (rst_n),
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

endmodule
