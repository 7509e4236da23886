// Back-end testbench top
module kn_be_tb (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          cfg_rx_enable,
    input  logic          s_mac_tvalid,
    output logic          s_mac_tready,
    input  logic [ 511:0] s_mac_tdata,
    input  logic [  63:0] s_mac_tkeep,
    input  logic          s_mac_tlast,
    input  logic [  63:0] s_mac_tuser,
    output logic          rx_fex_valid,
    input  logic          rx_fex_ready,
    output logic [ 102:0] rx_fex_desc,
    output logic [1023:0] rx_fex_hdr,
    output logic          rx_init_done,
    output logic          rx_idle,
    input  logic          dsp_ord_valid,
    input  logic [   8:0] dsp_ord_seq,
    input  logic [ 102:0] dsp_ord_desc,
    input  logic [   1:0] dsp_ord_results,
    input  logic [  31:0] dsp_ord_result0,
    input  logic [  31:0] dsp_ord_result1,
    input  logic [ 511:0] dsp_ord_edit,
    input  logic [  31:0] dsp_ord_hdr_info,
    input  logic [   7:0] dsp_ord_punt_reason,
    output logic          m_mac_tvalid,
    input  logic          m_mac_tready,
    output logic [ 511:0] m_mac_tdata,
    output logic [  63:0] m_mac_tkeep,
    output logic          m_mac_tlast,
    output logic [  63:0] m_mac_tuser,
    output logic          tx_hif_tvalid,
    input  logic          tx_hif_tready,
    output logic [ 511:0] tx_hif_tdata,
    output logic [  63:0] tx_hif_tkeep,
    output logic          tx_hif_tlast,
    output logic [  63:0] tx_hif_tuser,
    output logic [  11:0] pbuf_free_count,
    output logic          rx_pbuf_wr_valid,
    output logic [  10:0] rx_pbuf_wr_cell,
    output logic [  10:0] rx_pbuf_wr_next,
    output logic          ord_idle,
    output logic          tx_idle,
    output logic [  31:0] cnt_event,
    output logic          tx_ev_valid,
    output logic [   4:0] tx_ev_code,
    output logic [   8:0] tx_ev_seq,
    output logic [  31:0] tx_ev_addr,
    output logic [  31:0] tx_ev_syndrome
);

  // Receive and buffer
  logic [  31:0] rx_age_now;
  logic          age_pbuf_scrub_ready;
  logic          pbuf_init_done;
  logic          pbuf_rx_alloc_valid;
  logic [  10:0] pbuf_rx_alloc_cell;
  logic          rx_pbuf_alloc_ready;
  logic [1023:0] rx_pbuf_wr_data;
  logic          rx_pbuf_free_valid;
  logic          rx_pbuf_free_ready;
  logic [  10:0] rx_pbuf_free_head;
  logic [   7:0] rx_pbuf_free_cells;
  logic          ord_rx_release;
  logic          pbuf_fex_rd_valid;
  logic [1023:0] pbuf_fex_rd_data;
  logic [  10:0] pbuf_fex_rd_next;
  logic [   1:0] pbuf_fex_rd_uncorr;
  logic          fex_pbuf_rd_ready;
  logic          pbuf_err_valid;
  logic [   4:0] pbuf_err_code;
  logic [  10:0] pbuf_err_row;
  logic [  31:0] pbuf_err_syndrome;

  // Transmit reads and frees
  logic          tx_pbuf_rd_valid;
  logic          tx_pbuf_rd_ready;
  logic [  10:0] tx_pbuf_rd_cell;
  logic          pbuf_tx_rd_valid;
  logic [1023:0] pbuf_tx_rd_data;
  logic [  10:0] pbuf_tx_rd_next;
  logic [   1:0] pbuf_tx_rd_uncorr;
  logic          tx_pbuf_free_valid;
  logic          tx_pbuf_free_ready;
  logic [  10:0] tx_pbuf_free_head;
  logic [   7:0] tx_pbuf_free_cells;

  // Order restorer to editor
  logic          ord_fmo_valid;
  logic          ord_fmo_ready;
  logic [ 102:0] ord_fmo_desc;
  logic [   1:0] ord_fmo_results;
  logic [  31:0] ord_fmo_result0;
  logic [  31:0] ord_fmo_result1;
  logic [ 511:0] ord_fmo_edit;
  logic [  31:0] ord_fmo_hdr_info;
  logic [   7:0] ord_fmo_punt_reason;

  // Editor to transmit
  logic          fmo_tx_rd_valid;
  logic          fmo_tx_rd_ready;
  logic [  10:0] fmo_tx_rd_cell;
  logic          tx_fmo_rd_valid;
  logic [1023:0] tx_fmo_rd_data;
  logic [  10:0] tx_fmo_rd_next;
  logic [   1:0] tx_fmo_rd_uncorr;
  logic          fmo_tx_valid;
  logic          fmo_tx_ready;
  logic          fmo_tx_send;
  logic          fmo_tx_free;
  logic          fmo_tx_host;
  logic [  63:0] fmo_tx_tuser;
  logic [  13:0] fmo_tx_len;
  logic [  10:0] fmo_tx_head;
  logic [  10:0] fmo_tx_next;
  logic [   7:0] fmo_tx_cells;
  logic [   1:0] fmo_tx_uncorr;
  logic [   8:0] fmo_tx_seq;
  logic [   1:0] fmo_tx_shift;
  logic [1023:0] fmo_tx_data;
  logic [  31:0] fmo_tx_residue;

  logic [  31:0] rx_cnt_event;
  logic [  31:0] pbuf_cnt_event;
  logic [  31:0] fmo_cnt_event;
  logic [  31:0] tx_cnt_event;

  assign cnt_event = rx_cnt_event | pbuf_cnt_event | fmo_cnt_event | tx_cnt_event;

  kn_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_rx_enable      (cfg_rx_enable),
      .cfg_min_frame      (16'd60),
      .cfg_max_frame      (16'd9216),
      .s_mac_tvalid       (s_mac_tvalid),
      .s_mac_tready       (s_mac_tready),
      .s_mac_tdata        (s_mac_tdata),
      .s_mac_tkeep        (s_mac_tkeep),
      .s_mac_tlast        (s_mac_tlast),
      .s_mac_tuser        (s_mac_tuser),
      .s_inj_tvalid       (1'b0),
      .s_inj_tready       (),
      .s_inj_tdata        (512'd0),
      .s_inj_tkeep        (64'd0),
      .s_inj_tlast        (1'b0),
      .s_inj_tuser        (64'd0),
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

  // Keep scrub reads off so that a planted error is found by the transmit read only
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
      .fex_pbuf_rd_valid  (1'b0),
      .fex_pbuf_rd_ready  (fex_pbuf_rd_ready),
      .fex_pbuf_rd_cell   (11'd0),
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

  kn_ord u_ord (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .ord_free_slots     ()
  );

  kn_fmo u_fmo (
      .clk                (clk),
      .rst_n              (rst_n),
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

  kn_tx u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .tx_idle           (tx_idle),
      .cnt_event         (tx_cnt_event),
      .tx_ev_valid       (tx_ev_valid),
      .tx_ev_code        (tx_ev_code),
      .tx_ev_seq         (tx_ev_seq),
      .tx_ev_addr        (tx_ev_addr),
      .tx_ev_syndrome    (tx_ev_syndrome)
  );

endmodule
