// Flow lookup checker
module kn_flk_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  6:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  6:0] m_axi_awid,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  6:0] m_axi_rid,
    input logic [127:0] slot_busy_q,
    input logic         p_read,
    input logic [  6:0] free_slot,
    input logic         fill_push,
    input logic         fill_in_ready,
    input logic         entry_push,
    input logic         entry_in_ready,
    input logic         ins_push,
    input logic         ins_in_ready,
    input logic         wb_push,
    input logic [  6:0] wb_free,
    input logic         wr_take,
    input logic         intake_wb_push,
    input logic [  3:0] claim_valid_q,
    input logic         fix_pending,
    input logic         age_read_q,
    input logic         age_answer_in_ready,
    input logic [  3:0] age_count_q,
    input logic [  3:0] age_waiting_q,
    input logic         age_answer_write,
    input logic [  2:0] age_answer_entry,
    input logic [  2:0] r1_age_entry,
    input logic         age_flk_rd_valid,
    input logic         age_flk_rd_ready,
    input logic         flk_age_rd_valid,
    input logic         flk_age_rd_ready,
    input logic [511:0] flk_age_rd_line,
    input logic [ 63:0] wb_patch_hit,
    input logic [ 63:0] wb_serve_match,
    input logic [ 63:0] wb_flags_q,
    input logic [  2:0] wb_slot_q     [64],
    input logic [ 63:0] wb_valid_q,
    input logic [ 63:0] wb_done_q,
    input logic [ 63:0] wb_retry_q,
    input logic         wb_b_error,
    input logic         wb_b_release,
    input logic         wb_requeue,
    input logic         wb_push_take,
    input logic         wb_in_push_q,
    input logic         wb_in_write_q,
    input logic         wb_in_whole_q,
    input logic [  1:0] wb_in_kind_q,
    input logic         wb_free_found,
    input logic [ 33:0] wb_addr_q     [64],
    input logic [  7:0] wb_readers_q  [64],
    input logic [127:0] wb_slot_busy_q,
    input logic [ 33:0] wb_slot_addr_q[128],
    input logic         wb_return_q,
    input logic [ 33:0] wb_return_addr_q
);

  // The write buffer encodes its search hits into entry indices, so each must be one-hot
  logic patch_unique;

  always_comb begin
    patch_unique = 1'b1;
    for (int way = 0; way < 8; way++) begin
      int words;
      int flags;
      words = 0;
      flags = 0;
      for (int entry = 0; entry < 64; entry++) begin
        if (wb_patch_hit[entry] && wb_slot_q[entry] == 3'(way)) begin
          if (wb_flags_q[entry]) flags++;
          else words++;
        end
      end
      if (words > 1 || flags > 1) patch_unique = 1'b0;
    end
  end

  a_wb_patch_unique :
  assert property (@(posedge clk) disable iff (!rst_n) patch_unique);

  // Every entry counts the busy read slots of its line, and a read returned in the cycle before
  logic readers_exact;

  always_comb begin
    int readers;
    readers_exact = 1'b1;
    for (int entry = 0; entry < 64; entry++) begin
      readers = wb_return_q && wb_return_addr_q == wb_addr_q[entry] ? 1 : 0;
      for (int slot = 0; slot < 128; slot++) begin
        if (wb_slot_busy_q[slot] && wb_slot_addr_q[slot] == wb_addr_q[entry]) readers++;
      end
      if (wb_valid_q[entry] && readers != int'(wb_readers_q[entry])) readers_exact = 1'b0;
    end
  end

  a_wb_readers_exact :
  assert property (@(posedge clk) disable iff (!rst_n) readers_exact);

  a_wb_serve_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wb_serve_match));

  // A failed write waits for its retry in a pending entry and is never released at its response
  a_wb_retry_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_retry_q & ~(wb_valid_q & ~wb_done_q)) == '0);

  a_wb_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n) wb_b_release |-> !wb_b_error);

  // The entry of a staged push is picked a cycle ahead and must be there
  a_wb_push_entry :
  assert property (@(posedge clk) disable iff (!rst_n) wb_in_push_q |-> wb_free_found);

  // The data RAM's write enable and port choice come from flops of their own, which must agree
  // with the staged push
  a_wb_stage_write :
  assert property (@(posedge clk) disable iff (!rst_n) wb_in_write_q == (wb_in_push_q && wb_in_kind_q == 2'd0));

  a_wb_stage_whole :
  assert property (@(posedge clk) disable iff (!rst_n) wb_in_whole_q == (wb_in_push_q && wb_in_kind_q != 2'd1));

  a_wb_requeue_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(wb_requeue && wb_push_take));

  // AXI4 masters hold their requests until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wstrb
  ));

  // Single aligned beats
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_araddr[5:0] == 6'd0);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0);

  // Read slots: a new read takes a free slot, and a return names a busy one
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) p_read |-> !slot_busy_q[free_slot]);

  a_return_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> slot_busy_q[m_axi_rid]);

  // Queues behind the return pipeline never overflow
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_in_ready);

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_in_ready);

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) ins_push |-> ins_in_ready);

  a_write_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> wb_free != 7'd0);

  // Writes cover a whole line, one slot word, or the flag byte of one slot
  a_wstrb_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == {64{1'b1}} || $onehot(m_axi_wstrb) ||
          $countones(m_axi_wstrb) == 8);

  // A claim's slot word always finds its reserved entry, and no write channel push can come
  // between a claim and its slot word, so no delete can meet an open claim
  a_claim_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) wb_free >= 7'($countones(claim_valid_q)));

  a_claim_before_intake :
  assert property (@(posedge clk) disable iff (!rst_n) |claim_valid_q |-> !intake_wb_push);

  // A flag clear follows its line write before the next write is taken
  a_clear_before_intake :
  assert property (@(posedge clk) disable iff (!rst_n) fix_pending |-> !wr_take);

  // Aging reads: at most eight taken and not yet answered, and the oldest answer moves to the
  // output queue only when it has room
  a_age_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) age_read_q |-> age_answer_in_ready);

  a_age_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_flk_rd_valid && age_flk_rd_ready |-> age_count_q < 4'd8);

  a_age_ring :
  assert property (@(posedge clk) disable iff (!rst_n) age_count_q <= 4'd8 && age_waiting_q <= age_count_q);

  // The answer RAM's write address is a copy of the return stage's age entry
  a_age_answer_entry :
  assert property (@(posedge clk) disable iff (!rst_n) age_answer_write |-> age_answer_entry == r1_age_entry);

  a_age_answer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flk_age_rd_valid && !flk_age_rd_ready |=> flk_age_rd_valid && $stable(flk_age_rd_line));

  // Aging read taken
  c_age_read :
  cover property (@(posedge clk) disable iff (!rst_n) age_flk_rd_valid && age_flk_rd_ready);

