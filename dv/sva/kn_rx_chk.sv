// Receive checker
module kn_rx_chk #(
    parameter DESC_DEPTH = 8,
    parameter DROP_DEPTH = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          s_mac_tvalid,
    input logic          s_mac_tready,
    input logic          s_inj_tvalid,
    input logic          s_inj_tready,
    input logic [ 511:0] s_inj_tdata,
    input logic [  63:0] s_inj_tkeep,
    input logic          s_inj_tlast,
    input logic [  63:0] s_inj_tuser,
    input logic          ord_rx_release,
    input logic          rx_fex_valid,
    input logic          rx_fex_ready,
    input logic [ 102:0] rx_fex_desc,
    input logic [1023:0] rx_fex_hdr,
    input logic          rx_pbuf_alloc_ready,
    input logic          pbuf_rx_alloc_valid,
    input logic          rx_pbuf_wr_valid,
    input logic          rx_pbuf_free_valid,
    input logic          rx_pbuf_free_ready,
    input logic [  10:0] rx_pbuf_free_head,
    input logic [   7:0] rx_pbuf_free_cells,
    input logic          rx_init_done,
    input logic [   9:0] in_flight,
    input logic          good,
    input logic          queue_ready,
    input logic          drop_free,
    input logic          drop_in_ready,
    input logic          sum_valid,
    input logic          sum_in_ready,
    input logic [   4:0] reserve_count,
    input logic [   4:0] queue_count,
    input logic [   4:0] sum_count,
    input logic          end_valid,
    input logic          beat_valid,
    input logic          beat_source,
    input logic          beat_first,
    input logic          storing,
    input logic [   1:0] ctx_over,
    input logic [  31:0] ctx_len,
    input logic [  15:0] max_frame,
    input logic          end_source,
    input logic [  15:0] end_len,
    input logic [   7:0] end_cells
);

  // Track whether every beat of each source's frame was stored
  logic [1:0] stored_whole;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_whole <= 2'b00;
    end else if (beat_valid) begin
      stored_whole[beat_source] <= storing & (beat_first | stored_whole[beat_source]);
    end
  end

  // Receive readiness
  a_mac_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_mac_tready == rx_init_done);

  a_inject_yields :
  assert property (@(posedge clk) disable iff (!rst_n) s_mac_tvalid |-> !s_inj_tready);

  a_inject_not_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_init_done |-> !s_inj_tready);

  // Inject source holds a refused beat
  a_inject_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_inj_tvalid && !s_inj_tready |=> s_inj_tvalid && $stable(
      s_inj_tdata
  ) && $stable(
      s_inj_tkeep
  ) && $stable(
      s_inj_tlast
  ) && $stable(
      s_inj_tuser
  ));

  // Parser handshake
  a_fex_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fex_valid && !rx_fex_ready |=> rx_fex_valid && $stable(
      rx_fex_desc
  ) && $stable(
      rx_fex_hdr
  ));

  // Drop-free handshake
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_pbuf_free_valid && !rx_pbuf_free_ready |=> rx_pbuf_free_valid && $stable(
      rx_pbuf_free_head
  ) && $stable(
      rx_pbuf_free_cells
  ));

  a_free_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n) rx_pbuf_free_valid |-> rx_pbuf_free_cells != 8'd0);

  // Sequence numbers in flight
  a_in_flight_max :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 10'd512);

  a_release_with_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ord_rx_release |-> in_flight != 10'd0);

  // Queues never overflow
  a_queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> queue_ready);

  a_drop_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_free |-> drop_in_ready);

  a_sum_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> sum_in_ready);

  a_queue_max :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 5'(DESC_DEPTH));

  a_sum_trails_desc :
  assert property (@(posedge clk) disable iff (!rst_n) sum_count <= queue_count);

  a_reserve_max :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_count <= 5'(DROP_DEPTH));

  a_good_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> end_valid);

  // A frame that stopped storing is never handed on, and one that is holds all its cells
  a_good_stored_whole :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> stored_whole[end_source]);

  a_good_cells :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> 17'(end_cells) == (17'(end_len) + 17'd127) >> 7);

  // Cells are taken only after initialization
  a_alloc_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rx_pbuf_alloc_ready || rx_pbuf_wr_valid |-> rx_init_done);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && !queue_ready);

  c_alloc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) rx_pbuf_alloc_ready && !pbuf_rx_alloc_valid);

  // Both sources offer a beat
  c_both_sources :
  cover property (@(posedge clk) disable iff (!rst_n) s_mac_tvalid && s_inj_tvalid);

  // Oversize kept after MAX_FRAME was raised past the frame's length
  c_over_kept :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_first && ctx_over[beat_source] &&
      ctx_len[beat_source*16+:16] <= max_frame);

  // Every sequence number in flight
  c_sequence_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_flight == 10'd512);

  // Frame at the end of initialization
  c_beat_at_init_done :
  cover property (@(posedge clk) disable iff (!rst_n) rx_init_done && !$past(
      rx_init_done
  ) && s_mac_tvalid);

endmodule

bind kn_rx kn_rx_chk #(
    .DESC_DEPTH(DESC_DEPTH),
    .DROP_DEPTH(DROP_DEPTH)
) u_kn_rx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_mac_tvalid       (s_mac_tvalid),
    .s_mac_tready       (s_mac_tready),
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
    .rx_pbuf_alloc_ready(rx_pbuf_alloc_ready),
    .pbuf_rx_alloc_valid(pbuf_rx_alloc_valid),
    .rx_pbuf_wr_valid   (rx_pbuf_wr_valid),
    .rx_pbuf_free_valid (rx_pbuf_free_valid),
    .rx_pbuf_free_ready (rx_pbuf_free_ready),
    .rx_pbuf_free_head  (rx_pbuf_free_head),
    .rx_pbuf_free_cells (rx_pbuf_free_cells),
    .rx_init_done       (rx_init_done),
    .in_flight          (in_flight),
    .good               (good),
    .queue_ready        (queue_ready),
    .drop_free          (drop_free),
    .drop_in_ready      (drop_in_ready),
    .sum_valid          (sum_valid),
    .sum_in_ready       (sum_in_ready),
    .reserve_count      (5'(reserve_count)),
    .queue_count        (5'(queue_count)),
    .sum_count          (5'(sum_count)),
    .end_valid          (end_valid),
    .beat_valid         (beat_valid),
    .beat_source        (beat_source),
    .beat_first         (beat_first),
    .storing            (storing),
    .ctx_over           (ctx_over),
    .ctx_len            (ctx_len),
    .max_frame          (max_frame),
    .end_source         (end_source),
    .end_len            (end_len),
    .end_cells          (end_cells)
);
