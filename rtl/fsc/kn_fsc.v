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
  input wire [FS_OP_W-1:0] dsp_fsc_op;
  input wire [KN_CTX_W-1:0] dsp_fsc_ctx;
  input wire [KN_HASH_W-1:0] dsp_fsc_hash;
  input wire [KN_KEY_W-1:0] dsp_fsc_key;
  input wire [KN_STAMP_W-1:0] dsp_fsc_stamp;
  input wire [KN_AGE_CLASS_W-1:0] dsp_fsc_class;
  input wire dsp_fsc_syn;
  input wire [FS_DISP_W-1:0] dsp_fsc_disp;
  input wire [KN_LINE_W-1:0] dsp_fsc_line;
  input wire dsp_fsc_unlock;
  input wire [FS_ENTRY_W:0] dsp_fsc_entry;
  input wire dsp_fsc_partner;
  input wire [KN_SEQ_W-1:0] dsp_fsc_seq;
  output wire fsc_dsp_valid;
  output wire [FS_OP_W-1:0] fsc_dsp_op;
  output wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  output wire [KN_STATUS_W-1:0] fsc_dsp_status;
  output wire [KN_LINE_W-1:0] fsc_dsp_line;
  output wire [FS_ENTRY_W:0] fsc_dsp_entry;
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
  output wire [FS_WR_KIND_W-1:0] fsc_flk_wr_kind;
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
  input wire age_fsc_scrub_valid;
  output wire age_fsc_scrub_ready;
  input wire [FS_LINE_INDEX_W-1:0] age_fsc_scrub_row;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output wire ev_valid;
  output wire [FS_EV_CODE_W-1:0] ev_code;
  output wire [FS_EV_WORD_W-1:0] ev_addr;
  output wire [FS_EV_WORD_W-1:0] ev_syndrome;
  output wire [KN_SEQ_W-1:0] ev_seq;

  localparam integer SRC_W = 2;
  localparam integer STAMP_ROW_W = KN_STAMP_W + FS_CHECK_W;
  localparam integer CLASS_ROW_W = KN_AGE_CLASS_W + FS_CHECK_W;
  localparam integer TAG_FIELDS_W = KN_FSC_WAYS * FS_TAG_FIELD_W;

  integer way_3;
  genvar way_index;
  wire clear = cfg_table_init_start;
  reg clear_q;

  // Issue and tag stages
  wire a_issue;
  wire a_install;
  wire [KN_FSC_SET_W-1:0] a_set;
  wire [TAG_FIELDS_W-1:0] b_row_raw;
  wire [KN_FSC_SET_W-1:0] b_set;
  wire c_done;
  wire c_valid_q;
  wire c_first_q;
  wire [FS_OP_W-1:0] c_op_q;
  wire [KN_CTX_W-1:0] c_ctx_q;
  wire [KN_HASH_W-1:0] c_hash_q;
  wire [KN_KEY_W-1:0] c_key_q;
  wire [KN_STAMP_W-1:0] c_stamp_q;
  wire [KN_AGE_CLASS_W-1:0] c_class_q;
  wire c_syn_q;
  wire [FS_DISP_W-1:0] c_disp_q;
  wire [KN_LINE_W-1:0] c_line_q;
  wire c_unlock_q;
  wire [FS_ENTRY_W:0] c_entry_q;
  wire c_partner_q;
  wire [KN_SEQ_W-1:0] c_seq_q;
  wire [FS_FQ_INDEX_W-1:0] c_fq_index_q;
  wire [TAG_FIELDS_W-1:0] c_row_q;
  wire [KN_FSC_WAYS-1:0] c_ce_q;
  wire [KN_FSC_WAYS-1:0] c_ue_q;
  wire [KN_FSC_SET_W-1:0] c_set = c_hash_q[KN_HASH_SET_LSB+:KN_FSC_SET_W];
  wire [KN_FSC_TAG_W-1:0] c_tag = c_hash_q[KN_HASH_TAG_LSB+:KN_FSC_TAG_W];

  // Tag array
  wire c_tag_write;
  wire [FS_TAG_ROW_W-1:0] tag_rd_row;
  wire [FS_TAG_ROW_W-1:0] tag_wr_row;
  wire [KN_FSC_WAYS*FS_WORD_W-1:0] tag_rd_data;
  wire [KN_FSC_WAYS-1:0] tag_rd_ce;
  wire [KN_FSC_WAYS-1:0] tag_rd_ue;
  wire [FS_CHECK_W-1:0] tag_rd_syndrome;
  wire [TAG_FIELDS_W-1:0] tag_new_row;
  wire [KN_FSC_WAYS*FS_WORD_W-1:0] tag_new_data;

  // Rewrites of corrected rows take a port only in cycles the pipeline leaves it idle
  wire tag_fix_valid;
  wire [KN_FSC_SET_W-1:0] tag_fix_set;
  wire [FS_TAG_ROW_W-1:0] tag_fix_row;
  wire tag_fix_go;
  wire scrub_tag_go;

  // Take a scrub read into a buffer of one entry, so that the ready toward the aging unit
  // comes from flops. The read leaves the buffer in the first cycle that the arrays allow.
  reg scrub_wait_q;
  reg [FS_LINE_INDEX_W-1:0] scrub_row_q;
  wire active;
  assign age_fsc_scrub_ready = active && !scrub_wait_q;
  wire scrub_take = age_fsc_scrub_valid && age_fsc_scrub_ready;
  wire [KN_FSC_SET_W-1:0] scrub_tag_set = scrub_row_q[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];

  // Scrub read stage
  reg scrub1_live_q;
  reg scrub1_tag_q;
  reg [FS_LINE_INDEX_W-1:0] scrub1_index_q;

  // Empty every tag row at table initialization. Scrub checks the tag words of empty ways too,
  // so power-up content would otherwise be reported.
  reg tag_init_q;
  reg [KN_FSC_SET_W-1:0] tag_init_set_q;
  wire [FS_TAG_ROW_W-1:0] tag_empty_row;
  wire tag_init_go = tag_init_q && !c_tag_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_init_q     <= 1'b0;
      tag_init_set_q <= {KN_FSC_SET_W{1'b0}};
    end else if (clear_q) begin
      tag_init_q     <= 1'b1;
      tag_init_set_q <= {KN_FSC_SET_W{1'b0}};
    end else if (tag_init_go) begin
      tag_init_q     <= tag_init_set_q != {KN_FSC_SET_W{1'b1}};
      tag_init_set_q <= tag_init_set_q + 1'b1;
    end
  end

  kn_fsc_line_enc #(
      .WORDS(KN_FSC_WAYS)
  ) u_tag_empty_enc (
      .data({(KN_FSC_WAYS * FS_WORD_W) {1'b0}}),
      .row (tag_empty_row)
  );

  // Install writes use their own port, so the issue stage never waits for them
  kn_fsc_tag_ram #(
      .WIDTH(FS_TAG_ROW_W),
      .DEPTH(KN_FSC_SETS)
  ) u_tags (
      .clk    (clk),
      .wr_en  (c_tag_write || tag_init_go || tag_fix_go),
      .wr_addr(c_tag_write ? c_set : (tag_init_go ? tag_init_set_q : tag_fix_set)),
      .wr_data(c_tag_write ? tag_wr_row : (tag_init_go ? tag_empty_row : tag_fix_row)),
      .rd_en  (a_issue || scrub_tag_go),
      .rd_addr(a_issue ? a_set : scrub_tag_set),
      .rd_data(tag_rd_row)
  );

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
      assign tag_new_data[way_index*FS_WORD_W+:FS_WORD_W] = {
        {(FS_WORD_W - FS_TAG_FIELD_W) {1'b0}}, tag_new_row[way_index*FS_TAG_FIELD_W+:FS_TAG_FIELD_W]
      };
      wire unused_pad = |tag_rd_data[way_index*FS_WORD_W+FS_TAG_FIELD_W+:FS_WORD_W-FS_TAG_FIELD_W];
    end
  endgenerate

  kn_fsc_line_enc #(
      .WORDS(KN_FSC_WAYS)
  ) u_tag_enc (
      .data(tag_new_data),
      .row (tag_wr_row)
  );

  // Fetch queue
  wire fq_hit;
  wire [FS_FQ_INDEX_W-1:0] fq_hit_index;
  wire fq_head_valid;
  wire [FS_FQ_INDEX_W-1:0] fq_head_index;
  wire [FS_FQ_INDEX_W-1:0] fq_tail_index;
  wire fq_full;
  wire [KN_LOCK_HASH_W-1:0] head_hash;
  wire [FS_FQ_INDEX_W:0] fq_count;
  wire fq_live;
  wire fq_pin;
  wire fq_dirty;
  wire fq_poison;
  wire [KN_LOCK_HASH_W-1:0] fq_hash;
  wire [FS_ENTRY_W-1:0] fq_entry;
  wire [KN_LINE_W-1:0] fq_line;
  wire [KN_STAMP_W-1:0] fq_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_class;
  wire fq_head_live;
  wire fq_pend_live;
  wire fq_pend_pin;
  wire fq_pend_dirty;
  wire fq_pend_poison;
  wire [KN_LINE_W-1:0] fq_pend_line;
  wire [KN_STAMP_W-1:0] fq_pend_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_pend_class;
  wire pend_go;
  wire pend_q;
  wire pend_install_q;
  wire [FS_FQ_INDEX_W-1:0] pend_fq_index_q;
  wire install_busy;
  // Pop a dead head at once, so it never takes an issue cycle
  wire fq_head_drop = fq_head_valid && !fq_head_live && !install_busy;
  wire fq_push;
  wire [KN_LOCK_HASH_W-1:0] fq_push_hash;
  wire [FS_ENTRY_W-1:0] fq_push_entry;
  wire [KN_LINE_W-1:0] fq_push_line;
  wire [KN_STAMP_W-1:0] fq_push_stamp;
  wire [KN_AGE_CLASS_W-1:0] fq_push_class;
  wire fq_push_poison;
  wire fq_push_pin;
  wire fq_update;
  wire fq_update_line;
  wire fq_update_stamp;
  wire fq_update_class;
  wire fq_update_pin;
  wire fq_update_pin_data;
  wire fq_update_poison;
  wire fq_update_kill;
  wire fq_pop;
  wire is_install;
  wire [FS_FQ_INDEX_W-1:0] fq_read_index = is_install ? c_fq_index_q : fq_hit_index;

  kn_fsc_fq #(
      .DEPTH  (FS_FQ_DEPTH),
      .INDEX_W(FS_FQ_INDEX_W),
      .HASH_W (KN_LOCK_HASH_W),
      .ENTRY_W(FS_ENTRY_W),
      .LINE_W (KN_LINE_W),
      .STAMP_W(KN_STAMP_W),
      .CLASS_W(KN_AGE_CLASS_W)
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
      .drop              (pend_go),
      .drop_index        (pend_fq_index_q),
      .pop               (fq_pop || fq_head_drop),
      .head_valid        (fq_head_valid),
      .head_index        (fq_head_index),
      .tail_index        (fq_tail_index),
      .head_hash         (head_hash),
      .head_live         (fq_head_live),
      .pend_index        (pend_fq_index_q),
      .pend_live         (fq_pend_live),
      .pend_pin          (fq_pend_pin),
      .pend_dirty        (fq_pend_dirty),
      .pend_poison       (fq_pend_poison),
      .pend_line         (fq_pend_line),
      .pend_stamp        (fq_pend_stamp),
      .pend_class        (fq_pend_class),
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
      .read_install      (is_install),
      .install_index     (c_fq_index_q)
  );

  // Issue and tag stages
  wire ecc_throttle;
  wire poison_full;
  wire ecc_overflow;
  wire install_retry;

  kn_fsc_tag u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .dsp_fsc_valid  (dsp_fsc_valid),
      .dsp_fsc_ready  (dsp_fsc_ready),
      .dsp_fsc_op     (dsp_fsc_op),
      .dsp_fsc_ctx    (dsp_fsc_ctx),
      .dsp_fsc_hash   (dsp_fsc_hash),
      .dsp_fsc_key    (dsp_fsc_key),
      .dsp_fsc_stamp  (dsp_fsc_stamp),
      .dsp_fsc_class  (dsp_fsc_class),
      .dsp_fsc_syn    (dsp_fsc_syn),
      .dsp_fsc_disp   (dsp_fsc_disp),
      .dsp_fsc_line   (dsp_fsc_line),
      .dsp_fsc_unlock (dsp_fsc_unlock),
      .dsp_fsc_entry  (dsp_fsc_entry),
      .dsp_fsc_partner(dsp_fsc_partner),
      .dsp_fsc_seq    (dsp_fsc_seq),
      .fq_head_valid  (fq_head_valid),
      .fq_head_index  (fq_head_index),
      .fq_head_hash   (head_hash),
      .fq_head_live   (fq_head_live),
      .pend_busy      (pend_q),
      .install_done   (fq_pop || (pend_go && pend_install_q) || install_retry),
      .install_busy   (install_busy),
      .throttle       (ecc_throttle || tag_init_q || poison_full),
      .tag_rd_data    (tag_rd_data),
      .tag_rd_ce      (tag_rd_ce),
      .tag_rd_ue      (tag_rd_ue),
      .tag_write      (c_tag_write),
      .tag_write_set  (c_set),
      .tag_write_row  (tag_new_row),
      .active         (active),
      .a_issue        (a_issue),
      .a_install      (a_install),
      .a_set          (a_set),
      .b_row_raw      (b_row_raw),
      .b_set          (b_set),
      .c_done         (c_done),
      .c_valid_q      (c_valid_q),
      .c_first_q      (c_first_q),
      .c_op_q         (c_op_q),
      .c_ctx_q        (c_ctx_q),
      .c_hash_q       (c_hash_q),
      .c_key_q        (c_key_q),
      .c_stamp_q      (c_stamp_q),
      .c_class_q      (c_class_q),
      .c_syn_q        (c_syn_q),
      .c_disp_q       (c_disp_q),
      .c_line_q       (c_line_q),
      .c_unlock_q     (c_unlock_q),
      .c_entry_q      (c_entry_q),
      .c_partner_q    (c_partner_q),
      .c_seq_q        (c_seq_q),
      .c_fq_index_q   (c_fq_index_q),
      .c_row_q        (c_row_q),
      .c_ce_q         (c_ce_q),
      .c_ue_q         (c_ue_q)
  );

  // Line state of the execute stage's set
  wire [KN_FSC_WAYS-1:0] set_valid;
  wire [KN_FSC_WAYS-1:0] set_dirty;
  wire [KN_FSC_WAYS-1:0] set_pin;
  wire [KN_FSC_WAYS-1:0] set_poison;
  wire [FS_PLRU_W-1:0] set_plru;

  // Execute stage
  wire [KN_FSC_WAY_W-1:0] act_way;
  wire answer;
  wire [KN_AGE_CLASS_W-1:0] answer_class;
  wire answer_class_ram;
  wire answer_compare;
  wire [FS_ENTRY_W:0] answer_entry;
  wire [KN_LINE_W-1:0] answer_line;
  wire [FS_OP_W-1:0] answer_op;
  wire answer_poison;
  wire [SRC_W-1:0] answer_src;
  wire [KN_STAMP_W-1:0] answer_stamp;
  wire [KN_STATUS_W-1:0] answer_status;
  wire [KN_FSC_WAYS-1:0] bad_ways;
  wire c_array_busy;
  wire c_go;
  wire class_rd;
  wire class_wr;
  wire [KN_AGE_CLASS_W-1:0] class_wr_data;
  wire clear_pin_bit;
  wire clear_poison_bit;
  wire count_hit;
  wire count_miss;
  wire data_rd;
  wire data_wr;
  wire [KN_LINE_W-1:0] data_wr_line;
  wire evict_bit;
  wire evict_start;
  wire install_bit;
  wire install_dirty_bit;
  wire install_pin_bit;
  wire install_poison_bit;
  wire invalidate_bit;
  wire is_age;
  wire is_lookup;
  wire is_retire;
  wire miss_send;
  wire [FS_LINE_INDEX_W-1:0] pend_index_q;
  wire [FS_PLRU_W-1:0] plru_next;
  wire poison_go;
  wire poison_overflow;
  wire [KN_FSC_SET_W-1:0] poison_set_q;
  wire [KN_FSC_WAY_W-1:0] poison_way;
  wire set_dirty_bit;
  wire set_pin_bit;
  wire stamp_rd;
  wire stamp_wr;
  wire [KN_STAMP_W-1:0] stamp_wr_data;
  wire touch_bit;
  wire [KN_FSC_WAY_W-1:0] victim;
  wire [FS_ENTRY_W-1:0] wr_entry;
  wire [FS_WR_KIND_W-1:0] wr_kind;
  wire [KN_LINE_W-1:0] wr_line;
  wire wr_send;
  wire [FS_LINE_INDEX_W-1:0] ev1_index_q;
  wire ev1_valid_q;
  wire exec_error;
  wire miss_room;
  wire [KN_FSC_WAYS-1:0] scrub_poison_ways;
  wire [KN_FSC_SET_W-1:0] scrub_set;
  wire wr_space;

  kn_fsc_exec u_exec (
      .clk                (clk),
      .rst_n              (rst_n),
      .c_class_q          (c_class_q),
      .c_disp_q           (c_disp_q),
      .c_entry_q          (c_entry_q),
      .c_first_q          (c_first_q),
      .c_line_q           (c_line_q),
      .c_op_q             (c_op_q),
      .c_partner_q        (c_partner_q),
      .c_row_q            (c_row_q),
      .c_set              (c_set),
      .c_stamp_q          (c_stamp_q),
      .c_tag              (c_tag),
      .c_ue_q             (c_ue_q),
      .c_unlock_q         (c_unlock_q),
      .c_valid_q          (c_valid_q),
      .clear              (clear),
      .ev1_valid_q        (ev1_valid_q),
      .exec_error         (exec_error),
      .flk_fsc_poison_done(flk_fsc_poison_done),
      .fq_class           (fq_class),
      .fq_dirty           (fq_dirty),
      .fq_entry           (fq_entry),
      .fq_hash            (fq_hash),
      .fq_head_index      (fq_head_index),
      .fq_hit             (fq_hit),
      .fq_hit_index       (fq_hit_index),
      .fq_line            (fq_line),
      .fq_live            (fq_live),
      .fq_pin             (fq_pin),
      .fq_poison          (fq_poison),
      .fq_read_index      (fq_read_index),
      .fq_stamp           (fq_stamp),
      .install_busy       (install_busy),
      .miss_room          (miss_room),
      .scrub_check        (scrub1_tag_q),
      .scrub_poison_ways  (scrub_poison_ways),
      .scrub_set          (scrub_set),
      .set_dirty          (set_dirty),
      .set_pin            (set_pin),
      .set_plru           (set_plru),
      .set_poison         (set_poison),
      .set_valid          (set_valid),
      .wr_space           (wr_space),
      .act_way            (act_way),
      .answer             (answer),
      .answer_class       (answer_class),
      .answer_class_ram   (answer_class_ram),
      .answer_compare     (answer_compare),
      .answer_entry       (answer_entry),
      .answer_line        (answer_line),
      .answer_op          (answer_op),
      .answer_poison      (answer_poison),
      .answer_src         (answer_src),
      .answer_stamp       (answer_stamp),
      .answer_status      (answer_status),
      .bad_ways           (bad_ways),
      .c_array_busy       (c_array_busy),
      .c_done             (c_done),
      .c_go               (c_go),
      .c_tag_write        (c_tag_write),
      .class_rd           (class_rd),
      .class_wr           (class_wr),
      .class_wr_data      (class_wr_data),
      .clear_pin_bit      (clear_pin_bit),
      .clear_poison_bit   (clear_poison_bit),
      .count_hit          (count_hit),
      .count_miss         (count_miss),
      .data_rd            (data_rd),
      .data_wr            (data_wr),
      .data_wr_line       (data_wr_line),
      .evict_bit          (evict_bit),
      .evict_start        (evict_start),
      .fq_pop             (fq_pop),
      .fq_update          (fq_update),
      .fq_update_class    (fq_update_class),
      .fq_update_kill     (fq_update_kill),
      .fq_update_line     (fq_update_line),
      .fq_update_pin      (fq_update_pin),
      .fq_update_pin_data (fq_update_pin_data),
      .fq_update_poison   (fq_update_poison),
      .fq_update_stamp    (fq_update_stamp),
      .install_bit        (install_bit),
      .install_dirty_bit  (install_dirty_bit),
      .install_pin_bit    (install_pin_bit),
      .install_poison_bit (install_poison_bit),
      .install_retry      (install_retry),
      .invalidate_bit     (invalidate_bit),
      .is_age             (is_age),
      .is_install         (is_install),
      .is_lookup          (is_lookup),
      .is_retire          (is_retire),
      .miss_send          (miss_send),
      .pend_fq_index_q    (pend_fq_index_q),
      .pend_go            (pend_go),
      .pend_index_q       (pend_index_q),
      .pend_install_q     (pend_install_q),
      .pend_q             (pend_q),
      .plru_next          (plru_next),
      .poison_full        (poison_full),
      .poison_go          (poison_go),
      .poison_overflow    (poison_overflow),
      .poison_set_q       (poison_set_q),
      .poison_way         (poison_way),
      .set_dirty_bit      (set_dirty_bit),
      .set_pin_bit        (set_pin_bit),
      .stamp_rd           (stamp_rd),
      .stamp_wr           (stamp_wr),
      .stamp_wr_data      (stamp_wr_data),
      .tag_new_row        (tag_new_row),
      .touch_bit          (touch_bit),
      .victim             (victim),
      .wr_entry           (wr_entry),
      .wr_kind            (wr_kind),
      .wr_line            (wr_line),
      .wr_send            (wr_send)
  );

  // Scrub reads take the arrays only in cycles that nothing else uses them, and the tag row
  // only when no command, install or tag write uses the tag ports
  wire scrub_wants_tag = scrub_row_q[KN_FSC_WAY_W-1:0] == {KN_FSC_WAY_W{1'b0}};
  wire scrub_go = scrub_wait_q && !clear_q && !tag_init_q && !ecc_throttle && !poison_full && !c_array_busy &&
      !pend_go && !poison_go && (!scrub_wants_tag || (!a_issue && !c_tag_write));
  assign scrub_tag_go = scrub_go && scrub_wants_tag;
  assign tag_fix_go = tag_fix_valid && !a_issue && !c_tag_write && !tag_init_q && !scrub_tag_go;
  wire scrub_row_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= 1'b0;
    end else if (scrub_take) begin
      scrub_wait_q <= 1'b1;
    end else if (scrub_go) begin
      scrub_wait_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (scrub_take) begin
      scrub_row_q <= age_fsc_scrub_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub1_live_q <= 1'b0;
      scrub1_tag_q  <= 1'b0;
    end else begin
      // Rows of empty ways hold no line, so only a valid line's rows are checked
      scrub1_live_q <= scrub_go && scrub_row_valid;
      scrub1_tag_q  <= scrub_tag_go;
    end
  end

  always @(posedge clk) begin
    if (scrub_go) begin
      scrub1_index_q <= scrub_row_q;
    end
  end

  // Data, stamp and class arrays
  wire [FS_LINE_INDEX_W-1:0] line_index = {c_set, act_way};
  wire [FS_LINE_INDEX_W-1:0] array_index = pend_go ? pend_index_q :
      (poison_go ? {poison_set_q, poison_way} : (scrub_go ? scrub_row_q : line_index));
  wire [FS_LINE_ROW_W-1:0] data_wr_row;
  wire [FS_LINE_ROW_W-1:0] data_rd_row;
  wire [STAMP_ROW_W-1:0] stamp_rd_row;
  wire [CLASS_ROW_W-1:0] class_rd_row;
  wire [STAMP_ROW_W-1:0] stamp_wr_row;
  wire [CLASS_ROW_W-1:0] class_wr_row;
  wire [FS_CHECK_W-1:0] stamp_check;
  wire [FS_CHECK_W-1:0] class_check;
  wire [KN_STAMP_W-1:0] stamp_wr_value = pend_go ? fq_pend_stamp : stamp_wr_data;
  wire [KN_AGE_CLASS_W-1:0] class_wr_value = pend_go ? fq_pend_class : class_wr_data;
  wire data_fix_valid;
  wire [FS_LINE_INDEX_W-1:0] data_fix_index;
  wire [FS_LINE_ROW_W-1:0] data_fix_row;
  wire stamp_fix_valid;
  wire [FS_LINE_INDEX_W-1:0] stamp_fix_index;
  wire [STAMP_ROW_W-1:0] stamp_fix_row;
  wire class_fix_valid;
  wire [FS_LINE_INDEX_W-1:0] class_fix_index;
  wire [CLASS_ROW_W-1:0] class_fix_row;
  wire side_port_idle = !pend_go && !poison_go && !scrub_go;
  wire data_fix_go = data_fix_valid && !data_rd && !data_wr && side_port_idle;
  wire stamp_fix_go = stamp_fix_valid && !stamp_rd && !stamp_wr && side_port_idle;
  wire class_fix_go = class_fix_valid && !class_rd && !class_wr && side_port_idle;

  kn_fsc_line_enc #(
      .WORDS(FS_LINE_WORDS)
  ) u_data_enc (
      .data(pend_go ? fq_pend_line : data_wr_line),
      .row (data_wr_row)
  );

  kn_fsc_ram #(
      .WIDTH(FS_LINE_ROW_W),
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
      .data ({{(FS_WORD_W - KN_STAMP_W) {1'b0}}, stamp_wr_value}),
      .check(stamp_check)
  );

  kn_fsc_word_enc u_class_enc (
      .data ({{(FS_WORD_W - KN_AGE_CLASS_W) {1'b0}}, class_wr_value}),
      .check(class_check)
  );

  assign stamp_wr_row = {stamp_check, stamp_wr_value};
  assign class_wr_row = {class_check, class_wr_value};

  kn_fsc_ram #(
      .WIDTH(STAMP_ROW_W),
      .DEPTH(KN_FSC_SETS * KN_FSC_WAYS)
  ) u_stamps (
      .clk    (clk),
      .rd_en  (stamp_rd || poison_go || scrub_go),
      .wr_en  (stamp_wr || pend_go || stamp_fix_go),
      .addr   (stamp_fix_go ? stamp_fix_index : array_index),
      .wr_data(stamp_fix_go ? stamp_fix_row : stamp_wr_row),
      .rd_data(stamp_rd_row)
  );

  kn_fsc_ram #(
      .WIDTH(CLASS_ROW_W),
      .DEPTH(KN_FSC_SETS * KN_FSC_WAYS)
  ) u_classes (
      .clk    (clk),
      .rd_en  (class_rd || poison_go || scrub_go),
      .wr_en  (class_wr || pend_go || class_fix_go),
      .addr   (class_fix_go ? class_fix_index : array_index),
      .wr_data(class_fix_go ? class_fix_row : class_wr_row),
      .rd_data(class_rd_row)
  );

  // Decode the rows read
  wire [KN_LINE_W-1:0] data_rd_line;
  wire [FS_LINE_WORDS-1:0] data_rd_ce;
  wire [FS_LINE_WORDS-1:0] data_rd_ue;
  wire [FS_CHECK_W-1:0] data_rd_syndrome;
  wire [FS_WORD_W-1:0] stamp_rd_word;
  wire [FS_WORD_W-1:0] class_rd_word;
  wire stamp_rd_ce;
  wire stamp_rd_ue;
  wire class_rd_ce;
  wire class_rd_ue;
  wire [FS_CHECK_W-1:0] stamp_rd_syndrome;
  wire [FS_CHECK_W-1:0] class_rd_syndrome;

  kn_fsc_line_dec #(
      .WORDS(FS_LINE_WORDS)
  ) u_data_dec (
      .row          (data_rd_row),
      .data         (data_rd_line),
      .correctable  (data_rd_ce),
      .uncorrectable(data_rd_ue),
      .syndrome     (data_rd_syndrome)
  );

  kn_fsc_word_dec u_stamp_dec (
      .data         ({{(FS_WORD_W - KN_STAMP_W) {1'b0}}, stamp_rd_row[KN_STAMP_W-1:0]}),
      .check        (stamp_rd_row[KN_STAMP_W+:FS_CHECK_W]),
      .corrected    (stamp_rd_word),
      .syndrome     (stamp_rd_syndrome),
      .correctable  (stamp_rd_ce),
      .uncorrectable(stamp_rd_ue)
  );

  kn_fsc_word_dec u_class_dec (
      .data         ({{(FS_WORD_W - KN_AGE_CLASS_W) {1'b0}}, class_rd_row[KN_AGE_CLASS_W-1:0]}),
      .check        (class_rd_row[KN_AGE_CLASS_W+:FS_CHECK_W]),
      .corrected    (class_rd_word),
      .syndrome     (class_rd_syndrome),
      .correctable  (class_rd_ce),
      .uncorrectable(class_rd_ue)
  );

  wire [KN_STAMP_W-1:0] read_stamp = stamp_rd_word[KN_STAMP_W-1:0];
  wire [KN_AGE_CLASS_W-1:0] read_class = class_rd_word[KN_AGE_CLASS_W-1:0];
  wire unused_side = |{stamp_rd_word[FS_WORD_W-1:KN_STAMP_W], class_rd_word[FS_WORD_W-1:KN_AGE_CLASS_W]};

  // Scrubbed tag row, checked as a command's read would be
  wire [KN_FSC_WAYS-1:0] scrub_valid;
  wire [KN_FSC_WAYS-1:0] scrub_dirty;
  wire scrub_index_valid;
  assign scrub_set = scrub1_index_q[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];
  wire [KN_FSC_WAYS-1:0] scrub_bad_ways = scrub1_tag_q ? scrub_valid & tag_rd_ue : {KN_FSC_WAYS{1'b0}};
  assign scrub_poison_ways = scrub_bad_ways & scrub_dirty;
  // Both tag checks can clear ways of one set in the same cycle
  wire [KN_FSC_WAYS-1:0] scrub_clear = scrub_bad_ways |
      ((c_first_q && c_set == scrub_set) ? bad_ways : {KN_FSC_WAYS{1'b0}});
  // Every way's tag word is checked, and one of an empty way that cannot be corrected is
  // rewritten empty
  wire scrub_tag_ce = scrub1_tag_q && |tag_rd_ce;
  wire scrub_tag_ue = scrub1_tag_q && |tag_rd_ue;
  wire [KN_FSC_WAYS-1:0] scrub_empty_ue = scrub1_tag_q ? ~scrub_valid & tag_rd_ue : {KN_FSC_WAYS{1'b0}};
  wire scrub_tag_fix = (scrub_tag_ce || |scrub_empty_ue) && !(|scrub_bad_ways);
  reg [TAG_FIELDS_W-1:0] scrub_fix_fields;

  always @(*) begin
    scrub_fix_fields = b_row_raw;
    for (way_3 = 0; way_3 < KN_FSC_WAYS; way_3 = way_3 + 1) begin
      if (scrub_empty_ue[way_3]) begin
        scrub_fix_fields[way_3*FS_TAG_FIELD_W+:FS_TAG_FIELD_W] = {FS_TAG_FIELD_W{1'b0}};
      end
    end
  end

  // A scrubbed data row that is uncorrectable poisons its line unless the line is written now
  wire scrub_line_written = (data_wr && line_index == scrub1_index_q) ||
      (pend_go && pend_index_q == scrub1_index_q);
  wire scrub_poison_line = scrub1_live_q && |data_rd_ue && scrub_index_valid && !scrub_line_written;

  // Answer stage
  wire d_valid_q;
  wire d_from_ram;
  wire d_class_ram_q;
  wire d_data_ue;
  wire [FS_LINE_INDEX_W-1:0] d_index_q;
  wire [KN_SEQ_W-1:0] d_seq_q;

  // Line state
  kn_fsc_state u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .next_set         (b_set),
      .exec_hold        (c_valid_q && !c_done),
      .exec_set         (c_set),
      .exec_way         (act_way),
      .set_valid        (set_valid),
      .set_dirty        (set_dirty),
      .set_pin          (set_pin),
      .set_poison       (set_poison),
      .set_plru         (set_plru),
      .tag_bad          (c_first_q && |bad_ways),
      .tag_bad_ways     (bad_ways),
      .touch            (touch_bit),
      .plru_next        (plru_next),
      .pin_set          (set_pin_bit),
      .pin_clear        (clear_pin_bit),
      .dirty_set        (set_dirty_bit),
      .poison_clear     (clear_poison_bit),
      .invalidate       (invalidate_bit),
      .evict            (evict_bit),
      .install          (install_bit),
      .install_dirty    (install_dirty_bit),
      .install_pin      (install_pin_bit),
      .install_poison   (install_poison_bit),
      .pend_go          (pend_go),
      .pend_index       (pend_index_q),
      .pend_live        (fq_pend_live),
      .pend_dirty       (fq_pend_dirty),
      .pend_pin         (fq_pend_pin),
      .pend_poison      (fq_pend_poison),
      .answer_poison    (d_data_ue),
      .answer_index     (d_index_q),
      .scrub_row        (scrub_row_q),
      .scrub_row_valid  (scrub_row_valid),
      .scrub_valid      (scrub_valid),
      .scrub_dirty      (scrub_dirty),
      .scrub_bad        (|scrub_bad_ways),
      .scrub_clear      (scrub_clear),
      .scrub_poison     (scrub_poison_line),
      .scrub_index      (scrub1_index_q),
      .scrub_index_valid(scrub_index_valid)
  );

  // Miss queue, eviction pipe and write queue
  kn_fsc_wr u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .miss_send         (miss_send),
      .miss_ctx          (c_ctx_q),
      .miss_hash         (c_hash_q),
      .miss_key          (c_key_q),
      .miss_syn          (c_syn_q && is_lookup && !c_partner_q),
      .miss_age          (is_age),
      .miss_stamp        (c_stamp_q),
      .miss_seq          (c_seq_q),
      .miss_room         (miss_room),
      .fsc_flk_miss_valid(fsc_flk_miss_valid),
      .fsc_flk_miss_ready(fsc_flk_miss_ready),
      .fsc_flk_miss_ctx  (fsc_flk_miss_ctx),
      .fsc_flk_miss_hash (fsc_flk_miss_hash),
      .fsc_flk_miss_key  (fsc_flk_miss_key),
      .fsc_flk_miss_syn  (fsc_flk_miss_syn),
      .fsc_flk_miss_age  (fsc_flk_miss_age),
      .fsc_flk_miss_stamp(fsc_flk_miss_stamp),
      .fsc_flk_miss_seq  (fsc_flk_miss_seq),
      .evict_start       (evict_start),
      .evict_entry       (c_row_q[victim*FS_TAG_FIELD_W+KN_FSC_TAG_W+:FS_ENTRY_W]),
      .evict_poison      (set_poison[victim]),
      .evict_index       ({c_set, victim}),
      .poison_go         (poison_go),
      .poison_index      ({poison_set_q, poison_way}),
      .read_line         (data_rd_line),
      .read_ue           ((|data_rd_ue) | stamp_rd_ue | class_rd_ue),
      .read_stamp        (read_stamp),
      .read_class        (read_class),
      .ev1_valid_q       (ev1_valid_q),
      .ev1_index_q       (ev1_index_q),
      .wr_send           (wr_send && c_go),
      .wr_kind           (wr_kind),
      .wr_ctx            (c_ctx_q),
      .wr_entry          (wr_entry),
      .wr_hash           (c_hash_q),
      .wr_line           (wr_line),
      .wr_space          (wr_space),
      .fsc_flk_wr_valid  (fsc_flk_wr_valid),
      .fsc_flk_wr_ready  (fsc_flk_wr_ready),
      .fsc_flk_wr_kind   (fsc_flk_wr_kind),
      .fsc_flk_wr_ctx    (fsc_flk_wr_ctx),
      .fsc_flk_wr_entry  (fsc_flk_wr_entry),
      .fsc_flk_wr_hash   (fsc_flk_wr_hash),
      .fsc_flk_wr_line   (fsc_flk_wr_line)
  );

  // Answers, fills and insert decisions
  kn_fsc_answer u_answer (
      .clk                (clk),
      .rst_n              (rst_n),
      .active             (active),
      .clear              (clear),
      .answer             (answer),
      .answer_op          (answer_op),
      .answer_src         (answer_src),
      .answer_status      (answer_status),
      .answer_compare     (answer_compare),
      .answer_line        (answer_line),
      .answer_poison      (answer_poison),
      .answer_entry       (answer_entry),
      .answer_stamp       (answer_stamp),
      .answer_class       (answer_class),
      .answer_class_ram   (answer_class_ram),
      .answer_seq         ((is_lookup || is_retire) ? c_seq_q : {KN_SEQ_W{1'b0}}),
      .exec_go            (c_go),
      .exec_command       (is_lookup || is_retire),
      .exec_ctx           (c_ctx_q),
      .exec_key           (c_key_q),
      .exec_index         (line_index),
      .exec_error         (exec_error),
      .miss_send          (miss_send),
      .miss_age           (is_age),
      .read_line          (data_rd_line),
      .read_ue            (data_rd_ue),
      .read_stamp         (read_stamp),
      .read_class         (read_class),
      .d_valid_q          (d_valid_q),
      .d_from_ram         (d_from_ram),
      .d_class_ram_q      (d_class_ram_q),
      .d_data_ue          (d_data_ue),
      .d_index_q          (d_index_q),
      .d_seq_q            (d_seq_q),
      .ins_capture        (c_go && wr_send && wr_kind == FS_WR_INSERT),
      .ins_capture_hash   (c_hash_q[KN_LOCK_HASH_W-1:0]),
      .ins_capture_line   (wr_line),
      .ins_capture_stamp  (c_stamp_q),
      .ins_capture_class  (c_class_q),
      .ins_capture_poison (c_line_q[FS_HW_LSB+KN_HW_POISON]),
      .ins_capture_pin    (!c_unlock_q),
      .fq_full            (fq_full),
      .fq_push            (fq_push),
      .fq_push_hash       (fq_push_hash),
      .fq_push_entry      (fq_push_entry),
      .fq_push_line       (fq_push_line),
      .fq_push_stamp      (fq_push_stamp),
      .fq_push_class      (fq_push_class),
      .fq_push_poison     (fq_push_poison),
      .fq_push_pin        (fq_push_pin),
      .flk_fsc_fill_valid (flk_fsc_fill_valid),
      .flk_fsc_fill_ready (flk_fsc_fill_ready),
      .flk_fsc_fill_ctx   (flk_fsc_fill_ctx),
      .flk_fsc_fill_status(flk_fsc_fill_status),
      .flk_fsc_fill_entry (flk_fsc_fill_entry),
      .flk_fsc_fill_hash  (flk_fsc_fill_hash),
      .flk_fsc_fill_line  (flk_fsc_fill_line),
      .flk_fsc_ins_valid  (flk_fsc_ins_valid),
      .flk_fsc_ins_ready  (flk_fsc_ins_ready),
      .flk_fsc_ins_ctx    (flk_fsc_ins_ctx),
      .flk_fsc_ins_ok     (flk_fsc_ins_ok),
      .flk_fsc_ins_entry  (flk_fsc_ins_entry),
      .fsc_dsp_valid      (fsc_dsp_valid),
      .fsc_dsp_op         (fsc_dsp_op),
      .fsc_dsp_ctx        (fsc_dsp_ctx),
      .fsc_dsp_status     (fsc_dsp_status),
      .fsc_dsp_line       (fsc_dsp_line),
      .fsc_dsp_entry      (fsc_dsp_entry)
  );

  // ECC reports of the rows read. The data, stamp and class rows of one line are read together.
  wire tag_ce = c_first_q && |(set_valid & c_ce_q);
  wire tag_ue = c_first_q && |bad_ways;
  wire side_read = d_valid_q && d_from_ram || ev1_valid_q || scrub1_live_q;
  wire class_read = d_valid_q && d_class_ram_q || ev1_valid_q || scrub1_live_q;
  wire data_ce = side_read && |data_rd_ce;
  wire data_ue = side_read && |data_rd_ue;
  wire stamp_ce = side_read && stamp_rd_ce;
  wire stamp_ue = side_read && stamp_rd_ue;
  wire class_ce = class_read && class_rd_ce;
  wire class_ue = class_read && class_rd_ue;
  wire line_event_demand = !ev1_valid_q && !scrub1_live_q;
  wire [FS_LINE_INDEX_W-1:0] line_event_index = ev1_valid_q ? ev1_index_q :
      (scrub1_live_q ? scrub1_index_q : d_index_q);

  kn_fsc_ecc u_ecc (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .hit                (count_hit),
      .miss               (count_miss),
      .tag_ce             (tag_ce),
      .tag_ue             (tag_ue),
      .tag_set            (c_set),
      .tag_seq            ((is_lookup || is_retire) ? c_seq_q : {KN_SEQ_W{1'b0}}),
      .scrub_tag_ce       (scrub_tag_ce),
      .scrub_tag_ue       (scrub_tag_ue),
      .scrub_set          (scrub_set),
      .data_ce            (data_ce),
      .data_ue            (data_ue),
      .data_syndrome      (data_rd_syndrome),
      .stamp_ce           (stamp_ce),
      .stamp_ue           (stamp_ue),
      .stamp_syndrome     (stamp_rd_syndrome),
      .class_ce           (class_ce),
      .class_ue           (class_ue),
      .class_syndrome     (class_rd_syndrome),
      .line_index         (line_event_index),
      .line_seq           (line_event_demand ? d_seq_q : {KN_SEQ_W{1'b0}}),
      .tag_fix_push       ((tag_ce && !(|c_ue_q)) || scrub_tag_fix),
      .tag_fix_push_set   (tag_ce ? c_set : scrub_set),
      .tag_fix_push_fields(tag_ce ? c_row_q : scrub_fix_fields),
      .tag_write          (c_tag_write),
      .tag_write_set      (c_set),
      .tag_fix_valid      (tag_fix_valid),
      .tag_fix_take       (tag_fix_go),
      .tag_fix_set        (tag_fix_set),
      .tag_fix_row        (tag_fix_row),
      .read_line          (data_rd_line),
      .read_stamp         (read_stamp),
      .read_class         (read_class),
      .data_write         (data_wr || pend_go),
      .stamp_write        (stamp_wr || pend_go),
      .class_write        (class_wr || pend_go),
      .write_index        (array_index),
      .data_fix_valid     (data_fix_valid),
      .data_fix_take      (data_fix_go),
      .data_fix_index     (data_fix_index),
      .data_fix_row       (data_fix_row),
      .stamp_fix_valid    (stamp_fix_valid),
      .stamp_fix_take     (stamp_fix_go),
      .stamp_fix_index    (stamp_fix_index),
      .stamp_fix_row      (stamp_fix_row),
      .class_fix_valid    (class_fix_valid),
      .class_fix_take     (class_fix_go),
      .class_fix_index    (class_fix_index),
      .class_fix_row      (class_fix_row),
      .cnt_event          (cnt_event),
      .throttle           (ecc_throttle),
      .overflow           (ecc_overflow),
      .ev_valid           (ev_valid),
      .ev_code            (ev_code),
      .ev_addr            (ev_addr),
      .ev_syndrome        (ev_syndrome),
      .ev_seq             (ev_seq)
  );

  wire unused_inputs = |{c_hash_q[KN_HASH_W-1:KN_LOCK_HASH_W], tag_rd_syndrome, fq_tail_index, fq_count, ecc_overflow, poison_overflow, a_install};

  // Register the table-init clear in every module of the cache, so that the one pulse from the
  // register file drives a few flops instead of the whole cache through unbuffered nets. Every
  // part takes it one cycle after the start, which is safe because initialization starts only
  // while the block is drained.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