endmodule

bind kn_flk kn_flk_chk u_kn_flk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awid    (m_axi_awid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .slot_busy_q   (slot_busy_q),
    .p_read        (p_read),
    .free_slot     (free_slot),
    .fill_push     (fill_push),
    .fill_in_ready (fill_in_ready),
    .entry_push    (entry_push),
    .entry_in_ready(entry_in_ready),
    .ins_push      (ins_push),
    .ins_in_ready  (ins_in_ready),
    .wb_push       (wb_push),
    .wb_free       (wb_free),
    .wr_take       (wr_take),
    .intake_wb_push(intake_wb_push),
    .claim_valid_q (claim_valid_q),
    .fix_pending   (fix_pending),
    .age_read_q    (u_age.read_q),
    .age_answer_in_ready(u_age.answer_in_ready),
    .age_count_q   (u_age.count_q),
    .age_waiting_q (u_age.waiting_q),
    .age_answer_write(age_answer_write),
    .age_answer_entry(age_answer_entry_q),
    .r1_age_entry  (r1_age_entry),
    .age_flk_rd_valid(age_flk_rd_valid),
    .age_flk_rd_ready(age_flk_rd_ready),
    .flk_age_rd_valid(flk_age_rd_valid),
    .flk_age_rd_ready(flk_age_rd_ready),
    .flk_age_rd_line(flk_age_rd_line),
    .wb_patch_hit  (u_wbuf.patch_hit),
    .wb_serve_match(u_wbuf.serve_match),
    .wb_flags_q    (u_wbuf.flags_q),
    .wb_slot_q     (u_wbuf.slot_q),
    .wb_valid_q    (u_wbuf.valid_q),
    .wb_done_q     (u_wbuf.done_q),
    .wb_retry_q    (u_wbuf.retry_q),
    .wb_b_error    (m_axi_bresp[1]),
    .wb_b_release  (u_wbuf.b_release),
    .wb_requeue    (u_wbuf.requeue),
    .wb_push_take  (u_wbuf.push_take),
    .wb_in_push_q  (u_wbuf.in_push_q),
    .wb_in_write_q (u_wbuf.in_write_q),
    .wb_in_whole_q (u_wbuf.in_whole_q),
    .wb_in_kind_q  (u_wbuf.in_kind_q),
    .wb_free_found (u_wbuf.free_found),
    .wb_addr_q     (u_wbuf.addr_q),
    .wb_readers_q  (u_wbuf.readers_q),
    .wb_slot_busy_q(u_wbuf.slot_busy_q),
    .wb_slot_addr_q(u_wbuf.slot_addr_q),
    .wb_return_q   (u_wbuf.return_q),
    .wb_return_addr_q(u_wbuf.return_addr_q)
);

