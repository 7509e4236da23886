// Flow-state testbench top
module kn_fs_tb (
    input wire clk,
    input wire rst_n,

    input wire [207:0] cfg_dispatch,
    input wire [63:0] cfg_mal_action,
    input wire [15:0] cfg_quarantine,
    input wire cfg_auto_insert,
    input wire [39:0] cfg_bucket_base,
    input wire [39:0] cfg_entry_base,
    input wire [4:0] cfg_bucket_log2,
    input wire cfg_table_init_start,
    input wire [63:0] cfg_seed,
    input wire tb_poison_valid,
    output wire tb_poison_ready,
    input wire [511:0] tb_poison_line,
    output wire flk_fsc_poison_done,
    input wire age_flk_rd_valid,
    output wire age_flk_rd_ready,
    input wire age_flk_rd_kind,
    input wire [21:0] age_flk_rd_index,
    output wire flk_age_rd_valid,
    input wire flk_age_rd_ready,
    output wire [511:0] flk_age_rd_line,
    output wire flk_age_rd_error,
    input wire [255:0] cfg_age_timeout,
    input wire age_dsp_valid,
    output wire age_dsp_ready,
    input wire [63:0] age_dsp_hash,
    input wire [319:0] age_dsp_key,
    input wire [21:0] age_dsp_entry,
    input wire [31:0] age_dsp_now,
    output wire dsp_age_valid,
    output wire [1:0] dsp_age_result,

    output wire dsp_fex_ctx_valid,
    input wire dsp_fex_ctx_ready,
    output wire [7:0] dsp_fex_ctx,
    output wire dsp_fex_rei_valid,
    input wire dsp_fex_rei_ready,
    output wire [7:0] dsp_fex_rei_ctx,
    output wire [102:0] dsp_fex_rei_desc,
    input wire fex_dsp_valid,
    output wire fex_dsp_ready,
    input wire [7:0] fex_dsp_ctx,
    input wire [102:0] fex_dsp_desc,
    input wire [511:0] fex_dsp_fields,
    input wire [319:0] fex_dsp_key,
    input wire [63:0] fex_dsp_hash,
    input wire fex_dsp_reissue,

    output wire dsp_cl_valid,
    output wire [5:0] dsp_cl_thread,
    output wire dsp_cl_beat,
    output wire [511:0] dsp_cl_data,
    output wire [12:0] dsp_cl_entry,
    output wire [7:0] dsp_cl_ctx,
    output wire [8:0] dsp_cl_seq,
    input wire cl_dsp_valid,
    input wire [5:0] cl_dsp_thread,
    input wire cl_dsp_beat,
    input wire [511:0] cl_dsp_data,
    input wire [31:0] cl_dsp_done,
    input wire [31:0] cl_dsp_result0,
    input wire [31:0] cl_dsp_result1,
    input wire [1:0] cl_dsp_results,
    input wire [3:0] cl_dsp_fault,
    input wire [63:0] cl_dsp_idle,
    input wire [15:0] cl_dsp_failed,

    output wire dsp_ord_valid,
    output wire [8:0] dsp_ord_seq,
    output wire [102:0] dsp_ord_desc,
    output wire [1:0] dsp_ord_results,
    output wire [31:0] dsp_ord_result0,
    output wire [31:0] dsp_ord_result1,
    output wire [511:0] dsp_ord_edit,
    output wire [31:0] dsp_ord_hdr_info,
    output wire [7:0] dsp_ord_punt_reason,
    output wire status_drained,

    output wire [6:0] m_axi_awid,
    output wire [39:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [63:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [6:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [6:0] m_axi_arid,
    output wire [39:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [6:0] m_axi_rid,
    input wire [511:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    output wire [31:0] cnt_fsc,
    output wire [31:0] cnt_flk,
    output wire [31:0] cnt_dsp,
    output wire ev_dsp_valid,
    output wire [4:0] ev_dsp_code,
    output wire [8:0] ev_dsp_seq,
    output wire [31:0] ev_dsp_addr,
    output wire [8:0] dsp_free_contexts,
    output wire [8:0] dsp_free_locks,
    output wire dsp_fsc_partner,
    output wire [8:0] dsp_fsc_seq,
    output wire [1:0] dsp_fsc_op_seen,
    output wire [7:0] dsp_fsc_ctx_seen,
    output wire ev_fsc_valid,
    output wire [4:0] ev_fsc_code,
    output wire ev_flk_valid,
    output wire [4:0] ev_flk_code,
    output wire [8:0] ev_flk_seq,
    output wire [31:0] ev_flk_addr,
    output wire [7:0] flk_free_slots,
    output wire flk_miss_stall,
    output wire flk_fill_stall,
    output wire flk_write_stall,
    output wire flk_write_taken,
    output wire [1:0] flk_write_kind,
    output wire [21:0] flk_write_entry,
    output wire flk_init_busy,
    output wire flk_idle,
    output wire fsc_cmd_valid,
    output wire fsc_cmd_ready,
    output wire fsc_issue_install,
    output wire fsc_issue_held,
    input wire fsc_scrub_valid,
    output wire fsc_scrub_ready,
    input wire [11:0] fsc_scrub_row,

    // Cache commands, answers, misses and log entries as the cache cases check them
    output wire [1:0] fsc_cmd_op,
    output wire [7:0] fsc_cmd_ctx,
    output wire [319:0] fsc_cmd_key,
    output wire [8:0] fsc_cmd_seq,
    output wire fsc_ans_valid,
    output wire [1:0] fsc_ans_op,
    output wire [7:0] fsc_ans_ctx,
    output wire [3:0] fsc_ans_status,
    output wire [22:0] fsc_ans_entry,
    output wire fsc_miss_taken,
    output wire [7:0] fsc_miss_ctx,
    output wire [8:0] fsc_miss_seq,
    output wire [31:0] ev_fsc_row,
    output wire [8:0] ev_fsc_seq
);
  `include "kn_defs.vh"

  localparam integer ENTRY_W = KN_BUCKET_LOG2_MAX + 3;

  // Dispatcher to cache
  wire dsp_fsc_valid;
  wire dsp_fsc_ready;
  wire [1:0] dsp_fsc_op;
  wire [KN_CTX_W-1:0] dsp_fsc_ctx;
  wire [KN_HASH_W-1:0] dsp_fsc_hash;
  wire [KN_KEY_W-1:0] dsp_fsc_key;
  wire [KN_STAMP_W-1:0] dsp_fsc_stamp;
  wire [KN_AGE_CLASS_W-1:0] dsp_fsc_class;
  wire dsp_fsc_syn;
  wire [2:0] dsp_fsc_disp;
  wire [KN_LINE_W-1:0] dsp_fsc_line;
  wire dsp_fsc_unlock;
  wire fsc_dsp_valid;
  wire [1:0] fsc_dsp_op;
  wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  wire [KN_STATUS_W-1:0] fsc_dsp_status;
  wire [KN_LINE_W-1:0] fsc_dsp_line;
  wire [ENTRY_W:0] fsc_dsp_entry;
  wire [ENTRY_W:0] dsp_fsc_entry;

  // Cache to lookup
  wire fsc_flk_miss_valid;
  wire fsc_flk_miss_ready;
  wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  wire fsc_flk_miss_syn;
  wire fsc_flk_miss_age;
  wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  wire fsc_flk_wr_valid;
  wire fsc_flk_wr_ready;
  wire [1:0] fsc_flk_wr_kind;
  wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  wire [ENTRY_W-1:0] fsc_flk_wr_entry;
  wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  wire [KN_LINE_W-1:0] fsc_flk_wr_line;
  wire flk_fsc_fill_valid;
  wire flk_fsc_fill_ready;
  wire [KN_CTX_W-1:0] flk_fsc_fill_ctx;
  wire [KN_STATUS_W-1:0] flk_fsc_fill_status;
  wire [ENTRY_W-1:0] flk_fsc_fill_entry;
  wire [KN_HASH_W-1:0] flk_fsc_fill_hash;
  wire [KN_LINE_W-1:0] flk_fsc_fill_line;
  wire flk_fsc_ins_valid;
  wire flk_fsc_ins_ready;
  wire [KN_CTX_W-1:0] flk_fsc_ins_ctx;
  wire flk_fsc_ins_ok;
  wire [ENTRY_W-1:0] flk_fsc_ins_entry;
  wire [31:0] ev_fsc_addr;
  wire [31:0] ev_fsc_syndrome;
  wire [31:0] ev_flk_syndrome;

  // Partner commands and sequence numbers between the dispatcher and the cache
  wire [31:0] ev_dsp_syndrome;
  assign dsp_fsc_op_seen = dsp_fsc_op;
  assign dsp_fsc_ctx_seen = dsp_fsc_ctx;

  kn_dsp u_dsp (
      .clk(clk),
      .dsp_fsc_entry(dsp_fsc_entry),
      .fsc_dsp_entry(fsc_dsp_entry),
      .dsp_fsc_partner(dsp_fsc_partner),
      .dsp_fsc_seq(dsp_fsc_seq),
      .cfg_seed(cfg_seed),
      .cfg_bucket_log2(cfg_bucket_log2),
      .cnt_event(cnt_dsp),
      .ev_valid(ev_dsp_valid),
      .ev_code(ev_dsp_code),
      .ev_seq(ev_dsp_seq),
      .ev_addr(ev_dsp_addr),
      .ev_syndrome(ev_dsp_syndrome),
      .dsp_free_contexts(dsp_free_contexts),
      .dsp_free_locks(dsp_free_locks),
      .rst_n(rst_n),
      .cfg_dispatch(cfg_dispatch),
      .cfg_mal_action(cfg_mal_action),
      .cfg_quarantine(cfg_quarantine),
      .cfg_auto_insert(cfg_auto_insert),
      .dsp_fex_ctx_valid(dsp_fex_ctx_valid),
      .dsp_fex_ctx_ready(dsp_fex_ctx_ready),
      .dsp_fex_ctx(dsp_fex_ctx),
      .dsp_fex_rei_valid(dsp_fex_rei_valid),
      .dsp_fex_rei_ready(dsp_fex_rei_ready),
      .dsp_fex_rei_ctx(dsp_fex_rei_ctx),
      .dsp_fex_rei_desc(dsp_fex_rei_desc),
      .fex_dsp_valid(fex_dsp_valid),
      .fex_dsp_ready(fex_dsp_ready),
      .fex_dsp_ctx(fex_dsp_ctx),
      .fex_dsp_desc(fex_dsp_desc),
      .fex_dsp_fields(fex_dsp_fields),
      .fex_dsp_key(fex_dsp_key),
      .fex_dsp_hash(fex_dsp_hash),
      .fex_dsp_reissue(fex_dsp_reissue),
      .dsp_fsc_valid(dsp_fsc_valid),
      .dsp_fsc_ready(dsp_fsc_ready),
      .dsp_fsc_op(dsp_fsc_op),
      .dsp_fsc_ctx(dsp_fsc_ctx),
      .dsp_fsc_hash(dsp_fsc_hash),
      .dsp_fsc_key(dsp_fsc_key),
      .dsp_fsc_stamp(dsp_fsc_stamp),
      .dsp_fsc_class(dsp_fsc_class),
      .dsp_fsc_syn(dsp_fsc_syn),
      .dsp_fsc_disp(dsp_fsc_disp),
      .dsp_fsc_line(dsp_fsc_line),
      .dsp_fsc_unlock(dsp_fsc_unlock),
      .fsc_dsp_valid(fsc_dsp_valid),
      .fsc_dsp_op(fsc_dsp_op),
      .fsc_dsp_ctx(fsc_dsp_ctx),
      .fsc_dsp_status(fsc_dsp_status),
      .fsc_dsp_line(fsc_dsp_line),
      .dsp_cl_valid(dsp_cl_valid),
      .dsp_cl_thread(dsp_cl_thread),
      .dsp_cl_beat(dsp_cl_beat),
      .dsp_cl_data(dsp_cl_data),
      .dsp_cl_entry(dsp_cl_entry),
      .dsp_cl_ctx(dsp_cl_ctx),
      .dsp_cl_seq(dsp_cl_seq),
      .cl_dsp_valid(cl_dsp_valid),
      .cl_dsp_thread(cl_dsp_thread),
      .cl_dsp_beat(cl_dsp_beat),
      .cl_dsp_data(cl_dsp_data),
      .cl_dsp_done(cl_dsp_done),
      .cl_dsp_result0(cl_dsp_result0),
      .cl_dsp_result1(cl_dsp_result1),
      .cl_dsp_results(cl_dsp_results),
      .cl_dsp_fault(cl_dsp_fault),
      .cl_dsp_idle(cl_dsp_idle),
      .cl_dsp_failed(cl_dsp_failed),
      .dsp_ord_valid(dsp_ord_valid),
      .dsp_ord_seq(dsp_ord_seq),
      .dsp_ord_desc(dsp_ord_desc),
      .dsp_ord_results(dsp_ord_results),
      .dsp_ord_result0(dsp_ord_result0),
      .dsp_ord_result1(dsp_ord_result1),
      .dsp_ord_edit(dsp_ord_edit),
      .dsp_ord_hdr_info(dsp_ord_hdr_info),
      .dsp_ord_punt_reason(dsp_ord_punt_reason),
      .cfg_age_timeout(cfg_age_timeout),
      .age_dsp_valid(age_dsp_valid),
      .age_dsp_ready(age_dsp_ready),
      .age_dsp_hash(age_dsp_hash),
      .age_dsp_key(age_dsp_key),
      .age_dsp_entry(age_dsp_entry),
      .age_dsp_now(age_dsp_now),
      .dsp_age_valid(dsp_age_valid),
      .dsp_age_result(dsp_age_result),
      .status_drained(status_drained)
  );

  wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;

  assign fsc_cmd_op = dsp_fsc_op;
  assign fsc_cmd_ctx = dsp_fsc_ctx;
  assign fsc_cmd_key = dsp_fsc_key;
  assign fsc_cmd_seq = dsp_fsc_seq;
  assign fsc_ans_valid = fsc_dsp_valid;
  assign fsc_ans_op = fsc_dsp_op;
  assign fsc_ans_ctx = fsc_dsp_ctx;
  assign fsc_ans_status = fsc_dsp_status;
  assign fsc_ans_entry = fsc_dsp_entry;
  assign fsc_miss_taken = fsc_flk_miss_valid && fsc_flk_miss_ready;
  assign fsc_miss_ctx = fsc_flk_miss_ctx;
  assign fsc_miss_seq = fsc_flk_miss_seq;
  assign ev_fsc_row = ev_fsc_addr;

  kn_fsc u_fsc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_table_init_start(cfg_table_init_start),
      .dsp_fsc_valid(dsp_fsc_valid),
      .dsp_fsc_ready(dsp_fsc_ready),
      .dsp_fsc_op(dsp_fsc_op),
      .dsp_fsc_ctx(dsp_fsc_ctx),
      .dsp_fsc_hash(dsp_fsc_hash),
      .dsp_fsc_key(dsp_fsc_key),
      .dsp_fsc_stamp(dsp_fsc_stamp),
      .dsp_fsc_class(dsp_fsc_class),
      .dsp_fsc_syn(dsp_fsc_syn),
      .dsp_fsc_disp(dsp_fsc_disp),
      .dsp_fsc_line(dsp_fsc_line),
      .dsp_fsc_unlock(dsp_fsc_unlock),
      .dsp_fsc_entry(dsp_fsc_entry),
      .dsp_fsc_partner(dsp_fsc_partner),
      .dsp_fsc_seq(dsp_fsc_seq),
      .fsc_dsp_valid(fsc_dsp_valid),
      .fsc_dsp_op(fsc_dsp_op),
      .fsc_dsp_ctx(fsc_dsp_ctx),
      .fsc_dsp_status(fsc_dsp_status),
      .fsc_dsp_line(fsc_dsp_line),
      .fsc_dsp_entry(fsc_dsp_entry),
      .fsc_flk_miss_valid(fsc_flk_miss_valid),
      .fsc_flk_miss_ready(fsc_flk_miss_ready),
      .fsc_flk_miss_ctx(fsc_flk_miss_ctx),
      .fsc_flk_miss_hash(fsc_flk_miss_hash),
      .fsc_flk_miss_key(fsc_flk_miss_key),
      .fsc_flk_miss_syn(fsc_flk_miss_syn),
      .fsc_flk_miss_age(fsc_flk_miss_age),
      .fsc_flk_miss_stamp(fsc_flk_miss_stamp),
      .fsc_flk_miss_seq(fsc_flk_miss_seq),
      .fsc_flk_wr_valid(fsc_flk_wr_valid),
      .fsc_flk_wr_ready(fsc_flk_wr_ready),
      .fsc_flk_wr_kind(fsc_flk_wr_kind),
      .fsc_flk_wr_ctx(fsc_flk_wr_ctx),
      .fsc_flk_wr_entry(fsc_flk_wr_entry),
      .fsc_flk_wr_hash(fsc_flk_wr_hash),
      .fsc_flk_wr_line(fsc_flk_wr_line),
      .flk_fsc_fill_valid(flk_fsc_fill_valid),
      .flk_fsc_fill_ready(flk_fsc_fill_ready),
      .flk_fsc_fill_ctx(flk_fsc_fill_ctx),
      .flk_fsc_fill_status(flk_fsc_fill_status),
      .flk_fsc_fill_entry(flk_fsc_fill_entry),
      .flk_fsc_fill_hash(flk_fsc_fill_hash),
      .flk_fsc_fill_line(flk_fsc_fill_line),
      .flk_fsc_ins_valid(flk_fsc_ins_valid),
      .flk_fsc_ins_ready(flk_fsc_ins_ready),
      .flk_fsc_ins_ctx(flk_fsc_ins_ctx),
      .flk_fsc_ins_ok(flk_fsc_ins_ok),
      .flk_fsc_ins_entry(flk_fsc_ins_entry),
      .flk_fsc_poison_done(flk_fsc_poison_done),
      .age_fsc_scrub_valid(fsc_scrub_valid),
      .age_fsc_scrub_ready(fsc_scrub_ready),
      .age_fsc_scrub_row(fsc_scrub_row),
      .cnt_event(cnt_fsc),
      .ev_valid(ev_fsc_valid),
      .ev_code(ev_fsc_code),
      .ev_addr(ev_fsc_addr),
      .ev_syndrome(ev_fsc_syndrome),
      .ev_seq(ev_fsc_seq)
  );

  // Poison writes from the bench take the write channel while the cache offers nothing
  wire tb_poison_sel = tb_poison_valid && !fsc_flk_wr_valid;
  wire flk_wr_ready;
  assign fsc_flk_wr_ready = flk_wr_ready && !tb_poison_sel;
  assign tb_poison_ready = flk_wr_ready && tb_poison_sel;

  kn_flk u_flk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seed(cfg_seed),
      .flk_fsc_poison_done(flk_fsc_poison_done),
      .age_flk_rd_valid(age_flk_rd_valid),
      .age_flk_rd_ready(age_flk_rd_ready),
      .age_flk_rd_kind(age_flk_rd_kind),
      .age_flk_rd_index(age_flk_rd_index),
      .flk_age_rd_valid(flk_age_rd_valid),
      .flk_age_rd_ready(flk_age_rd_ready),
      .flk_age_rd_line(flk_age_rd_line),
      .flk_age_rd_error(flk_age_rd_error),
      .flk_free_slots(flk_free_slots),
      .cfg_bucket_base(cfg_bucket_base),
      .cfg_entry_base(cfg_entry_base),
      .cfg_bucket_log2(cfg_bucket_log2),
      .cfg_auto_insert(cfg_auto_insert),
      .cfg_table_init_start(cfg_table_init_start),
      .flk_init_busy(flk_init_busy),
      .flk_idle(flk_idle),
      .fsc_flk_miss_valid(fsc_flk_miss_valid),
      .fsc_flk_miss_ready(fsc_flk_miss_ready),
      .fsc_flk_miss_ctx(fsc_flk_miss_ctx),
      .fsc_flk_miss_hash(fsc_flk_miss_hash),
      .fsc_flk_miss_key(fsc_flk_miss_key),
      .fsc_flk_miss_syn(fsc_flk_miss_syn),
      .fsc_flk_miss_age(fsc_flk_miss_age),
      .fsc_flk_miss_stamp(fsc_flk_miss_stamp),
      .fsc_flk_miss_seq(fsc_flk_miss_seq),
      .fsc_flk_wr_valid(fsc_flk_wr_valid || tb_poison_sel),
      .fsc_flk_wr_ready(flk_wr_ready),
      .fsc_flk_wr_kind(tb_poison_sel ? 2'd3 : fsc_flk_wr_kind),
      .fsc_flk_wr_ctx(fsc_flk_wr_ctx),
      .fsc_flk_wr_entry(fsc_flk_wr_entry),
      .fsc_flk_wr_hash(fsc_flk_wr_hash),
      .fsc_flk_wr_line(tb_poison_sel ? tb_poison_line : fsc_flk_wr_line),
      .flk_fsc_fill_valid(flk_fsc_fill_valid),
      .flk_fsc_fill_ready(flk_fsc_fill_ready),
      .flk_fsc_fill_ctx(flk_fsc_fill_ctx),
      .flk_fsc_fill_status(flk_fsc_fill_status),
      .flk_fsc_fill_entry(flk_fsc_fill_entry),
      .flk_fsc_fill_hash(flk_fsc_fill_hash),
      .flk_fsc_fill_line(flk_fsc_fill_line),
      .flk_fsc_ins_valid(flk_fsc_ins_valid),
      .flk_fsc_ins_ready(flk_fsc_ins_ready),
      .flk_fsc_ins_ctx(flk_fsc_ins_ctx),
      .flk_fsc_ins_ok(flk_fsc_ins_ok),
      .flk_fsc_ins_entry(flk_fsc_ins_entry),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .cnt_event(cnt_flk),
      .ev_valid(ev_flk_valid),
      .ev_code(ev_flk_code),
      .ev_addr(ev_flk_addr),
      .ev_syndrome(ev_flk_syndrome),
      .ev_seq(ev_flk_seq)
  );

  // Lookup channels refused, as the rate cases count them
  assign flk_miss_stall = fsc_flk_miss_valid && !fsc_flk_miss_ready;
  assign flk_fill_stall = flk_fsc_fill_valid && !flk_fsc_fill_ready;
  assign flk_write_stall = fsc_flk_wr_valid && !fsc_flk_wr_ready;
  assign flk_write_taken = fsc_flk_wr_valid && fsc_flk_wr_ready;
  assign flk_write_kind = fsc_flk_wr_kind;
  assign flk_write_entry = fsc_flk_wr_entry;

  // Cache issue stage as the rate cases count it
  assign fsc_cmd_valid = dsp_fsc_valid;
  assign fsc_cmd_ready = dsp_fsc_ready;
  assign fsc_issue_install = u_fsc.a_issue && u_fsc.a_install;
  assign fsc_issue_held = u_fsc.c_valid_q && u_fsc.is_install && !u_fsc.c_done;

endmodule
