// Meter unit checker
module kn_mtr_chk #(
    parameter int RESULT_LATENCY = 11,
    parameter int QUEUE_DEPTH = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cl_mtr_valid,
    input logic        cl_mtr_ready,
    input logic [ 5:0] cl_mtr_thread,
    input logic [13:0] cl_mtr_index,
    input logic [15:0] cl_mtr_bytes,
    input logic [ 1:0] cl_mtr_color,
    input logic [47:0] cl_mtr_ts,
    input logic [ 7:0] cl_mtr_ctx,
    input logic [ 2:0] cl_mtr_call,
    input logic        mtr_cl_valid,
    input logic [ 5:0] mtr_cl_thread,
    input logic [ 1:0] mtr_cl_color,
    input logic        csr_mtr_valid,
    input logic        csr_mtr_ready,
    input logic        csr_mtr_write,
    input logic [13:0] csr_mtr_index,
    input logic        mtr_csr_rvalid,
    input logic        mtr_init_busy,
    input logic        init_take,
    input logic        age_mtr_scrub_valid,
    input logic        age_mtr_scrub_ready,
    input logic [13:0] age_mtr_scrub_row,
    input logic [ 3:0] corrected_new,
    input logic [ 3:0] uncorrected_new,
    input logic        mtr_err_valid,
    input logic [ 4:0] mtr_err_code,
    input logic        mtr_cnt_ops,
    input logic        mtr_cnt_corrected,
    input logic        mtr_cnt_uncorrected,
    input logic        mtr_cnt_refused,
    input logic        journal_write,
    input logic        journal_refused
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  logic cl_take;
  logic csr_take;
  logic scrub_take;
  logic any_take;

  assign cl_take  = cl_mtr_valid && cl_mtr_ready;
  assign csr_take = csr_mtr_valid && csr_mtr_ready;
  assign scrub_take = age_mtr_scrub_valid && age_mtr_scrub_ready;
  assign any_take = cl_take || csr_take || init_take || scrub_take;

  // Requesters hold their transfers until taken
  a_cl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_mtr_valid && !cl_mtr_ready |=> cl_mtr_valid && $stable(
      cl_mtr_thread
  ) && $stable(
      cl_mtr_index
  ) && $stable(
      cl_mtr_bytes
  ) && $stable(
      cl_mtr_color
  ) && $stable(
      cl_mtr_ts
  ));

  a_csr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_mtr_valid && !csr_mtr_ready |=> csr_mtr_valid && $stable(
      csr_mtr_write
  ) && $stable(
      csr_mtr_index
  ));

  // One operation every second cycle at most, from one source at a time
  a_issue_rate :
  assert property (@(posedge clk) disable iff (!rst_n) any_take |=> !any_take);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({cl_take, csr_take, init_take, scrub_take}));

  // Scrub reads use only slots that no request or command wants
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_mtr_scrub_valid && !age_mtr_scrub_ready |=> age_mtr_scrub_valid && $stable(
      age_mtr_scrub_row
  ));

  a_scrub_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_mtr_scrub_ready |-> !cl_mtr_valid && !csr_mtr_valid && !mtr_init_busy);

  // Nothing is taken from the ports during table initialization
  a_init_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_init_busy |-> !cl_mtr_ready && !csr_mtr_ready);

  a_init_source :
  assert property (@(posedge clk) disable iff (!rst_n) init_take |-> mtr_init_busy);

  // Events and counters
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_err_valid |-> mtr_err_code == 5'd0 || mtr_err_code == 5'd1);

  a_err_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_err_valid == $past(corrected_new != 0 || uncorrected_new != 0));

  // Every codeword error gives one counter pulse, none is lost and none is made up
  logic [5:0] corrected_owed;
  logic [5:0] uncorrected_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_owed <= '0;
      uncorrected_owed <= '0;
    end else begin
      corrected_owed <= corrected_owed + 6'(corrected_new) - 6'(mtr_cnt_corrected);
      uncorrected_owed <= uncorrected_owed + 6'(uncorrected_new) - 6'(mtr_cnt_uncorrected);
    end
  end

  a_corrected_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_cnt_corrected |-> corrected_owed != 0);

  a_corrected_bound :
  assert property (@(posedge clk) disable iff (!rst_n) corrected_owed <= 6'd16);

  a_uncorrected_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_cnt_uncorrected |-> uncorrected_owed != 0);

  a_uncorrected_bound :
  assert property (@(posedge clk) disable iff (!rst_n) uncorrected_owed <= 6'd16);

  a_ops_counted :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_cnt_ops == mtr_cl_valid);

  // Every request is answered once, in order and within the result latency
  logic [5:0] queue_thread[QUEUE_DEPTH];
  logic [PTR_W-1:0] queue_wr;
  logic [PTR_W-1:0] queue_rd;
  logic [PTR_W:0] queue_count;
  logic [7:0] head_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      head_age <= '0;
    end else begin
      if (cl_take) begin
        queue_thread[queue_wr] <= cl_mtr_thread;
        queue_wr <= queue_wr + 1'b1;
      end
      if (mtr_cl_valid && queue_count != 0) begin
        queue_rd <= queue_rd + 1'b1;
      end
      queue_count <= queue_count + (PTR_W + 1)'(cl_take) -
          (PTR_W + 1)'(mtr_cl_valid && queue_count != 0);
      if (queue_count == 0 || mtr_cl_valid) begin
        head_age <= '0;
      end else begin
        head_age <= head_age + 1'b1;
      end
    end
  end

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_cl_valid |-> queue_count != 0);

  a_answer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_cl_valid && queue_count != 0 |-> mtr_cl_thread == queue_thread[queue_rd]);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) head_age < 8'(RESULT_LATENCY));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count < (PTR_W + 1)'(QUEUE_DEPTH));

  // Configuration commands are answered once each
  logic [3:0] csr_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pending <= '0;
    end else begin
      csr_pending <= csr_pending + 4'(csr_take) - 4'(mtr_csr_rvalid);
    end
  end

  a_csr_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_csr_rvalid |-> csr_pending != 0);

  a_csr_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_take |-> ##RESULT_LATENCY mtr_csr_rvalid);

  // A context has one meter call in flight at most, so journal rows need no bypass
  logic [RESULT_LATENCY:1] flight_valid;
  logic [7:0] flight_ctx[RESULT_LATENCY+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[RESULT_LATENCY-1:1], cl_take};
    end
  end

  always_ff @(posedge clk) begin
    flight_ctx[1] <= cl_mtr_ctx;
    for (int stage = 2; stage <= RESULT_LATENCY; stage++) flight_ctx[stage] <= flight_ctx[stage-1];
  end

  generate
    for (genvar stage = 1; stage <= RESULT_LATENCY; stage++) begin : g_flight
      a_one_call_per_context :
      assert property (@(posedge clk) disable iff (!rst_n)
          cl_take && flight_valid[stage] |-> flight_ctx[stage] != cl_mtr_ctx);
    end
  endgenerate

  a_cl_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cl_take |-> ##RESULT_LATENCY mtr_cl_valid);

  // A call past the journal's depth is answered REFUSED, counted, and never journaled
  a_refused_color :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_take && cl_mtr_call >= 3'd4 |-> ##RESULT_LATENCY mtr_cl_color == 2'd3 && mtr_cnt_refused);

  a_refused_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_cnt_refused |-> mtr_cnt_ops);

  a_refused_not_journaled :
  assert property (@(posedge clk) disable iff (!rst_n)
      journal_refused |-> ##(RESULT_LATENCY - 1) !journal_write);

  // Meter row errors
  c_row_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) |corrected_new);

  c_row_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) |uncorrected_new);

  // Table initialization
  c_init_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_init_busy);

