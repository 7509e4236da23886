// Engine checker
module kn_eng_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_quarantine,
    input logic        disp_valid,
    input logic [ 1:0] disp_tid,
    input logic        disp_beat,
    input logic        ret_valid,
    input logic        ret_ready,
    input logic [ 1:0] ret_tid,
    input logic        ret_beat,
    input logic [ 3:0] idle,
    input logic        mtr_req_valid,
    input logic        mtr_req_ready,
    input logic [ 1:0] mtr_req_tid,
    input logic [13:0] mtr_req_index,
    input logic        mtr_rsp_valid,
    input logic [ 1:0] mtr_rsp_tid,
    input logic        csr_imem_we,
    input logic        csr_imem_re,
    input logic        csr_dmem_we,
    input logic        csr_dmem_re,
    input logic [ 2:0] state0,
    input logic [ 2:0] state1,
    input logic [ 2:0] state2,
    input logic [ 2:0] state3,
    input logic        loading,
    input logic [ 1:0] loading_tid,
    input logic        fetch_valid,
    input logic [ 1:0] fetch_tid,
    input logic        decode_valid,
    input logic [ 1:0] decode_tid,
    input logic        execute_valid,
    input logic [ 1:0] execute_tid,
    input logic        memory_valid,
    input logic [ 1:0] memory_tid
);

  localparam logic [2:0] TS_FREE = 3'd0;
  localparam logic [2:0] TS_METER_WAIT = 3'd3;
  localparam logic [2:0] TS_RETIRE = 3'd4;

  logic [2:0] state[4];
  assign state[0] = state0;
  assign state[1] = state1;
  assign state[2] = state2;
  assign state[3] = state3;

  // Dispatch only to a free thread, beat 1 right after beat 0
  a_dispatch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_beat |-> state[disp_tid] == TS_FREE && !(loading && loading_tid == disp_tid));

  a_dispatch_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_beat |=> disp_valid && disp_beat && disp_tid == $past(
      disp_tid
  ));

  a_dispatch_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && disp_beat |-> $past(
      disp_valid && !disp_beat
  ) && $past(
      disp_tid
  ) == disp_tid);

  // Retire beats 0 then 1, held until taken
  a_retire_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && !ret_ready |=> ret_valid && $stable(
      ret_tid
  ) && $stable(
      ret_beat
  ));

  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && ret_ready && !ret_beat |=> ret_valid && ret_beat && $stable(
      ret_tid
  ));

  a_retire_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> state[ret_tid] == TS_RETIRE);

  // Idle matches the thread states
  genvar thread;
  generate
    for (thread = 0; thread < 4; thread++) begin : g_idle
      a_idle_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          idle[thread] == (state[thread] == TS_FREE && !(loading && loading_tid == thread)));
    end
  endgenerate

  // Meter handshake and answers
  a_meter_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_req_valid && !mtr_req_ready |=> mtr_req_valid && $stable(
      mtr_req_tid
  ) && $stable(
      mtr_req_index
  ));

  a_meter_answer_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_rsp_valid |-> state[mtr_rsp_tid] == TS_METER_WAIT);

  // Load windows write only while quarantined, one request at a time
  a_imem_write_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) csr_imem_we |-> eng_quarantine);

  a_dmem_write_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dmem_we |-> eng_quarantine);

  a_window_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {csr_imem_we, csr_imem_re, csr_dmem_we, csr_dmem_re}
  ));

  // One instruction per thread in the pipeline
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> !(decode_valid && decode_tid == fetch_tid) &&
                      !(execute_valid && execute_tid == fetch_tid) &&
                      !(memory_valid && memory_tid == fetch_tid));

  // Cover the waits and faults
  c_meter_wait :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_rsp_valid);

  c_retire_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ret_valid && !ret_ready);

endmodule

bind kn_eng kn_eng_chk u_kn_eng_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_quarantine(eng_quarantine),
    .disp_valid    (disp_valid),
    .disp_tid      (disp_tid),
    .disp_beat     (disp_beat),
    .ret_valid     (ret_valid),
    .ret_ready     (ret_ready),
    .ret_tid       (ret_tid),
    .ret_beat      (ret_beat),
    .idle          (idle),
    .mtr_req_valid (mtr_req_valid),
    .mtr_req_ready (mtr_req_ready),
    .mtr_req_tid   (mtr_req_tid),
    .mtr_req_index (mtr_req_index),
    .mtr_rsp_valid (mtr_rsp_valid),
    .mtr_rsp_tid   (mtr_rsp_tid),
    .csr_imem_we   (csr_imem_we),
    .csr_imem_re   (csr_imem_re),
    .csr_dmem_we   (csr_dmem_we),
    .csr_dmem_re   (csr_dmem_re),
    .state0        (u_threads.state[0]),
    .state1        (u_threads.state[1]),
    .state2        (u_threads.state[2]),
    .state3        (u_threads.state[3]),
    .loading       (u_threads.loading),
    .loading_tid   (u_threads.loading_tid),
    .fetch_valid   (fetch_valid),
    .fetch_tid     (fetch_tid),
    .decode_valid  (decode_valid),
    .decode_tid    (decode_tid),
    .execute_valid (execute_valid),
    .execute_tid   (execute_tid),
    .memory_valid  (memory_valid),
    .memory_tid    (memory_tid)
);
