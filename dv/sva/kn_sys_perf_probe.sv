// Occupancy and stage probe for the system testbench
module kn_sys_perf_probe #(
    parameter int CELLS    = 2048,
    parameter int CTXS     = 256,
    parameter int CTX_W    = 8,
    parameter int SEQ_W    = 9,
    parameter int DESC_W   = 103,
    parameter int SEQ_LSB  = 77,
    parameter int CELL_W   = 11,
    parameter int LOCK_W   = 8,
    parameter int THREAD_W = 6,
    parameter int SLOTS    = 128,
    parameter int WB_W     = 6,
    parameter int FQ_W     = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_mac_tvalid,
    input logic              s_mac_tready,
    input logic              s_mac_tlast,
    input logic              m_mac_tvalid,
    input logic              m_mac_tready,
    input logic              m_mac_tlast,
    input logic [  CELL_W:0] pbuf_free_count,
    input logic              rx_end_valid,
    input logic              rx_good,
    input logic              rx_drop_earlier,
    input logic [ SEQ_W-1:0] rx_next_seq,
    input logic [   SEQ_W:0] rx_in_flight,
    input logic              rx_fex_valid,
    input logic              rx_fex_ready,
    input logic              dsp_fex_ctx_valid,
    input logic              fex_dsp_valid,
    input logic              fex_dsp_ready,
    input logic              fex_dsp_reissue,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DESC_W-1:0] fex_dsp_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ CTX_W-1:0] fex_dsp_ctx,
    input logic [  CTXS-1:0] ctx_free,
    input logic [  LOCK_W:0] locks_used,
    input logic              dsp_fsc_valid,
    input logic              dsp_fsc_ready,
    input logic [    FQ_W:0] fq_count,
    input logic              fsc_flk_miss_valid,
    input logic              fsc_flk_miss_ready,
    input logic [ SLOTS-1:0] slot_busy,
    input logic              fsc_flk_wr_valid,
    input logic              fsc_flk_wr_ready,
    input logic [    WB_W:0] wb_free,
    input logic              ready_push,
    input logic [ CTX_W-1:0] ready_push_ctx,
    input logic              ready_pop,
    input logic [ CTX_W-1:0] ready_head,
    input logic [   CTX_W:0] ready_count,
    input logic [THREAD_W:0] running_count,
    input logic              dsp_ord_valid,
    input logic [ SEQ_W-1:0] dsp_ord_seq,
    input logic [(1<<SEQ_W)-1:0] ord_slot_valid,
    input logic [      15:0] retired,
    input logic              cache_hit,
    input logic              cache_miss,
    input logic              ord_fmo_valid,
    input logic              ord_fmo_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DESC_W-1:0] ord_fmo_desc
    /* verilator lint_on UNUSEDSIGNAL */
);

  import "DPI-C" function void kn_perf_sample(
    input int unit,
    input int occupancy,
    input int held
  );
  import "DPI-C" function void kn_perf_event(
    input int kind,
    input int seq,
    input int ctx
  );

  // Stage events, in the order of a packet's life
  localparam int EV_IN = 0;
  localparam int EV_RX = 1;
  localparam int EV_PARSED = 2;
  localparam int EV_READY = 3;
  localparam int EV_DISPATCH = 4;
  localparam int EV_RETIRE = 5;
  localparam int EV_RELEASE = 6;
  localparam int EV_OUT = 7;
  localparam int EV_DROP = 8;
  localparam int EV_HIT = 9;
  localparam int EV_MISS = 10;
  localparam int EV_RETIRED = 11;

  logic in_first;
  logic out_first;
  int   fex_held;

  // Track frame starts on both MAC streams and packets inside the parser
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_first  <= 1'b1;
      out_first <= 1'b1;
      fex_held  <= 0;
    end else begin
      if (s_mac_tvalid && s_mac_tready) in_first <= s_mac_tlast;
      if (m_mac_tvalid && m_mac_tready) out_first <= m_mac_tlast;
      fex_held <= fex_held + int'(rx_fex_valid && rx_fex_ready) -
          int'(fex_dsp_valid && fex_dsp_ready && !fex_dsp_reissue);
    end
  end

  // Report every cycle after reset
  always_ff @(posedge clk) begin
    if (rst_n) begin
      kn_perf_sample(0, CELLS - int'(pbuf_free_count), int'(rx_end_valid && !rx_good && !rx_drop_earlier));
      kn_perf_sample(1, fex_held, int'(rx_fex_valid && !rx_fex_ready));
      kn_perf_sample(2, CTXS - $countones(ctx_free), int'(rx_fex_valid && !dsp_fex_ctx_valid && ctx_free == '0));
      kn_perf_sample(3, int'(locks_used), int'(fex_dsp_valid && !fex_dsp_ready));
      kn_perf_sample(4, int'(fq_count), int'(dsp_fsc_valid && !dsp_fsc_ready));
      kn_perf_sample(5, $countones(slot_busy), int'(fsc_flk_miss_valid && !fsc_flk_miss_ready));
      kn_perf_sample(6, (1 << WB_W) - int'(wb_free), int'(fsc_flk_wr_valid && !fsc_flk_wr_ready));
      kn_perf_sample(7, int'(ready_count), int'(ready_count != '0 && !ready_pop));
      kn_perf_sample(8, int'(running_count), 0);
      kn_perf_sample(9, $countones(ord_slot_valid), int'(rx_in_flight == (SEQ_W + 1)'(1 << SEQ_W)));
      kn_perf_sample(10, int'(rx_in_flight), 0);
      kn_perf_sample(11, int'(ord_fmo_valid), int'(ord_fmo_valid && !ord_fmo_ready));

      if (s_mac_tvalid && s_mac_tready && in_first) kn_perf_event(EV_IN, 0, 0);
      if (rx_good) kn_perf_event(EV_RX, int'(rx_next_seq), 0);
      if (rx_end_valid && !rx_good) kn_perf_event(EV_DROP, 0, 0);
      if (fex_dsp_valid && fex_dsp_ready && !fex_dsp_reissue) begin
        kn_perf_event(EV_PARSED, int'(fex_dsp_desc[SEQ_LSB+:SEQ_W]), int'(fex_dsp_ctx));
      end
      if (ready_push) kn_perf_event(EV_READY, 0, int'(ready_push_ctx));
      if (ready_pop) kn_perf_event(EV_DISPATCH, 0, int'(ready_head));
      if (dsp_ord_valid) kn_perf_event(EV_RETIRE, int'(dsp_ord_seq), 0);
      if (ord_fmo_valid && ord_fmo_ready) kn_perf_event(EV_RELEASE, int'(ord_fmo_desc[SEQ_LSB+:SEQ_W]), 0);
      if (m_mac_tvalid && m_mac_tready && out_first) kn_perf_event(EV_OUT, 0, 0);
      if (cache_hit) kn_perf_event(EV_HIT, 0, 0);
      if (cache_miss) kn_perf_event(EV_MISS, 0, 0);
      if (retired != '0) kn_perf_event(EV_RETIRED, $countones(retired), 0);
    end
  end

endmodule

bind kn_top kn_sys_perf_probe #(
    .CELLS   (KN_CELLS),
    .CTXS    (KN_CTXS),
    .CTX_W   (KN_CTX_W),
    .SEQ_W   (KN_SEQ_W),
    .DESC_W  (KN_DESC_W),
    .SEQ_LSB (KN_DESC_SEQ_LSB),
    .CELL_W  (KN_CELL_IDX_W),
    .LOCK_W  (KN_LOCK_W),
    .THREAD_W(KN_THREAD_W),
    .SLOTS   (KN_READ_SLOTS)
) u_kn_sys_perf_probe (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .s_mac_tvalid      (s_mac_tvalid),
    .s_mac_tready      (s_mac_tready),
    .s_mac_tlast       (s_mac_tlast),
    .m_mac_tvalid      (m_mac_tvalid),
    .m_mac_tready      (m_mac_tready),
    .m_mac_tlast       (m_mac_tlast),
    .pbuf_free_count   (pbuf_free_count),
    .rx_end_valid      (u_rx.end_valid),
    .rx_good           (u_rx.good),
    .rx_drop_earlier   (u_rx.drop_any_earlier),
    .rx_next_seq       (u_rx.next_seq),
    .rx_in_flight      (u_rx.in_flight),
    .rx_fex_valid      (rx_fex_valid),
    .rx_fex_ready      (rx_fex_ready),
    .dsp_fex_ctx_valid (dsp_fex_ctx_valid),
    .fex_dsp_valid     (fex_dsp_valid),
    .fex_dsp_ready     (fex_dsp_ready),
    .fex_dsp_reissue   (fex_dsp_reissue),
    .fex_dsp_desc      (fex_dsp_desc),
    .fex_dsp_ctx       (fex_dsp_ctx),
    .ctx_free          (u_dsp.ctx_free),
    .locks_used        (u_dsp.locks_used),
    .dsp_fsc_valid     (dsp_fsc_valid),
    .dsp_fsc_ready     (dsp_fsc_ready),
    .fq_count          (u_fsc.fq_count),
    .fsc_flk_miss_valid(fsc_flk_miss_valid),
    .fsc_flk_miss_ready(fsc_flk_miss_ready),
    .slot_busy         (u_flk.slot_busy_q),
    .fsc_flk_wr_valid  (fsc_flk_wr_valid),
    .fsc_flk_wr_ready  (fsc_flk_wr_ready),
    .wb_free           (u_flk.wb_free),
    .ready_push        (u_dsp.ready_push),
    .ready_push_ctx    (u_dsp.ready_push_ctx),
    .ready_pop         (u_dsp.ready_pop),
    .ready_head        (u_dsp.ready_head),
    .ready_count       (u_dsp.ready_count),
    .running_count     (u_dsp.running_count),
    .dsp_ord_valid     (dsp_ord_valid),
    .dsp_ord_seq       (dsp_ord_seq),
    .ord_slot_valid    (u_ord.slot_valid),
    .retired           (cl_trace_valid),
    .cache_hit         (cnt_event[KN_CNT_CACHE_HITS]),
    .cache_miss        (cnt_event[KN_CNT_CACHE_MISSES]),
    .ord_fmo_valid     (ord_fmo_valid),
    .ord_fmo_ready     (ord_fmo_ready),
    .ord_fmo_desc      (ord_fmo_desc)
);