endmodule

bind kn_mtr kn_mtr_chk #(
    .RESULT_LATENCY(MTR_RESULT_STAGE)
) u_kn_mtr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cl_mtr_valid       (cl_mtr_valid),
    .cl_mtr_ready       (cl_mtr_ready),
    .cl_mtr_thread      (cl_mtr_thread),
    .cl_mtr_index       (cl_mtr_index),
    .cl_mtr_bytes       (cl_mtr_bytes),
    .cl_mtr_color       (cl_mtr_color),
    .cl_mtr_ts          (cl_mtr_ts),
    .cl_mtr_ctx         (cl_mtr_ctx),
    .cl_mtr_call        (cl_mtr_call),
    .mtr_cl_valid       (mtr_cl_valid),
    .mtr_cl_thread      (mtr_cl_thread),
    .mtr_cl_color       (mtr_cl_color),
    .csr_mtr_valid      (csr_mtr_valid),
    .csr_mtr_ready      (csr_mtr_ready),
    .csr_mtr_write      (csr_mtr_write),
    .csr_mtr_index      (csr_mtr_index),
    .mtr_csr_rvalid     (mtr_csr_rvalid),
    .mtr_init_busy      (mtr_init_busy),
    .init_take          (take_init),
    .age_mtr_scrub_valid(age_mtr_scrub_valid),
    .age_mtr_scrub_ready(age_mtr_scrub_ready),
    .age_mtr_scrub_row  (age_mtr_scrub_row),
    .corrected_new      (corrected_new),
    .uncorrected_new    (uncorrected_new),
    .mtr_err_valid      (mtr_err_valid),
    .mtr_err_code       (mtr_err_code),
    .mtr_cnt_ops        (mtr_cnt_ops),
    .mtr_cnt_corrected  (mtr_cnt_corrected),
    .mtr_cnt_uncorrected(mtr_cnt_uncorrected),
    .mtr_cnt_refused    (mtr_cnt_refused),
    .journal_write      (journal_write),
    .journal_refused    (journal_refused)
);
