// Field extraction engine checker
module kn_fex_chk #(
    parameter int PBUF_RD_LATENCY = 3,
    parameter int DESC_W = 103,
    parameter int SEQ_LSB = 77,
    parameter int ENTRIES = 16,
    parameter int KEPT_W = 126
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rx_fex_valid,
    input logic               rx_fex_ready,
    input logic [        8:0] rx_fex_seq,
    input logic               dsp_fex_ctx_ready,
    input logic               dsp_fex_rei_valid,
    input logic               dsp_fex_rei_ready,
    input logic [        7:0] dsp_fex_rei_ctx,
    input logic               fex_pbuf_rd_valid,
    input logic               fex_pbuf_rd_ready,
    input logic [       10:0] fex_pbuf_rd_cell,
    input logic               pbuf_fex_rd_valid,
    input logic               fex_dsp_valid,
    input logic               fex_dsp_ready,
    input logic [        7:0] fex_dsp_ctx,
    input logic [ DESC_W-1:0] fex_dsp_desc,
    input logic [      511:0] fex_dsp_fields,
    input logic [      319:0] fex_dsp_key,
    input logic [       63:0] fex_dsp_hash,
    input logic               fex_dsp_reissue,
    input logic               ctx_held_valid,
    input logic [        7:0] ctx_held,
    input logic [ENTRIES-1:0] entry_busy,
    input logic [        3:0] slot_busy,
    input logic               done_valid,
    input logic               done_chain_ok,
    input logic [        1:0] done_l3_type,
    input logic               step_valid,
    input logic               step_l4_ok,
    input logic [ KEPT_W-1:0] step_slot_kept,
    input logic [ KEPT_W-1:0] step_next_kept
);

  logic rx_take;
  logic rei_take;
  logic out_take;

  assign rx_take  = rx_fex_valid && rx_fex_ready;
  assign rei_take = dsp_fex_rei_valid && dsp_fex_rei_ready;
  assign out_take = fex_dsp_valid && fex_dsp_ready;

  // Output handshake holds
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fex_dsp_valid && !fex_dsp_ready |=> fex_dsp_valid && $stable(
      fex_dsp_ctx
  ) && $stable(
      fex_dsp_desc
  ) && $stable(
      fex_dsp_fields
  ) && $stable(
      fex_dsp_key
  ) && $stable(
      fex_dsp_hash
  ) && $stable(
      fex_dsp_reissue
  ));

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fex_pbuf_rd_valid && !fex_pbuf_rd_ready |=> fex_pbuf_rd_valid && $stable(
      fex_pbuf_rd_cell
  ));

  // Read answers arrive at the fixed latency and only then
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fex_pbuf_rd_valid && fex_pbuf_rd_ready |-> ##PBUF_RD_LATENCY pbuf_fex_rd_valid);

  // A new frame is taken only with a context in hand, and a context only into an empty holder
  a_frame_needs_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) rx_take |-> ctx_held_valid);

  a_ctx_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_fex_ctx_ready |-> !ctx_held_valid);

  // Contexts in flight
  logic [255:0] ctx_in_flight;
  logic         ctx_reused;

  always_comb begin
    ctx_reused = 1'b0;
    if (rx_take && ctx_in_flight[ctx_held]) ctx_reused = 1'b1;
    if (rei_take && ctx_in_flight[dsp_fex_rei_ctx]) ctx_reused = 1'b1;
    if (rx_take && rei_take && (ctx_held == dsp_fex_rei_ctx)) ctx_reused = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_in_flight <= '0;
    end else begin
      if (out_take) ctx_in_flight[fex_dsp_ctx] <= 1'b0;
      if (rx_take) ctx_in_flight[ctx_held] <= 1'b1;
      if (rei_take) ctx_in_flight[dsp_fex_rei_ctx] <= 1'b1;
    end
  end

  a_ctx_once :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_reused);

  a_ctx_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> ctx_in_flight[fex_dsp_ctx]);

  // New packets leave in entry order
  logic [8:0] order_seq[0:63];
  logic [5:0] order_wr;
  logic [5:0] order_rd;
  logic [6:0] order_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (rx_take) begin
        order_seq[order_wr] <= rx_fex_seq;
        order_wr <= order_wr + 6'd1;
      end
      if (out_take && !fex_dsp_reissue) order_rd <= order_rd + 6'd1;
      order_count <= order_count + 7'(rx_take) - 7'(out_take && !fex_dsp_reissue);
    end
  end

  a_new_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && !fex_dsp_reissue |-> order_count != 0 &&
      fex_dsp_desc[SEQ_LSB+:9] == order_seq[order_rd]);

  // Slot and entry accounting: every packet packets_inside holds exactly one output entry
  logic [8:0] packets_inside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_inside <= '0;
    end else begin
      packets_inside <= packets_inside + 9'(rx_take) + 9'(rei_take) - 9'(out_take);
    end
  end

  a_inside_bound :
  assert property (@(posedge clk) disable iff (!rst_n) packets_inside <= 9'(ENTRIES + 2));

  a_slots_hold_entries :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      slot_busy
  ) <= $countones(
      entry_busy
  ));

  a_entries_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 9'($countones(
      entry_busy
  )) <= packets_inside);

  // A header chain that passed starts with an IP header that passed
  a_chain_has_l3 :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && done_chain_ok |-> done_l3_type != 2'd0);

  // An instruction after an L4 header that passed changes none of the slot's results
  a_l4_results_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step_l4_ok |-> step_next_kept == step_slot_kept);

  // Reissue taken
  c_reissue_taken :
  cover property (@(posedge clk) disable iff (!rst_n) dsp_fex_rei_valid && dsp_fex_rei_ready);

  // Descriptor waits for a context
  c_context_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rx_fex_valid && !dsp_fex_ctx_ready);

