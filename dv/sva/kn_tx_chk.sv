// Transmit checker
module kn_tx_chk #(
    parameter int LATENCY = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tx_pbuf_rd_valid,
    input logic               tx_pbuf_rd_ready,
    input logic [       10:0] tx_pbuf_rd_cell,
    input logic               pbuf_tx_rd_valid,
    input logic [LATENCY-1:0] tag_valid,
    input logic [        2:0] body_held,
    input logic [        2:0] body_in_flight,
    input logic               tx_pbuf_free_valid,
    input logic               tx_pbuf_free_ready,
    input logic [       10:0] tx_pbuf_free_head,
    input logic [        7:0] tx_pbuf_free_cells,
    input logic               m_mac_tvalid,
    input logic               m_mac_tready,
    input logic [      511:0] m_mac_tdata,
    input logic [       63:0] m_mac_tkeep,
    input logic               m_mac_tlast,
    input logic [       63:0] m_mac_tuser,
    input logic               tx_hif_tvalid,
    input logic               tx_hif_tready,
    input logic [      511:0] tx_hif_tdata,
    input logic [       63:0] tx_hif_tkeep,
    input logic               tx_hif_tlast,
    input logic [       63:0] tx_hif_tuser,
    input logic               tx_ev_valid,
    input logic [        4:0] tx_ev_code
);

  // Buffer requests hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pbuf_rd_valid && !tx_pbuf_rd_ready |=> tx_pbuf_rd_valid && $stable(
      tx_pbuf_rd_cell
  ));

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pbuf_free_valid && !tx_pbuf_free_ready |=> tx_pbuf_free_valid && $stable(
      {tx_pbuf_free_head, tx_pbuf_free_cells}
  ));

  a_free_cells :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pbuf_free_valid |-> tx_pbuf_free_cells != 8'd0);

  // Answers come exactly one latency after their request
  a_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_tx_rd_valid == tag_valid[LATENCY-1]);

  // Room is reserved for every body answer
  a_body_room :
  assert property (@(posedge clk) disable iff (!rst_n) body_held + body_in_flight <= 3'd4);

  // One beat register serves both streams
  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_mac_tvalid && tx_hif_tvalid));

  // AXI4-Stream rules on the MAC stream
  logic mac_in_frame;
  logic [63:0] mac_user;
  logic hif_in_frame;
  logic [63:0] hif_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_in_frame <= 1'b0;
      hif_in_frame <= 1'b0;
      mac_user <= '0;
      hif_user <= '0;
    end else begin
      if (m_mac_tvalid && m_mac_tready) begin
        mac_in_frame <= !m_mac_tlast;
        if (!mac_in_frame) mac_user <= m_mac_tuser;
      end
      if (tx_hif_tvalid && tx_hif_tready) begin
        hif_in_frame <= !tx_hif_tlast;
        if (!hif_in_frame) hif_user <= tx_hif_tuser;
      end
    end
  end

  a_mac_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && !m_mac_tready |=> m_mac_tvalid && $stable(
      {m_mac_tdata, m_mac_tkeep, m_mac_tlast, m_mac_tuser}
  ));

  a_mac_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && !m_mac_tlast |-> m_mac_tkeep == '1);

  a_mac_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid |-> m_mac_tkeep[0] && ((m_mac_tkeep & (m_mac_tkeep + 64'd1)) == '0));

  // Later beats of a frame repeat the first beat's tuser, apart from the error flag
  a_mac_user_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid && mac_in_frame |-> (m_mac_tuser | 64'h10) == (mac_user | 64'h10));

  a_mac_port_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mac_tvalid |-> m_mac_tuser[3:0] == 4'd0 && m_mac_tuser[15:8] == 8'd0);

  // The same rules on the punt stream
  a_hif_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_hif_tvalid && !tx_hif_tready |=> tx_hif_tvalid && $stable(
      {tx_hif_tdata, tx_hif_tkeep, tx_hif_tlast, tx_hif_tuser}
  ));

  a_hif_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_hif_tvalid && !tx_hif_tlast |-> tx_hif_tkeep == '1);

  a_hif_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_hif_tvalid |-> tx_hif_tkeep[0] && ((tx_hif_tkeep & (tx_hif_tkeep + 64'd1)) == '0));

  a_hif_user_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_hif_tvalid && hif_in_frame |-> (tx_hif_tuser | 64'h10) == (hif_user | 64'h10));

  // One abort event in the cycle after each aborted last beat, and no other
  logic aborted_last;

  assign aborted_last = (m_mac_tvalid && m_mac_tready && m_mac_tlast && m_mac_tuser[4]) ||
      (tx_hif_tvalid && tx_hif_tready && tx_hif_tlast && tx_hif_tuser[4]);

  a_abort_event :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_last |=> tx_ev_valid);

  a_abort_event_only :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ev_valid |-> $past(aborted_last));

  a_abort_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ev_valid |-> tx_ev_code == 5'd8);

  // MAC stalls a frame
  c_mac_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_mac_tvalid && !m_mac_tready);

  // Transmit event
  c_event :
  cover property (@(posedge clk) disable iff (!rst_n) tx_ev_valid);

endmodule

bind kn_tx kn_tx_chk #(
    .LATENCY(PBUF_RD_LATENCY)
) u_kn_tx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tx_pbuf_rd_valid  (tx_pbuf_rd_valid),
    .tx_pbuf_rd_ready  (tx_pbuf_rd_ready),
    .tx_pbuf_rd_cell   (tx_pbuf_rd_cell),
    .pbuf_tx_rd_valid  (pbuf_tx_rd_valid),
    .tag_valid         (tag_valid),
    .body_held         (body_held),
    .body_in_flight    (body_in_flight),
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
    .tx_ev_valid       (tx_ev_valid),
    .tx_ev_code        (tx_ev_code)
);
