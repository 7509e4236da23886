// Aging and scrub checker
module kn_age_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] cfg_bucket_log2,
    input logic         walk_enable,
    input logic         age_flk_rd_valid,
    input logic         age_flk_rd_ready,
    input logic         age_flk_rd_kind,
    input logic [ 21:0] age_flk_rd_index,
    input logic         flk_age_rd_valid,
    input logic         flk_age_rd_ready,
    input logic         age_dsp_valid,
    input logic         age_dsp_ready,
    input logic [ 63:0] age_dsp_hash,
    input logic [319:0] age_dsp_key,
    input logic [ 21:0] age_dsp_entry,
    input logic [ 31:0] age_dsp_now,
    input logic         dsp_age_valid,
    input logic         age_pbuf_scrub_valid,
    input logic         age_pbuf_scrub_ready,
    input logic [ 11:0] age_pbuf_scrub_row,
    input logic         age_fsc_scrub_valid,
    input logic         age_fsc_scrub_ready,
    input logic [ 11:0] age_fsc_scrub_row,
    input logic         age_mtr_scrub_valid,
    input logic         age_mtr_scrub_ready,
    input logic [ 13:0] age_mtr_scrub_row,
    input logic         age_busy,
    input logic         load_bucket,
    input logic [  6:0] track_count,
    input logic [  4:0] bucket_used,
    input logic [  6:0] entry_used,
    input logic         pend_push,
    input logic         pend_in_ready,
    input logic         check_push,
    input logic         check_in_ready,
    input logic [  8:0] checks_open
);

  localparam int BUCKET_CREDITS = 16;
  localparam int ENTRY_CREDITS = 48;

  // Requests hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_flk_rd_valid && !age_flk_rd_ready |=> age_flk_rd_valid && $stable(age_flk_rd_kind)
      && $stable(age_flk_rd_index));

  a_check_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_dsp_valid && !age_dsp_ready |=> age_dsp_valid && $stable(age_dsp_hash)
      && $stable(age_dsp_key) && $stable(age_dsp_entry) && $stable(age_dsp_now));

  a_pbuf_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_pbuf_scrub_valid && !age_pbuf_scrub_ready |=> age_pbuf_scrub_valid
      && $stable(age_pbuf_scrub_row));

  a_fsc_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_fsc_scrub_valid && !age_fsc_scrub_ready |=> age_fsc_scrub_valid
      && $stable(age_fsc_scrub_row));

  a_mtr_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_mtr_scrub_valid && !age_mtr_scrub_ready |=> age_mtr_scrub_valid
      && $stable(age_mtr_scrub_row));

  // Buckets stay in the table
  a_bucket_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_flk_rd_valid && !age_flk_rd_kind |-> age_flk_rd_index < (22'd1 << cfg_bucket_log2));

  // Answers are taken at once, and only for reads in flight
  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) flk_age_rd_ready |-> track_count != 7'd0);

  a_answer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      flk_age_rd_valid && track_count != 7'd0 |-> flk_age_rd_ready);

  // Credits bound every queue
  a_bucket_credits :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_used <= 5'(BUCKET_CREDITS));

  a_entry_credits :
  assert property (@(posedge clk) disable iff (!rst_n) entry_used <= 7'(ENTRY_CREDITS));

  a_track_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(track_count) <= 32'(bucket_used) + 32'(entry_used));

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> pend_in_ready);

  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_push |-> check_in_ready);

  // No new bucket while aging is off
  a_bucket_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) load_bucket |-> walk_enable);

  // Outcomes only for checks in flight
  a_outcome_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_age_valid |-> checks_open != 9'd0);

  a_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) checks_open != 9'h1FF);

  // Busy covers every read and check in flight
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !age_busy |-> !age_flk_rd_valid && !age_dsp_valid && track_count == 7'd0
      && entry_used == 7'd0 && bucket_used == 5'd0 && checks_open == 9'd0);

  // Nothing is offered or taken in reset, from the first clock edge in it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !age_flk_rd_valid && !flk_age_rd_ready
      && !age_dsp_valid && !age_pbuf_scrub_valid && !age_fsc_scrub_valid && !age_mtr_scrub_valid);

  c_read_stall :
  cover property (@(posedge clk) disable iff (!rst_n) age_flk_rd_valid && !age_flk_rd_ready);

  c_check_stall :
  cover property (@(posedge clk) disable iff (!rst_n) age_dsp_valid && !age_dsp_ready);

  c_entry_credits_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_used == 7'(ENTRY_CREDITS));

  // Age check and scrub requests taken
  c_age_check :
  cover property (@(posedge clk) disable iff (!rst_n) age_dsp_valid && age_dsp_ready);

  c_scrub_pbuf :
  cover property (@(posedge clk) disable iff (!rst_n) age_pbuf_scrub_valid && age_pbuf_scrub_ready);

  c_scrub_cache :
  cover property (@(posedge clk) disable iff (!rst_n) age_fsc_scrub_valid && age_fsc_scrub_ready);

  c_scrub_meter :
  cover property (@(posedge clk) disable iff (!rst_n) age_mtr_scrub_valid && age_mtr_scrub_ready);

endmodule

bind kn_age kn_age_chk u_kn_age_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_bucket_log2     (cfg_bucket_log2),
    .walk_enable         (walk_enable),
    .age_flk_rd_valid    (age_flk_rd_valid),
    .age_flk_rd_ready    (age_flk_rd_ready),
    .age_flk_rd_kind     (age_flk_rd_kind),
    .age_flk_rd_index    (age_flk_rd_index),
    .flk_age_rd_valid    (flk_age_rd_valid),
    .flk_age_rd_ready    (flk_age_rd_ready),
    .age_dsp_valid       (age_dsp_valid),
    .age_dsp_ready       (age_dsp_ready),
    .age_dsp_hash        (age_dsp_hash),
    .age_dsp_key         (age_dsp_key),
    .age_dsp_entry       (age_dsp_entry),
    .age_dsp_now         (age_dsp_now),
    .dsp_age_valid       (dsp_age_valid),
    .age_pbuf_scrub_valid(age_pbuf_scrub_valid),
    .age_pbuf_scrub_ready(age_pbuf_scrub_ready),
    .age_pbuf_scrub_row  (age_pbuf_scrub_row),
    .age_fsc_scrub_valid (age_fsc_scrub_valid),
    .age_fsc_scrub_ready (age_fsc_scrub_ready),
    .age_fsc_scrub_row   (age_fsc_scrub_row),
    .age_mtr_scrub_valid (age_mtr_scrub_valid),
    .age_mtr_scrub_ready (age_mtr_scrub_ready),
    .age_mtr_scrub_row   (age_mtr_scrub_row),
    .age_busy            (age_busy),
    .load_bucket         (u_walk.load_bucket),
    .track_count         (u_walk.track_count),
    .bucket_used         (u_walk.bucket_used),
    .entry_used          (u_walk.entry_used),
    .pend_push           (u_walk.pend_push),
    .pend_in_ready       (u_walk.pend_in_ready),
    .check_push          (u_walk.a3_valid),
    .check_in_ready      (u_walk.check_in_ready),
    .checks_open         (checks_open)
);
