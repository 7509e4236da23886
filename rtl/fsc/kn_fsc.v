// Flow-state cache
module kn_fsc (
    clk,
    rst_n,
    cfg_table_init_start,
    dsp_fsc_valid,
    dsp_fsc_ready,
    dsp_fsc_op,
    dsp_fsc_ctx,
    dsp_fsc_hash,
    dsp_fsc_key,
    dsp_fsc_stamp,
    dsp_fsc_class,
    dsp_fsc_syn,
    dsp_fsc_disp,
    dsp_fsc_line,
    dsp_fsc_unlock,
    dsp_fsc_entry,
    dsp_fsc_partner,
    dsp_fsc_seq,
    fsc_dsp_valid,
    fsc_dsp_op,
    fsc_dsp_ctx,
    fsc_dsp_status,
    fsc_dsp_line,
    fsc_dsp_entry,
    fsc_dsp_index,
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
    age_fsc_scrub_valid,
    age_fsc_scrub_ready,
    age_fsc_scrub_row,
    cnt_event,
    ev_valid,
    ev_code,
    ev_addr,
    ev_syndrome,
    ev_seq
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_table_init_start;
  input wire dsp_fsc_valid;
  output wire dsp_fsc_ready;
  input wire [1:0] dsp_fsc_op;
  input wire [KN_CTX_W-1:0] dsp_fsc_ctx;
  input wire [KN_HASH_W-1:0] dsp_fsc_hash;
  input wire [KN_KEY_W-1:0] dsp_fsc_key;
  input wire [KN_STAMP_W-1:0] dsp_fsc_stamp;
  input wire [KN_AGE_CLASS_W-1:0] dsp_fsc_class;
  input wire dsp_fsc_syn;
  input wire [2:0] dsp_fsc_disp;
  input wire [KN_LINE_W-1:0] dsp_fsc_line;
  input wire dsp_fsc_unlock;
  input wire [FS_ENTRY_W:0] dsp_fsc_entry;
  input wire dsp_fsc_partner;
  input wire [KN_SEQ_W-1:0] dsp_fsc_seq;
  output reg fsc_dsp_valid;
  output reg [1:0] fsc_dsp_op;
  output reg [KN_CTX_W-1:0] fsc_dsp_ctx;
  output reg [KN_STATUS_W-1:0] fsc_dsp_status;
  output reg [KN_LINE_W-1:0] fsc_dsp_line;
  output reg [FS_ENTRY_W:0] fsc_dsp_entry;
  output reg [FS_ENTRY_W-1:0] fsc_dsp_index;
  output wire fsc_flk_miss_valid;
  input wire fsc_flk_miss_ready;
  output wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  output wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  output wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  output wire fsc_flk_miss_syn;
  output wire fsc_flk_miss_age;
  output wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  output wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;
  output wire fsc_flk_wr_valid;
  input wire fsc_flk_wr_ready;
  output wire [1:0] fsc_flk_wr_kind;
  output wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  output wire [FS_ENTRY_W-1:0] fsc_flk_wr_entry;
  output wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  output wire [KN_LINE_W-1:0] fsc_flk_wr_line;
  input wire flk_fsc_fill_valid;
  output wire flk_fsc_fill_ready;
  input wire [KN_CTX_W-1:0] flk_fsc_fill_ctx;
  input wire [KN_STATUS_W-1:0] flk_fsc_fill_status;
  input wire [FS_ENTRY_W-1:0] flk_fsc_fill_entry;
  input wire [KN_HASH_W-1:0] flk_fsc_fill_hash;
  input wire [KN_LINE_W-1:0] flk_fsc_fill_line;
  input wire flk_fsc_ins_valid;
  output wire flk_fsc_ins_ready;
  input wire [KN_CTX_W-1:0] flk_fsc_ins_ctx;
  input wire flk_fsc_ins_ok;
  input wire [FS_ENTRY_W-1:0] flk_fsc_ins_entry;
  input wire flk_fsc_poison_done;
  // Line index (set and way) width, kept here because the lookup unit shares the defs file
  localparam integer FS_LINE_INDEX_W = KN_FSC_SET_W + KN_FSC_WAY_W;
  input wire age_fsc_scrub_valid;
  output wire age_fsc_scrub_ready;
  input wire [FS_LINE_INDEX_W-1:0] age_fsc_scrub_row;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output reg ev_valid;
  output reg [4:0] ev_code;
  output reg [31:0] ev_addr;
  output reg [31:0] ev_syndrome;
  output reg [KN_SEQ_W-1:0] ev_seq;
  integer index_1;
  integer index_2;
  integer index_3;

  localparam FQ_DEPTH = 8;
  localparam FQ_INDEX_W = 3;
  localparam FQ_URGENT = 6;
  localparam INS_DEPTH = 4;
  localparam MISS_DEPTH = 4;
  localparam MISS_COUNT_W = 3;
  localparam MISS_W = KN_CTX_W + KN_HASH_W + KN_KEY_W + 2 + KN_STAMP_W + KN_SEQ_W;
  localparam ECC_SOURCES = 5;
  localparam ECC_BACKLOG_W = 6;
  localparam ECC_THROTTLE = 32;
  localparam WR_DEPTH = 4;
  localparam WR_COUNT_W = 3;
  localparam ROW_W = KN_FSC_WAYS * 72;
  localparam WAY_W = KN_FSC_TAG_W + FS_ENTRY_W;
  localparam LINE_ROW_W = KN_LINE_W / 64 * 72;
  localparam WR_W = 2 + KN_CTX_W + FS_ENTRY_W + KN_HASH_W + KN_LINE_W;

  // Internal operations
  localparam [1:0] OP_LOOKUP = 2'd0;
  localparam [1:0] OP_RETIRE = 2'd1;
  localparam [1:0] OP_AGE = 2'd2;
  localparam [1:0] OP_INSTALL = 2'd3;

  // Answer sources
  localparam [1:0] SRC_REG = 2'd0;
  localparam [1:0] SRC_RAM = 2'd1;
  localparam [1:0] SRC_AGE = 2'd2;

  genvar way_index;

  // Command payload carried down the pipe
  reg                                b_valid_q;
  reg  [                        1:0] b_op_q;
  reg  [               KN_CTX_W-1:0] b_ctx_q;
  reg  [              KN_HASH_W-1:0] b_hash_q;
  reg  [               KN_KEY_W-1:0] b_key_q;
  reg  [             KN_STAMP_W-1:0] b_stamp_q;
  reg  [         KN_AGE_CLASS_W-1:0] b_class_q;
  reg                                b_syn_q;
  reg  [                        2:0] b_disp_q;
  reg  [              KN_LINE_W-1:0] b_line_q;
  reg                                b_unlock_q;
  reg  [               FS_ENTRY_W:0] b_entry_q;
  reg                                b_partner_q;
  reg  [               KN_SEQ_W-1:0] b_seq_q;
  reg  [             FQ_INDEX_W-1:0] b_fq_index_q;
  reg                                b_held_q;
  reg  [      KN_FSC_WAYS*WAY_W-1:0] b_row_held_q;
  reg  [            KN_FSC_WAYS-1:0] b_ce_held_q;
  reg  [            KN_FSC_WAYS-1:0] b_ue_held_q;

  reg                                c_valid_q;
  reg  [                        1:0] c_op_q;
  reg  [               KN_CTX_W-1:0] c_ctx_q;
  reg  [              KN_HASH_W-1:0] c_hash_q;
  reg  [               KN_KEY_W-1:0] c_key_q;
  reg  [             KN_STAMP_W-1:0] c_stamp_q;
  reg  [         KN_AGE_CLASS_W-1:0] c_class_q;
  reg                                c_syn_q;
  reg  [                        2:0] c_disp_q;
  reg  [              KN_LINE_W-1:0] c_line_q;
  reg                                c_unlock_q;
  reg  [               FS_ENTRY_W:0] c_entry_q;
  reg                                c_partner_q;
  reg  [               KN_SEQ_W-1:0] c_seq_q;
  reg  [             FQ_INDEX_W-1:0] c_fq_index_q;
  reg  [      KN_FSC_WAYS*WAY_W-1:0] c_row_q;
  reg  [            KN_FSC_WAYS-1:0] c_ce_q;
  reg  [            KN_FSC_WAYS-1:0] c_ue_q;

  // Line state flops
  reg  [KN_FSC_SETS*KN_FSC_WAYS-1:0] valid_q;
  reg  [KN_FSC_SETS*KN_FSC_WAYS-1:0] dirty_q;
  reg  [KN_FSC_SETS*KN_FSC_WAYS-1:0] pin_q;
  reg  [KN_FSC_SETS*KN_FSC_WAYS-1:0] poison_q;
  reg  [          KN_FSC_SETS*7-1:0] plru_q;

  reg                                active_q;
  reg                                c_first_q;
  reg                                d_valid_q;
  reg  [                        1:0] d_op_q;
  reg  [                        1:0] d_src_q;
  reg  [               KN_CTX_W-1:0] d_ctx_q;
  reg  [            KN_STATUS_W-1:0] d_status_q;
  reg                                d_compare_q;
  reg  [               KN_KEY_W-1:0] d_key_q;
  reg  [              KN_LINE_W-1:0] d_line_q;
  reg                                d_poison_q;
  reg  [               FS_ENTRY_W:0] d_entry_q;
  reg  [               KN_SEQ_W-1:0] d_seq_q;
  reg  [             KN_STAMP_W-1:0] d_stamp_q;
  reg  [         KN_AGE_CLASS_W-1:0] d_class_q;
  reg                                d_class_ram_q;
  reg  [           KN_FSC_SET_W-1:0] d_set_q;
  reg  [           KN_FSC_WAY_W-1:0] d_way_q;
  wire [           KN_LINE_W/64-1:0] data_rd_ue;
  wire                               d_from_ram = d_src_q != 2'd0;
  wire                               d_data_ue = d_valid_q && d_from_ram && |data_rd_ue;
  reg                                install_busy_q;
  wire                               install_retry;
  reg  [                KN_CTXS-1:0] age_ctx_q;
  reg  [                KN_CTXS-1:0] error_ctx_q;

  // Tag array
  wire                               a_issue;
  wire                               a_install;
  wire [           KN_FSC_SET_W-1:0] a_set;
  wire                               c_tag_write;
  wire [                  ROW_W-1:0] tag_rd_row;
  wire [                  ROW_W-1:0] tag_wr_row;
  wire [         KN_FSC_WAYS*64-1:0] tag_rd_data;
  wire [            KN_FSC_WAYS-1:0] tag_rd_ce;
  wire [            KN_FSC_WAYS-1:0] tag_rd_ue;
  wire [                        7:0] tag_rd_syndrome;
  wire [      KN_FSC_WAYS*WAY_W-1:0] tag_new_row;
  wire [         KN_FSC_WAYS*64-1:0] tag_new_data;
  wire [           KN_FSC_SET_W-1:0] c_set = c_hash_q[KN_HASH_SET_LSB+:KN_FSC_SET_W];
  wire [           KN_FSC_TAG_W-1:0] c_tag = c_hash_q[KN_HASH_TAG_LSB+:KN_FSC_TAG_W];

  // Rewrites of corrected rows take a port only in cycles the pipeline leaves it idle
  wire                               tag_fix_valid;
  wire [           KN_FSC_SET_W-1:0] tag_fix_set;
  wire [                  ROW_W-1:0] tag_fix_row;
  wire                               tag_fix_go;
  wire                               scrub_tag_go;
  wire [           KN_FSC_SET_W-1:0] scrub_tag_set = age_fsc_scrub_row[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];

  // Install writes use their own port, so the issue stage never waits for them
  kn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(KN_FSC_SETS)
  ) u_tags (
      .clk    (clk),
      .wr_en  (c_tag_write || tag_fix_go),
      .wr_addr(c_tag_write ? c_set : tag_fix_set),
      .wr_data(c_tag_write ? tag_wr_row : tag_fix_row),
      .rd_en  (a_issue || scrub_tag_go),
      .rd_addr(a_issue ? a_set : scrub_tag_set),
      .rd_data(tag_rd_row)
  );

  // Remember the install write of the issue cycle, which the read does not see
  reg                                tag_last_write_q;
  reg  [           KN_FSC_SET_W-1:0] tag_last_set_q;
  reg  [      KN_FSC_WAYS*WAY_W-1:0] tag_last_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_last_write_q <= 1'b0;
    end else begin
      tag_last_write_q <= c_tag_write;
    end
  end

  always @(posedge clk) begin
    if (c_tag_write) begin
      tag_last_set_q <= c_set;
      tag_last_row_q <= tag_new_row;
    end
  end

  kn_fsc_line_dec #(
      .WORDS(KN_FSC_WAYS)
  ) u_tag_dec (
      .row          (tag_rd_row),
      .data         (tag_rd_data),
      .correctable  (tag_rd_ce),
      .uncorrectable(tag_rd_ue),
      .syndrome     (tag_rd_syndrome)
  );

  generate
    for (way_index = 0; way_index < KN_FSC_WAYS; way_index = way_index + 1) begin : g_tag_pack
      assign tag_new_data[way_index*64+:64] = {
        {(64 - WAY_W) {1'b0}}, tag_new_row[way_index*WAY_W+:WAY_W]
      };
      wire unused_pad = |tag_rd_data[way_index*64+WAY_W+:64-WAY_W];
    end
  endgenerate

  kn_fsc_line_enc #(
      .WORDS(KN_FSC_WAYS)
  ) u_tag_enc (
      .data(tag_new_data),
      .row (tag_wr_row)
  );

  // Fetch queue
  wire                      fq_hit;
  wire [    FQ_INDEX_W-1:0] fq_hit_index;
  wire                      fq_head_valid;
  wire [    FQ_INDEX_W-1:0] fq_head_index;
  wire [    FQ_INDEX_W-1:0] fq_tail_index;
  wire                      fq_full;
  wire [KN_LOCK_HASH_W-1:0] head_hash;
  wire [      FQ_INDEX_W:0] fq_count;
  wire                      fq_live;
  wire                      fq_pin;
  wire                      fq_dirty;
  wire                      fq_poison;
  wire [KN_LOCK_HASH_W-1:0] fq_hash;
  wire [    FS_ENTRY_W-1:0] fq_entry;
  wire [     KN_LINE_W-1:0] fq_line;
  wire [    KN_STAMP_W-1:0] fq_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_class;
  wire                      fq_head_live;
  wire                      fq_head_pin;
  wire                      fq_head_dirty;
  wire                      fq_head_poison;
  wire [     KN_LINE_W-1:0] fq_head_line;
  wire [    KN_STAMP_W-1:0] fq_head_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_head_class;
  wire                      pend_go;
  wire                      fq_push;
  wire [KN_LOCK_HASH_W-1:0] fq_push_hash;
  wire [    FS_ENTRY_W-1:0] fq_push_entry;
  wire [     KN_LINE_W-1:0] fq_push_line;
  wire [    KN_STAMP_W-1:0] fq_push_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_push_class;
  wire                      fq_push_poison;
  wire                      fq_push_pin;
  reg                       fq_update;
  reg                       fq_update_line;
  reg                       fq_update_stamp;
  reg                       fq_update_class;
  reg                       fq_update_pin;
  reg                       fq_update_pin_data;
  reg                       fq_update_poison;
  reg                       fq_update_kill;
  reg                       fq_pop;
  wire                      fill_take;
  wire                      fill_has_line;
  wire                      clear = cfg_table_init_start;
  wire [    FQ_INDEX_W-1:0] fq_read_index = (c_op_q == OP_INSTALL) ? c_fq_index_q : fq_hit_index;

  kn_fsc_fq #(
      .DEPTH  (FQ_DEPTH),
      .INDEX_W(FQ_INDEX_W),
      .HASH_W (KN_LOCK_HASH_W),
      .ENTRY_W(FS_ENTRY_W),
      .LINE_W (KN_LINE_W)
  ) u_fq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .push              (fq_push),
      .push_hash         (fq_push_hash),
      .push_entry        (fq_push_entry),
      .push_line         (fq_push_line),
      .push_stamp        (fq_push_stamp),
      .push_class        (fq_push_class),
      .push_poison       (fq_push_poison),
      .push_pin          (fq_push_pin),
      .search_hash       (c_hash_q[KN_LOCK_HASH_W-1:0]),
      .hit               (fq_hit),
      .hit_index         (fq_hit_index),
      .update            (fq_update),
      .update_index      (fq_read_index),
      .update_line       (fq_update_line),
      .update_line_data  (c_line_q),
      .update_stamp      (fq_update_stamp),
      .update_stamp_data (c_stamp_q),
      .update_class      (fq_update_class),
      .update_class_data (c_class_q),
      .update_pin        (fq_update_pin),
      .update_pin_data   (fq_update_pin_data),
      .update_poison     (fq_update_poison),
      .update_poison_data(1'b0),
      .update_kill       (fq_update_kill),
      .pop               (fq_pop || pend_go),
      .head_valid        (fq_head_valid),
      .head_index        (fq_head_index),
      .tail_index        (fq_tail_index),
      .head_hash         (head_hash),
      .head_live         (fq_head_live),
      .head_pin          (fq_head_pin),
      .head_dirty        (fq_head_dirty),
      .head_poison       (fq_head_poison),
      .head_line         (fq_head_line),
      .head_stamp        (fq_head_stamp),
      .head_class        (fq_head_class),
      .full              (fq_full),
      .count             (fq_count),
      .entry_live        (fq_live),
      .entry_pin         (fq_pin),
      .entry_dirty       (fq_dirty),
      .entry_poison      (fq_poison),
      .entry_hash        (fq_hash),
      .entry_entry       (fq_entry),
      .entry_line        (fq_line),
      .entry_stamp       (fq_stamp),
      .entry_class       (fq_class),
      .read_index        (fq_read_index)
  );

  // Clear bytes 41 to 43, where the dispatcher places the entry index for firmware
  function automatic [KN_LINE_W-1:0] clear_index_bytes;
    input [KN_LINE_W-1:0] line;
    reg [KN_LINE_W-1:0] cleared;
    begin
      cleared = line;
      cleared[FS_HW_SPARE_LSB+:FS_HW_SPARE_W] = {FS_HW_SPARE_W{1'b0}};
      clear_index_bytes = cleared;
    end
  endfunction

  // Issue stage
  wire b_advance;
  wire a_free = !b_valid_q || b_advance;
  wire install_pending = fq_head_valid && !install_busy_q;
  // Install in cycles without a command. Only a nearly full queue takes a command's slot,
  // which happens when the miss channel holds the pipeline and the dispatcher waits anyway.
  assign a_install = install_pending && (fq_count >= FQ_URGENT[FQ_INDEX_W:0] || !dsp_fsc_valid);
  wire ecc_throttle;
  wire ecc_overflow;
  wire a_open = active_q && a_free && !ecc_throttle && !clear;
  assign a_issue = a_open && (a_install || dsp_fsc_valid);
  assign dsp_fsc_ready = a_open && !a_install;
  assign a_set = a_install ? head_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W] :
      dsp_fsc_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Tag read stage
  reg  [KN_FSC_WAYS*WAY_W-1:0] b_row_raw;
  reg  [KN_FSC_WAYS*WAY_W-1:0] b_row;
  reg  [      KN_FSC_WAYS-1:0] b_ce;
  reg  [      KN_FSC_WAYS-1:0] b_ue;
  wire                         c_accept;
  wire [     KN_FSC_SET_W-1:0] b_set = b_hash_q[KN_HASH_SET_LSB+:KN_FSC_SET_W];

  always @(*) begin
    for (index_1 = 0; index_1 < KN_FSC_WAYS; index_1 = index_1 + 1) begin
      b_row_raw[index_1*WAY_W+:WAY_W] = tag_rd_data[index_1*64+:WAY_W];
    end
    if (b_held_q) begin
      b_row = b_row_held_q;
      b_ce  = b_ce_held_q;
      b_ue  = b_ue_held_q;
    end else begin
      b_row = b_row_raw;
      b_ce  = tag_rd_ce;
      b_ue  = tag_rd_ue;
    end

    // Forward tag rows written in the read cycle and behind the read
    if (!b_held_q && tag_last_write_q && tag_last_set_q == b_set) begin
      b_row = tag_last_row_q;
      b_ce  = {KN_FSC_WAYS{1'b0}};
      b_ue  = {KN_FSC_WAYS{1'b0}};
    end
    if (c_tag_write && c_set == b_set) begin
      b_row = tag_new_row;
      b_ce  = {KN_FSC_WAYS{1'b0}};
      b_ue  = {KN_FSC_WAYS{1'b0}};
    end
  end

  assign b_advance = b_valid_q && c_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_held_q  <= 1'b0;
    end else begin
      if (a_issue) begin
        b_valid_q <= 1'b1;
        b_held_q  <= 1'b0;
      end else if (b_advance) begin
        b_valid_q <= 1'b0;
        b_held_q  <= 1'b0;
      end else if (b_valid_q) begin
        b_held_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (a_issue) begin
      b_op_q       <= a_install ? OP_INSTALL : dsp_fsc_op;
      b_ctx_q      <= dsp_fsc_ctx;
      b_hash_q     <= a_install ? {{(KN_HASH_W - KN_LOCK_HASH_W) {1'b0}}, head_hash} : dsp_fsc_hash;
      b_key_q      <= dsp_fsc_key;
      b_stamp_q    <= dsp_fsc_stamp;
      b_class_q    <= dsp_fsc_class;
      b_syn_q      <= dsp_fsc_syn;
      b_disp_q     <= dsp_fsc_disp;
      b_line_q     <= clear_index_bytes(dsp_fsc_line);
      b_unlock_q   <= dsp_fsc_unlock;
      b_entry_q    <= dsp_fsc_entry;
      b_partner_q  <= dsp_fsc_partner && !a_install;
      b_seq_q      <= a_install ? {KN_SEQ_W{1'b0}} : dsp_fsc_seq;
      b_fq_index_q <= fq_head_index;
    end
    if (b_valid_q && !b_advance) begin
      b_row_held_q <= b_row;
      b_ce_held_q  <= b_ce;
      b_ue_held_q  <= b_ue;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_busy_q <= 1'b0;
    end else if (clear) begin
      install_busy_q <= 1'b0;
    end else if (a_issue && a_install) begin
      install_busy_q <= 1'b1;
    end else if (fq_pop || pend_go || install_retry) begin
      install_busy_q <= 1'b0;
    end
  end

  // Execute stage
  wire [KN_FSC_WAYS-1:0] set_valid = valid_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] set_dirty = dirty_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] set_pin = pin_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] set_poison = poison_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] bad_ways = set_valid & c_ue_q;
  wire [KN_FSC_WAYS-1:0] good_ways = set_valid & ~c_ue_q;
  reg [KN_FSC_WAYS-1:0] tag_match;
  reg [KN_FSC_WAY_W-1:0] hit_way;
  wire cache_hit = |tag_match;
  wire [KN_FSC_WAY_W-1:0] victim;
  wire victim_found;
  wire [KN_FSC_WAY_W-1:0] touch_way;
  wire [6:0] plru_next;
  wire [FS_ENTRY_W-1:0] hit_entry = c_row_q[hit_way*WAY_W+KN_FSC_TAG_W+:FS_ENTRY_W];

  always @(*) begin
    hit_way = {KN_FSC_WAY_W{1'b0}};
    for (index_2 = 0; index_2 < KN_FSC_WAYS; index_2 = index_2 + 1) begin
      tag_match[index_2] = good_ways[index_2] && c_row_q[index_2*WAY_W+:KN_FSC_TAG_W] == c_tag;
      if (tag_match[index_2]) begin
        hit_way = index_2[KN_FSC_WAY_W-1:0];
      end
    end
  end

  kn_fsc_victim u_victim (
      .valid    (good_ways),
      .pin      (set_pin),
      .plru     (plru_q[c_set*7+:7]),
      .touch_way(touch_way),
      .victim   (victim),
      .found    (victim_found),
      .plru_next(plru_next)
  );

  // Write channel queue and eviction pipe
  reg ev1_valid_q;
  reg ev2_valid_q;
  wire [WR_COUNT_W-1:0] wr_count;
  wire wr_push_ready;
  wire                  wr_space = active_q && wr_push_ready &&
      wr_count < WR_DEPTH[WR_COUNT_W-1:0] - 1'b1 && !ev1_valid_q && !ev2_valid_q;
  wire miss_clear = wr_count == {WR_COUNT_W{1'b0}} && !ev1_valid_q && !ev2_valid_q;
  wire miss_held;
  wire miss_room;
  wire [MISS_COUNT_W-1:0] miss_count;
  wire miss_take = fsc_flk_miss_valid && fsc_flk_miss_ready;

  // Operation decode
  wire is_lookup = c_op_q == OP_LOOKUP;
  wire is_retire = c_op_q == OP_RETIRE;
  wire is_age = c_op_q == OP_AGE;
  wire is_install = c_op_q == OP_INSTALL;
  // After LOOKUP_ERROR the entry may exist, so every disposition acts as discard
  wire [2:0] disp = error_ctx_q[c_ctx_q] ? KN_DISP_DISCARD : c_disp_q;
  wire disp_write = disp == KN_DISP_WRITE || disp == KN_DISP_RELEARN;
  wire disp_insert = disp == KN_DISP_INSERT;
  wire disp_delete = disp == KN_DISP_DELETE;
  wire disp_relearn = disp == KN_DISP_RELEARN;
  wire disp_keep = disp == KN_DISP_DISCARD && !error_ctx_q[c_ctx_q];
  wire disp_update = disp_write || disp_insert;
  wire on_chip = fq_hit || cache_hit;
  wire entry_known = c_entry_q[FS_ENTRY_W];
  wire victim_dirty = good_ways[victim] && set_dirty[victim];

  // Stall conditions
  wire lookup_miss = (is_lookup || is_age) && !on_chip;
  wire retire_wr = is_retire && ((on_chip && disp_delete) ||
      (!on_chip && (((disp_write || disp_keep) && entry_known) || disp_insert ||
      (disp_delete && entry_known))));
  wire install_drop = is_install && fq_live && !victim_found;
  wire install_evict = is_install && fq_live && victim_found && victim_dirty;
  // An install without room for its write-back leaves the queue head for a later retry, so
  // the execute stage never stalls on an install
  wire install_skip = ((install_drop && fq_dirty) || install_evict) && !wr_space;
  // Poison write of a dirty line whose tag word is uncorrectable. The set's commands wait from
  // the tag error until the lookup unit reports the write decided, so no command of the set
  // can reach the flow's older DRAM state first.
  reg poison_busy_q;
  reg poison_read_q;
  reg [KN_FSC_SET_W-1:0] poison_set_q;
  reg [KN_FSC_WAY_W-1:0] poison_way_q;
  reg [KN_FSC_WAY_W-1:0] poison_way;
  wire [KN_FSC_WAYS-1:0] poison_ways = bad_ways & set_dirty;
  wire [KN_FSC_WAYS-1:0] scrub_poison_ways;
  wire [KN_FSC_SET_W-1:0] scrub_set;
  wire demand_poison = c_first_q && |poison_ways;
  wire poison_start = (demand_poison || |scrub_poison_ways) && !poison_busy_q;
  wire [KN_FSC_SET_W-1:0] poison_new_set = demand_poison ? c_set : scrub_set;
  wire poison_hold = (poison_start && c_set == poison_new_set) ||
      (poison_busy_q && c_set == poison_set_q);
  wire poison_go;

  always @(*) begin
    poison_way = {KN_FSC_WAY_W{1'b0}};
    for (index_3 = KN_FSC_WAYS - 1; index_3 >= 0; index_3 = index_3 - 1) begin
      if (demand_poison ? poison_ways[index_3] : scrub_poison_ways[index_3]) begin
        poison_way = index_3[KN_FSC_WAY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_busy_q <= 1'b0;
      poison_read_q <= 1'b0;
    end else if (clear) begin
      poison_busy_q <= 1'b0;
      poison_read_q <= 1'b0;
    end else if (poison_start) begin
      poison_busy_q <= 1'b1;
      poison_read_q <= 1'b1;
    end else begin
      if (poison_go) begin
        poison_read_q <= 1'b0;
      end
      if (flk_fsc_poison_done && !poison_read_q) begin
        poison_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (poison_start) begin
      poison_set_q <= poison_new_set;
      poison_way_q <= poison_way;
    end
  end

  wire c_stall = c_valid_q && (
      poison_hold ||
      (lookup_miss && !miss_room) ||
      (retire_wr && !wr_space));
  wire install_write = c_valid_q && is_install && fq_live && victim_found && !install_skip;
  wire c_done = c_valid_q && !c_stall;
  wire evict_start = c_done && install_evict && !install_skip;
  assign install_retry = c_done && is_install && install_skip;
  assign c_accept = !c_valid_q || c_done;
  assign c_tag_write = install_write;
  wire [KN_FSC_WAY_W-1:0] install_way = victim;
  assign touch_way = is_install ? install_way : hit_way;

  // New tag row for an install
  generate
    for (way_index = 0; way_index < KN_FSC_WAYS; way_index = way_index + 1) begin : g_new_row
      assign tag_new_row[way_index*WAY_W+:WAY_W] = (install_way == way_index) ?
          {fq_entry, fq_hash[KN_HASH_TAG_LSB+:KN_FSC_TAG_W]} : c_row_q[way_index*WAY_W+:WAY_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_first_q <= 1'b0;
    end else begin
      c_first_q <= b_advance;
      if (b_advance) begin
        c_valid_q <= 1'b1;
      end else if (c_done) begin
        c_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (b_advance) begin
      c_op_q       <= b_op_q;
      c_ctx_q      <= b_ctx_q;
      c_hash_q     <= b_hash_q;
      c_key_q      <= b_key_q;
      c_stamp_q    <= b_stamp_q;
      c_class_q    <= b_class_q;
      c_syn_q      <= b_syn_q;
      c_disp_q     <= b_disp_q;
      c_line_q     <= b_line_q;
      c_unlock_q   <= b_unlock_q;
      c_entry_q    <= b_entry_q;
      c_partner_q  <= b_partner_q;
      c_seq_q      <= b_seq_q;
      c_fq_index_q <= b_fq_index_q;
      c_row_q      <= b_row;
      c_ce_q       <= b_ce;
      c_ue_q       <= b_ue;
    end
  end

  // Actions of the execute stage
  wire c_go = c_valid_q && !c_stall;
  wire [KN_FSC_WAY_W-1:0] act_way = is_install ? install_way : hit_way;
  wire use_fq = fq_hit;
  wire use_cache = !fq_hit && cache_hit;
  reg data_rd;
  reg data_wr;
  reg [KN_LINE_W-1:0] data_wr_line;
  reg stamp_rd;
  reg stamp_wr;
  reg [KN_STAMP_W-1:0] stamp_wr_data;
  reg class_rd;
  reg class_wr;
  reg [KN_AGE_CLASS_W-1:0] class_wr_data;
  reg set_pin_bit;
  reg clear_pin_bit;
  reg set_dirty_bit;
  reg clear_poison_bit;
  reg invalidate_bit;
  reg evict_bit;
  reg install_bit;
  reg touch_bit;
  reg miss_send;
  reg wr_send;
  reg [1:0] wr_kind;
  reg [FS_ENTRY_W-1:0] wr_entry;
  reg [KN_LINE_W-1:0] wr_line;
  reg answer;
  reg [1:0] answer_op;
  reg [1:0] answer_src;
  reg [KN_STATUS_W-1:0] answer_status;
  reg answer_compare;
  reg [KN_LINE_W-1:0] answer_line;
  reg answer_poison;
  reg [FS_ENTRY_W:0] answer_entry;
  reg [KN_STAMP_W-1:0] answer_stamp;
  reg [KN_AGE_CLASS_W-1:0] answer_class;
  reg answer_class_ram;
  reg count_hit;
  reg count_miss;

  // Merge the hardware byte and stamp of a line
  function automatic [KN_LINE_W-1:0] merge_line;
    input [KN_LINE_W-1:0] line;
    input poison;
    input [KN_AGE_CLASS_W-1:0] class_value;
    input [KN_STAMP_W-1:0] stamp;
    reg [KN_LINE_W-1:0] merged;
    begin
      merged = line;
      merged[FS_HW_LSB+:FS_HW_WORD_W] = {FS_HW_WORD_W{1'b0}};
      merged[FS_HW_LSB+KN_HW_VALID] = 1'b1;
      merged[FS_HW_LSB+KN_HW_REPLY] = line[FS_HW_LSB+KN_HW_REPLY];
      merged[FS_HW_LSB+KN_HW_POISON] = poison;
      merged[FS_HW_LSB+KN_HW_CLASS_LSB+:KN_AGE_CLASS_W] = class_value;
      merged[FS_STAMP_LSB+:KN_STAMP_W] = stamp;
      merge_line = merged;
    end
  endfunction

  always @(*) begin
    data_rd = 1'b0;
    data_wr = 1'b0;
    data_wr_line = c_line_q;
    stamp_rd = 1'b0;
    stamp_wr = 1'b0;
    stamp_wr_data = c_stamp_q;
    class_rd = 1'b0;
    class_wr = 1'b0;
    class_wr_data = c_class_q;
    set_pin_bit = 1'b0;
    clear_pin_bit = 1'b0;
    set_dirty_bit = 1'b0;
    clear_poison_bit = 1'b0;
    invalidate_bit = 1'b0;
    evict_bit = 1'b0;
    install_bit = 1'b0;
    touch_bit = 1'b0;
    miss_send = 1'b0;
    wr_send = 1'b0;
    wr_kind = FS_WR_LINE;
    wr_entry = c_entry_q[FS_ENTRY_W-1:0];
    wr_line = merge_line(c_line_q, c_line_q[FS_HW_LSB+KN_HW_POISON], c_class_q, c_stamp_q);
    fq_update = 1'b0;
    fq_update_line = 1'b0;
    fq_update_stamp = 1'b0;
    fq_update_class = 1'b0;
    fq_update_pin = 1'b0;
    fq_update_pin_data = 1'b0;
    fq_update_poison = 1'b0;
    fq_update_kill = 1'b0;
    fq_pop = 1'b0;
    answer = 1'b0;
    answer_op = 2'd0;
    answer_src = SRC_REG;
    answer_status = KN_ST_HIT;
    answer_compare = 1'b0;
    answer_line = fq_line;
    answer_poison = 1'b0;
    answer_entry = {1'b1, use_fq ? fq_entry : hit_entry};
    answer_stamp = c_stamp_q;
    answer_class = fq_class;
    answer_class_ram = 1'b0;
    count_hit = 1'b0;
    count_miss = 1'b0;
    if (c_go) begin
      case (c_op_q)
        OP_LOOKUP, OP_AGE: begin
          if (on_chip) begin
            answer = 1'b1;
            answer_compare = 1'b1;
            count_hit = is_lookup;
            // Answer the stored stamp and leave it for the retire to write, because the
            // packet must see when its flow was last seen and the lock is held until then.
            if (use_fq) begin
              answer_poison = fq_poison;
              answer_stamp = fq_stamp;
              fq_update = is_lookup;
              fq_update_pin = 1'b1;
              fq_update_pin_data = 1'b1;
            end else begin
              answer_src = is_age ? SRC_AGE : SRC_RAM;
              answer_poison = set_poison[hit_way];
              answer_class_ram = 1'b1;
              data_rd = 1'b1;
              class_rd = 1'b1;
              stamp_rd = 1'b1;
              set_pin_bit = is_lookup;
              touch_bit = 1'b1;
            end
          end else begin
            miss_send  = 1'b1;
            count_miss = is_lookup;
          end
        end
        OP_RETIRE: begin
          answer = !c_unlock_q || c_partner_q || disp_insert;
          answer_op = 2'd1;
          answer_line = c_line_q;
          answer_status = (on_chip && !disp_delete) ? KN_ST_HIT : KN_ST_NOT_FOUND;
          if (use_fq) begin
            fq_update = 1'b1;
            fq_update_stamp = !disp_delete;
            fq_update_class = !disp_delete;
            fq_update_line = disp_update;
            fq_update_poison = disp_relearn;
            fq_update_pin = c_unlock_q;
            fq_update_pin_data = 1'b0;
            fq_update_kill = disp_delete;
          end else if (use_cache) begin
            data_wr = disp_update;
            stamp_wr = !disp_delete;
            class_wr = !disp_delete;
            set_dirty_bit = !disp_delete;
            clear_poison_bit = disp_relearn;
            clear_pin_bit = c_unlock_q;
            invalidate_bit = disp_delete;
            touch_bit = !disp_delete;
          end
          if (on_chip && disp_delete) begin
            wr_send = 1'b1;
            wr_kind = FS_WR_DELETE;
            wr_entry = use_fq ? fq_entry : hit_entry;
            answer_entry = {1'b0, wr_entry};
          end else if (on_chip) begin
            answer_entry = {1'b1, use_fq ? fq_entry : hit_entry};
          end else begin
            answer_entry = c_entry_q;
            if (disp_insert) begin
              wr_send = 1'b1;
              wr_kind = FS_WR_INSERT;
              answer  = 1'b0;
            end else if (entry_known && (disp_write || disp_keep)) begin
              // Write a discard through as well, so the flow keeps its new stamp
              wr_send = 1'b1;
              answer_status = KN_ST_HIT;
            end else if (entry_known && disp_delete) begin
              wr_send = 1'b1;
              wr_kind = FS_WR_DELETE;
              answer_entry = {1'b0, wr_entry};
            end
          end
        end
        default: begin
          if (!fq_live) begin
            fq_pop = 1'b1;
          end else if (install_skip) begin
            fq_pop = 1'b0;
          end else if (!victim_found) begin
            fq_pop   = 1'b1;
            wr_send  = fq_dirty;
            wr_entry = fq_entry;
            wr_line  = merge_line(fq_line, fq_poison, fq_class, fq_stamp);
          end else if (install_evict) begin
            // Read the dirty victim now and write the new line in a later idle cycle
            data_rd = 1'b1;
            stamp_rd = 1'b1;
            class_rd = 1'b1;
            evict_bit = 1'b1;
            touch_bit = 1'b1;
          end else begin
            fq_pop = 1'b1;
            install_bit = 1'b1;
            touch_bit = 1'b1;
            data_wr = 1'b1;
            data_wr_line = fq_line;
            stamp_wr = 1'b1;
            stamp_wr_data = fq_stamp;
            class_wr = 1'b1;
            class_wr_data = fq_class;
          end
        end
      endcase
    end
  end

  // Deferred write of a line installed over a dirty victim. It waits for a cycle in which the
  // execute stage leaves the arrays and the queue head alone, and the queue keeps serving the
  // line until then.
  reg pend_q;
  reg [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] pend_index_q;
  wire c_array_busy = data_rd || data_wr || stamp_rd || stamp_wr || class_rd || class_wr;
  wire c_head_update = fq_update && fq_read_index == fq_head_index;
  assign pend_go = pend_q && !c_array_busy && !c_head_update && !ev1_valid_q && !clear;
  assign poison_go = poison_read_q && !c_array_busy && !pend_go && wr_space && !clear;

  // Scrub reads take the arrays only in cycles that nothing else uses them, and the tag row
  // only when no command, install or tag write uses the tag ports
  wire scrub_wants_tag = age_fsc_scrub_row[KN_FSC_WAY_W-1:0] == {KN_FSC_WAY_W{1'b0}};
  assign age_fsc_scrub_ready = active_q && !clear && !ecc_throttle && !c_array_busy && !pend_go &&
      !poison_go && (!scrub_wants_tag || (!a_issue && !c_tag_write));
  wire scrub_go = age_fsc_scrub_valid && age_fsc_scrub_ready;
  assign scrub_tag_go = scrub_go && scrub_wants_tag;
  assign tag_fix_go = tag_fix_valid && !a_issue && !c_tag_write && !scrub_tag_go;
  reg scrub1_live_q;
  reg scrub1_tag_q;
  reg [FS_LINE_INDEX_W-1:0] scrub1_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub1_live_q <= 1'b0;
      scrub1_tag_q  <= 1'b0;
    end else begin
      // Rows of empty ways hold no line, so only a valid line's rows are checked
      scrub1_live_q <= scrub_go && valid_q[age_fsc_scrub_row];
      scrub1_tag_q  <= scrub_tag_go;
    end
  end

  always @(posedge clk) begin
    if (scrub_go) begin
      scrub1_index_q <= age_fsc_scrub_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else if (clear) begin
      pend_q <= 1'b0;
    end else if (evict_start) begin
      pend_q <= 1'b1;
    end else if (pend_go) begin
      pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (evict_start) begin
      pend_index_q <= {c_set, victim};
    end
  end

  // Data, stamp and class arrays
  wire [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] line_index = {c_set, act_way};
  wire [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] array_index = pend_go ? pend_index_q :
      (poison_go ? {poison_set_q, poison_way_q} : (scrub_go ? age_fsc_scrub_row : line_index));
  wire [LINE_ROW_W-1:0] data_wr_row;
  wire [LINE_ROW_W-1:0] data_rd_row;
  wire [KN_STAMP_W+7:0] stamp_rd_row;
  wire [KN_AGE_CLASS_W+7:0] class_rd_row;
  wire [KN_STAMP_W+7:0] stamp_wr_row;
  wire [KN_AGE_CLASS_W+7:0] class_wr_row;
  wire [7:0] stamp_check;
  wire [7:0] class_check;

  kn_fsc_line_enc #(
      .WORDS(KN_LINE_W / 64)
  ) u_data_enc (
      .data(pend_go ? fq_head_line : data_wr_line),
      .row (data_wr_row)
  );

  wire data_fix_valid;
  wire [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] data_fix_index;
  wire [LINE_ROW_W-1:0] data_fix_row;
  wire data_fix_go = data_fix_valid && !data_rd && !data_wr && !pend_go && !poison_go && !scrub_go;

  kn_ram_sp #(
      .WIDTH(LINE_ROW_W),
      .DEPTH(KN_FSC_SETS * KN_FSC_WAYS)
  ) u_data (
      .clk    (clk),
      .rd_en  (data_rd || poison_go || scrub_go),
      .wr_en  (data_wr || data_fix_go || pend_go),
      .addr   (data_fix_go ? data_fix_index : array_index),
      .wr_data(data_fix_go ? data_fix_row : data_wr_row),
      .rd_data(data_rd_row)
  );

  kn_fsc_word_enc u_stamp_enc (
      .data ({{(64 - KN_STAMP_W) {1'b0}}, pend_go ? fq_head_stamp : stamp_wr_data}),
      .check(stamp_check)
  );

  kn_fsc_word_enc u_class_enc (
      .data ({{(64 - KN_AGE_CLASS_W) {1'b0}}, pend_go ? fq_head_class : class_wr_data}),
      .check(class_check)
  );

  assign stamp_wr_row = {stamp_check, pend_go ? fq_head_stamp : stamp_wr_data};
  assign class_wr_row = {class_check, pend_go ? fq_head_class : class_wr_data};

  // Rewrites of corrected stamp and class rows
  wire stamp_fix_valid;
  wire [FS_LINE_INDEX_W-1:0] stamp_fix_index;
  wire [KN_STAMP_W-1:0] stamp_fix_data;
  wire [7:0] stamp_fix_check;
  wire class_fix_valid;
  wire [FS_LINE_INDEX_W-1:0] class_fix_index;
  wire [KN_AGE_CLASS_W-1:0] class_fix_data;
  wire [7:0] class_fix_check;
  wire side_port_idle = !pend_go && !poison_go && !scrub_go;
  wire stamp_fix_go = stamp_fix_valid && !stamp_rd && !stamp_wr && side_port_idle;
  wire class_fix_go = class_fix_valid && !class_rd && !class_wr && side_port_idle;

  kn_fsc_word_enc u_stamp_fix_enc (
      .data ({{(64 - KN_STAMP_W) {1'b0}}, stamp_fix_data}),
      .check(stamp_fix_check)
  );

  kn_fsc_word_enc u_class_fix_enc (
      .data ({{(64 - KN_AGE_CLASS_W) {1'b0}}, class_fix_data}),
      .check(class_fix_check)
  );

  kn_ram_sp #(
      .WIDTH(KN_STAMP_W + 8),
      .DEPTH(KN_FSC_SETS * KN_FSC_WAYS)
  ) u_stamps (
      .clk    (clk),
      .rd_en  (stamp_rd || poison_go || scrub_go),
      .wr_en  (stamp_wr || pend_go || stamp_fix_go),
      .addr   (stamp_fix_go ? stamp_fix_index : array_index),
      .wr_data(stamp_fix_go ? {stamp_fix_check, stamp_fix_data} : stamp_wr_row),
      .rd_data(stamp_rd_row)
  );

  kn_ram_sp #(
      .WIDTH(KN_AGE_CLASS_W + 8),
      .DEPTH(KN_FSC_SETS * KN_FSC_WAYS)
  ) u_classes (
      .clk    (clk),
      .rd_en  (class_rd || poison_go || scrub_go),
      .wr_en  (class_wr || pend_go || class_fix_go),
      .addr   (class_fix_go ? class_fix_index : array_index),
      .wr_data(class_fix_go ? {class_fix_check, class_fix_data} : class_wr_row),
      .rd_data(class_rd_row)
  );

  // Scrubbed tag row, checked as a command's read would be
  assign scrub_set = scrub1_index_q[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];
  wire [KN_FSC_WAYS-1:0] scrub_valid = valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] scrub_dirty = dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  wire [KN_FSC_WAYS-1:0] scrub_bad_ways = scrub1_tag_q ? scrub_valid & tag_rd_ue : {KN_FSC_WAYS{1'b0}};
  assign scrub_poison_ways = scrub_bad_ways & scrub_dirty;
  // Both tag checks can clear ways of one set in the same cycle
  wire [KN_FSC_WAYS-1:0] scrub_clear = scrub_bad_ways |
      ((c_first_q && c_set == scrub_set) ? bad_ways : {KN_FSC_WAYS{1'b0}});
  wire scrub_tag_ce = scrub1_tag_q && |(scrub_valid & tag_rd_ce);
  wire scrub_tag_ue = |scrub_bad_ways;
  wire [KN_FSC_WAYS*WAY_W-1:0] scrub_tag_fields = b_row_raw;

  // A scrubbed data row that is uncorrectable poisons its line unless the line is written now
  wire scrub_line_written = (data_wr && line_index == scrub1_index_q) ||
      (pend_go && pend_index_q == scrub1_index_q);
  wire scrub_poison_line = scrub1_live_q && |data_rd_ue && valid_q[scrub1_index_q] &&
      !scrub_line_written;

  // Line state updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      dirty_q  <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      pin_q    <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      poison_q <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      plru_q   <= {KN_FSC_SETS * 7{1'b0}};
    end else if (clear) begin
      valid_q <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      pin_q   <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
      dirty_q <= {KN_FSC_SETS * KN_FSC_WAYS{1'b0}};
    end else begin
      if (c_first_q && |bad_ways) begin
        valid_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= valid_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~bad_ways;
        pin_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= pin_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~bad_ways;
        dirty_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= dirty_q[c_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~bad_ways;
      end
      if (|scrub_bad_ways) begin
        valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
        pin_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= pin_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
        dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
      end
      if (touch_bit) begin
        plru_q[c_set*7+:7] <= plru_next;
      end
      if (set_pin_bit) begin
        pin_q[{c_set, act_way}] <= 1'b1;
      end
      if (clear_pin_bit) begin
        pin_q[{c_set, act_way}] <= 1'b0;
      end
      if (set_dirty_bit) begin
        dirty_q[{c_set, act_way}] <= 1'b1;
      end
      if (clear_poison_bit) begin
        poison_q[{c_set, act_way}] <= 1'b0;
      end
      if (invalidate_bit) begin
        valid_q[{c_set, act_way}] <= 1'b0;
        pin_q[{c_set, act_way}]   <= 1'b0;
        dirty_q[{c_set, act_way}] <= 1'b0;
      end
      if (evict_bit) begin
        valid_q[{c_set, act_way}]  <= 1'b0;
        pin_q[{c_set, act_way}]    <= 1'b0;
        dirty_q[{c_set, act_way}]  <= 1'b0;
        poison_q[{c_set, act_way}] <= 1'b0;
      end
      if (pend_go) begin
        valid_q[pend_index_q]  <= fq_head_live;
        dirty_q[pend_index_q]  <= fq_head_dirty;
        pin_q[pend_index_q]    <= fq_head_pin;
        poison_q[pend_index_q] <= fq_head_poison;
      end
      if (install_bit) begin
        valid_q[{c_set, act_way}]  <= 1'b1;
        dirty_q[{c_set, act_way}]  <= fq_dirty;
        pin_q[{c_set, act_way}]    <= fq_pin;
        poison_q[{c_set, act_way}] <= fq_poison;
      end
      if (d_data_ue) begin
        poison_q[{d_set_q, d_way_q}] <= 1'b1;
      end
      if (scrub_poison_line) begin
        poison_q[scrub1_index_q] <= 1'b1;
      end
    end
  end

  // Per-context lookup flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_ctx_q   <= {KN_CTXS{1'b0}};
      error_ctx_q <= {KN_CTXS{1'b0}};
    end else begin
      if (c_go && (is_lookup || is_retire)) begin
        error_ctx_q[c_ctx_q] <= 1'b0;
      end
      if (fill_take) begin
        error_ctx_q[flk_fsc_fill_ctx] <= flk_fsc_fill_status == KN_ST_LOOKUP_ERROR;
      end
      if (miss_send) begin
        age_ctx_q[c_ctx_q] <= is_age;
      end
    end
  end

  // Miss queue. Misses wait here for the channel, so the commands, installs and deferred
  // writes behind them go on. The head is offered only once the writes queued before it have
  // left, and stays offered once it is, so a miss never overtakes an eviction of its own line.
  reg miss_offered_q;
  wire [MISS_W-1:0] miss_head;

  kn_fifo #(
      .WIDTH  (MISS_W),
      .DEPTH  (MISS_DEPTH),
      .USE_RAM(0)
  ) u_miss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (miss_send),
      .in_ready (miss_room),
      .in_data  ({c_ctx_q, c_hash_q, c_key_q, c_syn_q && is_lookup && !c_partner_q, is_age, c_stamp_q, c_seq_q}),
      .out_valid(miss_held),
      .out_ready(fsc_flk_miss_ready && (miss_clear || miss_offered_q)),
      .out_data (miss_head),
      .count    (miss_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_offered_q <= 1'b0;
    end else begin
      miss_offered_q <= fsc_flk_miss_valid && !fsc_flk_miss_ready;
    end
  end

  assign fsc_flk_miss_valid = miss_held && (miss_clear || miss_offered_q);
  assign {fsc_flk_miss_ctx, fsc_flk_miss_hash, fsc_flk_miss_key, fsc_flk_miss_syn,
      fsc_flk_miss_age, fsc_flk_miss_stamp, fsc_flk_miss_seq} = miss_head;

  // Eviction pipe
  reg [FS_ENTRY_W-1:0] ev1_entry_q;
  reg ev1_poison_q;
  reg [1:0] ev1_kind_q;
  reg [1:0] ev2_kind_q;
  reg [KN_FSC_SET_W+KN_FSC_WAY_W-1:0] ev1_index_q;
  reg [FS_ENTRY_W-1:0] ev2_entry_q;
  reg [KN_LINE_W-1:0] ev2_line_q;
  wire [KN_LINE_W-1:0] data_rd_line;
  wire [KN_LINE_W/64-1:0] data_rd_ce;
  wire [7:0] data_rd_syndrome;
  wire [63:0] stamp_rd_word;
  wire [63:0] class_rd_word;
  wire stamp_rd_ce;
  wire stamp_rd_ue;
  wire class_rd_ce;
  wire class_rd_ue;
  wire [7:0] stamp_rd_syndrome;
  wire [7:0] class_rd_syndrome;

  kn_fsc_line_dec #(
      .WORDS(KN_LINE_W / 64)
  ) u_data_dec (
      .row          (data_rd_row),
      .data         (data_rd_line),
      .correctable  (data_rd_ce),
      .uncorrectable(data_rd_ue),
      .syndrome     (data_rd_syndrome)
  );

  kn_fsc_word_dec u_stamp_dec (
      .data         ({{(64 - KN_STAMP_W) {1'b0}}, stamp_rd_row[KN_STAMP_W-1:0]}),
      .check        (stamp_rd_row[KN_STAMP_W+:8]),
      .corrected    (stamp_rd_word),
      .syndrome     (stamp_rd_syndrome),
      .correctable  (stamp_rd_ce),
      .uncorrectable(stamp_rd_ue)
  );

  kn_fsc_word_dec u_class_dec (
      .data         ({{(64 - KN_AGE_CLASS_W) {1'b0}}, class_rd_row[KN_AGE_CLASS_W-1:0]}),
      .check        (class_rd_row[KN_AGE_CLASS_W+:8]),
      .corrected    (class_rd_word),
      .syndrome     (class_rd_syndrome),
      .correctable  (class_rd_ce),
      .uncorrectable(class_rd_ue)
  );

  wire unused_side = |{stamp_rd_word[63:KN_STAMP_W], class_rd_word[63:KN_AGE_CLASS_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev1_valid_q <= 1'b0;
      ev2_valid_q <= 1'b0;
    end else begin
      ev1_valid_q <= evict_start || poison_go;
      ev2_valid_q <= ev1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (evict_start) begin
      ev1_entry_q  <= c_row_q[victim*WAY_W+KN_FSC_TAG_W+:FS_ENTRY_W];
      ev1_poison_q <= set_poison[victim];
      ev1_index_q  <= {c_set, victim};
      ev1_kind_q   <= FS_WR_LINE;
    end
    // The entry index was in the lost tag word, so the lookup unit finds it by the key
    if (poison_go) begin
      ev1_entry_q  <= {FS_ENTRY_W{1'b0}};
      ev1_poison_q <= 1'b1;
      ev1_index_q  <= {poison_set_q, poison_way_q};
      ev1_kind_q   <= FS_WR_POISON;
    end
    if (ev1_valid_q) begin
      ev2_entry_q <= ev1_entry_q;
      ev2_kind_q  <= ev1_kind_q;
      ev2_line_q <= merge_line(
          data_rd_line,
          ev1_poison_q | (|data_rd_ue) | stamp_rd_ue | class_rd_ue,
          class_rd_word[KN_AGE_CLASS_W-1:0],
          stamp_rd_word[KN_STAMP_W-1:0]
      );
    end
  end

  // Write channel queue
  wire wr_push = ev2_valid_q || (wr_send && c_go);
  wire [WR_W-1:0] wr_push_data = ev2_valid_q ?
      {ev2_kind_q, c_ctx_q, ev2_entry_q, c_hash_q, ev2_line_q} :
      {wr_kind, c_ctx_q, wr_entry, c_hash_q, wr_line};
  wire [WR_W-1:0] wr_out_data;

  kn_fifo #(
      .WIDTH  (WR_W),
      .DEPTH  (WR_DEPTH),
      .USE_RAM(0),
      .COUNT_W(WR_COUNT_W)
  ) u_wr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_push),
      .in_ready (wr_push_ready),
      .in_data  (wr_push_data),
      .out_valid(fsc_flk_wr_valid),
      .out_ready(fsc_flk_wr_ready),
      .out_data (wr_out_data),
      .count    (wr_count)
  );

  assign {fsc_flk_wr_kind, fsc_flk_wr_ctx, fsc_flk_wr_entry, fsc_flk_wr_hash, fsc_flk_wr_line} =
      wr_out_data;

  // Answer stage

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= answer;
    end
  end

  always @(posedge clk) begin
    if (answer) begin
      d_op_q        <= answer_op;
      d_src_q       <= answer_src;
      d_ctx_q       <= c_ctx_q;
      d_status_q    <= answer_status;
      d_compare_q   <= answer_compare;
      d_key_q       <= c_key_q;
      d_line_q      <= answer_line;
      d_poison_q    <= answer_poison;
      d_entry_q     <= answer_entry;
      d_seq_q       <= (is_lookup || is_retire) ? c_seq_q : {KN_SEQ_W{1'b0}};
      d_stamp_q     <= answer_stamp;
      d_class_q     <= answer_class;
      d_class_ram_q <= answer_class_ram;
      d_set_q       <= c_set;
      d_way_q       <= act_way;
    end
  end

  wire [KN_LINE_W-1:0] d_line = d_from_ram ? data_rd_line : d_line_q;
  wire d_key_match = d_line[KN_KEY_W-1:0] == d_key_q;
  wire [KN_AGE_CLASS_W-1:0] d_class = d_class_ram_q ? class_rd_word[KN_AGE_CLASS_W-1:0] : d_class_q;
  wire [KN_STAMP_W-1:0] d_stamp = d_from_ram ? stamp_rd_word[KN_STAMP_W-1:0] : d_stamp_q;
  wire d_poisoned = d_poison_q || d_data_ue;
  reg [KN_STATUS_W-1:0] d_status;

  always @(*) begin
    d_status = d_status_q;
    // Answer an uncorrectable data row as poisoned before the key compare, because its key
    // bytes cannot be trusted
    if (d_op_q == 2'd0) begin
      if (d_compare_q && !d_key_match && !d_data_ue) begin
        d_status = KN_ST_ALIAS;
      end else if (d_poisoned) begin
        d_status = KN_ST_POISONED;
      end
    end
  end

  // Lookup answers of a line and retire outcomes of an existing entry carry its index
  wire d_index_valid = d_entry_q[FS_ENTRY_W] && ((d_op_q == 2'd0 && (d_status == KN_ST_HIT ||
      d_status == KN_ST_NEW || d_status == KN_ST_POISONED)) ||
      (d_op_q == 2'd1 && d_status == KN_ST_HIT));

  // Answers, fills and insert decisions share the output
  assign fill_has_line = flk_fsc_fill_status == KN_ST_HIT || flk_fsc_fill_status == KN_ST_NEW ||
      flk_fsc_fill_status == KN_ST_POISONED;
  // A fill that finds the fetch queue full is answered and not installed, like one that finds
  // its set pinned. Waiting for room would stall the read returns behind evictions that wait for
  // those same reads.
  assign flk_fsc_fill_ready = active_q && !d_valid_q && !clear;
  assign fill_take = flk_fsc_fill_valid && flk_fsc_fill_ready;
  assign flk_fsc_ins_ready = active_q && !d_valid_q && !flk_fsc_fill_valid;
  wire ins_take = flk_fsc_ins_valid && flk_fsc_ins_ready;

  // Keep the line of an insert retire until its decision, then install it clean like a fill,
  // because the insert writes the same line to DRAM
  wire ins_capture = c_go && wr_send && wr_kind == FS_WR_INSERT;
  wire ins_found;
  wire [KN_LOCK_HASH_W-1:0] ins_hash;
  wire [KN_LINE_W-1:0] ins_line;
  wire [KN_STAMP_W-1:0] ins_stamp;
  wire [KN_AGE_CLASS_W-1:0] ins_class;
  wire ins_poison;
  wire ins_pin;

  kn_fsc_insbuf #(
      .DEPTH  (INS_DEPTH),
      .CTX_W  (KN_CTX_W),
      .HASH_W (KN_LOCK_HASH_W),
      .LINE_W (KN_LINE_W),
      .STAMP_W(KN_STAMP_W),
      .CLASS_W(KN_AGE_CLASS_W)
  ) u_insbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .capture       (ins_capture),
      .capture_ctx   (c_ctx_q),
      .capture_hash  (c_hash_q[KN_LOCK_HASH_W-1:0]),
      .capture_line  (wr_line),
      .capture_stamp (c_stamp_q),
      .capture_class (c_class_q),
      .capture_poison(c_line_q[FS_HW_LSB+KN_HW_POISON]),
      .capture_pin   (!c_unlock_q),
      .release_valid (ins_take),
      .release_ctx   (flk_fsc_ins_ctx),
      .found         (ins_found),
      .found_hash    (ins_hash),
      .found_line    (ins_line),
      .found_stamp   (ins_stamp),
      .found_class   (ins_class),
      .found_poison  (ins_poison),
      .found_pin     (ins_pin)
  );

  // Fills and insert decisions never meet, so they share the queue's push
  wire ins_install = ins_take && flk_fsc_ins_ok && ins_found && !fq_full;
  assign fq_push = (fill_take && fill_has_line && !fq_full) || ins_install;
  assign fq_push_hash = ins_install ? ins_hash : flk_fsc_fill_hash[KN_LOCK_HASH_W-1:0];
  assign fq_push_entry = ins_install ? flk_fsc_ins_entry : flk_fsc_fill_entry;
  assign fq_push_line = ins_install ? ins_line : clear_index_bytes(flk_fsc_fill_line);
  assign fq_push_stamp = ins_install ? ins_stamp :
      flk_fsc_fill_line[FS_STAMP_LSB+:KN_STAMP_W];
  assign fq_push_class = ins_install ? ins_class :
      flk_fsc_fill_line[FS_HW_LSB+KN_HW_CLASS_LSB+:KN_AGE_CLASS_W];
  assign fq_push_poison = ins_install ? ins_poison : flk_fsc_fill_status == KN_ST_POISONED;
  assign fq_push_pin = ins_install ? ins_pin : !age_ctx_q[flk_fsc_fill_ctx];
  wire ins_answer = ins_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_dsp_valid <= 1'b0;
    end else begin
      fsc_dsp_valid <= d_valid_q || fill_take || ins_answer;
    end
  end

  always @(posedge clk) begin
    if (d_valid_q) begin
      fsc_dsp_op <= d_op_q;
      fsc_dsp_ctx <= d_ctx_q;
      fsc_dsp_status <= d_status;
      fsc_dsp_line <= (d_op_q == 2'd0) ? merge_line(d_line, d_poisoned, d_class, d_stamp) : d_line;
      fsc_dsp_entry <= d_entry_q;
      fsc_dsp_index <= d_index_valid ? d_entry_q[FS_ENTRY_W-1:0] : {FS_ENTRY_W{1'b0}};
    end else if (fill_take) begin
      fsc_dsp_op     <= 2'd0;
      fsc_dsp_ctx    <= flk_fsc_fill_ctx;
      fsc_dsp_status <= flk_fsc_fill_status;
      fsc_dsp_line   <= flk_fsc_fill_line;
      fsc_dsp_entry  <= {fill_has_line, flk_fsc_fill_entry};
      fsc_dsp_index  <= fill_has_line ? flk_fsc_fill_entry : {FS_ENTRY_W{1'b0}};
    end else if (ins_take) begin
      fsc_dsp_op     <= 2'd1;
      fsc_dsp_ctx    <= flk_fsc_ins_ctx;
      fsc_dsp_status <= flk_fsc_ins_ok ? KN_ST_HIT : KN_ST_NOT_FOUND;
      fsc_dsp_entry  <= {flk_fsc_ins_ok, flk_fsc_ins_entry};
      fsc_dsp_index  <= flk_fsc_ins_ok ? flk_fsc_ins_entry : {FS_ENTRY_W{1'b0}};
    end
  end

  // ECC events
  wire tag_ce = c_first_q && |(set_valid & c_ce_q);
  wire tag_ue = c_first_q && |bad_ways;
  wire side_read = d_valid_q && d_from_ram || ev1_valid_q || scrub1_live_q;
  wire data_ce = side_read && |data_rd_ce;
  wire data_ue = side_read && |data_rd_ue;
  wire class_read = d_valid_q && d_class_ram_q || ev1_valid_q || scrub1_live_q;
  wire stamp_read = d_valid_q && d_from_ram || ev1_valid_q || scrub1_live_q;

  wire stamp_ce = stamp_read && stamp_rd_ce;
  wire stamp_ue = stamp_read && stamp_rd_ue;
  wire class_ce = class_read && class_rd_ce;
  wire class_ue = class_read && class_rd_ue;

  // Line rows read together, and the line they belong to
  wire line_ce = data_ce || stamp_ce || class_ce;
  wire line_ue = data_ue || stamp_ue || class_ue;
  wire [FS_LINE_INDEX_W-1:0] line_event_index = ev1_valid_q ? ev1_index_q :
      (scrub1_live_q ? scrub1_index_q : {d_set_q, d_way_q});
  wire line_event_demand = !ev1_valid_q && !scrub1_live_q;

  // Each array reports at most one row a cycle, and every report is counted
  kn_fsc_events #(
      .SOURCES  (ECC_SOURCES),
      .BACKLOG_W(ECC_BACKLOG_W),
      .THROTTLE (ECC_THROTTLE)
  ) u_events (
      .clk        (clk),
      .rst_n      (rst_n),
      .hit        (count_hit),
      .miss       (count_miss),
      .corrected  ({tag_ce, scrub_tag_ce, data_ce, stamp_ce, class_ce}),
      .uncorrected({tag_ue, scrub_tag_ue, data_ue, stamp_ue, class_ue}),
      .cnt_event  (cnt_event),
      .throttle   (ecc_throttle),
      .overflow   (ecc_overflow)
  );

  // Queue corrected tag and data rows for rewrite. Every write to a queued row cancels its
  // rewrite, because the queued copy would put the older value back.
  wire [KN_FSC_WAYS*WAY_W-1:0] tag_fix_fields;
  wire [KN_FSC_WAYS*64-1:0] tag_fix_words;
  wire [KN_LINE_W-1:0] data_fix_line;

  kn_fsc_rewrite #(
      .INDEX_W(KN_FSC_SET_W),
      .DATA_W (KN_FSC_WAYS * WAY_W),
      .DEPTH  (2)
  ) u_tag_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       ((tag_ce && !(|c_ue_q)) || (scrub_tag_ce && !(|tag_rd_ue))),
      .push_index (tag_ce ? c_set : scrub_set),
      .push_data  (tag_ce ? c_row_q : scrub_tag_fields),
      .write      (c_tag_write),
      .write_index(c_set),
      .out_valid  (tag_fix_valid),
      .out_take   (tag_fix_go),
      .out_index  (tag_fix_set),
      .out_data   (tag_fix_fields)
  );

  generate
    for (way_index = 0; way_index < KN_FSC_WAYS; way_index = way_index + 1) begin : g_fix_pack
      assign tag_fix_words[way_index*64+:64] = {
        {(64 - WAY_W) {1'b0}}, tag_fix_fields[way_index*WAY_W+:WAY_W]
      };
    end
  endgenerate

  kn_fsc_line_enc #(
      .WORDS(KN_FSC_WAYS)
  ) u_tag_fix_enc (
      .data(tag_fix_words),
      .row (tag_fix_row)
  );

  kn_fsc_rewrite #(
      .INDEX_W(KN_FSC_SET_W + KN_FSC_WAY_W),
      .DATA_W (KN_LINE_W),
      .DEPTH  (2)
  ) u_data_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (data_ce && !data_ue),
      .push_index (line_event_index),
      .push_data  (data_rd_line),
      .write      (data_wr || pend_go),
      .write_index(array_index),
      .out_valid  (data_fix_valid),
      .out_take   (data_fix_go),
      .out_index  (data_fix_index),
      .out_data   (data_fix_line)
  );

  kn_fsc_line_enc #(
      .WORDS(KN_LINE_W / 64)
  ) u_data_fix_enc (
      .data(data_fix_line),
      .row (data_fix_row)
  );

  kn_fsc_rewrite #(
      .INDEX_W(FS_LINE_INDEX_W),
      .DATA_W (KN_STAMP_W),
      .DEPTH  (2)
  ) u_stamp_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (stamp_ce),
      .push_index (line_event_index),
      .push_data  (stamp_rd_word[KN_STAMP_W-1:0]),
      .write      (stamp_wr || pend_go),
      .write_index(array_index),
      .out_valid  (stamp_fix_valid),
      .out_take   (stamp_fix_go),
      .out_index  (stamp_fix_index),
      .out_data   (stamp_fix_data)
  );

  kn_fsc_rewrite #(
      .INDEX_W(FS_LINE_INDEX_W),
      .DATA_W (KN_AGE_CLASS_W),
      .DEPTH  (2)
  ) u_class_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear),
      .push       (class_ce),
      .push_index (line_event_index),
      .push_data  (class_rd_word[KN_AGE_CLASS_W-1:0]),
      .write      (class_wr || pend_go),
      .write_index(array_index),
      .out_valid  (class_fix_valid),
      .out_take   (class_fix_go),
      .out_index  (class_fix_index),
      .out_data   (class_fix_data)
  );

  // Error log, one event a cycle. The data, stamp and class rows of one line read make one
  // event, uncorrectable first, and take the cycle ahead of a tag row's event.
  reg [7:0] line_syndrome;

  always @(*) begin
    if (line_ue) begin
      line_syndrome = data_ue ? data_rd_syndrome : (stamp_ue ? stamp_rd_syndrome : class_rd_syndrome);
    end else begin
      line_syndrome = data_ce ? data_rd_syndrome : (stamp_ce ? stamp_rd_syndrome : class_rd_syndrome);
    end
  end

  wire tag_event_demand = is_lookup || is_retire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= tag_ue || line_ue || tag_ce || line_ce || scrub_tag_ce || scrub_tag_ue;
    end
  end

  always @(posedge clk) begin
    if (line_ue || line_ce) begin
      ev_code     <= line_ue ? KN_EV_ECC_UNCORR : KN_EV_ECC_CORR;
      ev_addr     <= {20'd0, line_event_index};
      ev_syndrome <= {24'd0, line_syndrome};
      ev_seq      <= line_event_demand ? d_seq_q : {KN_SEQ_W{1'b0}};
    end else begin
      ev_code     <= (tag_ue || (!tag_ce && scrub_tag_ue)) ? KN_EV_ECC_UNCORR : KN_EV_ECC_CORR;
      ev_addr     <= {1'b1, 22'd0, (tag_ue || tag_ce) ? c_set : scrub_set};
      ev_syndrome <= 32'd0;
      ev_seq      <= ((tag_ue || tag_ce) && tag_event_demand) ? c_seq_q : {KN_SEQ_W{1'b0}};
    end
  end

  wire unused_inputs = |{flk_fsc_fill_hash[KN_HASH_W-1:KN_LOCK_HASH_W], c_hash_q[KN_HASH_W-1:KN_LOCK_HASH_W], fq_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W],
      tag_rd_syndrome, fq_tail_index, fsc_flk_wr_valid, ecc_overflow, miss_count, miss_take};
endmodule
