// Cache issue and tag stages
module kn_fsc_tag (
    clk,
    rst_n,
    clear,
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
    fq_head_valid,
    fq_head_index,
    fq_head_hash,
    fq_head_live,
    pend_busy,
    install_done,
    install_busy,
    throttle,
    tag_rd_data,
    tag_rd_ce,
    tag_rd_ue,
    tag_write,
    tag_write_set,
    tag_write_row,
    active,
    a_issue,
    a_install,
    a_set,
    b_row_raw,
    b_set,
    c_done,
    c_valid_q,
    c_first_q,
    c_op_q,
    c_ctx_q,
    c_hash_q,
    c_key_q,
    c_stamp_q,
    c_class_q,
    c_syn_q,
    c_disp_q,
    c_line_q,
    c_unlock_q,
    c_entry_q,
    c_partner_q,
    c_seq_q,
    c_fq_index_q,
    c_row_q,
    c_ce_q,
    c_ue_q
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer INSTALL_WAIT_W = 7;
  localparam [INSTALL_WAIT_W-1:0] INSTALL_WAIT_MAX = {INSTALL_WAIT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  reg clear_q;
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
  input wire fq_head_valid;
  input wire [FS_FQ_INDEX_W-1:0] fq_head_index;
  input wire [KN_LOCK_HASH_W-1:0] fq_head_hash;
  input wire fq_head_live;
  input wire pend_busy;
  input wire install_done;
  output wire install_busy;
  input wire throttle;
  input wire [KN_FSC_WAYS*FS_WORD_W-1:0] tag_rd_data;
  input wire [KN_FSC_WAYS-1:0] tag_rd_ce;
  input wire [KN_FSC_WAYS-1:0] tag_rd_ue;
  input wire tag_write;
  input wire [KN_FSC_SET_W-1:0] tag_write_set;
  input wire [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] tag_write_row;
  output reg active;
  output wire a_issue;
  output wire a_install;
  output wire [KN_FSC_SET_W-1:0] a_set;
  output reg [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] b_row_raw;
  output wire [KN_FSC_SET_W-1:0] b_set;
  input wire c_done;
  output reg c_valid_q;
  output reg c_first_q;
  output reg [FS_OP_W-1:0] c_op_q;
  output reg [KN_CTX_W-1:0] c_ctx_q;
  output reg [KN_HASH_W-1:0] c_hash_q;
  output reg [KN_KEY_W-1:0] c_key_q;
  output reg [KN_STAMP_W-1:0] c_stamp_q;
  output reg [KN_AGE_CLASS_W-1:0] c_class_q;
  output reg c_syn_q;
  output reg [FS_DISP_W-1:0] c_disp_q;
  output reg [KN_LINE_W-1:0] c_line_q;
  output reg c_unlock_q;
  output reg [FS_ENTRY_W:0] c_entry_q;
  output reg c_partner_q;
  output reg [KN_SEQ_W-1:0] c_seq_q;
  output reg [FS_FQ_INDEX_W-1:0] c_fq_index_q;
  output reg [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] c_row_q;
  output reg [KN_FSC_WAYS-1:0] c_ce_q;
  output reg [KN_FSC_WAYS-1:0] c_ue_q;

  integer way;

  // Command payload of the tag stage
  reg b_valid_q;
  reg b_held_q;
  reg [FS_OP_W-1:0] b_op_q;
  reg [KN_CTX_W-1:0] b_ctx_q;
  reg [KN_HASH_W-1:0] b_hash_q;
  reg [KN_KEY_W-1:0] b_key_q;
  reg [KN_STAMP_W-1:0] b_stamp_q;
  reg [KN_AGE_CLASS_W-1:0] b_class_q;
  reg b_syn_q;
  reg [FS_DISP_W-1:0] b_disp_q;
  reg [KN_LINE_W-1:0] b_line_q;
  reg b_unlock_q;
  reg [FS_ENTRY_W:0] b_entry_q;
  reg b_partner_q;
  reg [KN_SEQ_W-1:0] b_seq_q;
  reg [FS_FQ_INDEX_W-1:0] b_fq_index_q;
  reg [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] b_row_held_q;
  reg [KN_FSC_WAYS-1:0] b_ce_held_q;
  reg [KN_FSC_WAYS-1:0] b_ue_held_q;
  reg install_busy_q;
  reg [INSTALL_WAIT_W-1:0] install_wait_q;

  // Remember the install write of the issue cycle, which the read does not see
  reg tag_last_write_q;
  reg [KN_FSC_SET_W-1:0] tag_last_set_q;
  reg [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] tag_last_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_last_write_q <= 1'b0;
    end else begin
      tag_last_write_q <= tag_write;
    end
  end

  always @(posedge clk) begin
    if (tag_write) begin
      tag_last_set_q <= tag_write_set;
      tag_last_row_q <= tag_write_row;
    end
  end

  // Issue stage
  wire b_advance;
  wire a_free = !b_valid_q || b_advance;
  // A dead head leaves the queue without an issue cycle, and nothing is installed while a
  // deferred install write holds its empty way
  wire install_pending = fq_head_valid && fq_head_live && !install_busy_q && !pend_busy;
  wire install_overdue = install_wait_q == INSTALL_WAIT_MAX;
  // Install in cycles without a command, so an install never delays one. A head that 127
  // commands have overtaken takes the next slot, so a steady command stream cannot starve it.
  assign a_install = install_pending && (install_overdue || !dsp_fsc_valid);
  assign install_busy = install_busy_q;
  wire a_open = active && a_free && !throttle && !clear_q;
  assign a_issue = a_open && (a_install || dsp_fsc_valid);
  assign dsp_fsc_ready = a_open && !a_install;
  assign a_set = a_install ? fq_head_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W] :
      dsp_fsc_hash[KN_HASH_SET_LSB+:KN_FSC_SET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // Tag read stage
  reg [KN_FSC_WAYS*FS_TAG_FIELD_W-1:0] b_row;
  reg [KN_FSC_WAYS-1:0] b_ce;
  reg [KN_FSC_WAYS-1:0] b_ue;
  wire c_accept = !c_valid_q || c_done;
  assign b_set = b_hash_q[KN_HASH_SET_LSB+:KN_FSC_SET_W];

  always @(*) begin
    for (way = 0; way < KN_FSC_WAYS; way = way + 1) begin
      b_row_raw[way*FS_TAG_FIELD_W+:FS_TAG_FIELD_W] = tag_rd_data[way*FS_WORD_W+:FS_TAG_FIELD_W];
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
    if (tag_write && tag_write_set == b_set) begin
      b_row = tag_write_row;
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

  // Clear bytes 41 to 43 of a retire line, where the dispatcher places the entry index
  always @(posedge clk) begin
    if (a_issue) begin
      b_op_q       <= a_install ? FS_OP_INSTALL : dsp_fsc_op;
      b_ctx_q      <= dsp_fsc_ctx;
      b_hash_q     <= a_install ? {{(KN_HASH_W - KN_LOCK_HASH_W) {1'b0}}, fq_head_hash} : dsp_fsc_hash;
      b_key_q      <= dsp_fsc_key;
      b_stamp_q    <= dsp_fsc_stamp;
      b_class_q    <= dsp_fsc_class;
      b_syn_q      <= dsp_fsc_syn;
      b_disp_q     <= dsp_fsc_disp;
      b_line_q     <= dsp_fsc_line & ~FS_SPARE_MASK;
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
    end else if (clear_q) begin
      install_busy_q <= 1'b0;
    end else if (a_issue && a_install) begin
      install_busy_q <= 1'b1;
    end else if (install_done) begin
      install_busy_q <= 1'b0;
    end
  end

  // Count the commands that overtake the queue head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_wait_q <= {INSTALL_WAIT_W{1'b0}};
    end else if (clear_q || !install_pending || (a_issue && a_install)) begin
      install_wait_q <= {INSTALL_WAIT_W{1'b0}};
    end else if (a_issue && !install_overdue) begin
      install_wait_q <= install_wait_q + 1'b1;
    end
  end

  // Execute stage registers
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

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