endmodule

bind kn_fex kn_fex_chk #(
    .PBUF_RD_LATENCY(PBUF_RD_LATENCY),
    .DESC_W         (KN_DESC_W),
    .SEQ_LSB        (KN_DESC_SEQ_LSB),
    .ENTRIES        (KN_FEX_ENTRIES)
) u_kn_fex_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rx_fex_valid     (rx_fex_valid),
    .rx_fex_ready     (rx_fex_ready),
    .rx_fex_seq       (rx_fex_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W]),
    .dsp_fex_ctx_ready(dsp_fex_ctx_ready),
    .dsp_fex_rei_valid(dsp_fex_rei_valid),
    .dsp_fex_rei_ready(dsp_fex_rei_ready),
    .dsp_fex_rei_ctx  (dsp_fex_rei_ctx),
    .fex_pbuf_rd_valid(fex_pbuf_rd_valid),
    .fex_pbuf_rd_ready(fex_pbuf_rd_ready),
    .fex_pbuf_rd_cell (fex_pbuf_rd_cell),
    .pbuf_fex_rd_valid(pbuf_fex_rd_valid),
    .fex_dsp_valid    (fex_dsp_valid),
    .fex_dsp_ready    (fex_dsp_ready),
    .fex_dsp_ctx      (fex_dsp_ctx),
    .fex_dsp_desc     (fex_dsp_desc),
    .fex_dsp_fields   (fex_dsp_fields),
    .fex_dsp_key      (fex_dsp_key),
    .fex_dsp_hash     (fex_dsp_hash),
    .fex_dsp_reissue  (fex_dsp_reissue),
    .ctx_held_valid   (ctx_held_valid),
    .ctx_held         (ctx_held),
    .entry_busy       (entry_busy),
    .slot_busy        (u_loop.slot_busy),
    .done_valid       (u_loop.done_valid),
    .done_chain_ok    (u_loop.done_chain_ok),
    .done_l3_type     (u_loop.done_l3_type),
    .step_valid       (u_loop.d_valid),
    .step_l4_ok       (u_loop.slot_l4_ok[u_loop.d_slot]),
    .step_slot_kept   ({
      u_loop.slot_l2_ok[u_loop.d_slot],
      u_loop.slot_vlans[u_loop.d_slot],
      u_loop.slot_l3_type[u_loop.d_slot],
      u_loop.slot_chain_ok[u_loop.d_slot],
      u_loop.slot_v4_header[u_loop.d_slot],
      u_loop.slot_ihl[u_loop.d_slot],
      u_loop.slot_proto[u_loop.d_slot],
      u_loop.slot_v4_fragment[u_loop.d_slot],
      u_loop.slot_v6_fragment[u_loop.d_slot],
      u_loop.slot_nonfirst[u_loop.d_slot],
      u_loop.slot_l3_end[u_loop.d_slot],
      u_loop.slot_l4_off[u_loop.d_slot],
      u_loop.slot_l4_ok[u_loop.d_slot],
      u_loop.slot_l4_csum[u_loop.d_slot],
      u_loop.slot_key_ports[u_loop.d_slot],
      u_loop.slot_echo_rule[u_loop.d_slot],
      u_loop.slot_is_echo[u_loop.d_slot],
      u_loop.slot_is_udp[u_loop.d_slot],
      u_loop.slot_udp_zero[u_loop.d_slot],
      u_loop.slot_src_port[u_loop.d_slot],
      u_loop.slot_dst_port[u_loop.d_slot],
      u_loop.slot_tcp_seq[u_loop.d_slot],
      u_loop.slot_l4_info[u_loop.d_slot]
    }),
    .step_next_kept   ({
      u_loop.n_l2_ok,
      u_loop.n_vlans,
      u_loop.n_l3_type,
      u_loop.n_chain_ok,
      u_loop.n_v4_header,
      u_loop.n_ihl,
      u_loop.n_proto,
      u_loop.n_v4_fragment,
      u_loop.n_v6_fragment,
      u_loop.n_nonfirst,
      u_loop.n_l3_end,
      u_loop.n_l4_off,
      u_loop.n_l4_ok,
      u_loop.n_l4_csum,
      u_loop.n_key_ports,
      u_loop.n_echo_rule,
      u_loop.n_is_echo,
      u_loop.n_is_udp,
      u_loop.n_udp_zero,
      u_loop.n_src_port,
      u_loop.n_dst_port,
      u_loop.n_tcp_seq,
      u_loop.n_l4_info
    })
);
