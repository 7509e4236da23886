// Flow lookup
module kn_flk (
    clk,
    rst_n,
    cfg_bucket_base,
    cfg_entry_base,
    cfg_bucket_log2,
    cfg_auto_insert,
    cfg_table_init_start,
    cfg_seed,
    flk_init_busy,
    flk_idle,
    fsc_flk_miss_valid,
    fsc_flk_miss_ready,
    fsc_flk_miss_ctx,
    fsc_flk_miss_hash,
    fsc_flk_miss_key,
    fsc_flk_miss_syn,
    fsc_flk_miss_age,
    fsc_flk_miss_stamp,
    fsc_flk_miss_seq,
    fsc_flk_wr_valid,
    fsc_flk_wr_ready,
    fsc_flk_wr_kind,
    fsc_flk_wr_ctx,
    fsc_flk_wr_entry,
    fsc_flk_wr_hash,
    fsc_flk_wr_line,
    flk_fsc_fill_valid,
    flk_fsc_fill_ready,
    flk_fsc_fill_ctx,
    flk_fsc_fill_status,
    flk_fsc_fill_entry,
    flk_fsc_fill_hash,
    flk_fsc_fill_line,
    flk_fsc_ins_valid,
    flk_fsc_ins_ready,
    flk_fsc_ins_ctx,
    flk_fsc_ins_ok,
    flk_fsc_ins_entry,
    flk_fsc_poison_done,
    age_flk_rd_valid,
    age_flk_rd_ready,
    age_flk_rd_kind,
    age_flk_rd_index,
    flk_age_rd_valid,
    flk_age_rd_ready,
    flk_age_rd_line,
    flk_age_rd_error,
    flk_free_slots,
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
    cnt_event,
    ev_valid,
    ev_code,
    ev_addr,
    ev_syndrome,
    ev_seq
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam FREE_SLOTS_W = KN_AXI_ID_W + 1;
  localparam BUCKET_LOG2_W = 5;
  localparam WR_KIND_W = 2;
  localparam AXI_LEN_W = 8;
  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_RESP_W = 2;
  localparam EV_CODE_W = 5;
  localparam EV_WORD_W = 32;

  input wire clk;
  input wire rst_n;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_bucket_base;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_entry_base;
  input wire [BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  input wire cfg_auto_insert;
  input wire cfg_table_init_start;
  input wire [KN_HASH_W-1:0] cfg_seed;
  output wire flk_init_busy;
  output wire flk_idle;
  input wire fsc_flk_miss_valid;
  output wire fsc_flk_miss_ready;
  input wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  input wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  input wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  input wire fsc_flk_miss_syn;
  input wire fsc_flk_miss_age;
  input wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  input wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;
  input wire fsc_flk_wr_valid;
  output wire fsc_flk_wr_ready;
  input wire [WR_KIND_W-1:0] fsc_flk_wr_kind;
  input wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  input wire [FS_ENTRY_W-1:0] fsc_flk_wr_entry;
  input wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  input wire [KN_LINE_W-1:0] fsc_flk_wr_line;
  output wire flk_fsc_fill_valid;
  input wire flk_fsc_fill_ready;
  output wire [KN_CTX_W-1:0] flk_fsc_fill_ctx;
  output wire [KN_STATUS_W-1:0] flk_fsc_fill_status;
  output wire [FS_ENTRY_W-1:0] flk_fsc_fill_entry;
  output wire [KN_HASH_W-1:0] flk_fsc_fill_hash;
  output wire [KN_LINE_W-1:0] flk_fsc_fill_line;
  output wire flk_fsc_ins_valid;
  input wire flk_fsc_ins_ready;
  output wire [KN_CTX_W-1:0] flk_fsc_ins_ctx;
  output wire flk_fsc_ins_ok;
  output wire [FS_ENTRY_W-1:0] flk_fsc_ins_entry;
  output wire flk_fsc_poison_done;
  input wire age_flk_rd_valid;
  output wire age_flk_rd_ready;
  input wire age_flk_rd_kind;
  input wire [FS_ENTRY_W-1:0] age_flk_rd_index;
  output wire flk_age_rd_valid;
  input wire flk_age_rd_ready;
  output wire [KN_LINE_W-1:0] flk_age_rd_line;
  output wire flk_age_rd_error;
  output wire [FREE_SLOTS_W-1:0] flk_free_slots;
  output wire [KN_AXI_ID_W-1:0] m_axi_awid;
  output wire [KN_DRAM_ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KN_LINE_W-1:0] m_axi_wdata;
  output wire [KN_LINE_W/8-1:0] m_axi_wstrb;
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
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output reg ev_valid;
  output reg [EV_CODE_W-1:0] ev_code;
  output reg [EV_WORD_W-1:0] ev_addr;
  output reg [EV_WORD_W-1:0] ev_syndrome;
  output reg [KN_SEQ_W-1:0] ev_seq;

  localparam ADDR_W = KN_DRAM_ADDR_W - 6;
  localparam SLOT_W = KN_AXI_ID_W;
  localparam WB_INDEX_W = $clog2(KN_WBUF_ENTRIES);
  localparam WB_INTAKE_ROOM = 8;
  localparam CLAIMS = 4;
  localparam MARKS = 1024;
  localparam MARK_W = 10;
  localparam LOOKUP_LIMIT = KN_READ_SLOTS - 12;
  localparam CLAIM_W = 2;
  localparam BUCKET_W = KN_BUCKET_LOG2_MAX;
  localparam ROW_W = KN_HASH_W + KN_LINE_W;
  localparam CTX_ROW_W = KN_SEQ_W + ROW_W;
  localparam CTX_ROW_LOW_W = 320;
  localparam FILL_W = KN_CTX_W + KN_STATUS_W + FS_ENTRY_W + KN_HASH_W + KN_LINE_W;
  localparam INS_W = KN_CTX_W + 1 + FS_ENTRY_W;
  localparam ID_W = KN_CTX_W + 1;
  localparam [ID_W-1:0] POISON_ID = KN_CTXS[ID_W-1:0];
  localparam AGES = 8;
  localparam AGE_W = 3;
  localparam [ID_W-1:0] AGE_ID_BASE = KN_CTXS[ID_W-1:0] + AGES[ID_W-1:0];
  localparam AGE_ANSWER_W = KN_LINE_W + 1;
  localparam ENTRY_REQ_W = ID_W + FS_ENTRY_W;
  localparam BUCKET_REQ_W = ID_W + BUCKET_W;
  localparam REQ_W = ID_W + 1 + FS_ENTRY_W;
  localparam REQ_DEPTH = KN_READ_SLOTS;
  localparam REQ_PTR_W = $clog2(REQ_DEPTH);
  localparam [1:0] KIND_LINE = 2'd0;
  localparam [1:0] KIND_SLOT = 2'd1;
  localparam [1:0] KIND_ZERO = 2'd2;


  reg active_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Single-beat transfers
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;

  // Register the table configuration, which software changes only while the block is drained
  reg [ADDR_W-1:0] bucket_base_q;
  reg [ADDR_W-1:0] entry_base_q;
  reg [ADDR_W-4:0] entry_next_base_q;
  reg [BUCKET_W-1:0] bucket_mask_q;
  reg auto_insert_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_base_q <= {ADDR_W{1'b0}};
      entry_base_q  <= {ADDR_W{1'b0}};
      entry_next_base_q <= {{(ADDR_W - 4) {1'b0}}, 1'b1};
      bucket_mask_q   <= {BUCKET_W{1'b0}};
      auto_insert_q <= 1'b0;
    end else begin
      bucket_base_q <= cfg_bucket_base[KN_DRAM_ADDR_W-1:6];
      entry_base_q  <= cfg_entry_base[KN_DRAM_ADDR_W-1:6];
      entry_next_base_q <= cfg_entry_base[KN_DRAM_ADDR_W-1:9] + 1'b1;
      bucket_mask_q   <= ~({BUCKET_W{1'b1}} << cfg_bucket_log2);
      auto_insert_q <= cfg_auto_insert;
    end
  end

  // Lookups in flight
  reg [7:0] lookups_q;
  wire lookup_end;

  // Claims whose slot word is not in the write buffer yet
  wire [CLAIMS-1:0] claim_valid_q;
  wire [7:0] claim_patch_valid;
  wire [8*KN_SIG_W-1:0] claim_patch_sig;
  wire [7:0] claimed_mask;
  wire ready_found;
  wire [BUCKET_W-1:0] ready_bucket;
  wire [2:0] ready_slot;
  wire [KN_SIG_W-1:0] ready_sig;

  // Final return stage
  wire r2_valid_q;
  wire [ID_W-1:0] r2_ctx_q;
  wire r2_error_q;
  wire r2_flagged_q;
  wire [KN_LINE_W-1:0] r2_line_q;
  wire [KN_HASH_W-1:0] r2_hash_q;
  wire [BUCKET_W-1:0] r2_bucket_index_q;
  wire [KN_SEQ_W-1:0] r2_seq_q;
  wire [ADDR_W-1:0] r2_addr_q;
  wire r2_found;
  wire r2_insert;
  wire r2_auto_insert;
  wire r2_claim;
  wire r2_overwrite;
  wire r2_full;
  wire [2:0] claim_slot;
  wire [FS_ENTRY_W-1:0] r2_current_entry;
  wire [FS_ENTRY_W-1:0] r2_claim_entry;
  wire poison_end;
  wire poison_line_push;
  wire [CLAIM_W:0] claims_free;

  // Write buffer
  reg wb_push;
  reg [1:0] wb_push_kind;
  reg [ADDR_W-1:0] wb_push_addr;
  reg [2:0] wb_push_slot;
  reg [63:0] wb_push_word;
  reg [KN_LINE_W-1:0] wb_push_data;
  reg wb_push_claim;
  reg wb_push_flags;
  reg wb_push_cover;
  wire wb_kill;
  wire [ADDR_W-1:0] wb_kill_addr;
  wire wb_flag_valid;
  wire [WB_INDEX_W-1:0] wb_flag_index;
  wire [ADDR_W-1:0] wb_flag_addr;
  wire wb_flag_drop;
  wire [WB_INDEX_W-1:0] flags_cover_index;
  wire flags_busy;
  wire [2:0] flags_slot;
  wire [BUCKET_W-1:0] fix_bucket;
  wire [BUCKET_W-1:0] flag_bucket;
  wire [7:0] flags_byte;
  wire flags_cover;
  wire [KN_WBUF_ENTRIES-1:0] wb_superseded;
  wire [7:0] patch_flags;
  wire [8*8-1:0] patch_flag_byte;
  wire [WB_INDEX_W:0] wb_free;
  wire wb_empty;
  wire wb_pending;
  wire [ADDR_W-1:0] patch_addr;
  wire [7:0] patch_valid;
  wire [8*64-1:0] patch_word;
  wire [7:0] held_mask;
  wire [ADDR_W-1:0] serve_addr;
  wire serve_hit;
  wire [WB_INDEX_W-1:0] serve_index;
  wire serve_error;
  wire serve_request;
  wire serve_read;
  wire [KN_LINE_W-1:0] serve_data;
  wire read_issue;
  wire [SLOT_W-1:0] read_issue_slot;
  wire [ADDR_W-1:0] read_issue_addr;
  wire read_return;
  wire [SLOT_W-1:0] read_return_slot;
  wire [ADDR_W-1:0] return_addr;
  wire done_valid;
  wire done_error;
  wire [ADDR_W-1:0] done_addr;

  kn_flk_wbuf #(
      .ENTRIES(KN_WBUF_ENTRIES),
      .INDEX_W(WB_INDEX_W),
      .SLOTS  (KN_READ_SLOTS),
      .SLOT_W (SLOT_W),
      .ADDR_W (ADDR_W),
      .LINE_W (KN_LINE_W),
      .WORD_W (KN_SLOT_W)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (wb_push),
      .push_kind       (wb_push_kind),
      .push_addr       (wb_push_addr),
      .push_slot       (wb_push_slot),
      .push_word       (wb_push_word),
      .push_data       (wb_push_data),
      .push_claim      (wb_push_claim),
      .push_flags      (wb_push_flags),
      .push_cover      (wb_push_cover),
      .push_cover_index(flags_cover_index),
      .kill            (wb_kill),
      .kill_addr       (wb_kill_addr),
      .flag_valid      (wb_flag_valid),
      .flag_index      (wb_flag_index),
      .flag_addr       (wb_flag_addr),
      .flag_drop       (wb_flag_drop),
      .flag_drop_index (flags_cover_index),
      .superseded      (wb_superseded),
      .free_count      (wb_free),
      .empty           (wb_empty),
      .pending         (wb_pending),
      .patch_addr      (patch_addr),
      .patch_valid     (patch_valid),
      .patch_word      (patch_word),
      .patch_flags     (patch_flags),
      .patch_flag_byte (patch_flag_byte),
      .held_mask       (held_mask),
      .serve_addr      (serve_addr),
      .serve_hit       (serve_hit),
      .serve_index     (serve_index),
      .serve_error     (serve_error),
      .serve_request   (serve_request),
      .serve_read      (serve_read),
      .serve_data      (serve_data),
      .read_issue      (read_issue),
      .read_issue_slot (read_issue_slot),
      .read_issue_addr (read_issue_addr),
      .read_return     (read_return),
      .read_return_slot(read_return_slot),
      .return_addr     (return_addr),
      .done_valid      (done_valid),
      .done_error      (done_error),
      .done_addr       (done_addr),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bresp     (m_axi_bresp)
  );

  // Every write uses one ID, so writes to a line complete in issue order
  assign m_axi_awid = {KN_AXI_ID_W{1'b0}};

  // Queues between the stages
  wire fill_push;
  wire [FILL_W-1:0] fill_push_data;
  wire fill_in_ready;
  wire [3:0] fill_count;
  wire [FILL_W-1:0] fill_out_data;
  wire ins_push;
  wire [INS_W-1:0] ins_push_data;
  wire ins_in_ready;
  wire [2:0] ins_count;
  wire [INS_W-1:0] ins_out_data;
  wire entry_push;
  wire [ENTRY_REQ_W-1:0] entry_push_data;
  wire entry_in_ready;
  wire req_push;
  wire [REQ_W-1:0] req_push_data;
  wire req_out_valid;
  wire req_pop;
  wire [REQ_W-1:0] req_out_data;
  wire bucket_push;
  wire [BUCKET_REQ_W-1:0] bucket_push_data;
  wire bucket_in_ready;
  wire [2:0] bucket_count;
  wire bucket_out_valid;
  wire bucket_pop;
  wire [BUCKET_REQ_W-1:0] bucket_out_data;

  // The fill queue is over 4,096 bits, so its rows sit in a RAM
  kn_fifo #(
      .WIDTH  (FILL_W),
      .DEPTH  (8),
      .USE_RAM(1)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_push),
      .in_ready (fill_in_ready),
      .in_data  (fill_push_data),
      .out_valid(flk_fsc_fill_valid),
      .out_ready(flk_fsc_fill_ready),
      .out_data (fill_out_data),
      .count    (fill_count)
  );

  assign {flk_fsc_fill_ctx, flk_fsc_fill_status, flk_fsc_fill_entry, flk_fsc_fill_hash,
          flk_fsc_fill_line} = fill_out_data;

  kn_fifo #(
      .WIDTH  (INS_W),
      .DEPTH  (4),
      .USE_RAM(0)
  ) u_insert_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ins_push),
      .in_ready (ins_in_ready),
      .in_data  (ins_push_data),
      .out_valid(flk_fsc_ins_valid),
      .out_ready(flk_fsc_ins_ready),
      .out_data (ins_out_data),
      .count    (ins_count)
  );

  assign {flk_fsc_ins_ctx, flk_fsc_ins_ok, flk_fsc_ins_entry} = ins_out_data;

  // Return request queue, entry reads and bucket re-reads
  // A lookup has at most one read request at a time, and at most 117 lookups are in flight, so a
  // row per read slot leaves room for the request of every read that can return. The tail row is
  // free unless the queue is full, so it is written in every cycle and the late push decision
  // reaches only the pointer and the count.
  reg [REQ_W-1:0] req_rows[0:REQ_DEPTH-1];
  reg [REQ_PTR_W-1:0] req_wr_ptr_q;
  reg [REQ_PTR_W-1:0] req_rd_ptr_q;
  reg [REQ_PTR_W:0] req_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wr_ptr_q <= {REQ_PTR_W{1'b0}};
      req_rd_ptr_q <= {REQ_PTR_W{1'b0}};
      req_count_q  <= {(REQ_PTR_W + 1) {1'b0}};
    end else begin
      if (req_push) begin
        req_wr_ptr_q <= req_wr_ptr_q + 1'b1;
      end
      if (req_pop) begin
        req_rd_ptr_q <= req_rd_ptr_q + 1'b1;
      end
      if (req_push != req_pop) begin
        req_count_q <= req_push ? req_count_q + 1'b1 : req_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    req_rows[req_wr_ptr_q] <= req_push_data;
  end

  assign entry_in_ready = req_count_q != REQ_DEPTH[REQ_PTR_W:0];
  assign req_out_valid = req_count_q != {(REQ_PTR_W + 1) {1'b0}};
  assign req_out_data = req_rows[req_rd_ptr_q];

  // Bucket reads of new lookups
  kn_fifo #(
      .WIDTH  (BUCKET_REQ_W),
      .DEPTH  (4),
      .USE_RAM(0)
  ) u_bucket_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bucket_push),
      .in_ready (bucket_in_ready),
      .in_data  (bucket_push_data),
      .out_valid(bucket_out_valid),
      .out_ready(bucket_pop),
      .out_data (bucket_out_data),
      .count    (bucket_count)
  );

  // Context rows, written at intake and read at every return
  // Give the rows a read port of their own, so that intake never waits for a return and
  // m_axi_rid reaches only the read address. The ports never meet on one row, because a context
  // is either being taken in or has a lookup in flight.
  wire ctx_write;
  wire [KN_CTX_W-1:0] ctx_write_index;
  wire [CTX_ROW_W-1:0] ctx_write_row;
  wire ctx_read;
  wire [KN_CTX_W-1:0] ctx_read_index;
  wire ctx_read_high;
  wire [KN_CTX_W-1:0] ctx_read_index_high;
  wire [CTX_ROW_W-1:0] ctx_row;

  // Write the row a cycle after intake, so that the intake handshake never drives the address
  // and enable nets of every RAM tile. The first return of a lookup comes several cycles later.
  // The row registers load in every cycle, because the taken row is known from the write
  // channel's valid alone.
  reg row_write_q;
  reg [KN_CTX_W-1:0] row_write_index_q;
  reg [CTX_ROW_W-1:0] row_write_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_q <= 1'b0;
    end else begin
      row_write_q <= ctx_write;
    end
  end

  always @(posedge clk) begin
    row_write_index_q <= ctx_write_index;
    row_write_data_q  <= ctx_write_row;
  end

  // Split the rows into two RAMs of whole tiles, so that each read address net drives half the
  // tiles
  kn_ram_1r1w #(
      .WIDTH(CTX_ROW_LOW_W),
      .DEPTH(KN_CTXS)
  ) u_ctx_rows_low (
      .clk    (clk),
      .wr_en  (row_write_q),
      .wr_addr(row_write_index_q),
      .wr_data(row_write_data_q[CTX_ROW_LOW_W-1:0]),
      .rd_en  (ctx_read),
      .rd_addr(ctx_read_index),
      .rd_data(ctx_row[CTX_ROW_LOW_W-1:0])
  );

  kn_ram_1r1w #(
      .WIDTH(CTX_ROW_W - CTX_ROW_LOW_W),
      .DEPTH(KN_CTXS)
  ) u_ctx_rows_high (
      .clk    (clk),
      .wr_en  (row_write_q),
      .wr_addr(row_write_index_q),
      .wr_data(row_write_data_q[CTX_ROW_W-1:CTX_ROW_LOW_W]),
      .rd_en  (ctx_read_high),
      .rd_addr(ctx_read_index_high),
      .rd_data(ctx_row[CTX_ROW_W-1:CTX_ROW_LOW_W])
  );

  // Table initialization
  reg init_busy_q;
  reg init_walk_q;
  reg [BUCKET_W:0] init_index_q;
  wire init_push;
  assign flk_init_busy = init_busy_q;

  // Intake of the write channel, then misses
  wire r2_bucket_push;
  wire r2_wb_push;
  wire claim_push;
  wire r0_take;
  reg poison_start_q;
  wire poison_busy;
  reg [ROW_W-1:0] poison_row_q;
  wire wr_is_insert = fsc_flk_wr_kind == FS_WR_INSERT;
  wire wr_is_delete = fsc_flk_wr_kind == FS_WR_DELETE;
  wire wr_is_poison = fsc_flk_wr_kind == FS_WR_POISON;
  wire lookup_room = lookups_q < LOOKUP_LIMIT[7:0];
  wire r2_poison_id = r2_ctx_q == POISON_ID;
  wire intake_open = active_q && !init_busy_q && !poison_start_q &&
      !(r2_valid_q && r2_poison_id);
  wire fix_pending;
  wire flags_want;
  // Keep a push of the decide stage, which is decided late, apart from the push choice and its
  // wide load, and let it refuse only a line or a delete. A found poison write needs no term here,
  // because intake is closed while the decide stage holds it.
  wire r2_push_late = r2_claim || r2_overwrite;
  wire wb_open = !ready_found && !fix_pending && !flags_want && wb_free > WB_INTAKE_ROOM[WB_INDEX_W:0] &&
      !r2_push_late;

  // Form the readiness of each write kind without the kind
  wire line_ready = intake_open && wb_open;
  wire insert_ready = intake_open && bucket_in_ready && lookup_room && !fix_pending;
  wire poison_ready = intake_open && !poison_busy && lookup_room && !fix_pending;
  wire miss_open = intake_open && bucket_in_ready && lookup_room;

  // Drive the ready ports from a module of their own, and take transfers with a copy of its
  // select, so that no internal load sits on the port paths
  kn_flk_ready u_ready (
      .wr_valid    (fsc_flk_wr_valid),
      .wr_kind     (fsc_flk_wr_kind),
      .line_ready  (line_ready),
      .insert_ready(insert_ready),
      .poison_ready(poison_ready),
      .miss_open   (miss_open),
      .wr_ready    (fsc_flk_wr_ready),
      .miss_ready  (fsc_flk_miss_ready)
  );

  reg wr_room;

  always @(*) begin
    case (fsc_flk_wr_kind)
      FS_WR_INSERT: wr_room = insert_ready;
      FS_WR_POISON: wr_room = poison_ready;
      default: wr_room = line_ready;
    endcase
  end

  wire wr_take = fsc_flk_wr_valid && wr_room;
  wire miss_take = fsc_flk_miss_valid && miss_open && !fsc_flk_wr_valid;

  // Hash the key of a poison write, then look it up like a miss under its own lookup slot
  wire poison_take = wr_take && wr_is_poison;
  wire [KN_HASH_W-1:0] poison_hash;
  reg [1:0] poison_hashing_q;
  wire poison_push;

  kn_fex_hash u_poison_hash (
      .clk (clk),
      .key (fsc_flk_wr_line[KN_KEY_W-1:0]),
      .seed(cfg_seed),
      .hash(poison_hash)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_hashing_q <= 2'd0;
      poison_start_q   <= 1'b0;
    end else begin
      poison_hashing_q <= {poison_hashing_q[0], poison_take};
      if (poison_hashing_q[1]) begin
        poison_start_q <= 1'b1;
      end else if (poison_push) begin
        poison_start_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (poison_take) begin
      poison_row_q[KN_LINE_W-1:0] <= fsc_flk_wr_line;
    end
    if (poison_hashing_q[1]) begin
      poison_row_q[KN_LINE_W+:KN_HASH_W] <= poison_hash;
    end
  end
  wire [KN_LINE_W-1:0] miss_line;

  assign miss_line[KN_KEY_W-1:0] = fsc_flk_miss_key;
  assign miss_line[FS_HW_LSB+:32] = 32'd1 << KN_HW_VALID;
  assign miss_line[FS_STAMP_LSB+:KN_STAMP_W] = fsc_flk_miss_stamp;
  assign miss_line[KN_LINE_W-1:FS_STAMP_LSB+KN_STAMP_W] = {(KN_LINE_W - FS_STAMP_LSB - KN_STAMP_W) {1'b0}};

  assign ctx_write = (wr_take && wr_is_insert) || miss_take;
  // Select the taken fields by the write channel's valid, because a miss is taken only without
  // a waiting write
  assign ctx_write_index = fsc_flk_wr_valid ? fsc_flk_wr_ctx : fsc_flk_miss_ctx;
  assign ctx_write_row = fsc_flk_wr_valid ? {{KN_SEQ_W{1'b0}}, fsc_flk_wr_hash, fsc_flk_wr_line} :
      {fsc_flk_miss_seq, fsc_flk_miss_hash, miss_line};
  wire [KN_HASH_W-1:0] intake_hash = fsc_flk_wr_valid ? fsc_flk_wr_hash : fsc_flk_miss_hash;
  wire intake_bucket_push = ctx_write;
  wire [ID_W-1:0] ctx_write_id = {1'b0, ctx_write_index};

  // Limit the lookups in flight below the read slots. Each lookup holds at most one slot, so an
  // entry read always finds a free slot and the return pipeline can never wait for one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups_q <= 8'd0;
    end else if ((ctx_write || poison_push) && !lookup_end) begin
      lookups_q <= lookups_q + 8'd1;
    end else if (lookup_end && !ctx_write && !poison_push) begin
      lookups_q <= lookups_q - 8'd1;
    end
  end

  // Read requests, return requests first
  reg p_valid_q;
  reg [ID_W-1:0] p_ctx_q;
  reg p_bucket_q;
  reg [ADDR_W-1:0] p_addr_q;
  wire p_leave;
  wire p_load = !p_valid_q || p_leave;
  assign req_pop    = p_load && req_out_valid;
  assign bucket_pop = p_load && !req_out_valid && bucket_out_valid;
  wire [ID_W-1:0] req_ctx = req_out_data[FS_ENTRY_W+1+:ID_W];
  wire req_bucket = req_out_data[FS_ENTRY_W];
  wire [ADDR_W-1:0] req_bucket_addr = bucket_base_q +
      {{(ADDR_W - BUCKET_W) {1'b0}}, req_out_data[BUCKET_W-1:0]};
  wire [ADDR_W-1:0] req_entry_addr = entry_base_q +
      {{(ADDR_W - FS_ENTRY_W) {1'b0}}, req_out_data[FS_ENTRY_W-1:0]};

  // Aging reads, in request order
  wire age_waiting;
  wire age_pop = p_load && !req_out_valid && !bucket_out_valid && age_waiting;
  wire [AGE_W-1:0] age_pop_entry;
  wire age_pop_kind;
  wire [FS_ENTRY_W-1:0] age_pop_index;
  wire [AGE_W-1:0] r1_age_entry;
  wire [FS_ENTRY_W-1:0] r1_age_index;
  reg [AGE_W-1:0] age_answer_entry_q;
  wire age_answer_write;
  wire [AGE_ANSWER_W-1:0] age_answer_data;
  wire [AGE_ANSWER_W-1:0] age_answer_out;
  wire age_idle;

  kn_flk_age #(
      .AGES    (AGES),
      .AGE_W   (AGE_W),
      .INDEX_W (FS_ENTRY_W),
      .ANSWER_W(AGE_ANSWER_W)
  ) u_age (
      .clk              (clk),
      .rst_n            (rst_n),
      .open             (active_q && !init_busy_q),
      .age_flk_rd_valid (age_flk_rd_valid),
      .age_flk_rd_ready (age_flk_rd_ready),
      .age_flk_rd_kind  (age_flk_rd_kind),
      .age_flk_rd_index (age_flk_rd_index),
      .waiting          (age_waiting),
      .pop              (age_pop),
      .pop_entry        (age_pop_entry),
      .pop_kind         (age_pop_kind),
      .pop_index        (age_pop_index),
      .look_entry       (r1_age_entry),
      .look_index       (r1_age_index),
      .answer_write     (age_answer_write),
      .answer_entry     (age_answer_entry_q),
      .answer_data      (age_answer_data),
      .flk_age_rd_valid (flk_age_rd_valid),
      .flk_age_rd_ready (flk_age_rd_ready),
      .flk_age_rd_answer(age_answer_out),
      .idle             (age_idle)
  );

  assign {flk_age_rd_error, flk_age_rd_line} = age_answer_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else if (p_load) begin
      p_valid_q <= req_out_valid || bucket_out_valid || age_waiting;
    end
  end

  always @(posedge clk) begin
    if (req_pop) begin
      p_ctx_q <= req_ctx;
      p_bucket_q <= req_bucket;
      p_addr_q   <= req_bucket ? req_bucket_addr : req_entry_addr;
    end else if (bucket_pop) begin
      p_ctx_q <= bucket_out_data[BUCKET_W+:ID_W];
      p_bucket_q <= 1'b1;
      p_addr_q   <= bucket_base_q +
          {{(ADDR_W - BUCKET_W) {1'b0}}, bucket_out_data[BUCKET_W-1:0]};
    end else if (age_pop) begin
      p_ctx_q <= AGE_ID_BASE | {{(ID_W - AGE_W) {1'b0}}, age_pop_entry};
      p_bucket_q <= !age_pop_kind;
      p_addr_q <= age_pop_kind ? entry_base_q +
          {{(ADDR_W - FS_ENTRY_W) {1'b0}}, age_pop_index} : bucket_base_q +
          {{(ADDR_W - BUCKET_W) {1'b0}}, age_pop_index[BUCKET_W-1:0] & bucket_mask_q};
    end
  end

  // Read slots
  wire [KN_READ_SLOTS-1:0] slot_busy_q;
  wire [SLOT_W-1:0] free_slot;
  wire slot_found;
  wire p_read;
  wire axi_take;
  wire [ID_W-1:0] slot_ctx;
  wire slot_bucket;

  kn_flk_slots #(
      .SLOTS  (KN_READ_SLOTS),
      .SLOT_W (SLOT_W),
      .COUNT_W(FREE_SLOTS_W),
      .ID_W   (ID_W),
      .ADDR_W (ADDR_W)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (p_read),
      .issue_ctx    (p_ctx_q),
      .issue_bucket (p_bucket_q),
      .issue_addr   (p_addr_q),
      .slot_found   (slot_found),
      .free_slot    (free_slot),
      .slot_busy_q  (slot_busy_q),
      .free_count   (flk_free_slots),
      .take         (axi_take),
      .take_slot    (m_axi_rid),
      .take_ctx     (slot_ctx),
      .take_bucket  (slot_bucket),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr)
  );

  // Entry lines with a pending whole-line write are read from the write buffer
  reg serve_q;
  reg [ID_W-1:0] serve_ctx_q;
  reg serve_error_q;
  wire ar_free = !m_axi_arvalid || m_axi_arready;
  assign serve_request = p_valid_q && !p_bucket_q;
  wire p_serve = serve_request && serve_hit;
  assign p_read = p_valid_q && !p_serve && ar_free && slot_found;
  assign p_leave = serve_read || p_read;
  assign serve_addr = p_addr_q;
  assign read_issue = p_read;
  assign read_issue_slot = free_slot;
  assign read_issue_addr = p_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_q <= 1'b0;
    end else begin
      serve_q <= serve_read;
    end
  end

  always @(posedge clk) begin
    if (serve_read) begin
      serve_ctx_q   <= p_ctx_q;
      serve_error_q <= serve_error;
    end
  end

  // Return pipeline admission leaves room for everything the three stages can push into the
  // queues that kn_fsc empties. No read beat waits for the AR channel, because a slave may hold
  // arready low until it sees an R beat taken.
  wire queue_room = fill_count <= 4'd5 && ins_count <= 3'd1;
  wire claim_admit;
  wire admit = queue_room && claim_admit;
  assign m_axi_rready = active_q && admit && !serve_q;
  assign axi_take = m_axi_rvalid && m_axi_rready;
  assign r0_take = axi_take || serve_q;
  assign read_return = axi_take;
  assign read_return_slot = m_axi_rid;

  // Return pipeline
  wire [ID_W-1:0] r0_ctx = serve_q ? serve_ctx_q : slot_ctx;

  // Load the answer RAM's write address in a register of its own, beside the return stage's age
  // entry. The address pins of its twelve tiles would otherwise load the age entry that selects
  // the looked-up index on the way to the bucket compare. The copy survives synthesis only
  // because the return stage's register sits in a module that is kept whole.
  always @(posedge clk) begin
    if (r0_take) begin
      age_answer_entry_q <= r0_ctx[AGE_W-1:0];
    end
  end

  wire r1_valid;
  wire [BUCKET_W-1:0] row_bucket;
  wire [CLAIM_W:0] claims_open = CLAIMS[CLAIM_W:0] - claims_free;

  // Select the row read apart from r0_ctx, so that the address load of every RAM tile stays off
  // the return stage's registers. The two selects agree whenever a row is read.
  wire [ID_W-1:0] row_read_ctx = axi_take ? slot_ctx : serve_ctx_q;
  assign ctx_read = r0_take && !row_read_ctx[KN_CTX_W];
  assign ctx_read_index = row_read_ctx[KN_CTX_W-1:0];

  // Select the high half's row on m_axi_rready instead of axi_take, so that synthesis cannot
  // merge the two address nets back into one. Both pick the same context whenever r0_take is
  // asserted, because m_axi_rready is low while serve_q is asserted.
  wire [ID_W-1:0] row_read_ctx_high = m_axi_rready ? slot_ctx : serve_ctx_q;
  assign ctx_read_high = r0_take && !row_read_ctx_high[KN_CTX_W];
  assign ctx_read_index_high = row_read_ctx_high[KN_CTX_W-1:0];

  kn_flk_return #(
      .ENTRY_W   (FS_ENTRY_W),
      .HW_LSB    (FS_HW_LSB),
      .WB_INDEX_W(WB_INDEX_W),
      .CLAIM_W   (CLAIM_W)
  ) u_return (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_auto_insert  (auto_insert_q),
      .bucket_mask      (bucket_mask_q),
      .ctx_write        (ctx_write),
      .ctx_write_id     (ctx_write_id),
      .ctx_write_miss   (miss_take),
      .ctx_write_syn    (miss_take && fsc_flk_miss_syn),
      .r0_take          (r0_take),
      .r0_ctx           (r0_ctx),
      .r0_bucket        (!serve_q && slot_bucket),
      .r0_data          (serve_q ? serve_data : m_axi_rdata),
      .r0_error         (!serve_q && m_axi_rresp[1]),
      .r0_poison        (serve_q && serve_error_q),
      .r0_addr          (return_addr),
      .ctx_row          (ctx_row),
      .poison_row       (poison_row_q),
      .r1_valid         (r1_valid),
      .r1_age_entry     (r1_age_entry),
      .r1_age_index     (r1_age_index),
      .patch_addr       (patch_addr),
      .patch_valid      (patch_valid),
      .patch_word       (patch_word),
      .patch_flags      (patch_flags),
      .patch_flag_byte  (patch_flag_byte),
      .row_bucket_out   (row_bucket),
      .claim_patch_valid(claim_patch_valid),
      .claim_patch_sig  (claim_patch_sig),
      .claimed_mask     (claimed_mask),
      .claims_free      (claims_free),
      .claims_open      (claims_open),
      .held_mask        (held_mask),
      .wb_free          (wb_free),
      .fix_pending      (fix_pending),
      .age_answer_write (age_answer_write),
      .age_answer_data  (age_answer_data),
      .r2_valid_q       (r2_valid_q),
      .r2_ctx_q         (r2_ctx_q),
      .r2_error_q       (r2_error_q),
      .r2_flagged_q     (r2_flagged_q),
      .r2_line_q        (r2_line_q),
      .r2_hash_q        (r2_hash_q),
      .r2_bucket_index_q(r2_bucket_index_q),
      .r2_seq_q         (r2_seq_q),
      .r2_addr_q        (r2_addr_q),
      .r2_found         (r2_found),
      .r2_insert        (r2_insert),
      .r2_auto_insert   (r2_auto_insert),
      .r2_claim         (r2_claim),
      .r2_overwrite     (r2_overwrite),
      .r2_full          (r2_full),
      .claim_slot       (claim_slot),
      .r2_current_entry (r2_current_entry),
      .r2_claim_entry   (r2_claim_entry),
      .r2_bucket_push   (r2_bucket_push),
      .poison_end       (poison_end),
      .poison_line_push (poison_line_push),
      .entry_push       (entry_push),
      .entry_push_data  (entry_push_data),
      .fill_push        (fill_push),
      .fill_push_data   (fill_push_data),
      .ins_push         (ins_push),
      .ins_push_data    (ins_push_data),
      .lookup_end       (lookup_end)
  );

  wire [KN_LINE_W-1:0] poison_line = r2_line_q |
      ({{(KN_LINE_W - 1) {1'b0}}, 1'b1} << (FS_HW_LSB + KN_HW_POISON));

  // Form the line addresses of the returning bucket's entries a stage ahead of the write-buffer
  // push. An entry address is the high part of base + 8 x bucket, or the same plus one when the
  // slot number carries out of the low three bits. The plus one is added to the registered base,
  // so that it does not follow the bucket add, which starts late from the context row.
  reg [ADDR_W-4:0] r2_entry_high_q;
  reg [ADDR_W-4:0] r2_entry_next_q;

  always @(posedge clk) begin
    if (r1_valid) begin
      r2_entry_high_q  <= entry_base_q[ADDR_W-1:3] + {{(ADDR_W - 3 - BUCKET_W) {1'b0}}, row_bucket};
      r2_entry_next_q  <= entry_next_base_q + {{(ADDR_W - 3 - BUCKET_W) {1'b0}}, row_bucket};
    end
  end

  wire [3:0] claim_low = {1'b0, entry_base_q[2:0]} + {1'b0, r2_claim_entry[2:0]};
  wire [3:0] current_low = {1'b0, entry_base_q[2:0]} + {1'b0, r2_current_entry[2:0]};
  wire [ADDR_W-1:0] r2_claim_addr = {claim_low[3] ? r2_entry_next_q : r2_entry_high_q, claim_low[2:0]};
  wire [ADDR_W-1:0] r2_current_addr = {current_low[3] ? r2_entry_next_q : r2_entry_high_q, current_low[2:0]};

  // Returns wait while the write buffer lacks room for a claim from the new beat and from each
  // beat already in the two later stages, so that claims seldom read their bucket again. Only
  // the stages that hold a beat are counted, because a fixed reserve for all three leaves
  // entries idle behind every burst of B responses. Returns never wait on a buffer whose writes
  // all have their B responses, because its entries may be held for a read that waits behind
  // them.
  wire [1:0] stages_busy = {1'b0, r1_valid} + {1'b0, r2_valid_q};
  wire [WB_INDEX_W:0] stages_room = {{(WB_INDEX_W - 2) {1'b0}}, stages_busy, 1'b0};
  assign claim_admit = !wb_pending ||
      wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + stages_room + 1'b1;

  // Return requests, an entry read or a bucket re-read
  wire [FS_ENTRY_W-1:0] req_push_index = entry_push ? entry_push_data[FS_ENTRY_W-1:0] :
      {{(FS_ENTRY_W - BUCKET_W) {1'b0}}, r2_bucket_index_q};
  assign req_push = entry_push || r2_bucket_push;
  assign req_push_data = {r2_ctx_q, !entry_push, req_push_index};

  // Bucket reads of new lookups, a poison write's lookup first
  assign poison_push = poison_start_q && bucket_in_ready;
  assign bucket_push = poison_push || intake_bucket_push;
  reg [BUCKET_REQ_W-1:0] bucket_push_data_mux;

  always @(*) begin
    if (poison_start_q) begin
      bucket_push_data_mux = {POISON_ID, poison_row_q[KN_LINE_W+:BUCKET_W] & bucket_mask_q};
    end else begin
      bucket_push_data_mux = {ctx_write_id, intake_hash[BUCKET_W-1:0] & bucket_mask_q};
    end
  end

  assign bucket_push_data = bucket_push_data_mux;

  // Write buffer pushes: claims, then claim slot writes, then intake and initialization
  // The slot word of a claim follows its entry line into the write buffer at the next free push
  // cycle. Writes leave in order with one ID, and entry reads are served from the buffer while
  // the line is in it, so no read sees the slot valid with an old entry line.
  assign r2_wb_push = r2_claim || r2_overwrite || poison_line_push;
  assign claim_push = !r2_wb_push && ready_found;
  wire intake_wb_push = wr_take && (fsc_flk_wr_kind == FS_WR_LINE || wr_is_delete);
  assign init_push = init_walk_q && !r2_wb_push && !claim_push && !flags_want &&
      wb_free > WB_INTAKE_ROOM[WB_INDEX_W:0];
  wire [KN_LINE_W-1:0] claim_line = {
    r2_line_q[KN_LINE_W-1:FS_HW_LSB+8],
    r2_line_q[FS_HW_LSB+:8] | (8'd1 << KN_HW_VALID),
    r2_line_q[FS_HW_LSB-1:0]
  };
  wire [BUCKET_W-1:0] wr_bucket = fsc_flk_wr_entry[FS_ENTRY_W-1:3];
  wire [ADDR_W-1:0] wr_entry_addr = entry_base_q +
      {{(ADDR_W - FS_ENTRY_W) {1'b0}}, fsc_flk_wr_entry};

  // Add both flag addresses ahead of the push choice, which waits for the decide stage
  wire [ADDR_W-1:0] fix_bucket_addr = bucket_base_q +
      {{(ADDR_W - BUCKET_W) {1'b0}}, fix_bucket};
  wire [ADDR_W-1:0] flag_bucket_addr = bucket_base_q +
      {{(ADDR_W - BUCKET_W) {1'b0}}, flag_bucket};

  always @(*) begin
    wb_push = 1'b0;
    wb_push_kind = KIND_LINE;
    wb_push_addr = wr_entry_addr;
    wb_push_slot = fsc_flk_wr_entry[2:0];
    wb_push_word = 64'd0;
    wb_push_data = fsc_flk_wr_line;
    wb_push_claim = 1'b0;
    wb_push_flags = 1'b0;
    wb_push_cover = 1'b0;
    if (poison_line_push) begin
      wb_push = 1'b1;
      wb_push_addr = r2_current_addr;
      wb_push_data = poison_line;
    end else if (r2_wb_push) begin
      wb_push = 1'b1;
      wb_push_addr = r2_overwrite ? r2_current_addr : r2_claim_addr;
      wb_push_data = claim_line;
      wb_push_claim = r2_claim;
    end else if (claim_push) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_SLOT;
      wb_push_addr = bucket_base_q +
          {{(ADDR_W - BUCKET_W) {1'b0}}, ready_bucket};
      wb_push_slot = ready_slot;
      wb_push_word = {30'd0, 1'b0, 1'b1, ready_sig};
    end else if (flags_want) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_SLOT;
      wb_push_addr = flags_cover ? flag_bucket_addr : fix_bucket_addr;
      wb_push_slot = flags_slot;
      wb_push_word = {24'd0, flags_byte, 32'd0};
      wb_push_flags = 1'b1;
      wb_push_cover = flags_cover;
    end else if (intake_wb_push) begin
      wb_push = 1'b1;
      if (wr_is_delete) begin
        wb_push_kind = KIND_SLOT;
        wb_push_addr = bucket_base_q +
            {{(ADDR_W - BUCKET_W) {1'b0}}, wr_bucket};
      end
    end else if (init_push) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_ZERO;
      wb_push_addr = bucket_base_q +
          {{(ADDR_W - BUCKET_W - 1) {1'b0}}, init_index_q};
    end
  end

  // Slot poison flags, flag clears and the answer of a poison write
  kn_flk_flags #(
      .ADDR_W (ADDR_W),
      .INDEX_W(WB_INDEX_W),
      .ENTRIES(KN_WBUF_ENTRIES),
      .ENTRY_W(FS_ENTRY_W),
      .MARKS  (MARKS),
      .MARK_W (MARK_W)
  ) u_flags (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_table_init_start(cfg_table_init_start),
      .entry_base          (entry_base_q),
      .wb_flag_valid       (wb_flag_valid),
      .wb_flag_index       (wb_flag_index),
      .wb_flag_addr        (wb_flag_addr),
      .wb_superseded       (wb_superseded),
      .wb_flag_drop        (wb_flag_drop),
      .push_blocked        (r2_wb_push || claim_push),
      .claims_waiting      (ready_found),
      .wb_free             (wb_free),
      .intake_line         (wr_take && fsc_flk_wr_kind == FS_WR_LINE),
      .intake_line_poison  (fsc_flk_wr_line[FS_HW_LSB+KN_HW_POISON]),
      .intake_entry        (fsc_flk_wr_entry),
      .found_flagged       (r2_found && !r2_poison_id && r2_flagged_q),
      .found_entry         (r2_current_entry),
      .poison_take         (poison_take),
      .poison_line_push    (poison_line_push),
      .poison_missed       (poison_end && !r2_found),
      .poison_busy         (poison_busy),
      .poison_done         (flk_fsc_poison_done),
      .busy                (flags_busy),
      .fix_pending         (fix_pending),
      .flags_want          (flags_want),
      .flags_slot          (flags_slot),
      .fix_bucket          (fix_bucket),
      .flag_bucket         (flag_bucket),
      .flags_byte          (flags_byte),
      .flags_cover         (flags_cover),
      .flags_cover_index   (flags_cover_index)
  );

  // A delete retires the flow's pending line writes, so a failure of one flags no slot
  assign wb_kill = intake_wb_push && wr_is_delete;
  assign wb_kill_addr = wr_entry_addr;

  // Pending-insert table
  kn_flk_claims #(
      .CLAIMS  (CLAIMS),
      .CLAIM_W (CLAIM_W),
      .BUCKET_W(BUCKET_W),
      .SIG_W   (KN_SIG_W),
      .SLOTS   (8),
      .SLOT_W  (3)
  ) u_claims (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim        (r2_claim),
      .claim_bucket (r2_bucket_index_q),
      .claim_slot   (claim_slot),
      .claim_sig    (r2_hash_q[KN_HASH_SIG_LSB+:KN_SIG_W]),
      .push         (claim_push),
      .patch_bucket (row_bucket),
      .patch_valid  (claim_patch_valid),
      .patch_sig    (claim_patch_sig),
      .decide_bucket(r2_bucket_index_q),
      .claimed_mask (claimed_mask),
      .claims_free  (claims_free),
      .ready_found  (ready_found),
      .ready_bucket (ready_bucket),
      .ready_slot   (ready_slot),
      .ready_sig    (ready_sig),
      .claim_valid_q(claim_valid_q)
  );

  // Table initialization walk
  wire [BUCKET_W:0] bucket_count_cfg = {{BUCKET_W{1'b0}}, 1'b1} << cfg_bucket_log2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q  <= 1'b0;
      init_walk_q  <= 1'b0;
      init_index_q <= {(BUCKET_W + 1) {1'b0}};
    end else if (cfg_table_init_start && !init_busy_q) begin
      init_busy_q  <= 1'b1;
      init_walk_q  <= 1'b1;
      init_index_q <= {(BUCKET_W + 1) {1'b0}};
    end else begin
      if (init_push) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q + 1'b1 == bucket_count_cfg) begin
          init_walk_q <= 1'b0;
        end
      end
      if (init_busy_q && !init_walk_q && wb_empty) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign flk_idle = wb_empty && !flags_busy && !poison_busy && age_idle && ~|slot_busy_q && !p_valid_q && !r1_valid && !r2_valid_q &&
      ~|claim_valid_q;

  // Events
  wire read_error = r2_valid_q && r2_error_q;
  wire write_error = done_valid && done_error;
  reg [1:0] axi_errors_q;
  reg [KN_CNT_NUM-1:0] cnt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {KN_CNT_NUM{1'b0}};
      axi_errors_q <= 2'd0;
      ev_valid <= 1'b0;
    end else begin
      axi_errors_q <= axi_errors_q + {1'b0, read_error} + {1'b0, write_error} -
          {1'b0, axi_errors_q != 2'd0};
      cnt_q <= {KN_CNT_NUM{1'b0}};
      cnt_q[KN_CNT_TABLE_FULL] <= r2_valid_q && r2_full;
      cnt_q[KN_CNT_LOOKUP_ERROR] <= read_error && !(r2_insert && !r2_auto_insert);
      cnt_q[KN_CNT_INSERTS] <= r2_claim;
      cnt_q[KN_CNT_DELETES] <= intake_wb_push && wr_is_delete;
      cnt_q[KN_CNT_AXI_ERRORS] <= axi_errors_q != 2'd0;
      ev_valid <= read_error || write_error;
    end
  end

  // Log the line address of a failed transfer, byte address bits 37:6
  always @(posedge clk) begin
    if (read_error) begin
      ev_code <= KN_EV_AXI_RD_ERR;
      ev_addr <= r2_addr_q[31:0];
      ev_syndrome <= 32'd0;
      ev_seq <= r2_seq_q;
    end else begin
      ev_code <= KN_EV_AXI_WR_ERR;
      ev_addr <= done_addr[31:0];
      ev_syndrome <= 32'd0;
      ev_seq <= {KN_SEQ_W{1'b0}};
    end
  end

  assign cnt_event = cnt_q;

  wire unused = |{m_axi_bid, m_axi_rresp[0], serve_index, r2_hash_q[KN_HASH_SIG_LSB-1:0], intake_hash[KN_HASH_W-1:BUCKET_W],
      cfg_bucket_base[5:0], cfg_entry_base[5:0], m_axi_rlast, fill_in_ready, ins_in_ready, entry_in_ready,
      fsc_flk_miss_age, done_addr[ADDR_W-1:32], bucket_count_cfg, r2_claim_entry[FS_ENTRY_W-1:3],
      r2_addr_q[ADDR_W-1:32], bucket_count, entry_push_data[ENTRY_REQ_W-1:FS_ENTRY_W]};
endmodule
