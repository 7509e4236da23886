// Transmit
module kn_tx (
    clk,
    rst_n,
    fmo_tx_valid,
    fmo_tx_ready,
    fmo_tx_send,
    fmo_tx_free,
    fmo_tx_host,
    fmo_tx_tuser,
    fmo_tx_len,
    fmo_tx_head,
    fmo_tx_next,
    fmo_tx_cells,
    fmo_tx_uncorr,
    fmo_tx_seq,
    fmo_tx_shift,
    fmo_tx_data,
    fmo_tx_residue,
    fmo_tx_rd_valid,
    fmo_tx_rd_ready,
    fmo_tx_rd_cell,
    tx_fmo_rd_valid,
    tx_fmo_rd_data,
    tx_fmo_rd_next,
    tx_fmo_rd_uncorr,
    tx_pbuf_rd_valid,
    tx_pbuf_rd_ready,
    tx_pbuf_rd_cell,
    pbuf_tx_rd_valid,
    pbuf_tx_rd_data,
    pbuf_tx_rd_next,
    pbuf_tx_rd_uncorr,
    tx_pbuf_free_valid,
    tx_pbuf_free_ready,
    tx_pbuf_free_head,
    tx_pbuf_free_cells,
    m_mac_tvalid,
    m_mac_tready,
    m_mac_tdata,
    m_mac_tkeep,
    m_mac_tlast,
    m_mac_tuser,
    tx_hif_tvalid,
    tx_hif_tready,
    tx_hif_tdata,
    tx_hif_tkeep,
    tx_hif_tlast,
    tx_hif_tuser,
    tx_hif_tlen,
    tx_idle,
    cnt_event,
    tx_ev_valid,
    tx_ev_code,
    tx_ev_seq,
    tx_ev_addr,
    tx_ev_syndrome
);

  parameter integer PBUF_RD_LATENCY = 3;

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  `include "kn_ord_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_W = KN_CELL_W / 2;
  localparam integer BODY_DEPTH = 4;
  localparam integer BODY_COUNT_W = 3;
  localparam integer JOB_W = 1 + 1 + 1 + KN_TUSER_W + KN_LEN_W + KN_CELL_IDX_W + 8 + 2 + KN_SEQ_W + 2 +
      KN_CELL_W + 32;
  localparam integer FREE_W = KN_CELL_IDX_W + 8;

  input wire clk;
  input wire rst_n;
  input wire fmo_tx_valid;
  output wire fmo_tx_ready;
  input wire fmo_tx_send;
  input wire fmo_tx_free;
  input wire fmo_tx_host;
  input wire [KN_TUSER_W-1:0] fmo_tx_tuser;
  input wire [KN_LEN_W-1:0] fmo_tx_len;
  input wire [KN_CELL_IDX_W-1:0] fmo_tx_head;
  input wire [KN_CELL_IDX_W-1:0] fmo_tx_next;
  input wire [7:0] fmo_tx_cells;
  input wire [1:0] fmo_tx_uncorr;
  input wire [KN_SEQ_W-1:0] fmo_tx_seq;
  input wire [1:0] fmo_tx_shift;
  input wire [KN_CELL_W-1:0] fmo_tx_data;
  input wire [31:0] fmo_tx_residue;
  input wire fmo_tx_rd_valid;
  output wire fmo_tx_rd_ready;
  input wire [KN_CELL_IDX_W-1:0] fmo_tx_rd_cell;
  output wire tx_fmo_rd_valid;
  output wire [KN_CELL_W-1:0] tx_fmo_rd_data;
  output wire [KN_CELL_IDX_W-1:0] tx_fmo_rd_next;
  output wire [1:0] tx_fmo_rd_uncorr;
  output wire tx_pbuf_rd_valid;
  input wire tx_pbuf_rd_ready;
  output wire [KN_CELL_IDX_W-1:0] tx_pbuf_rd_cell;
  input wire pbuf_tx_rd_valid;
  input wire [KN_CELL_W-1:0] pbuf_tx_rd_data;
  input wire [KN_CELL_IDX_W-1:0] pbuf_tx_rd_next;
  input wire [1:0] pbuf_tx_rd_uncorr;
  output wire tx_pbuf_free_valid;
  input wire tx_pbuf_free_ready;
  output wire [KN_CELL_IDX_W-1:0] tx_pbuf_free_head;
  output wire [7:0] tx_pbuf_free_cells;
  output wire m_mac_tvalid;
  input wire m_mac_tready;
  output wire [KN_DATA_W-1:0] m_mac_tdata;
  output wire [KN_KEEP_W-1:0] m_mac_tkeep;
  output wire m_mac_tlast;
  output wire [KN_TUSER_W-1:0] m_mac_tuser;
  output wire tx_hif_tvalid;
  input wire tx_hif_tready;
  output wire [KN_DATA_W-1:0] tx_hif_tdata;
  output wire [KN_KEEP_W-1:0] tx_hif_tkeep;
  output wire tx_hif_tlast;
  output wire [KN_TUSER_W-1:0] tx_hif_tuser;
  output wire [KN_LEN_W-1:0] tx_hif_tlen;
  output reg tx_idle;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output wire tx_ev_valid;
  output wire [4:0] tx_ev_code;
  output wire [KN_SEQ_W-1:0] tx_ev_seq;
  output wire [31:0] tx_ev_addr;
  output wire [31:0] tx_ev_syndrome;

  // Body walk state
  reg walk_active;
  reg walk_wait;
  reg [7:0] walk_left;
  reg [KN_CELL_IDX_W-1:0] walk_cell;
  reg [BODY_COUNT_W-1:0] body_in_flight;
  reg fmo_refused;
  reg [PBUF_RD_LATENCY-1:0] tag_valid;
  reg [PBUF_RD_LATENCY-1:0] tag_body;
  reg [PBUF_RD_LATENCY-1:0] tag_next;
  wire [BODY_COUNT_W-1:0] body_held;
  wire job_in_ready;
  wire punt_len_in_ready;

  // Take jobs while no body walk is open
  wire accept = fmo_tx_valid & fmo_tx_ready;
  wire [7:0] body_cells = fmo_tx_send ? fmo_tx_cells - 8'd1 : 8'd0;

  assign fmo_tx_ready = ~walk_active & job_in_ready & punt_len_in_ready;

  // Route the read answers by the tag of their request
  wire answer_body = tag_body[PBUF_RD_LATENCY-1];
  wire next_arriving = pbuf_tx_rd_valid & tag_next[PBUF_RD_LATENCY-1];
  wire body_answer = pbuf_tx_rd_valid & answer_body;

  assign tx_fmo_rd_valid  = pbuf_tx_rd_valid & ~answer_body;
  assign tx_fmo_rd_data   = pbuf_tx_rd_data;
  assign tx_fmo_rd_next   = pbuf_tx_rd_next;
  assign tx_fmo_rd_uncorr = pbuf_tx_rd_uncorr;

  // Request body cells with room reserved for their answers
  // The next pointer is forwarded straight from the answer, so a chain step costs one read latency.
  wire body_credit = body_held + body_in_flight < 3'd4;
  wire body_request = walk_active & (~walk_wait | next_arriving) & body_credit;
  wire [KN_CELL_IDX_W-1:0] body_cell = walk_wait ? pbuf_tx_rd_next : walk_cell;

  // Keep a refused header read in place so that the request holds
  wire select_body = body_request & ~fmo_refused;
  wire read_fire = tx_pbuf_rd_valid & tx_pbuf_rd_ready;
  wire body_fire = select_body & tx_pbuf_rd_ready;

  assign tx_pbuf_rd_valid = select_body | fmo_tx_rd_valid;
  assign tx_pbuf_rd_cell  = select_body ? body_cell : fmo_tx_rd_cell;
  assign fmo_tx_rd_ready  = tx_pbuf_rd_ready & ~select_body;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_wait <= 1'b0;
      walk_left <= 8'd0;
      walk_cell <= {KN_CELL_IDX_W{1'b0}};
      fmo_refused <= 1'b0;
      tag_valid <= {PBUF_RD_LATENCY{1'b0}};
      tag_body <= {PBUF_RD_LATENCY{1'b0}};
      tag_next <= {PBUF_RD_LATENCY{1'b0}};
      body_in_flight <= {BODY_COUNT_W{1'b0}};
    end else begin
      if (accept) begin
        walk_active <= body_cells != 8'd0;
        walk_wait   <= 1'b0;
        walk_left   <= body_cells;
        walk_cell   <= fmo_tx_next;
      end else begin
        if (next_arriving) begin
          walk_cell <= pbuf_tx_rd_next;
          walk_wait <= 1'b0;
        end
        if (body_fire) begin
          walk_left   <= walk_left - 8'd1;
          walk_wait   <= walk_left != 8'd1;
          walk_active <= walk_left != 8'd1;
        end
      end
      fmo_refused <= fmo_tx_rd_valid & ~select_body & ~tx_pbuf_rd_ready;
      tag_valid <= {tag_valid[PBUF_RD_LATENCY-2:0], read_fire};
      tag_body <= {tag_body[PBUF_RD_LATENCY-2:0], body_fire};
      tag_next <= {tag_next[PBUF_RD_LATENCY-2:0], body_fire & (walk_left != 8'd1)};
      if (body_fire != body_answer) begin
        body_in_flight <= body_fire ? body_in_flight + 1'b1 : body_in_flight - 1'b1;
      end
    end
  end

  // Queue jobs for the streamer
  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job;
  wire [1:0] job_count;

  kn_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (2),
      .USE_RAM(0)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(job_in_ready),
      .in_data({
        fmo_tx_send,
        fmo_tx_free,
        fmo_tx_host,
        fmo_tx_tuser,
        fmo_tx_len,
        fmo_tx_head,
        fmo_tx_cells,
        fmo_tx_uncorr,
        fmo_tx_seq,
        fmo_tx_shift,
        fmo_tx_data,
        fmo_tx_residue
      }),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job),
      .count(job_count)
  );

  wire job_send;
  wire job_free;
  wire job_host;
  wire [KN_TUSER_W-1:0] job_tuser;
  wire [KN_LEN_W-1:0] job_len;
  wire [KN_CELL_IDX_W-1:0] job_head;
  wire [7:0] job_cells;
  wire [1:0] job_uncorr;
  wire [KN_SEQ_W-1:0] job_seq;
  wire [1:0] job_shift;
  wire [KN_CELL_W-1:0] job_data;
  wire [31:0] job_residue;

  assign {
    job_send,
    job_free,
    job_host,
    job_tuser,
    job_len,
    job_head,
    job_cells,
    job_uncorr,
    job_seq,
    job_shift,
    job_data,
    job_residue
  } = job;

  // Queue body cells in two half-width FIFOs
  wire body_valid;
  wire body_high_valid;
  wire body_ready;
  wire [HALF_W:0] body_low;
  wire [HALF_W:0] body_high;
  wire [BODY_COUNT_W-1:0] body_high_count;
  wire body_low_in_ready;
  wire body_high_in_ready;

  kn_fifo #(
      .WIDTH  (HALF_W + 1),
      .DEPTH  (BODY_DEPTH),
      .USE_RAM(0)
  ) u_body_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (body_answer),
      .in_ready (body_low_in_ready),
      .in_data  ({pbuf_tx_rd_uncorr[0], pbuf_tx_rd_data[0+:HALF_W]}),
      .out_valid(body_valid),
      .out_ready(body_ready),
      .out_data (body_low),
      .count    (body_held)
  );

  kn_fifo #(
      .WIDTH  (HALF_W + 1),
      .DEPTH  (BODY_DEPTH),
      .USE_RAM(0)
  ) u_body_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (body_answer),
      .in_ready (body_high_in_ready),
      .in_data  ({pbuf_tx_rd_uncorr[1], pbuf_tx_rd_data[HALF_W+:HALF_W]}),
      .out_valid(body_high_valid),
      .out_ready(body_ready),
      .out_data (body_high),
      .count    (body_high_count)
  );

  // Stream the frames
  wire free_valid;
  wire free_ready;
  wire [KN_CELL_IDX_W-1:0] free_head;
  wire [7:0] free_cells;
  wire stream_idle;

  kn_tx_stream u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_send     (job_send),
      .job_free     (job_free),
      .job_host     (job_host),
      .job_tuser    (job_tuser),
      .job_len      (job_len),
      .job_head     (job_head),
      .job_cells    (job_cells),
      .job_uncorr   (job_uncorr),
      .job_seq      (job_seq),
      .job_shift    (job_shift),
      .job_data     (job_data),
      .job_residue  (job_residue),
      .body_valid   (body_valid),
      .body_ready   (body_ready),
      .body_data    ({body_high[0+:HALF_W], body_low[0+:HALF_W]}),
      .body_uncorr  ({body_high[HALF_W], body_low[HALF_W]}),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_head    (free_head),
      .free_cells   (free_cells),
      .m_mac_tvalid (m_mac_tvalid),
      .m_mac_tready (m_mac_tready),
      .m_mac_tdata  (m_mac_tdata),
      .m_mac_tkeep  (m_mac_tkeep),
      .m_mac_tlast  (m_mac_tlast),
      .m_mac_tuser  (m_mac_tuser),
      .tx_hif_tvalid(tx_hif_tvalid),
      .tx_hif_tready(tx_hif_tready),
      .tx_hif_tdata (tx_hif_tdata),
      .tx_hif_tkeep (tx_hif_tkeep),
      .tx_hif_tlast (tx_hif_tlast),
      .tx_hif_tuser (tx_hif_tuser),
      .stream_idle  (stream_idle),
      .cnt_event    (cnt_event),
      .ev_valid     (tx_ev_valid),
      .ev_seq       (tx_ev_seq),
      .ev_addr      (tx_ev_addr),
      .ev_syndrome  (tx_ev_syndrome)
  );

  assign tx_ev_code = KN_EV_TX_ABORT;

  // Free frames through a small queue
  // The streamer offers a free only when it can finish the job, so the queue keeps the
  // free port's valid independent of its ready.
  wire [FREE_W-1:0] free_out;
  wire [2:0] free_count;

  kn_fifo #(
      .WIDTH  (FREE_W),
      .DEPTH  (4),
      .USE_RAM(0)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  ({free_cells, free_head}),
      .out_valid(tx_pbuf_free_valid),
      .out_ready(tx_pbuf_free_ready),
      .out_data (free_out),
      .count    (free_count)
  );

  assign {tx_pbuf_free_cells, tx_pbuf_free_head} = free_out;

  // Queue the length of every punt frame until its last beat leaves
  // A job can sit in the job queue, the streamer and the beat register at once, so four entries
  // never refuse a job. The host queue admits a frame at its first beat by this length.
  wire punt_push = accept & fmo_tx_send & fmo_tx_host;
  wire punt_pop = tx_hif_tvalid & tx_hif_tready & tx_hif_tlast;
  wire [KN_LEN_W-1:0] punt_len = (fmo_tx_shift == KN_SHIFT_INSERT) ? fmo_tx_len + 14'd4 :
      (fmo_tx_shift == KN_SHIFT_REMOVE) ? fmo_tx_len - 14'd4 : fmo_tx_len;
  wire punt_len_valid;
  wire [2:0] punt_len_count;

  kn_fifo #(
      .WIDTH  (KN_LEN_W),
      .DEPTH  (4),
      .USE_RAM(0)
  ) u_punt_len (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (punt_push),
      .in_ready (punt_len_in_ready),
      .in_data  (punt_len),
      .out_valid(punt_len_valid),
      .out_ready(punt_pop),
      .out_data (tx_hif_tlen),
      .count    (punt_len_count)
  );

  // Report an empty transmit path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_idle <= 1'b1;
    end else begin
      tx_idle <= stream_idle & ~walk_active & (job_count == 2'd0) & (tag_valid == {PBUF_RD_LATENCY{1'b0}}) &
          (free_count == 3'd0) & ~fmo_tx_valid;
    end
  end

  wire unused_ok = ^{
    body_high_valid, body_high_count, body_low_in_ready, body_high_in_ready, punt_len_valid, punt_len_count
  };

endmodule
