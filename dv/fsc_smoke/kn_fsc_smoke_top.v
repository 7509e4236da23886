// Flow-state smoke test top
module kn_fsc_smoke_top (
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
    fsc_miss_taken,
    fsc_miss_ctx,
    fsc_miss_seq,
    fsc_fq_count,
    fsc_install_issue,
    fsc_poison_write,
    fsc_poison_key,
    fsc_poison_hw,
    cfg_bucket_base,
    cfg_entry_base,
    cfg_bucket_log2,
    cfg_auto_insert,
    flk_init_busy,
    flk_idle,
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
    fsc_cnt_event,
    flk_cnt_event,
    fsc_ev_valid,
    fsc_ev_code,
    fsc_ev_addr,
    fsc_ev_seq,
    flk_ev_valid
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
  output wire fsc_dsp_valid;
  output wire [1:0] fsc_dsp_op;
  output wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  output wire [KN_STATUS_W-1:0] fsc_dsp_status;
  output wire [KN_LINE_W-1:0] fsc_dsp_line;
  output wire [FS_ENTRY_W:0] fsc_dsp_entry;
  output wire fsc_miss_taken;
  output wire [KN_CTX_W-1:0] fsc_miss_ctx;
  output wire [KN_SEQ_W-1:0] fsc_miss_seq;
  output wire [FS_FQ_INDEX_W:0] fsc_fq_count;
  output wire fsc_install_issue;
  output wire fsc_poison_write;
  output wire [KN_KEY_W-1:0] fsc_poison_key;
  output wire [7:0] fsc_poison_hw;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_bucket_base;
  input wire [KN_DRAM_ADDR_W-1:0] cfg_entry_base;
  input wire [4:0] cfg_bucket_log2;
  input wire cfg_auto_insert;
  output wire flk_init_busy;
  output wire flk_idle;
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
  output wire [KN_AXI_ID_W-1:0] m_axi_arid;
  output wire [KN_DRAM_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KN_AXI_ID_W-1:0] m_axi_rid;
  input wire [KN_LINE_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output wire [KN_CNT_NUM-1:0] fsc_cnt_event;
  output wire [KN_CNT_NUM-1:0] flk_cnt_event;
  output wire fsc_ev_valid;
  output wire [4:0] fsc_ev_code;
  output wire [31:0] fsc_ev_addr;
  output wire [KN_SEQ_W-1:0] fsc_ev_seq;
  output wire flk_ev_valid;

  wire fsc_flk_miss_valid;
  wire fsc_flk_miss_ready;
  wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  wire fsc_flk_miss_syn;
  wire fsc_flk_miss_age;
  wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  wire flk_fsc_poison_done;
  wire fsc_flk_wr_valid;
  wire fsc_flk_wr_ready;
  wire [1:0] fsc_flk_wr_kind;
  // The flows of this test have hashes of their own, so the lookup unit's poison-write lookup,
  // which hashes the key, finds no entry and reports the write decided without writing it
  wire fsc_scrub_ready;
  wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  wire [FS_ENTRY_W-1:0] fsc_flk_wr_entry;
  wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  wire [KN_LINE_W-1:0] fsc_flk_wr_line;
  wire flk_fsc_fill_valid;
  wire flk_fsc_fill_ready;
  wire [KN_CTX_W-1:0] flk_fsc_fill_ctx;
  wire [KN_STATUS_W-1:0] flk_fsc_fill_status;
  wire [FS_ENTRY_W-1:0] flk_fsc_fill_entry;
  wire [KN_HASH_W-1:0] flk_fsc_fill_hash;
  wire [KN_LINE_W-1:0] flk_fsc_fill_line;
  wire flk_fsc_ins_valid;
  wire flk_fsc_ins_ready;
  wire [KN_CTX_W-1:0] flk_fsc_ins_ctx;
  wire flk_fsc_ins_ok;
  wire [FS_ENTRY_W-1:0] flk_fsc_ins_entry;
  wire [31:0] fsc_ev_syndrome;
  wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;
  wire [4:0] flk_ev_code;
  wire [31:0] flk_ev_addr;
  wire [31:0] flk_ev_syndrome;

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
      .age_fsc_scrub_valid(1'b0),
      .age_fsc_scrub_ready(fsc_scrub_ready),
      .age_fsc_scrub_row({(KN_FSC_SET_W + KN_FSC_WAY_W) {1'b0}}),
      .cnt_event(fsc_cnt_event),
      .ev_valid(fsc_ev_valid),
      .ev_code(fsc_ev_code),
      .ev_addr(fsc_ev_addr),
      .ev_syndrome(fsc_ev_syndrome),
      .ev_seq(fsc_ev_seq)
  );

  // Miss requests as the lookup unit takes them
  assign fsc_miss_taken = fsc_flk_miss_valid && fsc_flk_miss_ready;

  // Fetch-queue occupancy and install issue, for the install cases
  assign fsc_fq_count = u_fsc.fq_count;
  assign fsc_install_issue = u_fsc.a_issue && u_fsc.a_install;

  // Poison writes taken by the lookup unit, with the key and hardware byte of their line
  assign fsc_poison_write = fsc_flk_wr_valid && fsc_flk_wr_ready && fsc_flk_wr_kind == FS_WR_POISON;
  assign fsc_poison_key = fsc_flk_wr_line[KN_KEY_W-1:0];
  assign fsc_poison_hw = fsc_flk_wr_line[FS_HW_LSB+:8];
  assign fsc_miss_ctx = fsc_flk_miss_ctx;
  assign fsc_miss_seq = fsc_flk_miss_seq;

  wire age_flk_rd_ready;
  wire flk_age_rd_valid;
  wire [511:0] flk_age_rd_line;
  wire flk_age_rd_error;
  wire [KN_AXI_ID_W:0] flk_free_slots;
  wire [KN_SEQ_W-1:0] flk_ev_seq;

  kn_flk u_flk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seed(64'd0),
      .flk_fsc_poison_done(flk_fsc_poison_done),
      .age_flk_rd_valid(1'b0),
      .age_flk_rd_ready(age_flk_rd_ready),
      .age_flk_rd_kind(1'b0),
      .age_flk_rd_index(22'd0),
      .flk_age_rd_valid(flk_age_rd_valid),
      .flk_age_rd_ready(1'b1),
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
      .cnt_event(flk_cnt_event),
      .ev_valid(flk_ev_valid),
      .ev_code(flk_ev_code),
      .ev_addr(flk_ev_addr),
      .ev_syndrome(flk_ev_syndrome),
      .ev_seq(flk_ev_seq)
  );

  wire unused_flk = |{flk_free_slots, flk_ev_seq};

  wire unused = |{fsc_scrub_ready, fsc_ev_syndrome, flk_ev_code, flk_ev_addr, flk_ev_syndrome,
      age_flk_rd_ready, flk_age_rd_valid, flk_age_rd_line, flk_age_rd_error};
endmodule