// The read return checker shares this file with the unit checker
/* verilator lint_off DECLFILENAME */

// Read returns and the return request queue
module kn_flk_read_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       active_q,
    input logic       serve_q,
    input logic       claim_admit,
    input logic [3:0] fill_count,
    input logic [2:0] ins_count,
    input logic       entry_push,
    input logic       r2_bucket_push,
    input logic       req_push,
    input logic       req_pop,
    input logic [7:0] req_count_q,
    input logic [7:0] lookups_q
);

  // Each return queues at most one read request
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_push && r2_bucket_push));

  // Every queued request belongs to its own lookup, and 116 lookups and a poison write's lookup
  // leave rows free
  a_request_per_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) req_count_q <= lookups_q);

  a_lookup_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lookups_q <= 8'd117);

  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> req_count_q < 8'd128);

  a_request_pop :
  assert property (@(posedge clk) disable iff (!rst_n) req_pop |-> req_count_q != 8'd0);

  // Read data never waits for the AR channel: only the queues that kn_fsc empties, the write
  // buffer's room and a served entry line hold it
  a_read_data_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && active_q && !serve_q && claim_admit && fill_count <= 4'd5 && ins_count <= 3'd1 |->
          m_axi_rready);

  c_read_taken_ar_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_arvalid && !m_axi_arready);

  c_requests_deep :
  cover property (@(posedge clk) disable iff (!rst_n) req_count_q >= 8'd16 && m_axi_arvalid && !m_axi_arready);

endmodule

bind kn_flk kn_flk_read_chk u_kn_flk_read_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .active_q      (active_q),
    .serve_q       (serve_q),
    .claim_admit   (claim_admit),
    .fill_count    (fill_count),
    .ins_count     (ins_count),
    .entry_push    (entry_push),
    .r2_bucket_push(r2_bucket_push),
    .req_push      (req_push),
    .req_pop       (req_pop),
    .req_count_q   (req_count_q),
    .lookups_q     (lookups_q)
);

// Write buffer claims
module kn_flk_wbuf_chk #(
    parameter int ENTRIES = 64,
    parameter int ADDR_W  = 34
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0] done_q,
    input logic [ENTRIES-1:0] error_q,
    input logic [ENTRIES-1:0] newer_q,
    input logic [ENTRIES-1:0] claim_q,
    input logic [        1:0] kind_q    [ENTRIES],
    input logic [ ADDR_W-1:0] addr_q    [ENTRIES],
    input logic               push_take,
    input logic               in_claim_q,
    input logic               push_claim_taken
);
  localparam logic [1:0] KIND_LINE = 2'd0;

  // The newest write of an entry line carries the claim of every older insert line of it
  // whose write has not succeeded
  logic claim_kept;

  always_comb begin
    claim_kept = 1'b1;
    for (int older = 0; older < ENTRIES; older++) begin
      if (valid_q[older] && claim_q[older] && !(done_q[older] && !error_q[older])) begin
        for (int newest = 0; newest < ENTRIES; newest++) begin
          if (valid_q[newest] && !newer_q[newest] && kind_q[newest] == KIND_LINE &&
              addr_q[newest] == addr_q[older] && !claim_q[newest]) begin
            claim_kept = 1'b0;
          end
        end
      end
    end
  end

  a_wb_claim_kept :
  assert property (@(posedge clk) disable iff (!rst_n) claim_kept);

  // A line write takes over the claim of an insert line that has not yet succeeded
  c_wb_claim_taken_over :
  cover property (@(posedge clk) disable iff (!rst_n) push_take && push_claim_taken && !in_claim_q);

endmodule

bind kn_flk_wbuf kn_flk_wbuf_chk #(
    .ENTRIES(ENTRIES),
    .ADDR_W (ADDR_W)
) u_kn_flk_wbuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_q         (valid_q),
    .done_q          (done_q),
    .error_q         (error_q),
    .newer_q         (newer_q),
    .claim_q         (claim_q),
    .kind_q          (kind_q),
    .addr_q          (addr_q),
    .push_take       (push_take),
    .in_claim_q      (in_claim_q),
    .push_claim_taken(push_claim_taken)
);

