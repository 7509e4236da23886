// Cache execute stage
module kn_fsc_exec (
    clk,
    rst_n,
    c_class_q,
    c_disp_q,
    c_entry_q,
    c_first_q,
    c_line_q,
    c_op_q,
    c_partner_q,
    c_row_q,
    c_set,
    c_stamp_q,
    c_tag,
    c_ue_q,
    c_unlock_q,
    c_valid_q,
    clear,
    ev1_valid_q,
    exec_error,
    flk_fsc_poison_done,
    fq_class,
    fq_dirty,
    fq_entry,
    fq_hash,
    fq_head_index,
    fq_hit,
    fq_hit_index,
    fq_line,
    fq_live,
    fq_pin,
    fq_poison,
    fq_read_index,
    fq_stamp,
    install_busy,
    miss_room,
    scrub_check,
    scrub_poison_ways,
    scrub_set,
    set_dirty,
    set_pin,
    set_plru,
    set_poison,
    set_valid,
    wr_space,
    act_way,
    answer,
    answer_class,
    answer_class_ram,
    answer_compare,
    answer_entry,
    answer_line,
    answer_op,
    answer_poison,
    answer_src,
    answer_stamp,
    answer_status,
    bad_ways,
    c_array_busy,
    c_done,
    c_go,
    c_tag_write,
    class_rd,
    class_wr,
    class_wr_data,
    clear_pin_bit,
    clear_poison_bit,
    count_hit,
    count_miss,
    data_rd,
    data_wr,
    data_wr_line,
    evict_bit,
    evict_start,
    fq_pop,
    fq_update,
    fq_update_class,
    fq_update_kill,
    fq_update_line,
    fq_update_pin,
    fq_update_pin_data,
    fq_update_poison,
    fq_update_stamp,
    install_bit,
    install_dirty_bit,
    install_pin_bit,
    install_poison_bit,
    install_retry,
    invalidate_bit,
    is_age,
    is_install,
    is_lookup,
    is_retire,
    miss_send,
    pend_fq_index_q,
    pend_go,
    pend_index_q,
    pend_install_q,
    pend_q,
    plru_next,
    poison_full,
    poison_go,
    poison_overflow,
    poison_set_q,
    poison_way,
    set_dirty_bit,
    set_pin_bit,
    stamp_rd,
    stamp_wr,
    stamp_wr_data,
    tag_new_row,
    touch_bit,
    victim,
    wr_entry,
    wr_kind,
    wr_line,
    wr_send
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer SRC_W = 2;
  localparam [SRC_W-1:0] SRC_REG = 2'd0;
  localparam [SRC_W-1:0] SRC_RAM = 2'd1;
  localparam [SRC_W-1:0] SRC_AGE = 2'd2;
  localparam [FS_OP_W-1:0] ANSWER_LOOKUP = 2'd0;
  localparam [FS_OP_W-1:0] ANSWER_RETIRE = 2'd1;
  localparam integer TAG_FIELDS_W = KN_FSC_WAYS * FS_TAG_FIELD_W;

  input wire clk;
  input wire rst_n;
  input wire [KN_AGE_CLASS_W-1:0] c_class_q;
  input wire [FS_DISP_W-1:0] c_disp_q;
  input wire [FS_ENTRY_W:0] c_entry_q;
  input wire c_first_q;
  input wire [KN_LINE_W-1:0] c_line_q;
  input wire [FS_OP_W-1:0] c_op_q;
  input wire c_partner_q;
  input wire [TAG_FIELDS_W-1:0] c_row_q;
  input wire [KN_FSC_SET_W-1:0] c_set;
  input wire [KN_STAMP_W-1:0] c_stamp_q;
  input wire [KN_FSC_TAG_W-1:0] c_tag;
  input wire [KN_FSC_WAYS-1:0] c_ue_q;
  input wire c_unlock_q;
  input wire c_valid_q;
  input wire clear;
  reg clear_q;
  input wire ev1_valid_q;
  input wire exec_error;
  input wire flk_fsc_poison_done;
  input wire [KN_AGE_CLASS_W-1:0] fq_class;
  input wire fq_dirty;
  input wire [FS_ENTRY_W-1:0] fq_entry;
  input wire [KN_LOCK_HASH_W-1:0] fq_hash;
  input wire [FS_FQ_INDEX_W-1:0] fq_head_index;
  input wire fq_hit;
  input wire [FS_FQ_INDEX_W-1:0] fq_hit_index;
  input wire [KN_LINE_W-1:0] fq_line;
  input wire fq_live;
  input wire fq_pin;
  input wire fq_poison;
  input wire [FS_FQ_INDEX_W-1:0] fq_read_index;
  input wire [KN_STAMP_W-1:0] fq_stamp;
  input wire install_busy;
  input wire miss_room;
  input wire scrub_check;
  input wire [KN_FSC_WAYS-1:0] scrub_poison_ways;
  input wire [KN_FSC_SET_W-1:0] scrub_set;
  input wire [KN_FSC_WAYS-1:0] set_dirty;
  input wire [KN_FSC_WAYS-1:0] set_pin;
  input wire [FS_PLRU_W-1:0] set_plru;
  input wire [KN_FSC_WAYS-1:0] set_poison;
  input wire [KN_FSC_WAYS-1:0] set_valid;
  input wire wr_space;
  output wire [KN_FSC_WAY_W-1:0] act_way;
  output reg answer;
  output reg [KN_AGE_CLASS_W-1:0] answer_class;
  output reg answer_class_ram;
  output reg answer_compare;
  output reg [FS_ENTRY_W:0] answer_entry;
  output reg [KN_LINE_W-1:0] answer_line;
  output reg [FS_OP_W-1:0] answer_op;
  output reg answer_poison;
  output reg [SRC_W-1:0] answer_src;
  output reg [KN_STAMP_W-1:0] answer_stamp;
  output reg [KN_STATUS_W-1:0] answer_status;
  output wire [KN_FSC_WAYS-1:0] bad_ways;
  output wire c_array_busy;
  output wire c_done;
  output wire c_go;
  output wire c_tag_write;
  output reg class_rd;
  output reg class_wr;
  output reg [KN_AGE_CLASS_W-1:0] class_wr_data;
  output reg clear_pin_bit;
  output reg clear_poison_bit;
  output reg count_hit;
  output reg count_miss;
  output reg data_rd;
  output reg data_wr;
  output reg [KN_LINE_W-1:0] data_wr_line;
  output reg evict_bit;
  output wire evict_start;
  output reg fq_pop;
  output reg fq_update;
  output reg fq_update_class;
  output reg fq_update_kill;
  output reg fq_update_line;
  output reg fq_update_pin;
  output reg fq_update_pin_data;
  output reg fq_update_poison;
  output reg fq_update_stamp;
  output reg install_bit;
  output reg install_dirty_bit;
  output reg install_pin_bit;
  output reg install_poison_bit;
  output wire install_retry;
  output reg invalidate_bit;
  output wire is_age;
  output wire is_install;
  output wire is_lookup;
  output wire is_retire;
  output reg miss_send;
  output reg [FS_FQ_INDEX_W-1:0] pend_fq_index_q;
  output wire pend_go;
  output reg [FS_LINE_INDEX_W-1:0] pend_index_q;
  output reg pend_install_q;
  output reg pend_q;
  output wire [FS_PLRU_W-1:0] plru_next;
  output wire poison_full;
  output wire poison_go;
  output wire poison_overflow;
  output wire [KN_FSC_SET_W-1:0] poison_set_q;
  output wire [KN_FSC_WAY_W-1:0] poison_way;
  output reg set_dirty_bit;
  output reg set_pin_bit;
  output reg stamp_rd;
  output reg stamp_wr;
  output reg [KN_STAMP_W-1:0] stamp_wr_data;
  output wire [TAG_FIELDS_W-1:0] tag_new_row;
  output reg touch_bit;
  output wire [KN_FSC_WAY_W-1:0] victim;
  output reg [FS_ENTRY_W-1:0] wr_entry;
  output reg [FS_WR_KIND_W-1:0] wr_kind;
  output reg [KN_LINE_W-1:0] wr_line;
  output reg wr_send;

  integer way_1;
  genvar way_index;

  assign bad_ways = set_valid & c_ue_q;
  wire [KN_FSC_WAYS-1:0] good_ways = set_valid & ~c_ue_q;
  reg [KN_FSC_WAYS-1:0] tag_match;
  reg [KN_FSC_WAY_W-1:0] hit_way;
  wire cache_hit = |tag_match;
  wire victim_found;
  wire [KN_FSC_WAY_W-1:0] touch_way;
  wire [FS_ENTRY_W-1:0] hit_entry = c_row_q[hit_way*FS_TAG_FIELD_W+KN_FSC_TAG_W+:FS_ENTRY_W];

  always @(*) begin
    hit_way = {KN_FSC_WAY_W{1'b0}};
    for (way_1 = 0; way_1 < KN_FSC_WAYS; way_1 = way_1 + 1) begin
      tag_match[way_1] = good_ways[way_1] && c_row_q[way_1*FS_TAG_FIELD_W+:KN_FSC_TAG_W] == c_tag;
      if (tag_match[way_1]) begin
        hit_way = way_1[KN_FSC_WAY_W-1:0];
      end
    end
  end

  kn_fsc_victim u_victim (
      .valid    (good_ways),
      .pin      (set_pin),
      .plru     (set_plru),
      .touch_way(touch_way),
      .victim   (victim),
      .found    (victim_found),
      .plru_next(plru_next)
  );

  // Operation decode
  assign is_lookup = c_op_q == FS_OP_LOOKUP;
  assign is_retire = c_op_q == FS_OP_RETIRE;
  assign is_age = c_op_q == FS_OP_AGE;
  assign is_install = c_op_q == FS_OP_INSTALL;
  // After LOOKUP_ERROR the entry may exist, so every disposition acts as discard
  wire [FS_DISP_W-1:0] disp = exec_error ? KN_DISP_DISCARD : c_disp_q;
  wire disp_write = disp == KN_DISP_WRITE || disp == KN_DISP_RELEARN;
  wire disp_insert = disp == KN_DISP_INSERT;
  wire disp_delete = disp == KN_DISP_DELETE;
  wire disp_relearn = disp == KN_DISP_RELEARN;
  wire disp_keep = disp == KN_DISP_DISCARD && !exec_error;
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
  // the execute stage never stalls on an install. So does one that meets a deferred install
  // write, whose way looks empty until it is written.
  wire install_skip = is_install && fq_live && (pend_q || (((install_drop && fq_dirty) || install_evict) && !wr_space));
  // A lookup or retire that finds its line in the fetch queue installs it with the tag row it
  // has read, so the line needs no issue cycle of its own. It falls back to the queue when the
  // set has no victim, a dirty victim finds no write room, or another install is under way.
  wire merge_busy = pend_q || (install_busy && fq_hit_index == fq_head_index);
  wire merge_try = fq_hit && !merge_busy && (is_lookup || (is_retire && !disp_delete));
  wire merge_clean = merge_try && victim_found && !victim_dirty;
  wire merge_evict = merge_try && victim_found && victim_dirty && wr_space;
  wire merge = merge_clean || merge_evict;
  // A write or discard retire of a line that is not on chip installs the line over an empty
  // way or a clean victim instead of writing it through
  wire retire_install = is_retire && !on_chip && entry_known && (disp_write || disp_keep) && !pend_q &&
      victim_found && !victim_dirty;
  // Poison writes of dirty lines whose tag word is uncorrectable. The set's commands wait from
  // the tag error until the lookup unit reports the last of its writes decided, so no command of
  // the set can reach a flow's older DRAM state first.
  wire [KN_FSC_WAYS-1:0] poison_ways = bad_ways & set_dirty;
  wire poison_read_q;
  wire poison_hold;

  kn_fsc_poison u_poison (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_q),
      .demand_found(c_first_q && |poison_ways),
      .demand_set  (c_set),
      .demand_ways (poison_ways),
      .scrub_check (scrub_check),
      .scrub_ways  (scrub_poison_ways),
      .scrub_set   (scrub_set),
      .exec_set    (c_set),
      .way_done    (flk_fsc_poison_done),
      .go          (poison_go),
      .read        (poison_read_q),
      .set         (poison_set_q),
      .way         (poison_way),
      .hold        (poison_hold),
      .full        (poison_full),
      .overflow    (poison_overflow)
  );

  // A deferred install write that has waited 15 cycles for idle arrays holds the execute stage
  // for one cycle, so a steady stream of hits cannot starve it and the installs behind it
  localparam integer PEND_WAIT_W = 4;
  reg [PEND_WAIT_W-1:0] pend_wait_q;
  wire pend_overdue = pend_q && pend_wait_q == {PEND_WAIT_W{1'b1}};

  wire c_stall = c_valid_q && (poison_hold || pend_overdue || (lookup_miss && !miss_room) || (retire_wr && !wr_space));
  assign c_done = c_valid_q && !c_stall;
  wire install_write = c_done && ((is_install && fq_live && victim_found && !install_skip) || merge || retire_install);
  assign evict_start   = c_done && ((install_evict && !install_skip) || merge_evict);
  assign install_retry = c_done && install_skip;
  assign c_tag_write   = install_write;
  wire [KN_FSC_WAY_W-1:0] install_way = victim;
  assign touch_way = (is_install || merge || retire_install) ? install_way : hit_way;

  // New tag row for an install
  wire [FS_TAG_FIELD_W-1:0] install_field = retire_install ? {c_entry_q[FS_ENTRY_W-1:0], c_tag} :
      {fq_entry, fq_hash[KN_HASH_TAG_LSB+:KN_FSC_TAG_W]};

  generate
    for (way_index = 0; way_index < KN_FSC_WAYS; way_index = way_index + 1) begin : g_new_row
      assign tag_new_row[way_index*FS_TAG_FIELD_W+:FS_TAG_FIELD_W] = (install_way == way_index) ?
          install_field : c_row_q[way_index*FS_TAG_FIELD_W+:FS_TAG_FIELD_W];
    end
  endgenerate

  // Actions of the execute stage
  assign c_go = c_valid_q && !c_stall;
  assign act_way = (is_install || merge || retire_install) ? install_way : hit_way;
  wire use_fq = fq_hit;
  wire use_cache = !fq_hit && cache_hit;
  wire [KN_LINE_W-1:0] retire_merged;
  wire [KN_LINE_W-1:0] fq_merged;

  // Lines written through, with their hardware word and stamp
  kn_fsc_merge u_retire_merge (
      .line       (c_line_q),
      .poison     (c_line_q[FS_HW_LSB+KN_HW_POISON]),
      .class_value(c_class_q),
      .stamp      (c_stamp_q),
      .merged     (retire_merged)
  );

  kn_fsc_merge u_fq_merge (
      .line       (fq_line),
      .poison     (fq_poison),
      .class_value(fq_class),
      .stamp      (fq_stamp),
      .merged     (fq_merged)
  );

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
    install_dirty_bit = fq_dirty;
    install_pin_bit = fq_pin;
    install_poison_bit = fq_poison;
    touch_bit = 1'b0;
    miss_send = 1'b0;
    wr_send = 1'b0;
    wr_kind = FS_WR_LINE;
    wr_entry = c_entry_q[FS_ENTRY_W-1:0];
    wr_line = retire_merged;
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
    answer_op = ANSWER_LOOKUP;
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
        FS_OP_LOOKUP, FS_OP_AGE: begin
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
              install_pin_bit = 1'b1;
              data_wr_line = fq_line;
              stamp_wr_data = fq_stamp;
              class_wr_data = fq_class;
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
        FS_OP_RETIRE: begin
          answer = !c_unlock_q || c_partner_q || disp_insert;
          answer_op = ANSWER_RETIRE;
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
            install_dirty_bit = 1'b1;
            install_pin_bit = fq_pin && !c_unlock_q;
            install_poison_bit = fq_poison && !disp_relearn;
            data_wr_line = disp_update ? c_line_q : fq_line;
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
            end else if (retire_install) begin
              answer_status = KN_ST_HIT;
              install_bit = 1'b1;
              install_dirty_bit = 1'b1;
              install_pin_bit = !c_unlock_q;
              install_poison_bit = c_line_q[FS_HW_LSB+KN_HW_POISON] && !disp_relearn;
              touch_bit = 1'b1;
              data_wr = 1'b1;
              stamp_wr = 1'b1;
              class_wr = 1'b1;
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
            wr_line  = fq_merged;
          end else if (install_evict) begin
            // Read the dirty victim now and write the new line in a later idle cycle
            data_rd   = 1'b1;
            stamp_rd  = 1'b1;
            class_rd  = 1'b1;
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

      // Install the command's fetch-queue line. Over a dirty victim the line stays queued, and
      // takes the retire's update, until the deferred write.
      if (merge_clean) begin
        fq_update = 1'b1;
        fq_update_kill = 1'b1;
        install_bit = 1'b1;
        touch_bit = 1'b1;
        data_wr = 1'b1;
        stamp_wr = 1'b1;
        class_wr = 1'b1;
      end else if (merge_evict) begin
        data_rd   = 1'b1;
        stamp_rd  = 1'b1;
        class_rd  = 1'b1;
        evict_bit = 1'b1;
        touch_bit = 1'b1;
      end
    end
  end


  // Deferred write of a line installed over a dirty victim. It waits for a cycle in which the
  // execute stage leaves the arrays and the queue head alone, and the queue keeps serving the
  // line until then.
  assign c_array_busy = data_rd || data_wr || stamp_rd || stamp_wr || class_rd || class_wr;
  wire c_pend_update = fq_update && fq_read_index == pend_fq_index_q;
  assign pend_go   = pend_q && !c_array_busy && !c_pend_update && !ev1_valid_q && !clear_q;
  assign poison_go = poison_read_q && !c_array_busy && !pend_go && wr_space && !clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else if (clear_q) begin
      pend_q <= 1'b0;
    end else if (evict_start) begin
      pend_q <= 1'b1;
    end else if (pend_go) begin
      pend_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wait_q <= {PEND_WAIT_W{1'b0}};
    end else if (!pend_q || pend_go) begin
      pend_wait_q <= {PEND_WAIT_W{1'b0}};
    end else if (!pend_overdue) begin
      pend_wait_q <= pend_wait_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (evict_start) begin
      pend_index_q    <= {c_set, victim};
      pend_fq_index_q <= fq_read_index;
      pend_install_q  <= is_install;
    end
  end

  wire unused_hash = |fq_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W];

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
