// Cache ECC reports, rewrites and error log
module kn_fsc_ecc (
    clk,
    rst_n,
    clear,
    hit,
    miss,
    tag_ce,
    tag_ue,
    tag_set,
    tag_seq,
    scrub_tag_ce,
    scrub_tag_ue,
    scrub_set,
    data_ce,
    data_ue,
    data_syndrome,
    stamp_ce,
    stamp_ue,
    stamp_syndrome,
    class_ce,
    class_ue,
    class_syndrome,
    line_index,
    line_seq,
    tag_fix_push,
    tag_fix_push_set,
    tag_fix_push_fields,
    tag_write,
    tag_write_set,
    tag_fix_valid,
    tag_fix_take,
    tag_fix_set,
    tag_fix_row,
    read_line,
    read_stamp,
    read_class,
    data_write,
    stamp_write,
    class_write,
    write_index,
    data_fix_valid,
    data_fix_take,
    data_fix_index,
    data_fix_row,
    stamp_fix_valid,
    stamp_fix_take,
    stamp_fix_index,
    stamp_fix_row,
    class_fix_valid,
    class_fix_take,
    class_fix_index,
    class_fix_row,
    cnt_event,
    throttle,
    overflow,
    ev_valid,
    ev_code,
    ev_addr,
    ev_syndrome,
    ev_seq
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer ECC_SOURCES = 5;
  localparam integer ECC_BACKLOG_W = 6;
  localparam integer ECC_THROTTLE = 32;
  localparam integer FIX_DEPTH = 2;
  localparam integer TAG_FIELDS_W = KN_FSC_WAYS * FS_TAG_FIELD_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  reg clear_q;
  input wire hit;
  input wire miss;
  input wire tag_ce;
  input wire tag_ue;
  input wire [KN_FSC_SET_W-1:0] tag_set;
  input wire [KN_SEQ_W-1:0] tag_seq;
  input wire scrub_tag_ce;
  input wire scrub_tag_ue;
  input wire [KN_FSC_SET_W-1:0] scrub_set;
  input wire data_ce;
  input wire data_ue;
  input wire [FS_CHECK_W-1:0] data_syndrome;
  input wire stamp_ce;
  input wire stamp_ue;
  input wire [FS_CHECK_W-1:0] stamp_syndrome;
  input wire class_ce;
  input wire class_ue;
  input wire [FS_CHECK_W-1:0] class_syndrome;
  input wire [FS_LINE_INDEX_W-1:0] line_index;
  input wire [KN_SEQ_W-1:0] line_seq;
  input wire tag_fix_push;
  input wire [KN_FSC_SET_W-1:0] tag_fix_push_set;
  input wire [TAG_FIELDS_W-1:0] tag_fix_push_fields;
  input wire tag_write;
  input wire [KN_FSC_SET_W-1:0] tag_write_set;
  output wire tag_fix_valid;
  input wire tag_fix_take;
  output wire [KN_FSC_SET_W-1:0] tag_fix_set;
  output wire [FS_TAG_ROW_W-1:0] tag_fix_row;
  input wire [KN_LINE_W-1:0] read_line;
  input wire [KN_STAMP_W-1:0] read_stamp;
  input wire [KN_AGE_CLASS_W-1:0] read_class;
  input wire data_write;
  input wire stamp_write;
  input wire class_write;
  input wire [FS_LINE_INDEX_W-1:0] write_index;
  output wire data_fix_valid;
  input wire data_fix_take;
  output wire [FS_LINE_INDEX_W-1:0] data_fix_index;
  output wire [FS_LINE_ROW_W-1:0] data_fix_row;
  output wire stamp_fix_valid;
  input wire stamp_fix_take;
  output wire [FS_LINE_INDEX_W-1:0] stamp_fix_index;
  output wire [KN_STAMP_W+FS_CHECK_W-1:0] stamp_fix_row;
  output wire class_fix_valid;
  input wire class_fix_take;
  output wire [FS_LINE_INDEX_W-1:0] class_fix_index;
  output wire [KN_AGE_CLASS_W+FS_CHECK_W-1:0] class_fix_row;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output wire throttle;
  output wire overflow;
  output wire ev_valid;
  output wire [FS_EV_CODE_W-1:0] ev_code;
  output wire [FS_EV_WORD_W-1:0] ev_addr;
  output wire [FS_EV_WORD_W-1:0] ev_syndrome;
  output wire [KN_SEQ_W-1:0] ev_seq;

  wire count_throttle;
  wire count_overflow;

  genvar way;

  // Each array reports at most one row a cycle, and every report is counted
  kn_fsc_events #(
      .SOURCES  (ECC_SOURCES),
      .BACKLOG_W(ECC_BACKLOG_W),
      .THROTTLE (ECC_THROTTLE)
  ) u_events (
      .clk        (clk),
      .rst_n      (rst_n),
      .hit        (hit),
      .miss       (miss),
      .corrected  ({tag_ce, scrub_tag_ce, data_ce, stamp_ce, class_ce}),
      .uncorrected({tag_ue, scrub_tag_ue, data_ue, stamp_ue, class_ue}),
      .cnt_event  (cnt_event),
      .throttle   (count_throttle),
      .overflow   (count_overflow)
  );

  // Queue corrected rows for rewrite. Every write to a queued row cancels its rewrite, because
  // the queued copy would put the older value back.
  wire [TAG_FIELDS_W-1:0] tag_fix_fields;
  wire [KN_FSC_WAYS*FS_WORD_W-1:0] tag_fix_words;
  wire [KN_LINE_W-1:0] data_fix_line;
  wire [KN_STAMP_W-1:0] stamp_fix_data;
  wire [KN_AGE_CLASS_W-1:0] class_fix_data;
  wire [FS_CHECK_W-1:0] stamp_fix_check;
  wire [FS_CHECK_W-1:0] class_fix_check;

  kn_fsc_rewrite #(
      .INDEX_W(KN_FSC_SET_W),
      .DATA_W (TAG_FIELDS_W),
      .DEPTH  (FIX_DEPTH)
  ) u_tag_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear_q),
      .push       (tag_fix_push),
      .push_index (tag_fix_push_set),
      .push_data  (tag_fix_push_fields),
      .write      (tag_write),
      .write_index(tag_write_set),
      .out_valid  (tag_fix_valid),
      .out_take   (tag_fix_take),
      .out_index  (tag_fix_set),
      .out_data   (tag_fix_fields)
  );

  generate
    for (way = 0; way < KN_FSC_WAYS; way = way + 1) begin : g_fix_pack
      assign tag_fix_words[way*FS_WORD_W+:FS_WORD_W] = {
        {(FS_WORD_W - FS_TAG_FIELD_W) {1'b0}}, tag_fix_fields[way*FS_TAG_FIELD_W+:FS_TAG_FIELD_W]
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
      .INDEX_W(FS_LINE_INDEX_W),
      .DATA_W (KN_LINE_W),
      .DEPTH  (FIX_DEPTH)
  ) u_data_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear_q),
      .push       (data_ce && !data_ue),
      .push_index (line_index),
      .push_data  (read_line),
      .write      (data_write),
      .write_index(write_index),
      .out_valid  (data_fix_valid),
      .out_take   (data_fix_take),
      .out_index  (data_fix_index),
      .out_data   (data_fix_line)
  );

  kn_fsc_line_enc #(
      .WORDS(FS_LINE_WORDS)
  ) u_data_fix_enc (
      .data(data_fix_line),
      .row (data_fix_row)
  );

  kn_fsc_rewrite #(
      .INDEX_W(FS_LINE_INDEX_W),
      .DATA_W (KN_STAMP_W),
      .DEPTH  (FIX_DEPTH)
  ) u_stamp_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear_q),
      .push       (stamp_ce),
      .push_index (line_index),
      .push_data  (read_stamp),
      .write      (stamp_write),
      .write_index(write_index),
      .out_valid  (stamp_fix_valid),
      .out_take   (stamp_fix_take),
      .out_index  (stamp_fix_index),
      .out_data   (stamp_fix_data)
  );

  kn_fsc_word_enc u_stamp_fix_enc (
      .data ({{(FS_WORD_W - KN_STAMP_W) {1'b0}}, stamp_fix_data}),
      .check(stamp_fix_check)
  );

  assign stamp_fix_row = {stamp_fix_check, stamp_fix_data};

  kn_fsc_rewrite #(
      .INDEX_W(FS_LINE_INDEX_W),
      .DATA_W (KN_AGE_CLASS_W),
      .DEPTH  (FIX_DEPTH)
  ) u_class_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (clear_q),
      .push       (class_ce),
      .push_index (line_index),
      .push_data  (read_class),
      .write      (class_write),
      .write_index(write_index),
      .out_valid  (class_fix_valid),
      .out_take   (class_fix_take),
      .out_index  (class_fix_index),
      .out_data   (class_fix_data)
  );

  kn_fsc_word_enc u_class_fix_enc (
      .data ({{(FS_WORD_W - KN_AGE_CLASS_W) {1'b0}}, class_fix_data}),
      .check(class_fix_check)
  );

  assign class_fix_row = {class_fix_check, class_fix_data};

  // Error log, one event for each row reported
  wire log_busy;
  wire log_overflow;

  kn_fsc_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .report        ({scrub_tag_ce || scrub_tag_ue, tag_ce || tag_ue, class_ce || class_ue,
                       stamp_ce || stamp_ue, data_ce || data_ue}),
      .report_ue     ({scrub_tag_ue, tag_ue, class_ue, stamp_ue, data_ue}),
      .tag_set       (tag_set),
      .tag_seq       (tag_seq),
      .scrub_set     (scrub_set),
      .line_index    (line_index),
      .line_seq      (line_seq),
      .data_syndrome (data_syndrome),
      .stamp_syndrome(stamp_syndrome),
      .class_syndrome(class_syndrome),
      .busy          (log_busy),
      .overflow      (log_overflow),
      .ev_valid      (ev_valid),
      .ev_code       (ev_code),
      .ev_addr       (ev_addr),
      .ev_syndrome   (ev_syndrome),
      .ev_seq        (ev_seq)
  );

  // Hold new reads while events wait, so that the reads in flight always fit the queue
  assign throttle = count_throttle || log_busy;
  assign overflow = count_overflow || log_overflow;

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