// Held slots of the decide stage and intake pushes
module kn_flk_held_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        r2_valid_q,
    input logic        r2_bucket_q,
    input logic [33:0] bucket_base_q,
    input logic [18:0] r2_bucket_index_q,
    input logic [ 7:0] held_mask,
    input logic [63:0] wb_valid_q,
    input logic [63:0] wb_done_q,
    input logic [ 1:0] wb_kind_q      [64],
    input logic [33:0] wb_addr_q      [64],
    input logic [ 2:0] wb_slot_q      [64],
    input logic        wb_push_take,
    input logic [ 1:0] wb_in_kind_q,
    input logic [33:0] wb_in_addr_q,
    input logic [ 2:0] wb_in_slot_q,
    input logic        intake_wb_push,
    input logic        r2_wb_push,
    input logic        claim_push,
    input logic        flags_want
);
  localparam logic [1:0] KIND_SLOT = 2'd1;

  // The registered mask of a returned bucket lists exactly the slot writes of its line that are
  // in flight in the decide cycle, the staged push included
  logic [33:0] bucket_addr;
  logic [ 7:0] held_expected;

  always_comb begin
    bucket_addr   = bucket_base_q + 34'(r2_bucket_index_q);
    held_expected = '0;
    for (int entry = 0; entry < 64; entry++) begin
      if (wb_valid_q[entry] && !wb_done_q[entry] && wb_kind_q[entry] == KIND_SLOT &&
          wb_addr_q[entry] == bucket_addr) begin
        held_expected[wb_slot_q[entry]] = 1'b1;
      end
    end
    if (wb_push_take && wb_in_kind_q == KIND_SLOT && wb_in_addr_q == bucket_addr) begin
      held_expected[wb_in_slot_q] = 1'b1;
    end
  end

  a_held_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid_q && r2_bucket_q |-> held_mask == held_expected);

  c_held_slot :
  cover property (@(posedge clk) disable iff (!rst_n) r2_valid_q && r2_bucket_q && held_mask != '0);

  // A line or delete is taken only in a cycle in which no earlier push source claims the port
  a_intake_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) intake_wb_push |-> !r2_wb_push && !claim_push && !flags_want);

endmodule

bind kn_flk kn_flk_held_chk u_kn_flk_held_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .r2_valid_q       (r2_valid_q),
    .r2_bucket_q      (u_return.r2_bucket_q),
    .bucket_base_q    (bucket_base_q),
    .r2_bucket_index_q(r2_bucket_index_q),
    .held_mask        (held_mask),
    .wb_valid_q       (u_wbuf.valid_q),
    .wb_done_q        (u_wbuf.done_q),
    .wb_kind_q        (u_wbuf.kind_q),
    .wb_addr_q        (u_wbuf.addr_q),
    .wb_slot_q        (u_wbuf.slot_q),
    .wb_push_take     (u_wbuf.push_take),
    .wb_in_kind_q     (u_wbuf.in_kind_q),
    .wb_in_addr_q     (u_wbuf.in_addr_q),
    .wb_in_slot_q     (u_wbuf.in_slot_q),
    .intake_wb_push   (intake_wb_push),
    .r2_wb_push       (r2_wb_push),
    .claim_push       (claim_push),
    .flags_want       (flags_want)
);

