// Flow-state cache checker
module kn_fsc_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       fsc_flk_miss_valid,
    input logic       fsc_flk_miss_ready,
    input logic [7:0] fsc_flk_miss_ctx,
    input logic       fsc_flk_wr_valid,
    input logic       fsc_flk_wr_ready,
    input logic [1:0] fsc_flk_wr_kind,
    input logic       install_write,
    input logic [7:0] set_valid,
    input logic [7:0] set_pin,
    input logic [2:0] install_way,
    input logic       dsp_fsc_valid,
    input logic       a_issue,
    input logic       a_install,
    input logic       install_overdue,
    input logic       pend_go,
    input logic       pend_q,
    input logic       evict_start,
    input logic       ecc_overflow,
    input logic       poison_overflow,
    input logic       scrub_go,
    input logic       scrub_tag_go,
    input logic       data_rd,
    input logic       data_wr,
    input logic       data_fix_go,
    input logic [11:0] data_fix_index,
    input logic [11:0] array_index,
    input logic       tag_fix_go,
    input logic [8:0] tag_fix_set,
    input logic       c_tag_write,
    input logic [8:0] c_set,
    input logic       c_valid_q,
    input logic       c_first_q,
    input logic       fq_full,
    input logic [3:0] fq_count,
    input logic [23:0]  data_wr_spare,
    input logic [23:0]  fq_head_spare,
    input logic [23:0]  fsc_flk_wr_spare
);

  // Channels hold a request until it is taken
  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_flk_miss_valid && !fsc_flk_miss_ready |=> fsc_flk_miss_valid && $stable(
      fsc_flk_miss_ctx
  ));

  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_flk_wr_valid && !fsc_flk_wr_ready |=> fsc_flk_wr_valid && $stable(
      fsc_flk_wr_kind
  ));

  // A pinned line is never a victim
  a_pinned_never_evicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_write |-> !(set_valid[install_way] && set_pin[install_way]));

  // Installs take a command's issue cycle only after 127 commands have overtaken the queue head
  a_install_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_issue && a_install && dsp_fsc_valid |-> install_overdue);

  // The deferred install write uses an idle data port, and one is pending at a time
  a_pend_port :
  assert property (@(posedge clk) disable iff (!rst_n) pend_go |-> !data_rd && !data_wr);

  a_pend_single :
  assert property (@(posedge clk) disable iff (!rst_n) evict_start |-> !pend_q);

  a_data_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_rd && data_wr));

  // A fill that finds the fetch queue full is answered without a push, so the queue never
  // overflows
  a_fq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_count <= 4'd8 && (fq_full == (fq_count == 4'd8)));

  // Neither the ECC report backlogs nor the error-log queue overflow, so counts and events stay
  // exact
  a_ecc_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) !ecc_overflow);

  // Every set with a lost tag word of a dirty line finds room in the poison queue
  a_poison_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !poison_overflow);

  // Scrub reads use idle ports only
  a_scrub_data_port :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_go |-> !data_rd && !data_wr && !pend_go);

  a_scrub_tag_port :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_tag_go |-> !a_issue);

  // A rewrite never puts back a row that the pipeline wrote in the cycle before, whose
  // cancel the queue applies a cycle late
  a_data_rewrite_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fix_go && $past(data_wr || pend_go) |-> data_fix_index != $past(array_index));

  a_tag_rewrite_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_fix_go && $past(c_tag_write) |-> tag_fix_set != $past(c_set));

  a_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) c_first_q |-> c_valid_q);

  // Stored and written lines keep bytes 41 to 43, where the dispatcher places the entry index,
  // zero
  a_spare_data_write :
  assert property (@(posedge clk) disable iff (!rst_n) data_wr |-> data_wr_spare == 24'd0);

  a_spare_deferred_write :
  assert property (@(posedge clk) disable iff (!rst_n) pend_go |-> fq_head_spare == 24'd0);

  a_spare_write_channel :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_flk_wr_valid |-> fsc_flk_wr_spare == 24'd0);

  // Every way of a set pinned
  c_set_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) &(set_valid & set_pin));

  // Fetch queue full
  c_fetch_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) fq_full);

endmodule

bind kn_fsc kn_fsc_chk u_kn_fsc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fsc_flk_miss_valid(fsc_flk_miss_valid),
    .fsc_flk_miss_ready(fsc_flk_miss_ready),
    .fsc_flk_miss_ctx  (fsc_flk_miss_ctx),
    .fsc_flk_wr_valid  (fsc_flk_wr_valid),
    .fsc_flk_wr_ready  (fsc_flk_wr_ready),
    .fsc_flk_wr_kind   (fsc_flk_wr_kind),
    .install_write     (u_exec.install_write),
    .set_valid         (set_valid),
    .set_pin           (set_pin),
    .install_way       (u_exec.install_way),
    .dsp_fsc_valid     (dsp_fsc_valid),
    .a_issue           (a_issue),
    .a_install         (a_install),
    .install_overdue   (u_tag.install_overdue),
    .pend_go           (pend_go),
    .pend_q            (pend_q),
    .evict_start       (evict_start),
    .ecc_overflow      (ecc_overflow),
    .poison_overflow   (poison_overflow),
    .scrub_go          (scrub_go),
    .scrub_tag_go      (scrub_tag_go),
    .data_rd           (data_rd),
    .data_wr           (data_wr),
    .data_fix_go       (data_fix_go),
    .data_fix_index    (data_fix_index),
    .array_index       (array_index),
    .tag_fix_go        (tag_fix_go),
    .tag_fix_set       (tag_fix_set),
    .c_tag_write       (c_tag_write),
    .c_set             (c_set),
    .c_valid_q         (c_valid_q),
    .c_first_q         (c_first_q),
    .fq_full           (fq_full),
    .fq_count          (fq_count),
    .data_wr_spare     (data_wr_line[351:328]),
    .fq_head_spare     (fq_pend_line[351:328]),
    .fsc_flk_wr_spare  (fsc_flk_wr_line[351:328])
);
