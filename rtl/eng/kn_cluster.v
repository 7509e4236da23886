// Engine cluster
module kn_cluster (
    clk,
    rst_n,
    cfg_watchdog,
    cfg_quarantine,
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
    cl_mtr_valid,
    cl_mtr_ready,
    cl_mtr_thread,
    cl_mtr_index,
    cl_mtr_bytes,
    cl_mtr_color,
    cl_mtr_ts,
    cl_mtr_ctx,
    cl_mtr_seq,
    cl_mtr_call,
    cl_mtr_reissue,
    mtr_cl_valid,
    mtr_cl_thread,
    mtr_cl_color,
    csr_imem_we,
    csr_imem_re,
    csr_imem_engine,
    csr_imem_all,
    csr_imem_addr,
    csr_imem_wdata,
    csr_dmem_we,
    csr_dmem_re,
    csr_dmem_engine,
    csr_dmem_all,
    csr_dmem_addr,
    csr_dmem_wdata,
    cl_csr_rvalid,
    cl_csr_rdata,
    cnt_event,
    cl_err_valid,
    cl_err_code,
    cl_err_engine,
    cl_err_thread,
    cl_err_fault,
    cl_err_seq,
    cl_trace_valid,
    cl_trace_tid,
    cl_trace_pc,
    cl_trace_insn,
    cl_trace_rd,
    cl_trace_rd_data,
    cl_trace_mem_we,
    cl_trace_mem_addr,
    cl_trace_mem_data,
    cl_trace_mem_size
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  localparam integer ENGINES = KN_ENGINES;
  localparam integer TPE = KN_THREADS_PER_ENG;
  localparam integer DMEM_WIDE_ADDR_W = KN_TID_W + KN_DMEM_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire [ENG_WATCHDOG_W-1:0] cfg_watchdog;
  input wire [KN_ENGINES-1:0] cfg_quarantine;
  input wire dsp_cl_valid;
  input wire [KN_THREAD_W-1:0] dsp_cl_thread;
  input wire dsp_cl_beat;
  input wire [ENG_BEAT_W-1:0] dsp_cl_data;
  input wire [ENG_ENTRY_W-1:0] dsp_cl_entry;
  input wire [KN_CTX_W-1:0] dsp_cl_ctx;
  input wire [KN_SEQ_W-1:0] dsp_cl_seq;
  output wire cl_dsp_valid;
  output wire [KN_THREAD_W-1:0] cl_dsp_thread;
  output wire cl_dsp_beat;
  output wire [ENG_BEAT_W-1:0] cl_dsp_data;
  output wire [ENG_WORD_W-1:0] cl_dsp_done;
  output wire [ENG_WORD_W-1:0] cl_dsp_result0;
  output wire [ENG_WORD_W-1:0] cl_dsp_result1;
  output wire [ENG_RESULTS_W-1:0] cl_dsp_results;
  output wire [ENG_FAULT_W-1:0] cl_dsp_fault;
  output wire [KN_THREADS-1:0] cl_dsp_idle;
  output wire [KN_ENGINES-1:0] cl_dsp_failed;
  output wire cl_mtr_valid;
  input wire cl_mtr_ready;
  output wire [KN_THREAD_W-1:0] cl_mtr_thread;
  output wire [KN_METER_W-1:0] cl_mtr_index;
  output wire [ENG_BYTES_W-1:0] cl_mtr_bytes;
  output wire [ENG_COLOR_W-1:0] cl_mtr_color;
  output wire [KN_TS_W-1:0] cl_mtr_ts;
  output wire [KN_CTX_W-1:0] cl_mtr_ctx;
  output wire [KN_SEQ_W-1:0] cl_mtr_seq;
  output wire [KN_METER_CALL_W-1:0] cl_mtr_call;
  output wire cl_mtr_reissue;
  input wire mtr_cl_valid;
  input wire [KN_THREAD_W-1:0] mtr_cl_thread;
  input wire [ENG_COLOR_W-1:0] mtr_cl_color;
  input wire csr_imem_we;
  input wire csr_imem_re;
  input wire [KN_ENG_W-1:0] csr_imem_engine;
  input wire csr_imem_all;
  input wire [KN_IMEM_ADDR_W-1:0] csr_imem_addr;
  input wire [ENG_WORD_W-1:0] csr_imem_wdata;
  input wire csr_dmem_we;
  input wire csr_dmem_re;
  input wire [KN_ENG_W-1:0] csr_dmem_engine;
  input wire csr_dmem_all;
  input wire [DMEM_WIDE_ADDR_W-1:0] csr_dmem_addr;
  input wire [ENG_WORD_W-1:0] csr_dmem_wdata;
  output wire cl_csr_rvalid;
  output wire [ENG_WORD_W-1:0] cl_csr_rdata;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output wire cl_err_valid;
  output wire [ENG_EVENT_W-1:0] cl_err_code;
  output wire [KN_ENG_W-1:0] cl_err_engine;
  output wire [KN_TID_W-1:0] cl_err_thread;
  output wire [ENG_FAULT_W-1:0] cl_err_fault;
  output wire [KN_SEQ_W-1:0] cl_err_seq;
  output wire [KN_ENGINES-1:0] cl_trace_valid;
  output wire [KN_ENGINES*KN_TID_W-1:0] cl_trace_tid;
  output wire [KN_ENGINES*ENG_WORD_W-1:0] cl_trace_pc;
  output wire [KN_ENGINES*ENG_WORD_W-1:0] cl_trace_insn;
  output wire [KN_ENGINES*ENG_REG_W-1:0] cl_trace_rd;
  output wire [KN_ENGINES*ENG_WORD_W-1:0] cl_trace_rd_data;
  output wire [KN_ENGINES-1:0] cl_trace_mem_we;
  output wire [KN_ENGINES*ENG_WORD_W-1:0] cl_trace_mem_addr;
  output wire [KN_ENGINES*ENG_WORD_W-1:0] cl_trace_mem_data;
  output wire [KN_ENGINES*ENG_SIZE_W-1:0] cl_trace_mem_size;

  genvar engine;
  integer                   position;

  // Per-engine wires
  wire    [    ENGINES-1:0] ret_valid;
  wire    [    ENGINES-1:0] ret_ready;
  wire    [ENGINES*KN_TID_W-1:0] ret_tid;
  wire    [    ENGINES-1:0] ret_beat;
  wire    [ENGINES*ENG_BEAT_W-1:0] ret_data;
  wire    [ENGINES*ENG_WORD_W-1:0] ret_done;
  wire    [ENGINES*ENG_WORD_W-1:0] ret_result0;
  wire    [ENGINES*ENG_WORD_W-1:0] ret_result1;
  wire    [ENGINES*ENG_RESULTS_W-1:0] ret_results;
  wire    [ENGINES*ENG_FAULT_W-1:0] ret_fault;
  wire    [ENGINES*KN_SEQ_W-1:0] ret_seq;
  wire    [ENGINES*TPE-1:0] engine_idle;
  wire    [    ENGINES-1:0] mtr_req_valid;
  wire    [    ENGINES-1:0] mtr_req_ready;
  wire    [ENGINES*KN_TID_W-1:0] mtr_req_tid;
  wire    [ENGINES*KN_METER_W-1:0] mtr_req_index;
  wire    [ENGINES*ENG_BYTES_W-1:0] mtr_req_bytes;
  wire    [ENGINES*ENG_COLOR_W-1:0] mtr_req_color;
  wire    [ENGINES*KN_TS_W-1:0] mtr_req_ts;
  wire    [ENGINES*KN_CTX_W-1:0] mtr_req_ctx;
  wire    [ENGINES*KN_SEQ_W-1:0] mtr_req_seq;
  wire    [ENGINES*KN_METER_CALL_W-1:0] mtr_req_call;
  wire    [    ENGINES-1:0] mtr_req_reissue;
  wire    [ENGINES*ENG_WORD_W-1:0] csr_rdata;
  wire    [    ENGINES-1:0] csr_rvalid;
  wire    [    ENGINES-1:0] parity_error;
  wire    [ENGINES*TPE-1:0] engine_pending;

  // Dispatch slice, central stage
  reg                       dispatch_valid;
  reg     [KN_THREAD_W-1:0] dispatch_thread;
  reg                       dispatch_beat;
  reg     [ENG_BEAT_W-1:0] dispatch_data;
  reg     [ENG_ENTRY_W-1:0] dispatch_entry;
  reg     [   KN_CTX_W-1:0] dispatch_ctx;
  reg     [   KN_SEQ_W-1:0] dispatch_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid <= 1'b0;
    end else begin
      dispatch_valid <= dsp_cl_valid;
    end
  end

  always @(posedge clk) begin
    if (dsp_cl_valid) begin
      dispatch_thread <= dsp_cl_thread;
      dispatch_beat   <= dsp_cl_beat;
      dispatch_data   <= dsp_cl_data;
      dispatch_entry  <= dsp_cl_entry;
      dispatch_ctx    <= dsp_cl_ctx;
      dispatch_seq    <= dsp_cl_seq;
    end
  end

  // Quarantine delayed by the two dispatch stages, so an engine judges a beat 0 by the bit
  // the dispatcher saw when it sent it
  reg [ENGINES-1:0] quarantine_slice;
  reg [ENGINES-1:0] quarantine_engine;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_slice  <= {ENGINES{1'b1}};
      quarantine_engine <= {ENGINES{1'b1}};
    end else begin
      quarantine_slice  <= cfg_quarantine;
      quarantine_engine <= quarantine_slice;
    end
  end

  // Load window slice
  reg imem_we;
  reg imem_re;
  reg [ENGINES-1:0] imem_select;
  reg [KN_IMEM_ADDR_W-1:0] imem_addr;
  reg [ENG_WORD_W-1:0] imem_wdata;
  reg dmem_we;
  reg dmem_re;
  reg [ENGINES-1:0] dmem_select;
  reg [DMEM_WIDE_ADDR_W-1:0] dmem_addr;
  reg [ENG_WORD_W-1:0] dmem_wdata;

  // Broadcasts reach only the quarantined engines
  wire [ENGINES-1:0] imem_target = csr_imem_all ? cfg_quarantine : ({{(ENGINES - 1) {1'b0}}, 1'b1} << csr_imem_engine);
  wire [ENGINES-1:0] dmem_target = csr_dmem_all ? cfg_quarantine : ({{(ENGINES - 1) {1'b0}}, 1'b1} << csr_dmem_engine);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imem_we <= 1'b0;
      imem_re <= 1'b0;
      dmem_we <= 1'b0;
      dmem_re <= 1'b0;
    end else begin
      imem_we <= csr_imem_we;
      imem_re <= csr_imem_re;
      dmem_we <= csr_dmem_we;
      dmem_re <= csr_dmem_re;
    end
  end

  always @(posedge clk) begin
    imem_select <= imem_target;
    imem_addr   <= csr_imem_addr;
    imem_wdata  <= csr_imem_wdata;
    dmem_select <= dmem_target;
    dmem_addr   <= csr_dmem_addr;
    dmem_wdata  <= csr_dmem_wdata;
  end

  // Meter responses
  reg                   response_valid;
  reg [KN_THREAD_W-1:0] response_thread;
  reg [ENG_COLOR_W-1:0] response_color;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= mtr_cl_valid;
    end
  end

  always @(posedge clk) begin
    response_thread <= mtr_cl_thread;
    response_color  <= mtr_cl_color;
  end

  // Failed engines, cleared by the first imem write after the parity error
  reg [ENGINES-1:0] failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= {ENGINES{1'b0}};
    end else begin
      failed <= (failed & ~({ENGINES{imem_we}} & imem_select)) | parity_error;
    end
  end

  assign cl_dsp_failed = failed;

  // Engines
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      // Dispatch slice, engine stage
      reg          disp_valid;
      reg  [KN_TID_W-1:0] disp_tid;
      reg          disp_beat;
      reg  [ENG_BEAT_W-1:0] disp_data;
      reg  [ENG_ENTRY_W-1:0] disp_entry;
      reg  [KN_CTX_W-1:0] disp_ctx;
      reg  [KN_SEQ_W-1:0] disp_seq;
      wire         addressed = dispatch_valid & (dispatch_thread[KN_THREAD_W-1:KN_TID_W] == engine);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          disp_valid <= 1'b0;
        end else begin
          disp_valid <= addressed;
        end
      end

      always @(posedge clk) begin
        if (addressed) begin
          disp_tid   <= dispatch_thread[KN_TID_W-1:0];
          disp_beat  <= dispatch_beat;
          disp_data  <= dispatch_data;
          disp_entry <= dispatch_entry;
          disp_ctx   <= dispatch_ctx;
          disp_seq   <= dispatch_seq;
        end
      end

      assign engine_pending[engine*TPE+:TPE] = disp_valid ? ({{(TPE - 1) {1'b0}}, 1'b1} << disp_tid) : {TPE{1'b0}};

      kn_eng u_eng (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_watchdog  (cfg_watchdog),
          .eng_quarantine(quarantine_engine[engine]),
          .disp_valid    (disp_valid),
          .disp_tid      (disp_tid),
          .disp_beat     (disp_beat),
          .disp_data     (disp_data),
          .disp_entry    (disp_entry),
          .disp_ctx      (disp_ctx),
          .disp_seq      (disp_seq),
          .ret_valid     (ret_valid[engine]),
          .ret_ready     (ret_ready[engine]),
          .ret_tid       (ret_tid[engine*KN_TID_W+:KN_TID_W]),
          .ret_beat      (ret_beat[engine]),
          .ret_data      (ret_data[engine*ENG_BEAT_W+:ENG_BEAT_W]),
          .ret_done      (ret_done[engine*ENG_WORD_W+:ENG_WORD_W]),
          .ret_result0   (ret_result0[engine*ENG_WORD_W+:ENG_WORD_W]),
          .ret_result1   (ret_result1[engine*ENG_WORD_W+:ENG_WORD_W]),
          .ret_results   (ret_results[engine*ENG_RESULTS_W+:ENG_RESULTS_W]),
          .ret_fault     (ret_fault[engine*ENG_FAULT_W+:ENG_FAULT_W]),
          .ret_seq       (ret_seq[engine*KN_SEQ_W+:KN_SEQ_W]),
          .idle          (engine_idle[engine*TPE+:TPE]),
          .mtr_req_valid (mtr_req_valid[engine]),
          .mtr_req_ready (mtr_req_ready[engine]),
          .mtr_req_tid   (mtr_req_tid[engine*KN_TID_W+:KN_TID_W]),
          .mtr_req_index (mtr_req_index[engine*KN_METER_W+:KN_METER_W]),
          .mtr_req_bytes (mtr_req_bytes[engine*ENG_BYTES_W+:ENG_BYTES_W]),
          .mtr_req_color (mtr_req_color[engine*ENG_COLOR_W+:ENG_COLOR_W]),
          .mtr_req_ts    (mtr_req_ts[engine*KN_TS_W+:KN_TS_W]),
          .mtr_req_ctx   (mtr_req_ctx[engine*KN_CTX_W+:KN_CTX_W]),
          .mtr_req_seq   (mtr_req_seq[engine*KN_SEQ_W+:KN_SEQ_W]),
          .mtr_req_call  (mtr_req_call[engine*KN_METER_CALL_W+:KN_METER_CALL_W]),
          .mtr_req_reissue(mtr_req_reissue[engine]),
          .mtr_rsp_valid (response_valid & (response_thread[KN_THREAD_W-1:KN_TID_W] == engine)),
          .mtr_rsp_tid   (response_thread[KN_TID_W-1:0]),
          .mtr_rsp_color (response_color),
          .csr_imem_we   (imem_we & imem_select[engine]),
          .csr_imem_re   (imem_re & imem_select[engine]),
          .csr_imem_addr (imem_addr),
          .csr_imem_wdata(imem_wdata),
          .csr_dmem_we   (dmem_we & dmem_select[engine]),
          .csr_dmem_re   (dmem_re & dmem_select[engine]),
          .csr_dmem_addr (dmem_addr),
          .csr_dmem_wdata(dmem_wdata),
          .csr_rdata     (csr_rdata[engine*ENG_WORD_W+:ENG_WORD_W]),
          .csr_rvalid    (csr_rvalid[engine]),
          .parity_error  (parity_error[engine]),
          .trace_valid   (cl_trace_valid[engine]),
          .trace_tid     (cl_trace_tid[engine*KN_TID_W+:KN_TID_W]),
          .trace_pc      (cl_trace_pc[engine*ENG_WORD_W+:ENG_WORD_W]),
          .trace_insn    (cl_trace_insn[engine*ENG_WORD_W+:ENG_WORD_W]),
          .trace_rd      (cl_trace_rd[engine*ENG_REG_W+:ENG_REG_W]),
          .trace_rd_data (cl_trace_rd_data[engine*ENG_WORD_W+:ENG_WORD_W]),
          .trace_mem_we  (cl_trace_mem_we[engine]),
          .trace_mem_addr(cl_trace_mem_addr[engine*ENG_WORD_W+:ENG_WORD_W]),
          .trace_mem_data(cl_trace_mem_data[engine*ENG_WORD_W+:ENG_WORD_W]),
          .trace_mem_size(cl_trace_mem_size[engine*ENG_SIZE_W+:ENG_SIZE_W])
      );
    end
  endgenerate

  // Idle, held low while a beat 0 for the thread is still in the dispatch slices
  reg [KN_THREADS-1:0] idle_q;
  reg [KN_THREADS-1:0] dispatch_pending;

  always @(*) begin
    dispatch_pending = {KN_THREADS{1'b0}};
    if (dsp_cl_valid) begin
      dispatch_pending[dsp_cl_thread] = 1'b1;
    end
    if (dispatch_valid) begin
      dispatch_pending[dispatch_thread] = 1'b1;
    end
    dispatch_pending = dispatch_pending | engine_pending;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {KN_THREADS{1'b0}};
    end else begin
      idle_q <= engine_idle & ~dispatch_pending;
    end
  end

  assign cl_dsp_idle = idle_q;

  // Retire arbitration, a whole thread per grant
  reg                 second_beat;
  reg  [KN_ENG_W-1:0] second_engine;
  wire [ ENGINES-1:0] retire_grant;
  wire [KN_ENG_W-1:0] retire_grant_index;
  wire                retire_take = ~second_beat & (|ret_valid);

  kn_arb_rr #(
      .N(ENGINES)
  ) u_retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (second_beat ? {ENGINES{1'b0}} : ret_valid),
      .advance    (retire_take),
      .grant      (retire_grant),
      .grant_index(retire_grant_index)
  );

  assign ret_ready = second_beat ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << second_engine) : retire_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat   <= 1'b0;
      second_engine <= {KN_ENG_W{1'b0}};
    end else begin
      second_beat <= retire_take;
      if (retire_take) begin
        second_engine <= retire_grant_index;
      end
    end
  end

  // Retire slices
  wire [   KN_ENG_W-1:0] retire_engine = second_beat ? second_engine : retire_grant_index;
  wire                   retire_beat_valid = second_beat | retire_take;
  reg                    stage_valid;
  reg  [KN_THREAD_W-1:0] stage_thread;
  reg                    stage_beat;
  reg  [ENG_BEAT_W-1:0] stage_data;
  reg  [ENG_WORD_W-1:0] stage_done;
  reg  [ENG_WORD_W-1:0] stage_result0;
  reg  [ENG_WORD_W-1:0] stage_result1;
  reg  [ENG_RESULTS_W-1:0] stage_results;
  reg  [ENG_FAULT_W-1:0] stage_fault;
  reg  [   KN_SEQ_W-1:0] stage_seq;
  reg                    out_valid;
  reg  [KN_THREAD_W-1:0] out_thread;
  reg                    out_beat;
  reg  [ENG_BEAT_W-1:0] out_data;
  reg  [ENG_WORD_W-1:0] out_done;
  reg  [ENG_WORD_W-1:0] out_result0;
  reg  [ENG_WORD_W-1:0] out_result1;
  reg  [ENG_RESULTS_W-1:0] out_results;
  reg  [ENG_FAULT_W-1:0] out_fault;
  reg  [   KN_SEQ_W-1:0] out_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= retire_beat_valid;
      out_valid   <= stage_valid;
    end
  end

  always @(posedge clk) begin
    if (retire_beat_valid) begin
      stage_thread  <= {retire_engine, ret_tid[retire_engine*KN_TID_W+:KN_TID_W]};
      stage_beat    <= ret_beat[retire_engine];
      stage_data    <= ret_data[retire_engine*ENG_BEAT_W+:ENG_BEAT_W];
      stage_done    <= ret_done[retire_engine*ENG_WORD_W+:ENG_WORD_W];
      stage_result0 <= ret_result0[retire_engine*ENG_WORD_W+:ENG_WORD_W];
      stage_result1 <= ret_result1[retire_engine*ENG_WORD_W+:ENG_WORD_W];
      stage_results <= ret_results[retire_engine*ENG_RESULTS_W+:ENG_RESULTS_W];
      stage_fault   <= ret_fault[retire_engine*ENG_FAULT_W+:ENG_FAULT_W];
      stage_seq     <= ret_seq[retire_engine*KN_SEQ_W+:KN_SEQ_W];
    end
    if (stage_valid) begin
      out_thread  <= stage_thread;
      out_beat    <= stage_beat;
      out_data    <= stage_data;
      out_done    <= stage_done;
      out_result0 <= stage_result0;
      out_result1 <= stage_result1;
      out_results <= stage_results;
      out_fault   <= stage_fault;
      out_seq     <= stage_seq;
    end
  end

  assign cl_dsp_valid   = out_valid;
  assign cl_dsp_thread  = out_thread;
  assign cl_dsp_beat    = out_beat;
  assign cl_dsp_data    = out_data;
  assign cl_dsp_done    = out_done;
  assign cl_dsp_result0 = out_result0;
  assign cl_dsp_result1 = out_result1;
  assign cl_dsp_results = out_results;
  assign cl_dsp_fault   = out_fault;

  // Fault events from beat 0 on the retire bus, at most one per cycle
  wire fault_beat = out_valid & ~out_beat & (out_fault != KN_FAULT_NONE);
  wire parity_beat = fault_beat & (out_fault == KN_FAULT_PARITY);

  assign cl_err_valid  = fault_beat;
  assign cl_err_code   = parity_beat ? KN_EV_PARITY : KN_EV_THREAD_FAULT;
  assign cl_err_engine = out_thread[KN_THREAD_W-1:KN_TID_W];
  assign cl_err_thread = out_thread[KN_TID_W-1:0];
  assign cl_err_fault  = out_fault;
  assign cl_err_seq    = out_seq;

  generate
    for (engine = 0; engine < KN_CNT_NUM; engine = engine + 1) begin : g_count
      if (engine == KN_CNT_THREAD_FAULTS) begin : g_faults
        assign cnt_event[engine] = fault_beat & ~parity_beat;
      end else if (engine == KN_CNT_PARITY) begin : g_parity
        assign cnt_event[engine] = parity_beat;
      end else begin : g_other
        assign cnt_event[engine] = 1'b0;
      end
    end
  endgenerate

  // Meter requests, one output register fed round-robin
  reg                    request_valid;
  reg  [KN_THREAD_W-1:0] request_thread;
  reg  [ KN_METER_W-1:0] request_index;
  reg  [ENG_BYTES_W-1:0] request_bytes;
  reg  [ENG_COLOR_W-1:0] request_color;
  reg  [    KN_TS_W-1:0] request_ts;
  reg  [   KN_CTX_W-1:0] request_ctx;
  reg  [   KN_SEQ_W-1:0] request_seq;
  reg  [KN_METER_CALL_W-1:0] request_call;
  reg                    request_reissue;
  wire [    ENGINES-1:0] meter_grant;
  wire [   KN_ENG_W-1:0] meter_grant_index;
  wire                   meter_take = (~request_valid | cl_mtr_ready) & (|mtr_req_valid);

  kn_arb_rr #(
      .N(ENGINES)
  ) u_meter_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (mtr_req_valid),
      .advance    (meter_take),
      .grant      (meter_grant),
      .grant_index(meter_grant_index)
  );

  assign mtr_req_ready = meter_take ? meter_grant : {ENGINES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (meter_take) begin
      request_valid <= 1'b1;
    end else if (cl_mtr_ready) begin
      request_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (meter_take) begin
      request_thread <= {meter_grant_index, mtr_req_tid[meter_grant_index*KN_TID_W+:KN_TID_W]};
      request_index  <= mtr_req_index[meter_grant_index*KN_METER_W+:KN_METER_W];
      request_bytes  <= mtr_req_bytes[meter_grant_index*ENG_BYTES_W+:ENG_BYTES_W];
      request_color  <= mtr_req_color[meter_grant_index*ENG_COLOR_W+:ENG_COLOR_W];
      request_ts     <= mtr_req_ts[meter_grant_index*KN_TS_W+:KN_TS_W];
      request_ctx    <= mtr_req_ctx[meter_grant_index*KN_CTX_W+:KN_CTX_W];
      request_seq    <= mtr_req_seq[meter_grant_index*KN_SEQ_W+:KN_SEQ_W];
      request_call   <= mtr_req_call[meter_grant_index*KN_METER_CALL_W+:KN_METER_CALL_W];
      request_reissue <= mtr_req_reissue[meter_grant_index];
    end
  end

  assign cl_mtr_valid  = request_valid;
  assign cl_mtr_thread = request_thread;
  assign cl_mtr_index  = request_index;
  assign cl_mtr_bytes  = request_bytes;
  assign cl_mtr_color  = request_color;
  assign cl_mtr_ts     = request_ts;
  assign cl_mtr_ctx    = request_ctx;
  assign cl_mtr_seq    = request_seq;
  assign cl_mtr_call   = request_call;
  assign cl_mtr_reissue = request_reissue;

  // Load window answer, only the addressed engine answers
  reg        answer_valid;
  reg [ENG_WORD_W-1:0] answer_data;
  reg [ENG_WORD_W-1:0] answer_mux;

  always @(*) begin
    answer_mux = {ENG_WORD_W{1'b0}};
    for (position = 0; position < ENGINES; position = position + 1) begin
      answer_mux = answer_mux | (csr_rdata[position*ENG_WORD_W+:ENG_WORD_W] & {ENG_WORD_W{csr_rvalid[position]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= |csr_rvalid;
    end
  end

  always @(posedge clk) begin
    answer_data <= answer_mux;
  end

  assign cl_csr_rvalid = answer_valid;
  assign cl_csr_rdata  = answer_data;

endmodule
