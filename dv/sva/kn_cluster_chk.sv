// Engine cluster checker
module kn_cluster_chk #(
    parameter int FAULTS_EVENT = 19,
    parameter int PARITY_EVENT = 22
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_quarantine,
    input logic        dsp_cl_valid,
    input logic [ 5:0] dsp_cl_thread,
    input logic        dsp_cl_beat,
    input logic        cl_dsp_valid,
    input logic [ 5:0] cl_dsp_thread,
    input logic        cl_dsp_beat,
    input logic [63:0] cl_dsp_idle,
    input logic [63:0] engine_idle,
    input logic [15:0] ret_valid,
    input logic [15:0] ret_ready,
    input logic [15:0] mtr_req_valid,
    input logic [15:0] mtr_req_ready,
    input logic        cl_mtr_valid,
    input logic        cl_mtr_ready,
    input logic [ 5:0] cl_mtr_thread,
    input logic [ 7:0] cl_mtr_ctx,
    input logic [ 8:0] cl_mtr_seq,
    input logic [ 2:0] cl_mtr_call,
    input logic        cl_mtr_reissue,
    input logic        csr_imem_we,
    input logic        csr_imem_all,
    input logic [ 3:0] csr_imem_engine,
    input logic        csr_dmem_we,
    input logic        csr_dmem_all,
    input logic [ 3:0] csr_dmem_engine,
    input logic        cl_err_valid,
    input logic [31:0] cnt_event
);

  // Dispatch beats in pairs
  a_dispatch_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_cl_valid && !dsp_cl_beat |=> dsp_cl_valid && dsp_cl_beat && dsp_cl_thread == $past(
      dsp_cl_thread
  ));

  // Retire bus, beat 0 then beat 1 of one thread
  a_retire_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_dsp_valid && !cl_dsp_beat |=> cl_dsp_valid && cl_dsp_beat && cl_dsp_thread == $past(
      cl_dsp_thread
  ));

  a_retire_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) cl_dsp_valid && cl_dsp_beat |-> $past(
      cl_dsp_valid && !cl_dsp_beat
  ) && $past(
      cl_dsp_thread
  ) == cl_dsp_thread);

  // Grants are one-hot and go to requesters
  a_retire_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_ready));

  a_retire_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_ready & ~ret_valid) == '0);

  a_meter_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mtr_req_ready));

  a_meter_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mtr_req_ready & ~mtr_req_valid) == '0);

  a_meter_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_mtr_valid && !cl_mtr_ready |=> cl_mtr_valid && $stable(
      cl_mtr_thread
  ) && $stable(
      cl_mtr_ctx
  ) && $stable(
      cl_mtr_seq
  ) && $stable(
      cl_mtr_call
  ) && $stable(
      cl_mtr_reissue
  ));

  // Idle only where the engine was idle
  a_idle_from_engine :
  assert property (@(posedge clk) disable iff (!rst_n) (cl_dsp_idle & ~$past(engine_idle)) == '0);

  // Load window writes only to quarantined engines
  a_imem_write_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_imem_we && !csr_imem_all |-> cfg_quarantine[csr_imem_engine]);

  a_dmem_write_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dmem_we && !csr_dmem_all |-> cfg_quarantine[csr_dmem_engine]);

  // Fault events come with beat 0 and count once
  a_event_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) cl_err_valid |-> cl_dsp_valid && !cl_dsp_beat);

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) cl_err_valid == (cnt_event[FAULTS_EVENT] || cnt_event[PARITY_EVENT]));

endmodule

bind kn_cluster kn_cluster_chk #(
    .FAULTS_EVENT(KN_CNT_THREAD_FAULTS),
    .PARITY_EVENT(KN_CNT_PARITY)
) u_kn_cluster_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_quarantine (cfg_quarantine),
    .dsp_cl_valid   (dsp_cl_valid),
    .dsp_cl_thread  (dsp_cl_thread),
    .dsp_cl_beat    (dsp_cl_beat),
    .cl_dsp_valid   (cl_dsp_valid),
    .cl_dsp_thread  (cl_dsp_thread),
    .cl_dsp_beat    (cl_dsp_beat),
    .cl_dsp_idle    (cl_dsp_idle),
    .engine_idle    (engine_idle),
    .ret_valid      (ret_valid),
    .ret_ready      (ret_ready),
    .mtr_req_valid  (mtr_req_valid),
    .mtr_req_ready  (mtr_req_ready),
    .cl_mtr_valid   (cl_mtr_valid),
    .cl_mtr_ready   (cl_mtr_ready),
    .cl_mtr_thread  (cl_mtr_thread),
    .cl_mtr_ctx     (cl_mtr_ctx),
    .cl_mtr_seq     (cl_mtr_seq),
    .cl_mtr_call    (cl_mtr_call),
    .cl_mtr_reissue (cl_mtr_reissue),
    .csr_imem_we    (csr_imem_we),
    .csr_imem_all   (csr_imem_all),
    .csr_imem_engine(csr_imem_engine),
    .csr_dmem_we    (csr_dmem_we),
    .csr_dmem_all   (csr_dmem_all),
    .csr_dmem_engine(csr_dmem_engine),
    .cl_err_valid   (cl_err_valid),
    .cnt_event      (cnt_event)
);
