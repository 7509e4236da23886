// Dispatcher retire path
module kn_dsp_retire (
    clk,
    rst_n,
    cl_dsp_valid,
    cl_dsp_thread,
    cl_dsp_beat,
    cl_dsp_data,
    cl_dsp_done,
    cl_dsp_result0,
    cl_dsp_result1,
    cl_dsp_results,
    cl_dsp_fault,
    reissue_mark,
    t_rd_en,
    t_rd_addr,
    t_rd_data,
    c_rd_en,
    c_rd_addr,
    c_rd_data,
    drop_valid,
    drop_taken,
    drop_desc,
    drop_hdr_info,
    drop_punt_reason,
    ord_valid,
    ord_seq,
    ord_desc,
    ord_results,
    ord_result0,
    ord_result1,
    ord_edit,
    ord_hdr_info,
    ord_punt_reason,
    rel_valid,
    rel_data,
    retired,
    retired_thread,
    ord_busy,
    held_valid,
    held_record,
    pair_valid,
    pair_fail,
    pair_ctx,
    pair_seq,
    pair_command,
    pair_class,
    pair_key,
    pair_dir,
    pair_result0,
    pair_edit,
    pair_state,
    pair_stamp,
    pair_marker,
    pair_record
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cl_dsp_valid;
  input wire [KN_THREAD_W-1:0] cl_dsp_thread;
  input wire cl_dsp_beat;
  input wire [KN_DATA_W-1:0] cl_dsp_data;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_done;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_result0;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_result1;
  input wire [KN_DSP_RESULTS_W-1:0] cl_dsp_results;
  input wire [KN_DSP_FAULT_W-1:0] cl_dsp_fault;
  input wire [KN_THREADS-1:0] reissue_mark;
  output wire t_rd_en;
  output wire [KN_THREAD_W-1:0] t_rd_addr;
  input wire [KN_DSP_T_W-1:0] t_rd_data;
  output wire c_rd_en;
  output wire [KN_CTX_W-1:0] c_rd_addr;
  input wire [KN_DSP_C_W-1:0] c_rd_data;
  input wire drop_valid;
  output wire drop_taken;
  input wire [KN_DESC_W-1:0] drop_desc;
  input wire [KN_DSP_WORD_W-1:0] drop_hdr_info;
  input wire [KN_DSP_PUNT_W-1:0] drop_punt_reason;
  output reg ord_valid;
  output reg [KN_SEQ_W-1:0] ord_seq;
  output reg [KN_DESC_W-1:0] ord_desc;
  output reg [KN_DSP_RESULTS_W-1:0] ord_results;
  output reg [KN_DSP_WORD_W-1:0] ord_result0;
  output reg [KN_DSP_WORD_W-1:0] ord_result1;
  output reg [KN_DATA_W-1:0] ord_edit;
  output reg [KN_DSP_WORD_W-1:0] ord_hdr_info;
  output reg [KN_DSP_PUNT_W-1:0] ord_punt_reason;
  output wire rel_valid;
  output wire [KN_DSP_REL_W-1:0] rel_data;
  output wire retired;
  output wire [KN_THREAD_W-1:0] retired_thread;
  output wire ord_busy;
  input wire held_valid;
  input wire [KN_DSP_REC_W-1:0] held_record;
  output wire pair_valid;
  output wire pair_fail;
  output wire [KN_CTX_W-1:0] pair_ctx;
  output wire [KN_SEQ_W-1:0] pair_seq;
  output wire [1:0] pair_command;
  output wire [KN_AGE_CLASS_W-1:0] pair_class;
  output wire [KN_KEY_W-1:0] pair_key;
  output wire pair_dir;
  output wire [KN_DSP_WORD_W-1:0] pair_result0;
  output wire [KN_DSP_EDIT_WORDS*KN_DSP_WORD_W-1:0] pair_edit;
  output wire [KN_STATE_WORDS*KN_DSP_WORD_W-1:0] pair_state;
  output wire [KN_STAMP_W-1:0] pair_stamp;
  output wire pair_marker;
  output wire [KN_DSP_REC_W-1:0] pair_record;

  // Beat 0
  reg                    first_valid;
  reg  [KN_THREAD_W-1:0] thread;
  reg  [           31:0] done;
  reg  [           31:0] result0;
  reg  [           31:0] result1;
  reg  [            1:0] results;
  reg  [            3:0] fault;
  reg                    mark;
  reg  [          255:0] edit_low;

  // Beat 1
  reg                    second_valid;
  reg  [          255:0] edit_high;
  reg  [          127:0] new_state;
  reg  [          127:0] pair_words;
  reg  [ KN_DSP_T_W-1:0] thread_row;

  wire                   first_beat = cl_dsp_valid && !cl_dsp_beat;
  wire                   second_beat = cl_dsp_valid && cl_dsp_beat && first_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      first_valid  <= first_beat;
      second_valid <= second_beat;
    end
  end

  always @(posedge clk) begin
    if (first_beat) begin
      thread <= cl_dsp_thread;
      done <= cl_dsp_done;
      result0 <= cl_dsp_result0;
      result1 <= cl_dsp_result1;
      results <= cl_dsp_results;
      fault <= cl_dsp_fault;
      mark <= reissue_mark[cl_dsp_thread];
      edit_low <= cl_dsp_data[8*32+:256];
    end
    if (second_beat) begin
      edit_high  <= cl_dsp_data[0+:256];
      new_state  <= cl_dsp_data[(KN_BW_STATE-16)*32+:128];
      pair_words <= cl_dsp_data[(KN_DSP_PAIR_STATE_WORD-16)*32+:128];
      thread_row <= t_rd_data;
    end
  end

  // Read the thread's dispatch record at beat 0 and the context at beat 1
  assign t_rd_en = first_beat;
  assign t_rd_addr = cl_dsp_thread;
  assign c_rd_en = second_beat;
  assign c_rd_addr = t_rd_data[KN_DSP_T_CTX_LSB+:KN_CTX_W];

  assign retired = second_beat;
  assign retired_thread = thread;

  // Unpack the context and thread records
  wire [KN_CTX_W-1:0] ctx = thread_row[KN_DSP_T_CTX_LSB+:KN_CTX_W];
  wire [KN_STATUS_W-1:0] status = thread_row[KN_DSP_T_STATUS_LSB+:KN_STATUS_W];
  wire no_lock = thread_row[KN_DSP_T_NOLOCK];
  wire [31:0] hdr_info = thread_row[KN_DSP_T_HDR_LSB+:32];
  wire [191:0] old_tail = thread_row[KN_DSP_T_TAIL_LSB+:192];
  wire [KN_DSP_ENTRY_W-1:0] entry = thread_row[KN_DSP_T_ENTRY_LSB+:KN_DSP_ENTRY_W];
  wire dir = thread_row[KN_DSP_T_DIR];
  wire [KN_DESC_W-1:0] desc = c_rd_data[KN_DSP_C_DESC_LSB+:KN_DESC_W];
  wire [KN_HASH_W-1:0] hash = c_rd_data[KN_DSP_C_HASH_LSB+:KN_HASH_W];
  wire [KN_KEY_W-1:0] key = c_rd_data[KN_DSP_C_KEY_LSB+:KN_KEY_W];

  wire [KN_STAMP_W-1:0] own_stamp = {
    {(KN_STAMP_W - KN_DSP_STAMP_BITS) {1'b0}},
    desc[KN_DESC_TS_LSB+KN_STAMP_SHIFT+:KN_DSP_STAMP_BITS]
  };
  wire [2:0] disp = done[KN_DONE_DISP_LSB+:3];
  wire faulted = fault != KN_FAULT_NONE;

  // A killed thread has no done, and an alias packet may not touch the other flow, so both keep
  // the dispatched class. The kill still stamps the line, the alias leaves the stamp alone.
  wire keep_class = faulted || status == KN_ST_ALIAS;
  wire [KN_AGE_CLASS_W-1:0] old_class = old_tail[KN_HW_CLASS_LSB+:KN_AGE_CLASS_W];
  wire [KN_AGE_CLASS_W-1:0] age_class = keep_class ? old_class :
      done[KN_DONE_CLASS_LSB+:KN_AGE_CLASS_W];
  wire reissue = fault == KN_FAULT_PARITY || mark;
  wire has_line = status == KN_ST_HIT || status == KN_ST_NEW || status == KN_ST_POISONED;

  // Apply the alias, lookup-error, fault and unknown-value rules to the disposition
  reg [2:0] disp_effective;

  always @(*) begin
    disp_effective = disp;
    if (disp > KN_DISP_RELEARN) begin
      disp_effective = KN_DISP_DISCARD;
    end
    if (has_line && disp == KN_DISP_INSERT) begin
      disp_effective = KN_DISP_WRITE;
    end
    if (faulted || status == KN_ST_LOOKUP_ERROR || status == KN_ST_ALIAS) begin
      disp_effective = KN_DISP_DISCARD;
    end
  end

  wire writes_state = disp_effective == KN_DISP_WRITE || disp_effective == KN_DISP_INSERT ||
                      disp_effective == KN_DISP_RELEARN;
  wire old_poison = old_tail[KN_HW_POISON];
  wire poison = has_line && old_poison && disp_effective != KN_DISP_RELEARN;
  wire line_valid = has_line || disp_effective == KN_DISP_INSERT;
  wire [KN_STAMP_W-1:0] stamp = status == KN_ST_ALIAS ? old_tail[32+:KN_STAMP_W] : own_stamp;
  wire reply = has_line && old_tail[KN_HW_REPLY];

  // Build the line the retire leaves, keeping the reply marker of the dispatched line
  reg [KN_DSP_HW_W-1:0] hw_byte;

  always @(*) begin
    hw_byte = {KN_DSP_HW_W{1'b0}};
    hw_byte[KN_HW_VALID] = line_valid;
    hw_byte[KN_HW_POISON] = poison;
    hw_byte[KN_HW_CLASS_LSB+:KN_AGE_CLASS_W] = age_class;
    hw_byte[KN_HW_REPLY] = reply;
  end

  wire [127:0] state_words = writes_state ? new_state : old_tail[64+:128];
  wire [KN_LINE_W-1:0] line = {state_words, stamp, {KN_DSP_HW_PAD_W{1'b0}}, hw_byte, key};

  // Choose how the head waiter gets its state
  reg [1:0] mode;

  always @(*) begin
    if (faulted || status == KN_ST_LOOKUP_ERROR || status == KN_ST_ALIAS ||
        disp_effective == KN_DISP_DELETE) begin
      mode = KN_DSP_MODE_RELOOKUP;
    end else if (has_line) begin
      mode = KN_DSP_MODE_DIRECT;
    end else if (disp_effective == KN_DISP_INSERT) begin
      mode = KN_DSP_MODE_INSERT;
    end else begin
      mode = KN_DSP_MODE_RELOOKUP;
    end
  end

  wire [KN_STATUS_W-1:0] hand_status = poison ? KN_ST_POISONED : KN_ST_HIT;

  // Decide whether the retire makes a partner command. Killed, faulted, reissued and
  // flow-less packets make none, and a packet without a result word has no partner key.
  wire [1:0] command = done[KN_DONE_PARTNER_LSB+:2];
  wire partner_asked = second_valid && !reissue && !faulted && !no_lock &&
                       (command == KN_PARTNER_PAIR || command == KN_PARTNER_UNPAIR);
  wire partner_made = partner_asked && results != 2'd0;
  wire [KN_SEQ_W-1:0] seq = desc[KN_DESC_SEQ_LSB+:KN_SEQ_W];

  wire [KN_DSP_PAY_W-1:0] payload = {
    partner_made, 1'b0, seq, entry, hand_status, mode, 1'b0, disp_effective, age_class, stamp, hash,
    line
  };
  wire [1:0] kind = reissue ? KN_DSP_REL_REISSUE : (no_lock ? KN_DSP_REL_FREE : KN_DSP_REL_LOCK);

  assign rel_valid = second_valid;
  assign rel_data  = {kind, ctx, desc, payload};

  // Hand the partner command and its held record on
  wire [KN_DSP_REC_W-1:0] record = {
    hdr_info, results, result1, result0, desc, edit_high, edit_low
  };

  assign pair_valid = partner_made;
  assign pair_fail = partner_asked && !partner_made;
  assign pair_ctx = ctx;
  assign pair_seq = seq;
  assign pair_command = command;
  assign pair_class = done[KN_DONE_PARTNER_CLASS_LSB+:KN_AGE_CLASS_W];
  assign pair_key = key;
  assign pair_dir = dir;
  assign pair_result0 = result0;
  assign pair_edit = {edit_high[31:0], edit_low};
  assign pair_state = pair_words;
  assign pair_stamp = own_stamp;
  assign pair_marker = reply;
  assign pair_record = record;

  // Reorder buffer record, retires ahead of held records, then malformed drops and punts
  wire retire_record = second_valid && !reissue && !partner_made;
  assign ord_busy = retire_record;
  assign drop_taken = drop_valid && !retire_record && !held_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
    end else begin
      ord_valid <= retire_record || held_valid || drop_valid;
    end
  end

  always @(posedge clk) begin
    if (retire_record) begin
      ord_seq <= seq;
      ord_desc <= desc;
      ord_results <= faulted ? 2'd0 : results;
      ord_result0 <= result0;
      ord_result1 <= result1;
      ord_edit <= {edit_high, edit_low};
      ord_hdr_info <= hdr_info;
      ord_punt_reason <= faulted ? (KN_PUNT_FAULT | {4'd0, fault}) : 8'd0;
    end else if (held_valid) begin
      ord_seq <= held_record[KN_DSP_REC_DESC_LSB+KN_DESC_SEQ_LSB+:KN_SEQ_W];
      ord_desc <= held_record[KN_DSP_REC_DESC_LSB+:KN_DESC_W];
      ord_results <= held_record[KN_DSP_REC_RESULTS_LSB+:KN_DSP_RESULTS_W];
      ord_result0 <= held_record[KN_DSP_REC_RESULT0_LSB+:KN_DSP_WORD_W];
      ord_result1 <= held_record[KN_DSP_REC_RESULT1_LSB+:KN_DSP_WORD_W];
      ord_edit <= held_record[KN_DSP_REC_EDIT_LSB+:KN_DATA_W];
      ord_hdr_info <= held_record[KN_DSP_REC_HDR_LSB+:KN_DSP_WORD_W];
      ord_punt_reason <= 8'd0;
    end else if (drop_valid) begin
      ord_seq <= drop_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W];
      ord_desc <= drop_desc;
      ord_results <= 2'd0;
      ord_result0 <= 32'd0;
      ord_result1 <= 32'd0;
      ord_edit <= 512'd0;
      ord_hdr_info <= drop_hdr_info;
      ord_punt_reason <= drop_punt_reason;
    end
  end

  wire unused = ^{done, edit_high[255:32]};

endmodule
