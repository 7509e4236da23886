// Engine thread control
module kn_eng_threads (
    clk,
    rst_n,
    eng_quarantine,
    disp_valid,
    disp_tid,
    disp_beat,
    disp_data,
    disp_entry,
    disp_ctx,
    disp_seq,
    dispatch_first,
    dispatch_start,
    idle,
    fetch_tid,
    fetch_state,
    fetch_pc,
    fetch_executed,
    decode_tid,
    decode_reg_valid,
    memory_tid,
    memory_commit,
    memory_kill,
    memory_fault_now,
    memory_next_pc,
    memory_is_emit,
    memory_is_done,
    memory_is_meter,
    memory_is_store,
    memory_rs1,
    memory_results,
    memory_meter_ready,
    memory_meter_color,
    memory_merge_ready,
    memory_merge_word,
    memory_timestamp,
    memory_ctx,
    memory_seq,
    memory_call,
    memory_reissue,
    div_start,
    div_wake,
    div_done,
    div_owner,
    meter_issue,
    mtr_rsp_valid,
    mtr_rsp_tid,
    mtr_rsp_color,
    writeback_write,
    writeback_capture,
    writeback_tid,
    writeback_rd,
    dmem_rd_data,
    ret_valid,
    ret_ready,
    ret_tid,
    ret_beat,
    ret_done,
    ret_result0,
    ret_result1,
    ret_results,
    ret_fault,
    ret_seq
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  localparam integer THREADS = KN_THREADS_PER_ENG;
  localparam [KN_METER_CALL_W-1:0] JOURNAL_CALLS = KN_METER_CALLS[KN_METER_CALL_W-1:0];
  localparam [ENG_WATCHDOG_W-1:0] EXECUTED_MAX = {ENG_WATCHDOG_W{1'b1}};
  localparam [KN_TID_W-1:0] LAST_TID = {KN_TID_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire eng_quarantine;
  input wire disp_valid;
  input wire [KN_TID_W-1:0] disp_tid;
  input wire disp_beat;
  input wire [ENG_BEAT_W-1:0] disp_data;
  input wire [ENG_ENTRY_W-1:0] disp_entry;
  input wire [KN_CTX_W-1:0] disp_ctx;
  input wire [KN_SEQ_W-1:0] disp_seq;
  output wire dispatch_first;
  output wire dispatch_start;
  output wire [THREADS-1:0] idle;
  input wire [KN_TID_W-1:0] fetch_tid;
  output wire [ENG_STATE_W-1:0] fetch_state;
  output wire [ENG_WORD_W-1:0] fetch_pc;
  output wire [ENG_WATCHDOG_W-1:0] fetch_executed;
  input wire [KN_TID_W-1:0] decode_tid;
  output wire [ENG_REGS-1:0] decode_reg_valid;
  input wire [KN_TID_W-1:0] memory_tid;
  input wire memory_commit;
  input wire memory_kill;
  input wire [ENG_FAULT_W-1:0] memory_fault_now;
  input wire [ENG_WORD_W-1:0] memory_next_pc;
  input wire memory_is_emit;
  input wire memory_is_done;
  input wire memory_is_meter;
  input wire memory_is_store;
  input wire [ENG_WORD_W-1:0] memory_rs1;
  output wire [ENG_RESULTS_W-1:0] memory_results;
  output wire memory_meter_ready;
  output wire [ENG_COLOR_W-1:0] memory_meter_color;
  output wire memory_merge_ready;
  output wire [ENG_WORD_W-1:0] memory_merge_word;
  output wire [KN_TS_W-1:0] memory_timestamp;
  output wire [KN_CTX_W-1:0] memory_ctx;
  output wire [KN_SEQ_W-1:0] memory_seq;
  output wire [KN_METER_CALL_W-1:0] memory_call;
  output wire memory_reissue;
  input wire div_start;
  input wire div_wake;
  input wire div_done;
  input wire [KN_TID_W-1:0] div_owner;
  input wire meter_issue;
  input wire mtr_rsp_valid;
  input wire [KN_TID_W-1:0] mtr_rsp_tid;
  input wire [ENG_COLOR_W-1:0] mtr_rsp_color;
  input wire writeback_write;
  input wire writeback_capture;
  input wire [KN_TID_W-1:0] writeback_tid;
  input wire [ENG_REG_W-1:0] writeback_rd;
  input wire [ENG_WORD_W-1:0] dmem_rd_data;
  output wire ret_valid;
  input wire ret_ready;
  output wire [KN_TID_W-1:0] ret_tid;
  output wire ret_beat;
  output wire [ENG_WORD_W-1:0] ret_done;
  output wire [ENG_WORD_W-1:0] ret_result0;
  output wire [ENG_WORD_W-1:0] ret_result1;
  output wire [ENG_RESULTS_W-1:0] ret_results;
  output wire [ENG_FAULT_W-1:0] ret_fault;
  output wire [KN_SEQ_W-1:0] ret_seq;

  genvar thread;
  integer offset;

  // Per-thread state
  reg [ENG_STATE_W-1:0] state[0:THREADS-1];
  reg [ENG_WORD_W-1:0] pc[0:THREADS-1];
  reg [ENG_WATCHDOG_W-1:0] executed[0:THREADS-1];
  reg [ENG_REGS-1:0] reg_valid[0:THREADS-1];
  reg [ENG_RESULTS_W-1:0] result_count[0:THREADS-1];
  reg [ENG_WORD_W-1:0] result0[0:THREADS-1];
  reg [ENG_WORD_W-1:0] result1[0:THREADS-1];
  reg [ENG_WORD_W-1:0] done_word[0:THREADS-1];
  reg [ENG_FAULT_W-1:0] fault_code[0:THREADS-1];
  reg [KN_TS_W-1:0] timestamp[0:THREADS-1];
  reg meter_ready[0:THREADS-1];
  reg [ENG_COLOR_W-1:0] meter_color[0:THREADS-1];
  reg merge_ready[0:THREADS-1];
  reg [ENG_WORD_W-1:0] merge_word[0:THREADS-1];
  reg [KN_CTX_W-1:0] packet_ctx[0:THREADS-1];
  reg [KN_SEQ_W-1:0] packet_seq[0:THREADS-1];
  reg reissued[0:THREADS-1];
  reg [KN_METER_CALL_W-1:0] meter_calls[0:THREADS-1];

  // Dispatch
  reg loading;
  reg [KN_TID_W-1:0] loading_tid;

  assign dispatch_first = disp_valid & ~disp_beat & (state[disp_tid] == TS_FREE) & ~eng_quarantine;
  assign dispatch_start = disp_valid & disp_beat & loading & (loading_tid == disp_tid);

  // Take beat 1 only right after an accepted beat 0 of the same thread
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading     <= 1'b0;
      loading_tid <= {KN_TID_W{1'b0}};
    end else begin
      loading     <= dispatch_first;
      loading_tid <= disp_tid;
    end
  end

  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_view
      assign idle[thread] = (state[thread] == TS_FREE) & ~(loading & (loading_tid == thread));
    end
  endgenerate

  // Thread views of the fetch, decode and memory stages
  assign fetch_state = state[fetch_tid];
  assign fetch_pc = pc[fetch_tid];
  assign fetch_executed = executed[fetch_tid];
  assign decode_reg_valid = reg_valid[decode_tid];
  assign memory_results = result_count[memory_tid];
  assign memory_meter_ready = meter_ready[memory_tid];
  assign memory_meter_color = meter_color[memory_tid];
  assign memory_merge_ready = merge_ready[memory_tid];
  assign memory_merge_word = merge_word[memory_tid];
  assign memory_timestamp = timestamp[memory_tid];
  assign memory_ctx = packet_ctx[memory_tid];
  assign memory_seq = packet_seq[memory_tid];

  // The call count stops at the journal's depth, the call number that the meter unit refuses
  wire meter_call_beyond = meter_calls[memory_tid] == JOURNAL_CALLS;

  assign memory_call = meter_calls[memory_tid];
  assign memory_reissue = reissued[memory_tid];

  // Retire
  reg retire_busy;
  reg [KN_TID_W-1:0] retire_tid_q;
  reg retire_beat_q;
  reg [KN_TID_W-1:0] retire_last;
  reg retire_found;
  reg [KN_TID_W-1:0] retire_pick;
  wire retire_end = retire_busy & retire_beat_q & ret_ready;

  // Pick the waiting thread after the last one retired
  always @(*) begin
    retire_found = 1'b0;
    retire_pick  = retire_last;
    for (offset = THREADS; offset >= 1; offset = offset - 1) begin
      if (state[retire_last+offset[KN_TID_W-1:0]] == TS_RETIRE) begin
        retire_found = 1'b1;
        retire_pick  = retire_last + offset[KN_TID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_busy   <= 1'b0;
      retire_tid_q  <= {KN_TID_W{1'b0}};
      retire_beat_q <= 1'b0;
      retire_last   <= LAST_TID;
    end else if (!retire_busy) begin
      if (retire_found) begin
        retire_busy   <= 1'b1;
        retire_tid_q  <= retire_pick;
        retire_beat_q <= 1'b0;
      end
    end else if (ret_ready) begin
      retire_beat_q <= 1'b1;
      if (retire_beat_q) begin
        retire_busy <= 1'b0;
        retire_last <= retire_tid_q;
      end
    end
  end

  assign ret_valid   = retire_busy;
  assign ret_tid     = retire_tid_q;
  assign ret_beat    = retire_beat_q;
  assign ret_done    = done_word[retire_tid_q];
  assign ret_result0 = result0[retire_tid_q];
  assign ret_result1 = result1[retire_tid_q];
  assign ret_results = result_count[retire_tid_q];
  assign ret_fault   = fault_code[retire_tid_q];
  assign ret_seq     = packet_seq[retire_tid_q];

  // Thread control
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_thread
      wire start = dispatch_start & (disp_tid == thread);
      wire own = memory_tid == thread;
      wire commit = memory_commit & own;
      wire kill = memory_kill & own;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state[thread]        <= TS_FREE;
          pc[thread]           <= {ENG_WORD_W{1'b0}};
          executed[thread]     <= {ENG_WATCHDOG_W{1'b0}};
          reg_valid[thread]    <= {ENG_REGS{1'b0}};
          result_count[thread] <= {ENG_RESULTS_W{1'b0}};
          meter_ready[thread]  <= 1'b0;
          merge_ready[thread]  <= 1'b0;
          fault_code[thread]   <= KN_FAULT_NONE;
          meter_calls[thread]  <= {KN_METER_CALL_W{1'b0}};
        end else begin
          // Start on dispatch beat 1
          if (start) begin
            state[thread]        <= TS_RUN;
            pc[thread]           <= {{(ENG_WORD_W - ENG_ENTRY_W) {1'b0}}, disp_entry};
            executed[thread]     <= {ENG_WATCHDOG_W{1'b0}};
            reg_valid[thread]    <= {ENG_REGS{1'b0}};
            result_count[thread] <= {ENG_RESULTS_W{1'b0}};
            meter_ready[thread]  <= 1'b0;
            merge_ready[thread]  <= 1'b0;
            fault_code[thread]   <= KN_FAULT_NONE;
            meter_calls[thread]  <= {KN_METER_CALL_W{1'b0}};
          end

          // Commit or kill in the memory stage
          if (commit) begin
            pc[thread] <= memory_next_pc;
            if (executed[thread] != EXECUTED_MAX) begin
              executed[thread] <= executed[thread] + 1'b1;
            end
            if (memory_is_emit) begin
              result_count[thread] <= result_count[thread] + 1'b1;
            end
            if (memory_is_done) begin
              state[thread] <= TS_RETIRE;
            end
            if (memory_is_meter) begin
              meter_ready[thread] <= 1'b0;
            end
            if (memory_is_store) begin
              merge_ready[thread] <= 1'b0;
            end
          end
          if (kill) begin
            state[thread]      <= TS_RETIRE;
            fault_code[thread] <= memory_fault_now;
          end
          if (own & div_start) begin
            state[thread] <= TS_DIV_WAIT;
          end
          if (own & meter_issue) begin
            state[thread] <= TS_METER_WAIT;
            if (!meter_call_beyond) begin
              meter_calls[thread] <= meter_calls[thread] + 1'b1;
            end
          end

          // Wake from the divider and the meter
          if ((div_wake | div_done) & (div_owner == thread) & (state[thread] == TS_DIV_WAIT)) begin
            state[thread] <= TS_RUN;
          end
          if (mtr_rsp_valid & (mtr_rsp_tid == thread)) begin
            meter_ready[thread] <= 1'b1;
            if (state[thread] == TS_METER_WAIT) begin
              state[thread] <= TS_RUN;
            end
          end

          // Mark registers written back
          if (writeback_write & (writeback_tid == thread)) begin
            reg_valid[thread][writeback_rd] <= 1'b1;
          end

          // Capture the old word for a byte or halfword store
          if (writeback_capture & (writeback_tid == thread)) begin
            merge_ready[thread] <= 1'b1;
          end

          // Free the thread after beat 1 is taken
          if (retire_end & (retire_tid_q == thread)) begin
            state[thread] <= TS_FREE;
          end
        end
      end

      // Keep the data words
      always @(posedge clk) begin
        if (dispatch_first & (disp_tid == thread)) begin
          timestamp[thread] <= {
            disp_data[KN_BW_TS_HI*ENG_WORD_W+:KN_TS_W-ENG_WORD_W],
            disp_data[KN_BW_TS_LO*ENG_WORD_W+:ENG_WORD_W]
          };
          packet_ctx[thread] <= disp_ctx;
          packet_seq[thread] <= disp_seq;
          reissued[thread] <= disp_data[KN_BW_INFO*ENG_WORD_W+KN_INFO_REISSUED];
        end
        if (start) begin
          done_word[thread] <= {ENG_WORD_W{1'b0}};
        end
        if (commit & memory_is_done) begin
          done_word[thread] <= memory_rs1;
        end
        if (commit & memory_is_emit & (result_count[thread] == ENG_RESULT_FIRST)) begin
          result0[thread] <= memory_rs1;
        end
        if (commit & memory_is_emit & (result_count[thread] == ENG_RESULT_SECOND)) begin
          result1[thread] <= memory_rs1;
        end
        if (mtr_rsp_valid & (mtr_rsp_tid == thread)) begin
          meter_color[thread] <= mtr_rsp_color;
        end
        if (writeback_capture & (writeback_tid == thread)) begin
          merge_word[thread] <= dmem_rd_data;
        end
      end
    end
  endgenerate

endmodule
