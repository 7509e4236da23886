// Cache answer stage, fills and insert decisions
module kn_fsc_answer (
    clk,
    rst_n,
    active,
    clear,
    answer,
    answer_op,
    answer_src,
    answer_status,
    answer_compare,
    answer_line,
    answer_poison,
    answer_entry,
    answer_stamp,
    answer_class,
    answer_class_ram,
    answer_seq,
    exec_go,
    exec_command,
    exec_ctx,
    exec_key,
    exec_index,
    exec_error,
    miss_send,
    miss_age,
    read_line,
    read_ue,
    read_stamp,
    read_class,
    d_valid_q,
    d_from_ram,
    d_class_ram_q,
    d_data_ue,
    d_index_q,
    d_seq_q,
    ins_capture,
    ins_capture_hash,
    ins_capture_line,
    ins_capture_stamp,
    ins_capture_class,
    ins_capture_poison,
    ins_capture_pin,
    fq_full,
    fq_push,
    fq_push_hash,
    fq_push_entry,
    fq_push_line,
    fq_push_stamp,
    fq_push_class,
    fq_push_poison,
    fq_push_pin,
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
    fsc_dsp_valid,
    fsc_dsp_op,
    fsc_dsp_ctx,
    fsc_dsp_status,
    fsc_dsp_line,
    fsc_dsp_entry
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer INS_DEPTH = 4;
  localparam integer SRC_W = 2;
  localparam [SRC_W-1:0] SRC_REG = 2'd0;
  localparam [FS_OP_W-1:0] ANSWER_LOOKUP = 2'd0;
  localparam [FS_OP_W-1:0] ANSWER_RETIRE = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire clear;
  reg clear_q;
  input wire answer;
  input wire [FS_OP_W-1:0] answer_op;
  input wire [SRC_W-1:0] answer_src;
  input wire [KN_STATUS_W-1:0] answer_status;
  input wire answer_compare;
  input wire [KN_LINE_W-1:0] answer_line;
  input wire answer_poison;
  input wire [FS_ENTRY_W:0] answer_entry;
  input wire [KN_STAMP_W-1:0] answer_stamp;
  input wire [KN_AGE_CLASS_W-1:0] answer_class;
  input wire answer_class_ram;
  input wire [KN_SEQ_W-1:0] answer_seq;
  input wire exec_go;
  input wire exec_command;
  input wire [KN_CTX_W-1:0] exec_ctx;
  input wire [KN_KEY_W-1:0] exec_key;
  input wire [FS_LINE_INDEX_W-1:0] exec_index;
  output wire exec_error;
  input wire miss_send;
  input wire miss_age;
  input wire [KN_LINE_W-1:0] read_line;
  input wire [FS_LINE_WORDS-1:0] read_ue;
  input wire [KN_STAMP_W-1:0] read_stamp;
  input wire [KN_AGE_CLASS_W-1:0] read_class;
  output reg d_valid_q;
  output wire d_from_ram;
  output reg d_class_ram_q;
  output wire d_data_ue;
  output reg [FS_LINE_INDEX_W-1:0] d_index_q;
  output reg [KN_SEQ_W-1:0] d_seq_q;
  input wire ins_capture;
  input wire [KN_LOCK_HASH_W-1:0] ins_capture_hash;
  input wire [KN_LINE_W-1:0] ins_capture_line;
  input wire [KN_STAMP_W-1:0] ins_capture_stamp;
  input wire [KN_AGE_CLASS_W-1:0] ins_capture_class;
  input wire ins_capture_poison;
  input wire ins_capture_pin;
  input wire fq_full;
  output wire fq_push;
  output wire [KN_LOCK_HASH_W-1:0] fq_push_hash;
  output wire [FS_ENTRY_W-1:0] fq_push_entry;
  output wire [KN_LINE_W-1:0] fq_push_line;
  output wire [KN_STAMP_W-1:0] fq_push_stamp;
  output wire [KN_AGE_CLASS_W-1:0] fq_push_class;
  output wire fq_push_poison;
  output wire fq_push_pin;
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
  output reg fsc_dsp_valid;
  output reg [FS_OP_W-1:0] fsc_dsp_op;
  output reg [KN_CTX_W-1:0] fsc_dsp_ctx;
  output reg [KN_STATUS_W-1:0] fsc_dsp_status;
  output reg [KN_LINE_W-1:0] fsc_dsp_line;
  output reg [FS_ENTRY_W:0] fsc_dsp_entry;

  reg [FS_OP_W-1:0] d_op_q;
  reg [SRC_W-1:0] d_src_q;
  reg [KN_CTX_W-1:0] d_ctx_q;
  reg [KN_STATUS_W-1:0] d_status_q;
  reg d_compare_q;
  reg [KN_KEY_W-1:0] d_key_q;
  reg [KN_LINE_W-1:0] d_line_q;
  reg d_poison_q;
  reg [FS_ENTRY_W:0] d_entry_q;
  reg [KN_STAMP_W-1:0] d_stamp_q;
  reg [KN_AGE_CLASS_W-1:0] d_class_q;
  reg [KN_CTXS-1:0] age_ctx_q;
  reg [KN_CTXS-1:0] error_ctx_q;
  wire fill_take;

  assign d_from_ram = d_src_q != SRC_REG;
  assign d_data_ue = d_valid_q && d_from_ram && |read_ue;
  assign exec_error = error_ctx_q[exec_ctx];

  // Per-context lookup flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_ctx_q   <= {KN_CTXS{1'b0}};
      error_ctx_q <= {KN_CTXS{1'b0}};
    end else begin
      if (exec_go && exec_command) begin
        error_ctx_q[exec_ctx] <= 1'b0;
      end
      if (fill_take) begin
        error_ctx_q[flk_fsc_fill_ctx] <= flk_fsc_fill_status == KN_ST_LOOKUP_ERROR;
      end
      if (miss_send) begin
        age_ctx_q[exec_ctx] <= miss_age;
      end
    end
  end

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
      d_ctx_q       <= exec_ctx;
      d_status_q    <= answer_status;
      d_compare_q   <= answer_compare;
      d_key_q       <= exec_key;
      d_line_q      <= answer_line;
      d_poison_q    <= answer_poison;
      d_entry_q     <= answer_entry;
      d_seq_q       <= answer_seq;
      d_stamp_q     <= answer_stamp;
      d_class_q     <= answer_class;
      d_class_ram_q <= answer_class_ram;
      d_index_q     <= exec_index;
    end
  end

  wire [KN_LINE_W-1:0] d_line = d_from_ram ? read_line : d_line_q;
  wire d_key_match = d_line[KN_KEY_W-1:0] == d_key_q;
  wire [KN_AGE_CLASS_W-1:0] d_class = d_class_ram_q ? read_class : d_class_q;
  wire [KN_STAMP_W-1:0] d_stamp = d_from_ram ? read_stamp : d_stamp_q;
  wire d_poisoned = d_poison_q || d_data_ue;
  reg [KN_STATUS_W-1:0] d_status;
  wire [KN_LINE_W-1:0] d_merged;

  always @(*) begin
    d_status = d_status_q;
    // Answer an uncorrectable data row as poisoned before the key compare, because its key
    // bytes cannot be trusted
    if (d_op_q == ANSWER_LOOKUP) begin
      if (d_compare_q && !d_key_match && !d_data_ue) begin
        d_status = KN_ST_ALIAS;
      end else if (d_poisoned) begin
        d_status = KN_ST_POISONED;
      end
    end
  end

  kn_fsc_merge u_answer_merge (
      .line       (d_line),
      .poison     (d_poisoned),
      .class_value(d_class),
      .stamp      (d_stamp),
      .merged     (d_merged)
  );

  // Answers, fills and insert decisions share the output
  wire fill_has_line = flk_fsc_fill_status == KN_ST_HIT || flk_fsc_fill_status == KN_ST_NEW ||
      flk_fsc_fill_status == KN_ST_POISONED;
  // A fill that finds the fetch queue full is answered and not installed, like one that finds
  // its set pinned. Waiting for room would stall the read returns behind evictions that wait for
  // those same reads.
  assign flk_fsc_fill_ready = active && !d_valid_q && !clear_q;
  assign fill_take = flk_fsc_fill_valid && flk_fsc_fill_ready;
  assign flk_fsc_ins_ready = active && !d_valid_q && !flk_fsc_fill_valid;
  wire ins_take = flk_fsc_ins_valid && flk_fsc_ins_ready;

  // Keep the line of an insert retire until its decision, then install it clean like a fill,
  // because the insert writes the same line to DRAM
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
      .clear         (clear_q),
      .capture       (ins_capture),
      .capture_ctx   (exec_ctx),
      .capture_hash  (ins_capture_hash),
      .capture_line  (ins_capture_line),
      .capture_stamp (ins_capture_stamp),
      .capture_class (ins_capture_class),
      .capture_poison(ins_capture_poison),
      .capture_pin   (ins_capture_pin),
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

  // Fills and insert decisions never meet, so they share the queue's push. Bytes 41 to 43 of a
  // fill are cleared like those of a retire line.
  wire ins_install = ins_take && flk_fsc_ins_ok && ins_found && !fq_full;
  assign fq_push = (fill_take && fill_has_line && !fq_full) || ins_install;
  assign fq_push_hash = ins_install ? ins_hash : flk_fsc_fill_hash[KN_LOCK_HASH_W-1:0];
  assign fq_push_entry = ins_install ? flk_fsc_ins_entry : flk_fsc_fill_entry;
  assign fq_push_line = ins_install ? ins_line : flk_fsc_fill_line & ~FS_SPARE_MASK;
  assign fq_push_stamp = ins_install ? ins_stamp :
      flk_fsc_fill_line[FS_STAMP_LSB+:KN_STAMP_W];
  assign fq_push_class = ins_install ? ins_class :
      flk_fsc_fill_line[FS_HW_LSB+KN_HW_CLASS_LSB+:KN_AGE_CLASS_W];
  assign fq_push_poison = ins_install ? ins_poison : flk_fsc_fill_status == KN_ST_POISONED;
  assign fq_push_pin = ins_install ? ins_pin : !age_ctx_q[flk_fsc_fill_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_dsp_valid <= 1'b0;
    end else begin
      fsc_dsp_valid <= d_valid_q || fill_take || ins_take;
    end
  end

  always @(posedge clk) begin
    if (d_valid_q) begin
      fsc_dsp_op <= d_op_q;
      fsc_dsp_ctx <= d_ctx_q;
      fsc_dsp_status <= d_status;
      fsc_dsp_line <= (d_op_q == ANSWER_LOOKUP) ? d_merged : d_line;
      fsc_dsp_entry <= d_entry_q;
    end else if (fill_take) begin
      fsc_dsp_op     <= ANSWER_LOOKUP;
      fsc_dsp_ctx    <= flk_fsc_fill_ctx;
      fsc_dsp_status <= flk_fsc_fill_status;
      fsc_dsp_line   <= flk_fsc_fill_line;
      fsc_dsp_entry  <= {fill_has_line, flk_fsc_fill_entry};
    end else if (ins_take) begin
      fsc_dsp_op     <= ANSWER_RETIRE;
      fsc_dsp_ctx    <= flk_fsc_ins_ctx;
      fsc_dsp_status <= flk_fsc_ins_ok ? KN_ST_HIT : KN_ST_NOT_FOUND;
      fsc_dsp_entry  <= {flk_fsc_ins_ok, flk_fsc_ins_entry};
    end
  end

  wire unused_fill_hash = |flk_fsc_fill_hash[KN_HASH_W-1:KN_LOCK_HASH_W];

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