// Intake readiness
module kn_flk_intake_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       wr_valid,
    input logic       wr_ready,
    input logic [1:0] wr_kind,
    input logic       miss_ready,
    input logic       wr_take,
    input logic       active_q,
    input logic       init_busy_q,
    input logic       poison_start_q,
    input logic       r2_valid_q,
    input logic [8:0] r2_ctx_q,
    input logic [7:0] lookups_q,
    input logic       bucket_in_ready,
    input logic       poison_busy,
    input logic       fix_pending,
    input logic [6:0] wb_free,
    input logic       r2_wb_push,
    input logic       claim_push,
    input logic       flags_want
);
  localparam logic [1:0] WR_LINE = 2'd0;
  localparam logic [1:0] WR_INSERT = 2'd1;
  localparam logic [1:0] WR_DELETE = 2'd2;
  localparam logic [8:0] POISON_LOOKUP = 9'd256;
  localparam int LOOKUP_LIMIT = 116;

  // Rebuild both ready ports from the intake rules of the flow lookup
  logic intake_open;
  logic lookup_room;
  logic wr_expected;
  logic miss_expected;

  always_comb begin
    intake_open = active_q && !init_busy_q && !poison_start_q &&
        !(r2_valid_q && r2_ctx_q == POISON_LOOKUP);
    lookup_room = int'(lookups_q) < LOOKUP_LIMIT;
    if (wr_kind == WR_LINE || wr_kind == WR_DELETE) begin
      wr_expected = int'(wb_free) > 8 && !r2_wb_push && !claim_push && !flags_want;
    end else if (wr_kind == WR_INSERT) begin
      wr_expected = lookup_room && bucket_in_ready;
    end else begin
      wr_expected = lookup_room && !poison_busy;
    end
    wr_expected   = wr_expected && intake_open && !fix_pending;
    miss_expected = intake_open && !wr_valid && lookup_room && bucket_in_ready;
  end

  a_wr_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == wr_expected);

  a_miss_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) miss_ready == miss_expected);

  // The unit takes a write exactly when the port shows the handshake
  a_wr_take_port :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take == (wr_valid && wr_ready));

  // A line write offered while the decide stage pushes
  c_line_held_by_decide :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_kind == WR_LINE && intake_open && r2_wb_push && !wr_ready);

endmodule

bind kn_flk kn_flk_intake_chk u_kn_flk_intake_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_valid       (fsc_flk_wr_valid),
    .wr_ready       (fsc_flk_wr_ready),
    .wr_kind        (fsc_flk_wr_kind),
    .miss_ready     (fsc_flk_miss_ready),
    .wr_take        (wr_take),
    .active_q       (active_q),
    .init_busy_q    (init_busy_q),
    .poison_start_q (poison_start_q),
    .r2_valid_q     (r2_valid_q),
    .r2_ctx_q       (r2_ctx_q),
    .lookups_q      (lookups_q),
    .bucket_in_ready(bucket_in_ready),
    .poison_busy    (poison_busy),
    .fix_pending    (fix_pending),
    .wb_free        (wb_free),
    .r2_wb_push     (r2_wb_push),
    .claim_push     (claim_push),
    .flags_want     (flags_want)
);

// Context rows
module kn_flk_ctx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ctx_write,
    input logic [7:0] ctx_write_index,
    input logic       row_write,
    input logic [7:0] row_write_index,
    input logic       ctx_read,
    input logic [7:0] ctx_read_index,
    input logic       ctx_read_high,
    input logic [7:0] ctx_read_index_high,
    input logic [8:0] r0_ctx,
    input logic       fill_push,
    input logic       ins_push,
    input logic [8:0] r2_ctx_q
);

  // Track the contexts with a lookup in flight, from intake to fill or insert decision
  logic [255:0] busy_q;
  wire end_ctx = (fill_push || ins_push) && !r2_ctx_q[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (end_ctx) busy_q[r2_ctx_q[7:0]] <= 1'b0;
      if (ctx_write) busy_q[ctx_write_index] <= 1'b1;
    end
  end

  // Intake takes only a context without a lookup, and a return reads only one with a lookup
  a_ctx_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_write |-> !busy_q[ctx_write_index]);

  a_ctx_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_read |-> busy_q[ctx_read_index]);

  a_ctx_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_read |-> !r0_ctx[8] && ctx_read_index == r0_ctx[7:0]);

  // Both halves of the rows read the same row in the same cycle
  a_ctx_read_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_read_high == ctx_read && (!ctx_read || ctx_read_index_high == ctx_read_index));

  a_ctx_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n) end_ctx |-> busy_q[r2_ctx_q[7:0]]);

  // The row write lands a cycle after intake, and the RAM's ports never meet on one row
  a_ctx_write_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_write |=> row_write && row_write_index == $past(ctx_write_index));

  a_ctx_rows_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(row_write && ctx_read && row_write_index == ctx_read_index));

  // Intake and a return in one cycle
  c_ctx_write_read :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_write && ctx_read);

endmodule

bind kn_flk kn_flk_ctx_chk u_kn_flk_ctx_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_write      (ctx_write),
    .ctx_write_index(ctx_write_index),
    .row_write      (row_write_q),
    .row_write_index(row_write_index_q),
    .ctx_read       (ctx_read),
    .ctx_read_index (ctx_read_index),
    .ctx_read_high  (ctx_read_high),
    .ctx_read_index_high(ctx_read_index_high),
    .r0_ctx         (r0_ctx),
    .fill_push      (fill_push),
    .ins_push       (ins_push),
    .r2_ctx_q       (r2_ctx_q)
);
