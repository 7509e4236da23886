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

  input wire clk;
  input wire rst_n;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_bucket_base;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_entry_base;
  input wire [4:0] cfg_bucket_log2;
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
  input wire [1:0] fsc_flk_wr_kind;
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
  output reg [FREE_SLOTS_W-1:0] flk_free_slots;
  output wire [KN_AXI_ID_W-1:0] m_axi_awid;
  output wire [KN_DRAM_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KN_LINE_W-1:0] m_axi_wdata;
  output wire [KN_LINE_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [KN_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output reg [KN_AXI_ID_W-1:0] m_axi_arid;
  output reg [KN_DRAM_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KN_AXI_ID_W-1:0] m_axi_rid;
  input wire [KN_LINE_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output reg ev_valid;
  output reg [4:0] ev_code;
  output reg [31:0] ev_addr;
  output reg [31:0] ev_syndrome;
  output reg [KN_SEQ_W-1:0] ev_seq;
  integer index_1;
  integer index_2;
  integer index_3;
  integer index_4;
  integer index_5;

  localparam ADDR_W = KN_DRAM_ADDR_W - 6;
  localparam SLOT_W = KN_AXI_ID_W;
  localparam WB_INDEX_W = 6;
  localparam CLAIMS = 4;
  localparam MARKS = 16;
  localparam MARK_W = 4;
  localparam LOOKUP_LIMIT = KN_READ_SLOTS - 12;
  localparam CLAIM_W = 2;
  localparam CLAIM_RESERVE = 6;
  localparam BUCKET_W = KN_BUCKET_LOG2_MAX;
  localparam ROW_W = KN_HASH_W + KN_LINE_W;
  localparam CTX_ROW_W = KN_SEQ_W + ROW_W;
  localparam FILL_W = KN_CTX_W + KN_STATUS_W + FS_ENTRY_W + KN_HASH_W + KN_LINE_W;
  localparam INS_W = KN_CTX_W + 1 + FS_ENTRY_W;
  localparam ID_W = KN_CTX_W + 1;
  localparam IDS = KN_CTXS + 2;
  localparam [ID_W-1:0] POISON_ID = KN_CTXS[ID_W-1:0];
  localparam AGES = 8;
  localparam AGE_W = 3;
  localparam [ID_W-1:0] AGE_ID_BASE = KN_CTXS[ID_W-1:0] + AGES[ID_W-1:0];
  localparam AGE_ANSWER_W = KN_LINE_W + 1;
  localparam ENTRY_REQ_W = ID_W + FS_ENTRY_W;
  localparam BUCKET_REQ_W = ID_W + BUCKET_W;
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

  wire [BUCKET_W-1:0] bucket_mask = ~({BUCKET_W{1'b1}} << cfg_bucket_log2);

  // Per-context lookup state
  reg [7:0] lookups_q;
  wire lookup_end;
  reg [IDS-1:0] ctx_syn_q;
  reg [IDS-1:0] ctx_age_q;
  reg [IDS-1:0] ctx_insert_q;
  reg [IDS-1:0] ctx_auto_q;
  reg [7:0] ctx_match_q[0:IDS-1];
  reg [2:0] ctx_slot_q[0:IDS-1];
  reg [7:0] ctx_flagged_q[0:IDS-1];

  // Claims whose slot word is not in the write buffer yet
  reg [CLAIMS-1:0] claim_valid_q;
  reg [BUCKET_W-1:0] claim_bucket_q[0:CLAIMS-1];
  reg [2:0] claim_slot_q[0:CLAIMS-1];
  reg [KN_SIG_W-1:0] claim_sig_q[0:CLAIMS-1];

  // Final return stage
  reg r2_valid_q;
  reg [ID_W-1:0] r2_ctx_q;
  reg r2_bucket_q;
  reg r2_error_q;
  reg [7:0] r2_match_q;
  reg [7:0] r2_free_q;
  reg r2_key_match_q;
  reg r2_poison_q;
  reg r2_flagged_q;
  reg [7:0] r2_slot_flagged_q;
  reg [KN_LINE_W-1:0] r2_data_q;
  reg [KN_LINE_W-1:0] r2_line_q;
  reg [KN_HASH_W-1:0] r2_hash_q;
  reg [BUCKET_W-1:0] r2_bucket_index_q;
  reg [KN_SEQ_W-1:0] r2_seq_q;
  reg [CLAIM_W:0] claims_free;
  reg [2:0] r2_next_slot_after;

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
  wire [FS_ENTRY_W-1:0] flags_entry;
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
  wire [ADDR_W-1:0] held_addr;
  wire [7:0] held_mask;
  wire [ADDR_W-1:0] serve_addr;
  wire serve_hit;
  wire [WB_INDEX_W-1:0] serve_index;
  wire serve_error;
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
      .ADDR_W (ADDR_W)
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
      .held_addr       (held_addr),
      .held_mask       (held_mask),
      .serve_addr      (serve_addr),
      .serve_hit       (serve_hit),
      .serve_index     (serve_index),
      .serve_error     (serve_error),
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
  wire [3:0] entry_count;
  wire entry_out_valid;
  wire entry_pop;
  wire [ENTRY_REQ_W-1:0] entry_out_data;
  wire bucket_push;
  wire [BUCKET_REQ_W-1:0] bucket_push_data;
  wire bucket_in_ready;
  wire [2:0] bucket_count;
  wire bucket_out_valid;
  wire bucket_pop;
  wire [BUCKET_REQ_W-1:0] bucket_out_data;

  kn_fifo #(
      .WIDTH  (FILL_W),
      .DEPTH  (8),
      .USE_RAM(0)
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

  kn_fifo #(
      .WIDTH  (ENTRY_REQ_W),
      .DEPTH  (8),
      .USE_RAM(0)
  ) u_entry_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_push),
      .in_ready (entry_in_ready),
      .in_data  (entry_push_data),
      .out_valid(entry_out_valid),
      .out_ready(entry_pop),
      .out_data (entry_out_data),
      .count    (entry_count)
  );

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
  wire ctx_write;
  wire [KN_CTX_W-1:0] ctx_write_index;
  wire [CTX_ROW_W-1:0] ctx_write_row;
  wire ctx_read;
  wire [KN_CTX_W-1:0] ctx_read_index;
  wire [CTX_ROW_W-1:0] ctx_row;

  kn_ram_sp #(
      .WIDTH(CTX_ROW_W),
      .DEPTH(KN_CTXS)
  ) u_ctx_rows (
      .clk    (clk),
      .rd_en  (ctx_read),
      .wr_en  (ctx_write && !ctx_read),
      .addr   (ctx_read ? ctx_read_index : ctx_write_index),
      .wr_data(ctx_write_row),
      .rd_data(ctx_row)
  );

  // Table initialization
  reg init_busy_q;
  reg init_walk_q;
  reg [BUCKET_W:0] init_index_q;
  wire init_push;
  assign flk_init_busy = init_busy_q;

  // Intake of the write channel, then misses
  wire r2_bucket_push;
  wire r2_reread;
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
  wire intake_open = active_q && !init_busy_q && !r0_take && !r2_bucket_push && !poison_start_q &&
      !(r2_valid_q && r2_poison_id);
  wire fix_pending;
  wire flags_push;
  wire wb_open = !r2_wb_push && !claim_push && !fix_pending && !flags_push && wb_free > 7'd8;
  reg wr_room;

  always @(*) begin
    case (fsc_flk_wr_kind)
      FS_WR_INSERT: wr_room = bucket_in_ready && lookup_room;
      FS_WR_POISON: wr_room = !poison_busy && lookup_room;
      default: wr_room = wb_open;
    endcase
  end

  assign fsc_flk_wr_ready = intake_open && wr_room;
  wire wr_take = fsc_flk_wr_valid && fsc_flk_wr_ready;
  assign fsc_flk_miss_ready = intake_open && !fsc_flk_wr_valid && bucket_in_ready && lookup_room;
  wire miss_take = fsc_flk_miss_valid && fsc_flk_miss_ready;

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
  assign ctx_write_index = miss_take ? fsc_flk_miss_ctx : fsc_flk_wr_ctx;
  assign ctx_write_row = miss_take ? {fsc_flk_miss_seq, fsc_flk_miss_hash, miss_line} :
      {{KN_SEQ_W{1'b0}}, fsc_flk_wr_hash, fsc_flk_wr_line};
  wire [KN_HASH_W-1:0] intake_hash = miss_take ? fsc_flk_miss_hash : fsc_flk_wr_hash;
  wire intake_bucket_push = ctx_write;
  wire [ID_W-1:0] ctx_write_id = {1'b0, ctx_write_index};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_syn_q    <= {IDS{1'b0}};
      ctx_age_q    <= {IDS{1'b0}};
      ctx_insert_q <= {IDS{1'b0}};
      ctx_auto_q   <= {IDS{1'b0}};
    end else begin
      if (ctx_write) begin
        ctx_syn_q[ctx_write_id]    <= miss_take && fsc_flk_miss_syn;
        ctx_age_q[ctx_write_id]    <= miss_take && fsc_flk_miss_age;
        ctx_insert_q[ctx_write_id] <= !miss_take;
        ctx_auto_q[ctx_write_id]   <= 1'b0;
      end
      if (r2_reread) begin
        ctx_insert_q[r2_ctx_q] <= 1'b1;
        ctx_auto_q[r2_ctx_q]   <= 1'b1;
      end
    end
  end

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

  // Read requests, entry reads first
  reg p_valid_q;
  reg [ID_W-1:0] p_ctx_q;
  reg p_bucket_q;
  reg [ADDR_W-1:0] p_addr_q;
  wire p_leave;
  wire p_load = !p_valid_q || p_leave;
  assign entry_pop  = p_load && entry_out_valid;
  assign bucket_pop = p_load && !entry_out_valid && bucket_out_valid;

  // Aging reads wait in a ring in request order and take the request stage only when no lookup
  // read waits there. At most AGES are in flight, within the read slots that the lookup limit
  // leaves free, and their answers leave in request order.
  reg [AGES-1:0] age_done_q;
  reg [AGES-1:0] age_kind_q;
  reg [FS_ENTRY_W-1:0] age_index_q[0:AGES-1];
  reg [AGE_W-1:0] age_tail_q;
  reg [AGE_W-1:0] age_issue_q;
  reg [AGE_W-1:0] age_head_q;
  reg [AGE_W:0] age_count_q;
  reg [AGE_W:0] age_waiting_q;
  reg age_read_q;
  wire age_answer_write;
  wire [AGE_W-1:0] age_answer_entry;
  wire [1:0] age_answer_count;
  wire age_pop = p_load && !entry_out_valid && !bucket_out_valid && age_waiting_q != {(AGE_W + 1) {1'b0}};
  assign age_flk_rd_ready = active_q && !init_busy_q && age_count_q != AGES[AGE_W:0];
  wire age_take = age_flk_rd_valid && age_flk_rd_ready;
  wire age_read = age_done_q[age_head_q] && {1'b0, age_answer_count} + {2'b00, age_read_q} < 3'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_done_q    <= {AGES{1'b0}};
      age_tail_q    <= {AGE_W{1'b0}};
      age_issue_q   <= {AGE_W{1'b0}};
      age_head_q    <= {AGE_W{1'b0}};
      age_count_q   <= {(AGE_W + 1) {1'b0}};
      age_waiting_q <= {(AGE_W + 1) {1'b0}};
      age_read_q    <= 1'b0;
    end else begin
      if (age_take) begin
        age_tail_q <= age_tail_q + 1'b1;
      end
      if (age_pop) begin
        age_issue_q <= age_issue_q + 1'b1;
      end
      if (age_take != age_pop) begin
        age_waiting_q <= age_take ? age_waiting_q + 1'b1 : age_waiting_q - 1'b1;
      end
      if (age_take != age_read) begin
        age_count_q <= age_take ? age_count_q + 1'b1 : age_count_q - 1'b1;
      end
      if (age_answer_write) begin
        age_done_q[age_answer_entry] <= 1'b1;
      end
      if (age_read) begin
        age_done_q[age_head_q] <= 1'b0;
        age_head_q <= age_head_q + 1'b1;
      end
      age_read_q <= age_read;
    end
  end

  always @(posedge clk) begin
    if (age_take) begin
      age_kind_q[age_tail_q]  <= age_flk_rd_kind;
      age_index_q[age_tail_q] <= age_flk_rd_index;
    end
  end

  wire age_pop_kind = age_kind_q[age_issue_q];
  wire [FS_ENTRY_W-1:0] age_pop_index = age_index_q[age_issue_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else if (p_load) begin
      p_valid_q <= entry_out_valid || bucket_out_valid || age_waiting_q != {(AGE_W + 1) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (entry_pop) begin
      p_ctx_q <= entry_out_data[FS_ENTRY_W+:ID_W];
      p_bucket_q <= 1'b0;
      p_addr_q   <= cfg_entry_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - FS_ENTRY_W) {1'b0}}, entry_out_data[FS_ENTRY_W-1:0]};
    end else if (bucket_pop) begin
      p_ctx_q <= bucket_out_data[BUCKET_W+:ID_W];
      p_bucket_q <= 1'b1;
      p_addr_q   <= cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - BUCKET_W) {1'b0}}, bucket_out_data[BUCKET_W-1:0]};
    end else if (age_pop) begin
      p_ctx_q <= AGE_ID_BASE | {{(ID_W - AGE_W) {1'b0}}, age_issue_q};
      p_bucket_q <= !age_pop_kind;
      p_addr_q <= age_pop_kind ? cfg_entry_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - FS_ENTRY_W) {1'b0}}, age_pop_index} : cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - BUCKET_W) {1'b0}}, age_pop_index[BUCKET_W-1:0] & bucket_mask};
    end
  end

  // Read slots
  reg [KN_READ_SLOTS-1:0] slot_busy_q;
  reg [ID_W-1:0] slot_ctx_q[0:KN_READ_SLOTS-1];
  reg [KN_READ_SLOTS-1:0] slot_bucket_q;
  reg [SLOT_W-1:0] free_slot;
  reg slot_found;

  always @(*) begin
    slot_found = 1'b0;
    free_slot  = {SLOT_W{1'b0}};
    for (index_1 = KN_READ_SLOTS - 1; index_1 >= 0; index_1 = index_1 - 1) begin
      if (!slot_busy_q[index_1]) begin
        slot_found = 1'b1;
        free_slot  = index_1[SLOT_W-1:0];
      end
    end
  end

  // Entry lines with a pending whole-line write are read from the write buffer
  reg serve_q;
  reg [ID_W-1:0] serve_ctx_q;
  reg serve_error_q;
  wire ar_free = !m_axi_arvalid || m_axi_arready;
  wire p_serve = p_valid_q && !p_bucket_q && serve_hit;
  wire serve_port = !(wb_push && wb_push_kind == KIND_LINE);
  assign serve_read = p_serve && serve_port;
  wire p_read = p_valid_q && !p_serve && ar_free && slot_found;
  assign p_leave = serve_read || p_read;
  assign serve_addr = p_addr_q;
  assign read_issue = p_read;
  assign read_issue_slot = free_slot;
  assign read_issue_addr = p_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      serve_q <= 1'b0;
    end else begin
      if (p_read) begin
        m_axi_arvalid <= 1'b1;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      serve_q <= serve_read;
    end
  end

  always @(posedge clk) begin
    if (p_read) begin
      m_axi_arid   <= free_slot;
      m_axi_araddr <= {p_addr_q, 6'd0};
    end
    if (serve_read) begin
      serve_ctx_q   <= p_ctx_q;
      serve_error_q <= serve_error;
    end
  end

  // Return pipeline admission leaves room for everything the three stages can push
  wire queue_room = fill_count <= 4'd5 && entry_count <= 4'd5 && ins_count <= 3'd1 &&
      bucket_count <= 3'd1;
  wire claim_admit;
  wire admit = queue_room && claim_admit;
  assign m_axi_rready = active_q && admit && !serve_q;
  wire axi_take = m_axi_rvalid && m_axi_rready;
  assign r0_take = axi_take || serve_q;
  assign read_return = axi_take;
  assign read_return_slot = m_axi_rid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= {KN_READ_SLOTS{1'b0}};
    end else begin
      if (axi_take) begin
        slot_busy_q[m_axi_rid] <= 1'b0;
      end
      if (p_read) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
    end
  end

  // Count free read slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flk_free_slots <= KN_READ_SLOTS[FREE_SLOTS_W-1:0];
    end else if (p_read && !axi_take) begin
      flk_free_slots <= flk_free_slots - 1'b1;
    end else if (axi_take && !p_read) begin
      flk_free_slots <= flk_free_slots + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (p_read) begin
      slot_ctx_q[free_slot]    <= p_ctx_q;
      slot_bucket_q[free_slot] <= p_bucket_q;
    end
  end

  // Return stage 1: context row read
  reg r1_valid_q;
  reg [ID_W-1:0] r1_ctx_q;
  reg r1_poison_id_q;
  reg r1_age_q;
  reg [AGE_W-1:0] r1_age_entry_q;
  reg r1_bucket_q;
  reg [KN_LINE_W-1:0] r1_data_q;
  reg r1_error_q;
  reg r1_poison_q;
  reg [ADDR_W-1:0] r1_addr_q;
  wire [ID_W-1:0] r0_ctx = serve_q ? serve_ctx_q : slot_ctx_q[m_axi_rid];
  wire r0_poison_id = r0_ctx == POISON_ID;
  assign ctx_read = r0_take && !r0_ctx[KN_CTX_W];
  assign ctx_read_index = r0_ctx[KN_CTX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r0_take;
    end
  end

  always @(posedge clk) begin
    if (r0_take) begin
      r1_ctx_q    <= r0_ctx;
      r1_poison_id_q <= r0_poison_id;
      r1_age_q       <= r0_ctx >= AGE_ID_BASE;
      r1_age_entry_q <= r0_ctx[AGE_W-1:0];
      r1_bucket_q <= !serve_q && slot_bucket_q[m_axi_rid];
      r1_data_q   <= serve_q ? serve_data : m_axi_rdata;
      r1_error_q  <= !serve_q && m_axi_rresp[1];
      r1_poison_q <= serve_q && serve_error_q;
      r1_addr_q   <= return_addr;
    end
  end

  // Return stage 2: patch the bucket, compare signatures or the key
  wire [FS_ENTRY_W-1:0] r1_age_index = age_index_q[r1_age_entry_q];
  wire [KN_HASH_W-1:0] age_row_hash = {{(KN_HASH_W - BUCKET_W) {1'b0}}, r1_age_index[BUCKET_W-1:0]};
  wire [ROW_W-1:0] row_data = r1_poison_id_q ? poison_row_q :
      (r1_age_q ? {age_row_hash, {KN_LINE_W{1'b0}}} : ctx_row[ROW_W-1:0]);
  wire [KN_SEQ_W-1:0] row_seq = r1_poison_id_q || r1_age_q ? {KN_SEQ_W{1'b0}} : ctx_row[ROW_W+:KN_SEQ_W];
  wire [KN_HASH_W-1:0] row_hash = row_data[KN_LINE_W+:KN_HASH_W];
  wire [KN_LINE_W-1:0] row_line = row_data[KN_LINE_W-1:0];
  wire [BUCKET_W-1:0] row_bucket = row_hash[BUCKET_W-1:0] & bucket_mask;
  wire [KN_SIG_W-1:0] row_sig = row_hash[KN_HASH_SIG_LSB+:KN_SIG_W];
  reg [8*64-1:0] bucket_words;
  reg [7:0] slot_valid;
  reg [7:0] slot_flagged;
  reg [7:0] sig_match;
  assign patch_addr = r1_addr_q;

  always @(*) begin
    for (index_2 = 0; index_2 < 8; index_2 = index_2 + 1) begin
      bucket_words[index_2*64+:64] = patch_valid[index_2] ? patch_word[index_2*64+:64] :
          r1_data_q[index_2*64+:64];
      if (patch_flags[index_2]) begin
        bucket_words[index_2*64+KN_SLOT_VALID+:8] = patch_flag_byte[index_2*8+:8];
      end
    end

    // A claimed slot counts as valid until its own slot write is queued
    if (r1_age_q || !ctx_insert_q[r1_ctx_q]) begin
      for (index_2 = 0; index_2 < CLAIMS; index_2 = index_2 + 1) begin
        if (claim_valid_q[index_2] && claim_bucket_q[index_2] == row_bucket) begin
          bucket_words[claim_slot_q[index_2]*64+:64] = {30'd0, 1'b0, 1'b1, claim_sig_q[index_2]};
        end
      end
    end
    for (index_2 = 0; index_2 < 8; index_2 = index_2 + 1) begin
      slot_valid[index_2] = bucket_words[index_2*64+KN_SLOT_VALID];
      slot_flagged[index_2] = bucket_words[index_2*64+KN_SLOT_POISON];
      sig_match[index_2] = slot_valid[index_2] &&
          bucket_words[index_2*64+KN_SLOT_SIG_LSB+:KN_SIG_W] == row_sig;
    end
  end

  wire key_match = r1_data_q[KN_KEY_W-1:0] == row_line[KN_KEY_W-1:0] &&
      r1_data_q[FS_HW_LSB+KN_HW_VALID];
  // A poison flag in the slot means the entry line in DRAM is older than a failed write
  wire [7:0] r1_ctx_flagged = ctx_flagged_q[r1_ctx_q];
  wire slot_poison = !r1_bucket_q && r1_ctx_flagged[ctx_slot_q[r1_ctx_q]];
  wire entry_flagged = r1_poison_q || slot_poison;
  wire entry_poison = entry_flagged || r1_data_q[FS_HW_LSB+KN_HW_POISON];

  // Answer an aging read with the patched bucket, or the entry line marked poisoned when it
  // was served from a failed write. Answers wait in a RAM row of their ring entry, and the
  // oldest moves to the output queue when it has room.
  assign age_answer_write = r1_valid_q && r1_age_q;
  assign age_answer_entry = r1_age_entry_q;
  wire [KN_LINE_W-1:0] age_entry_line = r1_data_q |
      ({{(KN_LINE_W - 1) {1'b0}}, r1_poison_q} << (FS_HW_LSB + KN_HW_POISON));
  wire [AGE_ANSWER_W-1:0] age_answer_data = {r1_error_q, r1_bucket_q ? bucket_words : age_entry_line};
  wire [AGE_ANSWER_W-1:0] age_answer_row;
  wire [AGE_ANSWER_W-1:0] age_answer_out;
  wire age_answer_in_ready;

  kn_ram_1r1w #(
      .WIDTH (AGE_ANSWER_W),
      .DEPTH (AGES),
      .ADDR_W(AGE_W)
  ) u_age_answers (
      .clk    (clk),
      .wr_en  (age_answer_write),
      .wr_addr(age_answer_entry),
      .wr_data(age_answer_data),
      .rd_en  (age_read),
      .rd_addr(age_head_q),
      .rd_data(age_answer_row)
  );

  kn_fifo #(
      .WIDTH  (AGE_ANSWER_W),
      .DEPTH  (2),
      .USE_RAM(0)
  ) u_age_answer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (age_read_q),
      .in_ready (age_answer_in_ready),
      .in_data  (age_answer_row),
      .out_valid(flk_age_rd_valid),
      .out_ready(flk_age_rd_ready),
      .out_data (age_answer_out),
      .count    (age_answer_count)
  );

  assign {flk_age_rd_error, flk_age_rd_line} = age_answer_out;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q && !r1_age_q;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_q) begin
      r2_ctx_q          <= r1_ctx_q;
      r2_bucket_q       <= r1_bucket_q;
      r2_error_q        <= r1_error_q;
      r2_match_q        <= r1_bucket_q ? sig_match : ctx_match_q[r1_ctx_q];
      r2_free_q         <= ~slot_valid;
      r2_key_match_q    <= key_match;
      r2_poison_q       <= entry_poison;
      r2_flagged_q      <= entry_flagged;
      r2_slot_flagged_q <= slot_flagged;
      r2_data_q         <= r1_data_q;
      r2_line_q         <= row_line;
      r2_hash_q         <= row_hash;
      r2_bucket_index_q <= row_bucket;
      r2_seq_q          <= row_seq;
    end
  end

  // Return stage 3: decide
  wire r2_insert = ctx_insert_q[r2_ctx_q];
  wire r2_age = ctx_age_q[r2_ctx_q];
  wire r2_auto = ctx_auto_q[r2_ctx_q] || (ctx_syn_q[r2_ctx_q] && cfg_auto_insert);
  reg [7:0] claimed_mask;
  reg [2:0] next_slot;
  reg [2:0] claim_slot;
  reg [CLAIM_W-1:0] claim_free_index;
  wire [7:0] candidates = r2_free_q & ~claimed_mask & ~held_mask;
  assign held_addr = cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
      {{(ADDR_W - BUCKET_W) {1'b0}}, r2_bucket_index_q};

  always @(*) begin
    claimed_mask = 8'd0;
    claims_free = {(CLAIM_W + 1) {1'b0}};
    claim_free_index = {CLAIM_W{1'b0}};
    for (index_3 = CLAIMS - 1; index_3 >= 0; index_3 = index_3 - 1) begin
      if (claim_valid_q[index_3] && claim_bucket_q[index_3] == r2_bucket_index_q) begin
        claimed_mask[claim_slot_q[index_3]] = 1'b1;
      end
      if (!claim_valid_q[index_3]) begin
        claims_free = claims_free + 1'b1;
        claim_free_index = index_3[CLAIM_W-1:0];
      end
    end
    next_slot  = 3'd0;
    claim_slot = 3'd0;
    for (index_3 = 7; index_3 >= 0; index_3 = index_3 - 1) begin
      if (r2_match_q[index_3]) begin
        next_slot = index_3[2:0];
      end
      if (candidates[index_3]) begin
        claim_slot = index_3[2:0];
      end
    end
  end

  wire [FS_ENTRY_W-1:0] r2_entry_base = {
    {(FS_ENTRY_W - 3 - BUCKET_W) {1'b0}}, r2_bucket_index_q, 3'd0
  };
  wire [FS_ENTRY_W-1:0] r2_current_entry = r2_entry_base | {{(FS_ENTRY_W - 3) {1'b0}},
      ctx_slot_q[r2_ctx_q]};
  wire [FS_ENTRY_W-1:0] r2_next_entry = r2_entry_base | {{(FS_ENTRY_W - 3) {1'b0}}, next_slot};
  wire [FS_ENTRY_W-1:0] r2_claim_entry = r2_entry_base | {{(FS_ENTRY_W - 3) {1'b0}}, claim_slot};
  wire [7:0] r2_rest = r2_match_q & ~(8'd1 << next_slot);
  wire [7:0] r2_remaining = r2_bucket_q ? r2_match_q : r2_match_q & ~(8'd1 << ctx_slot_q[r2_ctx_q]);
  wire r2_found = r2_valid_q && !r2_error_q && !r2_bucket_q && r2_key_match_q;
  wire r2_more = |r2_remaining;
  wire r2_decide = r2_valid_q && !r2_error_q && r2_bucket_q && r2_insert;
  wire r2_none = r2_valid_q && !r2_error_q && !r2_found && !r2_decide && !r2_more;
  // A claim needs two write-buffer entries besides those reserved for the slot words of earlier
  // claims. Without them it reads the bucket again instead of holding the return pipeline.
  wire [CLAIM_W:0] claims_open = CLAIMS[CLAIM_W:0] - claims_free;
  wire claim_room = wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + 1'b1 &&
      claims_free != {(CLAIM_W + 1) {1'b0}};

  // Returns wait while the write buffer lacks room for a claim from each return stage, so that
  // claims seldom read their bucket again. They never wait on a buffer whose writes all have
  // their B responses, because its entries may be held for a read that waits behind them.
  assign claim_admit = !wb_pending ||
      wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + CLAIM_RESERVE[WB_INDEX_W:0];
  wire r2_try_insert = r2_decide || (r2_none && r2_bucket_q && r2_auto);
  wire r2_want_claim = r2_try_insert && |candidates;
  wire r2_claim = r2_want_claim && claim_room;

  // A slot that a pending delete has freed is not claimed yet, but it is not full either. The
  // insert reads the bucket again until the delete's write has completed.
  wire [7:0] delete_wait = r2_free_q & ~claimed_mask & held_mask;
  wire r2_delete_wait = r2_try_insert && !(|candidates) && |delete_wait;
  // A found poison write waits for room for its two writes by reading the bucket again
  wire poison_room = wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + 7'd3 && !fix_pending;
  wire poison_hold = r2_valid_q && r2_poison_id && r2_found && !poison_room;
  wire r2_retry = r2_valid_q && !r2_error_q && ((r2_want_claim && !claim_room) || r2_delete_wait ||
      poison_hold);
  wire r2_full = r2_try_insert && !(|candidates) && !(|delete_wait);
  assign r2_reread = r2_none && !r2_bucket_q && r2_auto;
  wire [2:0] r2_read_slot = r2_next_slot_after;

  always @(*) begin
    r2_next_slot_after = 3'd0;
    for (index_4 = 7; index_4 >= 0; index_4 = index_4 - 1) begin
      if (r2_remaining[index_4]) begin
        r2_next_slot_after = index_4[2:0];
      end
    end
  end

  wire r2_entry_read = r2_valid_q && !r2_error_q && !r2_found && !r2_decide && r2_more;
  assign entry_push = r2_entry_read;
  assign entry_push_data = {r2_ctx_q, r2_entry_base | {{(FS_ENTRY_W - 3) {1'b0}}, r2_read_slot}};
  assign r2_bucket_push = r2_reread || r2_retry;
  assign poison_push = poison_start_q && !r2_bucket_push && bucket_in_ready;
  assign bucket_push = r2_bucket_push || poison_push || intake_bucket_push;
  reg [BUCKET_REQ_W-1:0] bucket_push_data_mux;

  always @(*) begin
    if (r2_bucket_push) begin
      bucket_push_data_mux = {r2_ctx_q, r2_bucket_index_q};
    end else if (poison_start_q) begin
      bucket_push_data_mux = {POISON_ID, poison_row_q[KN_LINE_W+:BUCKET_W] & bucket_mask};
    end else begin
      bucket_push_data_mux = {ctx_write_id, intake_hash[BUCKET_W-1:0] & bucket_mask};
    end
  end

  assign bucket_push_data = bucket_push_data_mux;

  always @(posedge clk) begin
    if (r2_entry_read) begin
      ctx_match_q[r2_ctx_q] <= r2_remaining & ~(8'd1 << r2_read_slot);
      ctx_slot_q[r2_ctx_q]  <= r2_read_slot;
    end
    if (r2_entry_read && r2_bucket_q) begin
      ctx_flagged_q[r2_ctx_q] <= r2_slot_flagged_q;
    end
  end

  // Answers
  wire [KN_LINE_W-1:0] new_line = r2_line_q;
  wire [KN_LINE_W-1:0] poison_line = r2_line_q | ({{(KN_LINE_W - 1) {1'b0}}, 1'b1} << (FS_HW_LSB + KN_HW_POISON));
  wire [KN_LINE_W-1:0] found_line;
  assign found_line[FS_HW_LSB-1:0] = r2_data_q[FS_HW_LSB-1:0];
  assign found_line[FS_HW_LSB+7:FS_HW_LSB] = r2_data_q[FS_HW_LSB+7:FS_HW_LSB] |
      ({7'd0, r2_poison_q} << KN_HW_POISON);
  assign found_line[KN_LINE_W-1:FS_HW_LSB+8] = r2_data_q[KN_LINE_W-1:FS_HW_LSB+8];

  wire r2_lookup_end = r2_valid_q && !r2_insert && !poison_hold &&
      (r2_error_q || r2_found || (r2_none && !r2_reread && !r2_retry));
  wire poison_end = r2_lookup_end && r2_poison_id;
  wire poison_line_push = poison_end && r2_found;
  reg [KN_STATUS_W-1:0] fill_status;
  always @(*) begin
    if (r2_error_q) begin
      fill_status = KN_ST_LOOKUP_ERROR;
    end else if (r2_found) begin
      fill_status = r2_poison_q ? KN_ST_POISONED : KN_ST_HIT;
    end else if (r2_claim) begin
      fill_status = KN_ST_NEW;
    end else if (r2_full) begin
      fill_status = KN_ST_TABLE_FULL;
    end else begin
      fill_status = KN_ST_NOT_FOUND;
    end
  end

  wire r2_auto_insert = r2_insert && ctx_auto_q[r2_ctx_q];
  assign fill_push = (r2_lookup_end && !r2_poison_id) || (r2_valid_q && r2_auto_insert && (r2_claim || r2_full || r2_error_q));
  assign fill_push_data = {
    r2_ctx_q[KN_CTX_W-1:0],
    r2_auto_insert && r2_error_q ? KN_ST_LOOKUP_ERROR : fill_status,
    r2_found ? r2_current_entry : r2_claim_entry,
    r2_hash_q,
    r2_found ? found_line : new_line
  };
  assign ins_push = r2_valid_q && r2_insert && !r2_auto_insert && (r2_claim || r2_full || r2_error_q);
  assign ins_push_data = {r2_ctx_q[KN_CTX_W-1:0], r2_claim, r2_claim_entry};
  assign lookup_end = fill_push || ins_push || poison_end;

  // Write buffer pushes: claims, then claim slot writes, then intake and initialization
  reg [CLAIM_W-1:0] ready_claim;
  reg ready_found;
  always @(*) begin
    ready_found = 1'b0;
    ready_claim = {CLAIM_W{1'b0}};
    for (index_5 = CLAIMS - 1; index_5 >= 0; index_5 = index_5 - 1) begin
      if (claim_valid_q[index_5]) begin
        ready_found = 1'b1;
        ready_claim = index_5[CLAIM_W-1:0];
      end
    end
  end

  // The slot word of a claim follows its entry line into the write buffer at the next free push
  // cycle. Writes leave in order with one ID, and entry reads are served from the buffer while
  // the line is in it, so no read sees the slot valid with an old entry line.
  assign r2_wb_push = r2_claim || poison_line_push;
  assign claim_push = !r2_wb_push && ready_found;
  wire intake_wb_push = wr_take && (fsc_flk_wr_kind == FS_WR_LINE || wr_is_delete);
  assign init_push = init_walk_q && !r2_wb_push && !claim_push && !flags_push &&
      wb_free > 7'd8;
  wire [KN_LINE_W-1:0] claim_line = {
    r2_line_q[KN_LINE_W-1:FS_HW_LSB+8],
    r2_line_q[FS_HW_LSB+:8] | (8'd1 << KN_HW_VALID),
    r2_line_q[FS_HW_LSB-1:0]
  };
  wire [BUCKET_W-1:0] wr_bucket = fsc_flk_wr_entry[FS_ENTRY_W-1:3];
  wire [ADDR_W-1:0] wr_entry_addr = cfg_entry_base[KN_DRAM_ADDR_W-1:6] +
      {{(ADDR_W - FS_ENTRY_W) {1'b0}}, fsc_flk_wr_entry};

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
      wb_push_addr = cfg_entry_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - FS_ENTRY_W) {1'b0}}, r2_current_entry};
      wb_push_data = poison_line;
    end else if (r2_wb_push) begin
      wb_push = 1'b1;
      wb_push_addr = cfg_entry_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - FS_ENTRY_W) {1'b0}}, r2_claim_entry};
      wb_push_data = claim_line;
      wb_push_claim = 1'b1;
    end else if (claim_push) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_SLOT;
      wb_push_addr = cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - BUCKET_W) {1'b0}}, claim_bucket_q[ready_claim]};
      wb_push_slot = claim_slot_q[ready_claim];
      wb_push_word = {30'd0, 1'b0, 1'b1, claim_sig_q[ready_claim]};
    end else if (flags_push) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_SLOT;
      wb_push_addr = cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
          {{(ADDR_W - BUCKET_W) {1'b0}}, flags_entry[FS_ENTRY_W-1:3]};
      wb_push_slot = flags_entry[2:0];
      wb_push_word = {24'd0, flags_byte, 32'd0};
      wb_push_flags = 1'b1;
      wb_push_cover = flags_cover;
    end else if (intake_wb_push) begin
      wb_push = 1'b1;
      if (wr_is_delete) begin
        wb_push_kind = KIND_SLOT;
        wb_push_addr = cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
            {{(ADDR_W - BUCKET_W) {1'b0}}, wr_bucket};
      end
    end else if (init_push) begin
      wb_push = 1'b1;
      wb_push_kind = KIND_ZERO;
      wb_push_addr = cfg_bucket_base[KN_DRAM_ADDR_W-1:6] +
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
      .entry_base          (cfg_entry_base[KN_DRAM_ADDR_W-1:6]),
      .wb_flag_valid       (wb_flag_valid),
      .wb_flag_index       (wb_flag_index),
      .wb_flag_addr        (wb_flag_addr),
      .wb_superseded       (wb_superseded),
      .wb_flag_drop        (wb_flag_drop),
      .push_blocked        (r2_wb_push || claim_push),
      .wb_free             (wb_free),
      .intake_push         (intake_wb_push),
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
      .flags_push          (flags_push),
      .flags_entry         (flags_entry),
      .flags_byte          (flags_byte),
      .flags_cover         (flags_cover),
      .flags_cover_index   (flags_cover_index)
  );

  // A delete retires the flow's pending line writes, so a failure of one flags no slot
  assign wb_kill = intake_wb_push && wr_is_delete;
  assign wb_kill_addr = wr_entry_addr;

  // Pending-insert table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= {CLAIMS{1'b0}};
    end else begin
      if (claim_push) begin
        claim_valid_q[ready_claim] <= 1'b0;
      end
      if (r2_claim) begin
        claim_valid_q[claim_free_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r2_claim) begin
      claim_bucket_q[claim_free_index] <= r2_bucket_index_q;
      claim_slot_q[claim_free_index]   <= claim_slot;
      claim_sig_q[claim_free_index]    <= r2_hash_q[KN_HASH_SIG_LSB+:KN_SIG_W];
    end
  end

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

  assign flk_idle = wb_empty && !flags_busy && !poison_busy && age_count_q == {(AGE_W + 1) {1'b0}} && !flk_age_rd_valid && ~|slot_busy_q && !p_valid_q && !r1_valid_q && !r2_valid_q &&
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

  always @(posedge clk) begin
    if (read_error) begin
      ev_code <= KN_EV_AXI_RD_ERR;
      ev_addr <= {r2_ctx_q[KN_CTX_W-1:0], 24'd0};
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

  wire unused = |{m_axi_bid, m_axi_rresp[0], serve_index, r2_age, age_answer_in_ready, r1_age_index[FS_ENTRY_W-1:BUCKET_W], intake_hash[KN_HASH_W-1:BUCKET_W],
      cfg_bucket_base[5:0], cfg_entry_base[5:0], m_axi_rlast, fill_in_ready, ins_in_ready, entry_in_ready,
      r2_rest, r2_next_entry, done_addr[ADDR_W-1:32], bucket_count_cfg};
endmodule
