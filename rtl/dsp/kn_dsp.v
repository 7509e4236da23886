// Flow-ordered dispatcher
module kn_dsp (
    clk,
    rst_n,
    cfg_dispatch,
    cfg_mal_action,
    cfg_quarantine,
    cfg_auto_insert,
    cfg_age_timeout,
    cfg_seed,
    cfg_bucket_log2,
    dsp_fex_ctx_valid,
    dsp_fex_ctx_ready,
    dsp_fex_ctx,
    dsp_fex_rei_valid,
    dsp_fex_rei_ready,
    dsp_fex_rei_ctx,
    dsp_fex_rei_desc,
    fex_dsp_valid,
    fex_dsp_ready,
    fex_dsp_ctx,
    fex_dsp_desc,
    fex_dsp_fields,
    fex_dsp_key,
    fex_dsp_hash,
    fex_dsp_reissue,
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
    dsp_cl_valid,
    dsp_cl_thread,
    dsp_cl_beat,
    dsp_cl_data,
    dsp_cl_entry,
    dsp_cl_ctx,
    dsp_cl_seq,
    cl_dsp_valid,
    cl_dsp_thread,
    cl_dsp_beat,
    cl_dsp_data,
    cl_dsp_done,
    cl_dsp_result0,
    cl_dsp_result1,
    cl_dsp_results,
    cl_dsp_fault,
    cl_dsp_idle,
    cl_dsp_failed,
    dsp_ord_valid,
    dsp_ord_seq,
    dsp_ord_desc,
    dsp_ord_results,
    dsp_ord_result0,
    dsp_ord_result1,
    dsp_ord_edit,
    dsp_ord_hdr_info,
    dsp_ord_punt_reason,
    age_dsp_valid,
    age_dsp_ready,
    age_dsp_hash,
    age_dsp_key,
    age_dsp_entry,
    age_dsp_now,
    dsp_age_valid,
    dsp_age_result,
    cnt_event,
    ev_valid,
    ev_code,
    ev_seq,
    ev_addr,
    ev_syndrome,
    dsp_free_contexts,
    dsp_free_locks,
    status_drained
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [KN_CLASSES*KN_DSP_ENTRY_ADDR_W-1:0] cfg_dispatch;
  input wire [2*KN_MAL_CODES-1:0] cfg_mal_action;
  input wire [KN_ENGINES-1:0] cfg_quarantine;
  input wire cfg_auto_insert;
  input wire [KN_AGE_CLASSES*KN_STAMP_W-1:0] cfg_age_timeout;
  input wire [KN_HASH_W-1:0] cfg_seed;
  input wire [KN_DSP_BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  output wire dsp_fex_ctx_valid;
  input wire dsp_fex_ctx_ready;
  output wire [KN_CTX_W-1:0] dsp_fex_ctx;
  output wire dsp_fex_rei_valid;
  input wire dsp_fex_rei_ready;
  output wire [KN_CTX_W-1:0] dsp_fex_rei_ctx;
  output wire [KN_DESC_W-1:0] dsp_fex_rei_desc;
  input wire fex_dsp_valid;
  output wire fex_dsp_ready;
  input wire [KN_CTX_W-1:0] fex_dsp_ctx;
  input wire [KN_DESC_W-1:0] fex_dsp_desc;
  input wire [KN_DATA_W-1:0] fex_dsp_fields;
  input wire [KN_KEY_W-1:0] fex_dsp_key;
  input wire [KN_HASH_W-1:0] fex_dsp_hash;
  input wire fex_dsp_reissue;
  output wire dsp_fsc_valid;
  input wire dsp_fsc_ready;
  output wire [KN_DSP_OP_W-1:0] dsp_fsc_op;
  output wire [KN_CTX_W-1:0] dsp_fsc_ctx;
  output wire [KN_HASH_W-1:0] dsp_fsc_hash;
  output wire [KN_KEY_W-1:0] dsp_fsc_key;
  output wire [KN_STAMP_W-1:0] dsp_fsc_stamp;
  output wire [KN_AGE_CLASS_W-1:0] dsp_fsc_class;
  output wire dsp_fsc_syn;
  output wire [KN_DSP_DISP_W-1:0] dsp_fsc_disp;
  output wire [KN_LINE_W-1:0] dsp_fsc_line;
  output wire dsp_fsc_unlock;
  output wire [KN_DSP_ENTRY_W-1:0] dsp_fsc_entry;
  output wire dsp_fsc_partner;
  output wire [KN_SEQ_W-1:0] dsp_fsc_seq;
  input wire fsc_dsp_valid;
  input wire [KN_DSP_OP_W-1:0] fsc_dsp_op;
  input wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  input wire [KN_STATUS_W-1:0] fsc_dsp_status;
  input wire [KN_LINE_W-1:0] fsc_dsp_line;
  input wire [KN_DSP_ENTRY_W-1:0] fsc_dsp_entry;
  output wire dsp_cl_valid;
  output wire [KN_THREAD_W-1:0] dsp_cl_thread;
  output wire dsp_cl_beat;
  output wire [KN_DATA_W-1:0] dsp_cl_data;
  output wire [KN_DSP_ENTRY_ADDR_W-1:0] dsp_cl_entry;
  output wire [KN_CTX_W-1:0] dsp_cl_ctx;
  output wire [KN_SEQ_W-1:0] dsp_cl_seq;
  input wire cl_dsp_valid;
  input wire [KN_THREAD_W-1:0] cl_dsp_thread;
  input wire cl_dsp_beat;
  input wire [KN_DATA_W-1:0] cl_dsp_data;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_done;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_result0;
  input wire [KN_DSP_WORD_W-1:0] cl_dsp_result1;
  input wire [KN_DSP_RESULTS_W-1:0] cl_dsp_results;
  input wire [KN_DSP_FAULT_W-1:0] cl_dsp_fault;
  input wire [KN_THREADS-1:0] cl_dsp_idle;
  input wire [KN_ENGINES-1:0] cl_dsp_failed;
  output wire dsp_ord_valid;
  output wire [KN_SEQ_W-1:0] dsp_ord_seq;
  output wire [KN_DESC_W-1:0] dsp_ord_desc;
  output wire [KN_DSP_RESULTS_W-1:0] dsp_ord_results;
  output wire [KN_DSP_WORD_W-1:0] dsp_ord_result0;
  output wire [KN_DSP_WORD_W-1:0] dsp_ord_result1;
  output wire [KN_DATA_W-1:0] dsp_ord_edit;
  output wire [KN_DSP_WORD_W-1:0] dsp_ord_hdr_info;
  output wire [KN_DSP_PUNT_W-1:0] dsp_ord_punt_reason;
  input wire age_dsp_valid;
  output wire age_dsp_ready;
  input wire [KN_HASH_W-1:0] age_dsp_hash;
  input wire [KN_KEY_W-1:0] age_dsp_key;
  input wire [KN_ENTRY_W-1:0] age_dsp_entry;
  input wire [KN_STAMP_W-1:0] age_dsp_now;
  output wire dsp_age_valid;
  output wire [KN_DSP_AGE_RESULT_W-1:0] dsp_age_result;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output wire ev_valid;
  output wire [KN_DSP_EV_CODE_W-1:0] ev_code;
  output wire [KN_SEQ_W-1:0] ev_seq;
  output wire [KN_DSP_EV_WORD_W-1:0] ev_addr;
  output wire [KN_DSP_EV_WORD_W-1:0] ev_syndrome;
  output wire [KN_DSP_FREE_W-1:0] dsp_free_contexts;
  output wire [KN_DSP_FREE_W-1:0] dsp_free_locks;
  output wire status_drained;

  localparam integer REL_DEPTH = 128;
  localparam integer REL_COUNT_W = $clog2(REL_DEPTH) + 1;
  localparam integer CMD_W = KN_DSP_CMD_W;
  localparam integer CMD_DEPTH = 4;
  localparam integer CMD_COUNT_W = $clog2(CMD_DEPTH) + 1;
  localparam integer REI_DEPTH = 8;
  localparam integer REI_COUNT_W = $clog2(REI_DEPTH) + 1;
  localparam integer REI_W = KN_CTX_W + KN_DESC_W;

  // Ports accept nothing in reset and in the first cycle after it
  reg active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // Handshakes between the stages below
  wire pair_enter;
  wire pair_go;
  wire pair_rel_push;
  wire [KN_DSP_REL_W-1:0] pair_rel_data;
  wire lock_arrive_ready;
  wire ready_entry_grant;
  wire drop_taken;

  // Age check handshakes
  wire age_take;
  wire age_held;
  wire age_room;
  wire age_answer;
  wire age_probe_result;
  wire age_skip;
  wire res_quiet;
  wire age_rel_push;
  wire [KN_DSP_REL_W-1:0] age_rel_data;
  wire [KN_DSP_PAY_W-1:0] age_payload;
  wire [KN_CTX_W-1:0] age_free_ctx;
  wire pick_ready;

  // Per-context flags
  wire [KN_CTXS-1:0] ctx_free;
  wire [KN_CTXS-1:0] owner;
  wire [KN_CTXS-1:0] no_lock;
  wire [KN_CTXS-1:0] reissued;
  wire [KN_CTXS-1:0] partner;
  wire [KN_CTXS-1:0] release_due;
  wire [KN_DSP_FREE_W-1:0] free_count;
  wire offer_load;

  // ---------------------------------------------------------------------------
  // Context arrays
  // ---------------------------------------------------------------------------

  wire a_rd_en;
  wire [KN_CTX_W-1:0] a_rd_addr;
  wire [KN_DSP_A_W-1:0] a_rd_data;
  wire a_wr_en;
  wire [KN_CTX_W-1:0] entry_ctx_addr;
  wire [KN_DSP_A_W-1:0] a_wr_data;

  kn_ram_sp #(
      .WIDTH(KN_DSP_A_W),
      .DEPTH(KN_CTXS)
  ) u_fields (
      .clk    (clk),
      .rd_en  (a_rd_en),
      .wr_en  (a_wr_en),
      .addr   (a_rd_en ? a_rd_addr : entry_ctx_addr),
      .wr_data(a_wr_data),
      .rd_data(a_rd_data)
  );

  wire b_answer;
  wire b_hand;
  wire b_rd_req;
  wire b_rd_grant;
  wire [KN_CTX_W-1:0] b_rd_addr;
  wire [KN_DSP_B_W-1:0] b_rd_data;
  wire [KN_CTX_W-1:0] hand_waiter;
  wire [KN_DSP_B_W-1:0] hand_b_data;
  wire pair_b_req;
  wire pair_b_grant;
  wire [KN_CTX_W-1:0] pair_b_addr;

  kn_ram_sp #(
      .WIDTH(KN_DSP_B_W),
      .DEPTH(KN_CTXS)
  ) u_line (
      .clk    (clk),
      .rd_en  (b_rd_grant || pair_b_grant),
      .wr_en  (b_answer || b_hand),
      .addr   (b_answer ? fsc_dsp_ctx : (b_hand ? hand_waiter : (b_rd_req ? b_rd_addr : pair_b_addr))),
      .wr_data(b_answer ? {fsc_dsp_entry, fsc_dsp_status, fsc_dsp_line} : hand_b_data),
      .rd_data(b_rd_data)
  );

  wire c_rd_en;
  wire [KN_CTX_W-1:0] c_rd_addr;
  wire [KN_DSP_C_W-1:0] c_rd_data;
  wire c_wr_en;
  wire [KN_DSP_C_W-1:0] c_wr_data;

  kn_ram_sp #(
      .WIDTH(KN_DSP_C_W),
      .DEPTH(KN_CTXS)
  ) u_retire_view (
      .clk    (clk),
      .rd_en  (c_rd_en),
      .wr_en  (c_wr_en),
      .addr   (c_rd_en ? c_rd_addr : entry_ctx_addr),
      .wr_data(c_wr_data),
      .rd_data(c_rd_data)
  );

  wire d_rd_en;
  wire [KN_CTX_W-1:0] peek_waiter_addr;
  wire [KN_DSP_D_W-1:0] d_rd_data;
  wire d_wr_en;
  wire [KN_DSP_D_W-1:0] d_wr_data;

  wire pair_enter_valid;
  wire pair_head_valid;
  wire [KN_CTX_W-1:0] pair_enter_ctx;
  wire [KN_SEQ_W-1:0] pair_enter_seq;
  wire [KN_KEY_W-1:0] pair_enter_key;
  wire [KN_HASH_W-1:0] pair_enter_hash;
  wire [KN_STAMP_W-1:0] pair_enter_stamp;

  kn_ram_sp #(
      .WIDTH(KN_DSP_D_W),
      .DEPTH(KN_CTXS)
  ) u_waiter_view (
      .clk    (clk),
      .rd_en  (d_rd_en),
      .wr_en  (d_wr_en || pair_enter),
      .addr   (d_rd_en ? peek_waiter_addr : (pair_go ? pair_enter_ctx : entry_ctx_addr)),
      .wr_data(pair_go ? {1'b1, pair_enter_seq, 1'b0, pair_enter_stamp, pair_enter_hash, pair_enter_key} :
                   d_wr_data),
      .rd_data(d_rd_data)
  );

  wire t_rd_en;
  wire [KN_THREAD_W-1:0] t_rd_addr;
  wire [KN_DSP_T_W-1:0] t_rd_data;
  wire t_wr_en;
  wire [KN_THREAD_W-1:0] t_wr_addr;
  wire [KN_DSP_T_W-1:0] t_wr_data;

  kn_ram_1r1w #(
      .WIDTH(KN_DSP_T_W),
      .DEPTH(KN_THREADS)
  ) u_threads (
      .clk    (clk),
      .wr_en  (t_wr_en),
      .wr_addr(t_wr_addr),
      .wr_data(t_wr_data),
      .rd_en  (t_rd_en),
      .rd_addr(t_rd_addr),
      .rd_data(t_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Entry from the parser
  // ---------------------------------------------------------------------------

  wire entry_valid;
  wire entry_take;
  wire entry_lock_valid;
  wire entry_ready_valid;
  wire entry_drop_valid;
  wire entry_ended;
  wire in_owner;
  wire in_no_flow;
  wire in_ended;
  wire [KN_CTX_W-1:0] entry_ctx;
  wire [KN_DESC_W-1:0] entry_desc;
  wire [KN_DSP_WORD_W-1:0] entry_hdr_info;
  wire [KN_DSP_PUNT_W-1:0] entry_punt_reason;
  wire [KN_DSP_PAY_W-1:0] entry_payload;

  kn_dsp_entry u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .cfg_mal_action   (cfg_mal_action),
      .cfg_auto_insert  (cfg_auto_insert),
      .fex_dsp_valid    (fex_dsp_valid),
      .fex_dsp_ready    (fex_dsp_ready),
      .fex_dsp_ctx      (fex_dsp_ctx),
      .fex_dsp_desc     (fex_dsp_desc),
      .fex_dsp_fields   (fex_dsp_fields),
      .fex_dsp_key      (fex_dsp_key),
      .fex_dsp_hash     (fex_dsp_hash),
      .fex_dsp_reissue  (fex_dsp_reissue),
      .owner            (owner),
      .entry_take       (entry_take),
      .in_owner         (in_owner),
      .in_no_flow       (in_no_flow),
      .in_ended         (in_ended),
      .entry_valid      (entry_valid),
      .entry_ctx        (entry_ctx),
      .entry_desc       (entry_desc),
      .entry_hdr_info   (entry_hdr_info),
      .entry_punt_reason(entry_punt_reason),
      .entry_payload    (entry_payload),
      .a_rd_en          (a_rd_en),
      .a_wr_en          (a_wr_en),
      .a_wr_data        (a_wr_data),
      .c_rd_en          (c_rd_en),
      .c_wr_en          (c_wr_en),
      .c_wr_data        (c_wr_data),
      .d_rd_en          (d_rd_en),
      .d_wr_en          (d_wr_en),
      .d_wr_data        (d_wr_data),
      .pair_claim       (pair_go),
      .lock_valid       (entry_lock_valid),
      .lock_ready       (lock_arrive_ready),
      .ready_valid      (entry_ready_valid),
      .ready_grant      (ready_entry_grant),
      .drop_valid       (entry_drop_valid),
      .drop_taken       (drop_taken),
      .entry_ended      (entry_ended)
  );

  assign entry_ctx_addr = entry_ctx;

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------

  wire rel_push;
  wire [KN_DSP_REL_W-1:0] rel_push_data;
  wire retired;
  wire [KN_THREAD_W-1:0] retired_thread;
  wire [KN_THREADS-1:0] reissue_mark;
  wire [KN_THREAD_W:0] running_count;
  wire ord_busy;
  wire [KN_DSP_REC_W-1:0] pair_held_record;
  wire pair_in_valid;
  wire pair_in_fail;
  wire [KN_CTX_W-1:0] pair_in_ctx;
  wire [KN_SEQ_W-1:0] pair_in_seq;
  wire [KN_DSP_COMMAND_W-1:0] pair_in_command;
  wire [KN_AGE_CLASS_W-1:0] pair_in_class;
  wire [KN_KEY_W-1:0] pair_in_key;
  wire pair_in_dir;
  wire [KN_DSP_WORD_W-1:0] pair_in_result0;
  wire [KN_DSP_EDIT_WORDS*KN_DSP_WORD_W-1:0] pair_in_edit;
  wire [KN_STATE_WORDS*KN_DSP_WORD_W-1:0] pair_in_state;
  wire [KN_STAMP_W-1:0] pair_in_stamp;
  wire pair_in_marker;
  wire [KN_DSP_REC_W-1:0] pair_in_record;

  kn_dsp_retire u_retire (
      .clk             (clk),
      .rst_n           (rst_n),
      .cl_dsp_valid    (cl_dsp_valid),
      .cl_dsp_thread   (cl_dsp_thread),
      .cl_dsp_beat     (cl_dsp_beat),
      .cl_dsp_data     (cl_dsp_data),
      .cl_dsp_done     (cl_dsp_done),
      .cl_dsp_result0  (cl_dsp_result0),
      .cl_dsp_result1  (cl_dsp_result1),
      .cl_dsp_results  (cl_dsp_results),
      .cl_dsp_fault    (cl_dsp_fault),
      .reissue_mark    (reissue_mark),
      .t_rd_en         (t_rd_en),
      .t_rd_addr       (t_rd_addr),
      .t_rd_data       (t_rd_data),
      .c_rd_en         (c_rd_en),
      .c_rd_addr       (c_rd_addr),
      .c_rd_data       (c_rd_data),
      .drop_valid      (entry_drop_valid),
      .drop_taken      (drop_taken),
      .drop_desc       (entry_desc),
      .drop_hdr_info   (entry_hdr_info),
      .drop_punt_reason(entry_punt_reason),
      .ord_valid       (dsp_ord_valid),
      .ord_seq         (dsp_ord_seq),
      .ord_desc        (dsp_ord_desc),
      .ord_results     (dsp_ord_results),
      .ord_result0     (dsp_ord_result0),
      .ord_result1     (dsp_ord_result1),
      .ord_edit        (dsp_ord_edit),
      .ord_hdr_info    (dsp_ord_hdr_info),
      .ord_punt_reason (dsp_ord_punt_reason),
      .rel_valid       (rel_push),
      .rel_data        (rel_push_data),
      .retired         (retired),
      .retired_thread  (retired_thread),
      .ord_busy        (ord_busy),
      .held_valid      (pair_enter),
      .held_record     (pair_held_record),
      .pair_valid      (pair_in_valid),
      .pair_fail       (pair_in_fail),
      .pair_ctx        (pair_in_ctx),
      .pair_seq        (pair_in_seq),
      .pair_command    (pair_in_command),
      .pair_class      (pair_in_class),
      .pair_key        (pair_in_key),
      .pair_dir        (pair_in_dir),
      .pair_result0    (pair_in_result0),
      .pair_edit       (pair_in_edit),
      .pair_state      (pair_in_state),
      .pair_stamp      (pair_in_stamp),
      .pair_marker     (pair_in_marker),
      .pair_record     (pair_in_record)
  );

  // Queue retires in front of the lock stage. Dispatch keeps room for every running thread,
  // so a push never finds the queue full. The queue is deeper than the thread count, so that
  // the room it keeps never leaves a thread idle.
  wire rel_push_ready;
  wire rel_valid;
  wire rel_ready;
  wire [KN_DSP_REL_W-1:0] rel_data;
  wire [REL_COUNT_W-1:0] rel_count;

  kn_fifo #(
      .WIDTH(KN_DSP_REL_W),
      .DEPTH(REL_DEPTH)
  ) u_retire_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push || age_rel_push || pair_rel_push),
      .in_ready (rel_push_ready),
      .in_data  (rel_push ? rel_push_data : (age_rel_push ? age_rel_data : pair_rel_data)),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel_data),
      .count    (rel_count)
  );

  wire [KN_DSP_KIND_W-1:0] rel_kind = rel_data[KN_DSP_REL_KIND_LSB+:KN_DSP_KIND_W];
  wire [KN_CTX_W-1:0] rel_ctx = rel_data[KN_DSP_REL_CTX_LSB+:KN_CTX_W];
  wire [KN_DESC_W-1:0] rel_desc = rel_data[KN_DSP_REL_DESC_LSB+:KN_DESC_W];
  wire [KN_DSP_PAY_W-1:0] rel_payload = rel_data[KN_DSP_REL_PAY_LSB+:KN_DSP_PAY_W];

  // Reissue queue
  wire rei_push_ready;
  wire [REI_COUNT_W-1:0] rei_count;

  kn_fifo #(
      .WIDTH  (REI_W),
      .DEPTH  (REI_DEPTH),
      .USE_RAM(0)
  ) u_reissue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_valid && rel_kind == KN_DSP_REL_REISSUE),
      .in_ready (rei_push_ready),
      .in_data  ({rel_ctx, rel_desc}),
      .out_valid(dsp_fex_rei_valid),
      .out_ready(dsp_fex_rei_ready),
      .out_data ({dsp_fex_rei_ctx, dsp_fex_rei_desc}),
      .count    (rei_count)
  );

  // ---------------------------------------------------------------------------
  // Lock stage
  // ---------------------------------------------------------------------------

  wire lock_op_ready;

  // An insert of a flow that was not found is decided before its lock is released, so the next
  // packet of the flow can never look up ahead of the new entry. The retire queue head sends the
  // insert to the cache and moves to a decision slot, so the retires behind it go on. A decided
  // slot releases its lock as a write of the inserted line, or as a discard when the insert failed.
  wire insert_cmd;
  wire insert_send_ok;
  wire park_valid;
  wire park_go;
  wire [KN_CTX_W-1:0] park_ctx;
  wire [KN_DSP_PAY_W-1:0] park_payload;
  wire pair_insert_fail;
  wire pair_insert_ready;
  wire [KN_DSP_INSERT_COUNT_W-1:0] inserts_waiting;

  wire rel_insert = rel_valid && rel_kind == KN_DSP_REL_LOCK &&
                    rel_payload[KN_DSP_PAY_MODE_LSB+:2] == KN_DSP_MODE_INSERT;

  kn_dsp_insert u_insert (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_bucket_log2    (cfg_bucket_log2),
      .head_valid         (rel_insert),
      .head_ctx           (rel_ctx),
      .head_payload       (rel_payload),
      .send_ok            (insert_send_ok),
      .take               (insert_cmd),
      .fsc_dsp_valid      (fsc_dsp_valid),
      .fsc_dsp_op         (fsc_dsp_op),
      .fsc_dsp_ctx        (fsc_dsp_ctx),
      .fsc_dsp_status     (fsc_dsp_status),
      .fsc_dsp_entry      (fsc_dsp_entry),
      .fail_ready         (pair_insert_ready),
      .release_valid      (park_valid),
      .release_ready      (park_go),
      .release_ctx        (park_ctx),
      .release_payload    (park_payload),
      .release_failed_pair(pair_insert_fail),
      .waiting            (inserts_waiting)
  );

  // Decided inserts go ahead of the retire queue head, whose release is of another lock
  assign park_go = park_valid && lock_op_ready;
  wire rel_lock = rel_valid && rel_kind == KN_DSP_REL_LOCK && !rel_insert && !park_valid;
  wire release_go = park_valid || rel_lock;

  // A partner command enters after its packet's own release and before its held record,
  // in a cycle in which the record port and the waiter view are free. The release check reads
  // 256 flags, so it is registered from the held record's head, which comes before its key, and
  // the cycle after an entry is skipped because the flag then still belongs to the command that
  // entered.
  reg pair_released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_released <= 1'b0;
    end else begin
      pair_released <= pair_head_valid && !pair_enter && !release_due[pair_enter_ctx];
    end
  end

  // A command that may enter claims the waiter view's port even when the lock stage then refuses
  // it, so that the port's selects do not wait for the lock stage's ready.
  assign pair_go = pair_enter_valid && pair_released && !release_go && !ord_busy && !d_rd_en;
  assign pair_enter = pair_go && lock_op_ready;

  wire [KN_DSP_PAY_W-1:0] pair_payload = {
    1'b0,
    1'b1,
    pair_enter_seq,
    {KN_DSP_ENTRY_W{1'b0}},
    {KN_STATUS_W{1'b0}},
    {KN_DSP_MODE_W{1'b0}},
    1'b0,
    {KN_DSP_DISP_W{1'b0}},
    {KN_AGE_CLASS_W{1'b0}},
    pair_enter_stamp,
    pair_enter_hash,
    {(KN_LINE_W - KN_KEY_W) {1'b0}},
    pair_enter_key
  };

  wire lock_op_valid = release_go || pair_go || age_take ||
                       (entry_lock_valid && !age_held);
  wire res_valid;
  wire res_ready;
  wire [KN_DSP_KIND_W-1:0] res_kind;
  wire [KN_CTX_W-1:0] res_ctx;
  wire [KN_CTX_W-1:0] res_waiter;
  wire [KN_LOCK_HASH_W-1:0] res_hash;
  wire [KN_LOCK_W-1:0] res_lock;
  wire [KN_DSP_PAY_W-1:0] res_payload;
  wire [KN_LOCK_W:0] locks_used;
  wire peek_valid;
  wire [KN_CTX_W-1:0] peek_waiter;
  wire peek_move;

  wire [KN_DSP_PAY_W-1:0] lock_op_payload = park_valid ? park_payload : (rel_lock ? rel_payload :
      (pair_go ? pair_payload : (age_take ? age_payload : entry_payload)));
  wire [KN_LOCK_HASH_W-1:0] lock_op_hash = lock_op_payload[KN_DSP_PAY_HASH_LSB+:KN_LOCK_HASH_W];

  kn_dsp_lock #(
      .LOCKS    (KN_LOCKS),
      .LOCK_W   (KN_LOCK_W),
      .CTXS     (KN_CTXS),
      .CTX_W    (KN_CTX_W),
      .HASH_W   (KN_LOCK_HASH_W),
      .PAYLOAD_W(KN_DSP_PAY_W)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (lock_op_valid),
      .op_ready   (lock_op_ready),
      .op_release (release_go),
      .op_probe   (age_take),
      .op_ctx     (park_valid ? park_ctx : (rel_lock ? rel_ctx : (pair_go ? pair_enter_ctx :
                   (age_take ? age_free_ctx : entry_ctx)))),
      .op_hash    (lock_op_hash),
      .op_payload (lock_op_payload),
      .res_valid  (res_valid),
      .res_ready  (res_ready),
      .res_kind   (res_kind),
      .res_ctx    (res_ctx),
      .res_waiter (res_waiter),
      .res_hash   (res_hash),
      .res_lock   (res_lock),
      .res_payload(res_payload),
      .peek_valid (peek_valid),
      .peek_waiter(peek_waiter),
      .peek_move  (peek_move),
      .used       (locks_used)
  );

  assign lock_arrive_ready = lock_op_ready && !release_go && !pair_go && !age_held;

  // Read the head waiter's key while its release is in the update stage, and compare it in the
  // result stage. A waiter of another key unpins the retiring line and looks its own state up.
  reg peek_loaded;
  reg [KN_DSP_D_W-1:0] waiter_view;

  assign d_rd_en = peek_valid;
  assign peek_waiter_addr = peek_waiter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_loaded <= 1'b0;
    end else begin
      peek_loaded <= peek_move;
    end
  end

  always @(posedge clk) begin
    if (peek_loaded) begin
      waiter_view <= d_rd_data;
    end
  end

  wire [KN_DSP_D_W-1:0] res_view = peek_loaded ? d_rd_data : waiter_view;
  wire same_key = res_view[KN_KEY_W-1:0] == res_payload[KN_DSP_PAY_LINE_LSB+:KN_KEY_W];
  wire pass_other = res_kind == KN_DSP_RES_PASS && !same_key;
  wire [KN_DSP_MODE_W-1:0] res_mode = pass_other ? KN_DSP_MODE_RELOOKUP :
      res_payload[KN_DSP_PAY_MODE_LSB+:KN_DSP_MODE_W];

  // Retire queue head: release a lock, free a context, or reissue
  assign rel_ready = (rel_lock && lock_op_ready) || insert_cmd || rel_kind == KN_DSP_REL_FREE ||
                     (rel_kind == KN_DSP_REL_REISSUE && rei_push_ready);
  wire rel_free = rel_valid && rel_kind == KN_DSP_REL_FREE;

  // ---------------------------------------------------------------------------
  // Cache command stream
  // ---------------------------------------------------------------------------

  wire cmd_ready;
  wire hand_lookup;
  wire [CMD_W-1:0] hand_cmd;
  wire hand_ready_space;
  wire res_needs_cmd = res_kind != KN_DSP_RES_JOIN && !res_quiet;
  wire res_needs_hand = res_kind == KN_DSP_RES_PASS;
  assign res_ready = (!res_needs_cmd || (cmd_ready && !hand_lookup)) &&
                     (!res_needs_hand || hand_ready_space);
  wire res_fire = res_valid && res_ready;
  wire res_cmd = res_fire && res_needs_cmd;

  wire [KN_DSP_OP_W-1:0] res_op = res_kind != KN_DSP_RES_ALLOC ? KN_DSP_OP_RETIRE :
      (age_probe_result ? KN_DSP_OP_AGE : KN_DSP_OP_LOOKUP);
  wire res_unlock = res_kind == KN_DSP_RES_FREE || pass_other;

  wire [CMD_W-1:0] res_cmd_data = {res_op, res_ctx, res_unlock, res_payload};
  wire [KN_DSP_PAY_W-1:0] res_hand_payload = {
    res_payload[KN_DSP_PAY_W-1:KN_DSP_PAY_MODE_LSB+KN_DSP_MODE_W],
    res_mode,
    res_payload[KN_DSP_PAY_MODE_LSB-1:0]
  };

  assign insert_send_ok = cmd_ready && !hand_lookup && !res_cmd;
  wire [CMD_W-1:0] insert_cmd_data = {KN_DSP_OP_RETIRE, rel_ctx, 1'b0, rel_payload};

  wire [CMD_W-1:0] cmd_out;
  wire [CMD_COUNT_W-1:0] cmd_count;

  kn_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .USE_RAM(0)
  ) u_command_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hand_lookup || res_cmd || insert_cmd),
      .in_ready (cmd_ready),
      .in_data  (hand_lookup ? hand_cmd : (res_cmd ? res_cmd_data : insert_cmd_data)),
      .out_valid(dsp_fsc_valid),
      .out_ready(dsp_fsc_ready),
      .out_data (cmd_out),
      .count    (cmd_count)
  );

  wire [KN_DSP_PAY_W-1:0] cmd_payload = cmd_out[KN_DSP_PAY_W-1:0];
  assign dsp_fsc_op = cmd_out[CMD_W-1-:KN_DSP_OP_W];
  assign dsp_fsc_ctx = cmd_out[CMD_W-KN_DSP_OP_W-1-:KN_CTX_W];
  assign dsp_fsc_unlock = cmd_out[KN_DSP_PAY_W];
  assign dsp_fsc_line = dsp_fsc_op == KN_DSP_OP_RETIRE ? cmd_payload[KN_DSP_PAY_LINE_LSB+:KN_LINE_W] :
      {KN_LINE_W{1'b0}};
  assign dsp_fsc_key = cmd_payload[KN_DSP_PAY_LINE_LSB+:KN_KEY_W];
  assign dsp_fsc_hash = cmd_payload[KN_DSP_PAY_HASH_LSB+:KN_HASH_W];
  assign dsp_fsc_stamp = cmd_payload[KN_DSP_PAY_STAMP_LSB+:KN_STAMP_W];
  assign dsp_fsc_class = cmd_payload[KN_DSP_PAY_CLASS_LSB+:KN_AGE_CLASS_W];
  assign dsp_fsc_disp = cmd_payload[KN_DSP_PAY_DISP_LSB+:KN_DSP_DISP_W];
  assign dsp_fsc_syn = cmd_payload[KN_DSP_PAY_SYN];
  assign dsp_fsc_entry = cmd_payload[KN_DSP_PAY_ENTRY_LSB+:KN_DSP_ENTRY_W];
  assign dsp_fsc_partner = cmd_payload[KN_DSP_PAY_PARTNER];
  assign dsp_fsc_seq = cmd_payload[KN_DSP_PAY_SEQ_LSB+:KN_SEQ_W];

  // ---------------------------------------------------------------------------
  // Handoff to the head waiter and ready list
  // ---------------------------------------------------------------------------

  wire dispatch_pop;
  wire pair_pop;
  wire ready_push;
  wire [KN_CTX_W-1:0] ready_push_ctx;
  wire ready_pop;
  wire [KN_CTX_W-1:0] ready_head;
  wire [KN_CTX_W:0] ready_count;

  // Line writes and ready pushes wait for answers from the cache
  wire answer = fsc_dsp_valid && fsc_dsp_op == KN_DSP_OP_LOOKUP && !age_answer;
  assign b_answer = answer;

  kn_dsp_handoff u_handoff (
      .clk              (clk),
      .rst_n            (rst_n),
      .hand_in_valid    (res_fire && res_needs_hand),
      .hand_in_ready    (hand_ready_space),
      .hand_in_data     ({res_view, res_waiter, res_hand_payload}),
      .answer           (answer),
      .answer_ctx       (fsc_dsp_ctx),
      .cmd_ready        (cmd_ready),
      .hand_lookup      (hand_lookup),
      .hand_cmd         (hand_cmd),
      .b_hand           (b_hand),
      .hand_waiter      (hand_waiter),
      .hand_b_data      (hand_b_data),
      .b_rd_req         (b_rd_req),
      .b_rd_grant       (b_rd_grant),
      .pair_b_req       (pair_b_req),
      .pair_b_grant     (pair_b_grant),
      .entry_ready_valid(entry_ready_valid),
      .entry_ctx        (entry_ctx),
      .ready_entry_grant(ready_entry_grant),
      .dispatch_pop     (dispatch_pop),
      .pair_pop         (pair_pop),
      .ready_push       (ready_push),
      .ready_push_ctx   (ready_push_ctx),
      .ready_pop        (ready_pop),
      .ready_head       (ready_head),
      .ready_count      (ready_count)
  );

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  // Leave room for the packet between the ready list and its start and for the retire that is
  // between the bus and the queue, which neither count covers
  localparam integer REL_ROOM = REL_DEPTH - 2;
  localparam integer PAIR_ROOM = REL_ROOM - 2;

  // An age check keeps a place in the retire queue for its release from its entry on, and every
  // partner command that waits for the lock stage will push a partner retire later
  wire [KN_DSP_PAIR_COUNT_W-1:0] pair_pending;
  localparam integer RESERVED_W = REL_COUNT_W + 1;

  wire [RESERVED_W-1:0] reserved = {{(RESERVED_W - KN_THREAD_W - 1) {1'b0}}, running_count} +
      {1'b0, rel_count} + {{(RESERVED_W - KN_DSP_PAIR_COUNT_W) {1'b0}}, pair_pending} +
      {{(RESERVED_W - 1) {1'b0}}, age_room};

  kn_dsp_dispatch u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_dispatch  (cfg_dispatch),
      .cfg_quarantine(cfg_quarantine),
      .cl_dsp_idle   (cl_dsp_idle),
      .cl_dsp_failed (cl_dsp_failed),
      .allow         (reserved < REL_ROOM[RESERVED_W-1:0]),
      .ready_valid   (ready_count != 0 && !partner[ready_head]),
      .ready_ctx     (ready_head),
      .ready_no_lock (no_lock[ready_head]),
      .ready_reissued(reissued[ready_head]),
      .ready_pop     (dispatch_pop),
      .a_rd_en       (a_rd_en),
      .a_rd_addr     (a_rd_addr),
      .a_rd_data     (a_rd_data),
      .b_rd_req      (b_rd_req),
      .b_rd_grant    (b_rd_grant),
      .b_rd_addr     (b_rd_addr),
      .b_rd_data     (b_rd_data),
      .t_wr_en       (t_wr_en),
      .t_wr_addr     (t_wr_addr),
      .t_wr_data     (t_wr_data),
      .dsp_cl_valid  (dsp_cl_valid),
      .dsp_cl_thread (dsp_cl_thread),
      .dsp_cl_beat   (dsp_cl_beat),
      .dsp_cl_data   (dsp_cl_data),
      .dsp_cl_entry  (dsp_cl_entry),
      .dsp_cl_ctx    (dsp_cl_ctx),
      .dsp_cl_seq    (dsp_cl_seq),
      .retired       (retired),
      .retired_thread(retired_thread),
      .running_count (running_count),
      .reissue_mark  (reissue_mark)
  );

  // ---------------------------------------------------------------------------
  // Partner commands
  // ---------------------------------------------------------------------------

  wire pair_rel_room = !rel_push && !age_rel_push && reserved < PAIR_ROOM[RESERVED_W-1:0];
  wire pair_cnt;

  kn_dsp_partner u_partner (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_seed       (cfg_seed),
      .cfg_bucket_log2(cfg_bucket_log2),
      .in_valid       (pair_in_valid),
      .in_fail        (pair_in_fail),
      .in_ctx         (pair_in_ctx),
      .in_seq         (pair_in_seq),
      .in_command     (pair_in_command),
      .in_class       (pair_in_class),
      .in_key         (pair_in_key),
      .in_dir         (pair_in_dir),
      .in_result0     (pair_in_result0),
      .in_edit        (pair_in_edit),
      .in_state       (pair_in_state),
      .in_stamp       (pair_in_stamp),
      .in_marker      (pair_in_marker),
      .in_record      (pair_in_record),
      .pending        (pair_pending),
      .enter_valid    (pair_enter_valid),
      .enter_head_valid(pair_head_valid),
      .enter_ready    (pair_enter),
      .enter_ctx      (pair_enter_ctx),
      .enter_seq      (pair_enter_seq),
      .enter_key      (pair_enter_key),
      .enter_hash     (pair_enter_hash),
      .enter_stamp    (pair_enter_stamp),
      .held_record    (pair_held_record),
      .head_valid     (ready_count != 0 && partner[ready_head]),
      .head_ctx       (ready_head),
      .head_pop       (pair_pop),
      .b_rd_req       (pair_b_req),
      .b_rd_grant     (pair_b_grant),
      .b_rd_addr      (pair_b_addr),
      .b_rd_data      (b_rd_data),
      .rel_valid      (pair_rel_push),
      .rel_room       (pair_rel_room),
      .rel_data       (pair_rel_data),
      .insert_fail    (pair_insert_fail),
      .insert_ready   (pair_insert_ready),
      .insert_seq     (park_payload[KN_DSP_PAY_SEQ_LSB+:KN_SEQ_W]),
      .insert_hash    (park_payload[KN_DSP_PAY_HASH_LSB+:KN_HASH_W]),
      .cnt_pair_failed(pair_cnt),
      .ev_valid       (ev_valid),
      .ev_code        (ev_code),
      .ev_seq         (ev_seq),
      .ev_addr        (ev_addr),
      .ev_syndrome    (ev_syndrome)
  );

  assign cnt_event = {{(KN_CNT_NUM - 1) {1'b0}}, pair_cnt} << KN_CNT_PAIR_FAILED;

  // ---------------------------------------------------------------------------
  // Context pool and flags
  // ---------------------------------------------------------------------------


  // A release whose context goes on to a partner command neither frees it nor waits for the outcome
  wire res_keep = res_payload[KN_DSP_PAY_KEEP];
  wire keep_due = rel_push && rel_push_data[KN_DSP_REL_PAY_LSB+KN_DSP_PAY_KEEP];

  // Mark a partner command's context in the pool a cycle after it enters. The pool decodes the
  // context into 256 flags behind a kept module boundary, which ABC takes for one light load, so
  // the decode starts from a register. The flag is read only at the head of the ready list,
  // which the context reaches through the lock stage several cycles later.
  reg pair_mark;
  reg [KN_CTX_W-1:0] pair_mark_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_mark <= 1'b0;
    end else begin
      pair_mark <= pair_enter;
    end
  end

  always @(posedge clk) begin
    if (pair_enter) begin
      pair_mark_ctx <= pair_enter_ctx;
    end
  end

  kn_dsp_pool u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .dsp_fex_ctx_valid(dsp_fex_ctx_valid),
      .dsp_fex_ctx_ready(dsp_fex_ctx_ready),
      .dsp_fex_ctx      (dsp_fex_ctx),
      .offer_load       (offer_load),
      .entry_take       (entry_take),
      .fex_dsp_ctx      (fex_dsp_ctx),
      .fex_dsp_reissue  (fex_dsp_reissue),
      .in_owner         (in_owner),
      .in_no_flow       (in_no_flow),
      .in_ended         (in_ended),
      .entry_ended      (entry_ended),
      .entry_ctx        (entry_ctx),
      .rel_free         (rel_free),
      .rel_ctx          (rel_ctx),
      .keep_due         (keep_due),
      .keep_ctx         (rel_push_data[KN_DSP_REL_CTX_LSB+:KN_CTX_W]),
      .pair_enter       (pair_mark),
      .pair_enter_ctx   (pair_mark_ctx),
      .res_fire         (res_fire),
      .res_kind         (res_kind),
      .res_ctx          (res_ctx),
      .res_waiter       (res_waiter),
      .res_keep         (res_keep),
      .pass_other       (pass_other),
      .res_quiet        (res_quiet),
      .age_skip         (age_skip),
      .age_take         (age_take),
      .fsc_dsp_valid    (fsc_dsp_valid),
      .fsc_dsp_op       (fsc_dsp_op),
      .fsc_dsp_ctx      (fsc_dsp_ctx),
      .locks_used       (locks_used),
      .ctx_free         (ctx_free),
      .owner            (owner),
      .no_lock          (no_lock),
      .reissued         (reissued),
      .partner          (partner),
      .release_due      (release_due),
      .age_free_ctx     (age_free_ctx),
      .pick_ready       (pick_ready),
      .free_count       (free_count),
      .dsp_free_contexts(dsp_free_contexts),
      .dsp_free_locks   (dsp_free_locks),
      .status_drained   (status_drained)
  );

  // ---------------------------------------------------------------------------
  // Age checks
  // ---------------------------------------------------------------------------

  // Offer a check only after a cycle in which no packet and no release wanted the lock stage
  wire age_spare = !fex_dsp_valid && !entry_valid && !rel_valid && !pair_enter_valid &&
                   reserved < REL_ROOM[RESERVED_W-1:0];
  wire age_lock_free = !release_go && !pair_go && lock_op_ready && !offer_load && pick_ready;
  wire [KN_DSP_AGE_STATE_W-1:0] age_state;

  kn_dsp_age u_age (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .cfg_age_timeout (cfg_age_timeout),
      .age_dsp_valid   (age_dsp_valid),
      .age_dsp_ready   (age_dsp_ready),
      .age_dsp_hash    (age_dsp_hash),
      .age_dsp_key     (age_dsp_key),
      .age_dsp_now     (age_dsp_now),
      .dsp_age_valid   (dsp_age_valid),
      .dsp_age_result  (dsp_age_result),
      .spare           (age_spare),
      .lock_free       (age_lock_free),
      .free_ctx        (age_free_ctx),
      .age_take        (age_take),
      .age_held        (age_held),
      .age_room        (age_room),
      .age_payload     (age_payload),
      .age_state       (age_state),
      .res_fire        (res_fire),
      .res_ctx         (res_ctx),
      .res_kind        (res_kind),
      .age_probe_result(age_probe_result),
      .age_skip        (age_skip),
      .res_quiet       (res_quiet),
      .fsc_dsp_valid   (fsc_dsp_valid),
      .fsc_dsp_op      (fsc_dsp_op),
      .fsc_dsp_ctx     (fsc_dsp_ctx),
      .fsc_dsp_status  (fsc_dsp_status),
      .fsc_dsp_line    (fsc_dsp_line),
      .fsc_dsp_entry   (fsc_dsp_entry),
      .age_answer      (age_answer),
      .rel_push        (rel_push),
      .age_rel_push    (age_rel_push),
      .age_rel_data    (age_rel_data)
  );

  wire unused = ^{res_hash, res_lock, locks_used, rel_push_ready, rei_count, cmd_count,
                 inserts_waiting, age_dsp_entry, age_state,
                 free_count, ctx_free, ready_push, ready_push_ctx, ready_pop};

endmodule
