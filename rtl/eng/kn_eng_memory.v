// Engine memory stage
module kn_eng_memory (
    clk,
    rst_n,
    memory_valid,
    memory_tid,
    memory_op,
    memory_fault,
    memory_result,
    memory_target_misaligned,
    memory_rs1,
    memory_rs2,
    memory_is_load,
    memory_is_store,
    memory_mem_size,
    memory_is_div,
    memory_is_meter,
    memory_is_emit,
    memory_results,
    memory_meter_ready,
    memory_merge_ready,
    memory_merge_word,
    memory_timestamp,
    memory_ctx,
    memory_seq,
    memory_call,
    memory_reissue,
    memory_fault_now,
    memory_kill,
    memory_commit,
    memory_in_bank,
    memory_capture,
    meter_issue,
    div_start,
    div_wake,
    div_done,
    div_owner,
    div_result,
    dmem_rd_data,
    bank_load_data,
    dispatch_write,
    disp_tid,
    disp_beat,
    disp_data,
    retire_tid,
    retire_beat,
    ret_data,
    csr_dmem_we,
    csr_dmem_re,
    csr_dmem_addr,
    csr_dmem_wdata,
    mtr_req_valid,
    mtr_req_ready,
    mtr_req_tid,
    mtr_req_index,
    mtr_req_bytes,
    mtr_req_color,
    mtr_req_ts,
    mtr_req_ctx,
    mtr_req_seq,
    mtr_req_call,
    mtr_req_reissue
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  localparam integer THREADS = KN_THREADS_PER_ENG;
  localparam integer DMEM_WIDE_ADDR_W = KN_TID_W + KN_DMEM_ADDR_W;
  localparam [ENG_LANES-1:0] LANE_BYTE = {{(ENG_LANES - 1) {1'b0}}, 1'b1};
  localparam [ENG_LANES-1:0] LANES_LOW = {{(ENG_LANES / 2) {1'b0}}, {(ENG_LANES / 2) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire memory_valid;
  input wire [KN_TID_W-1:0] memory_tid;
  input wire [ENG_OP_W-1:0] memory_op;
  input wire [ENG_FAULT_W-1:0] memory_fault;
  input wire [ENG_WORD_W-1:0] memory_result;
  input wire memory_target_misaligned;
  input wire [ENG_WORD_W-1:0] memory_rs1;
  input wire [ENG_WORD_W-1:0] memory_rs2;
  input wire memory_is_load;
  input wire memory_is_store;
  input wire [ENG_SIZE_W-1:0] memory_mem_size;
  input wire memory_is_div;
  input wire memory_is_meter;
  input wire memory_is_emit;
  input wire [ENG_RESULTS_W-1:0] memory_results;
  input wire memory_meter_ready;
  input wire memory_merge_ready;
  input wire [ENG_WORD_W-1:0] memory_merge_word;
  input wire [KN_TS_W-1:0] memory_timestamp;
  input wire [KN_CTX_W-1:0] memory_ctx;
  input wire [KN_SEQ_W-1:0] memory_seq;
  input wire [KN_METER_CALL_W-1:0] memory_call;
  input wire memory_reissue;
  output reg [ENG_FAULT_W-1:0] memory_fault_now;
  output wire memory_kill;
  output wire memory_commit;
  output wire memory_in_bank;
  output wire memory_capture;
  output wire meter_issue;
  output wire div_start;
  output wire div_wake;
  output wire div_done;
  output wire [KN_TID_W-1:0] div_owner;
  output wire [ENG_WORD_W-1:0] div_result;
  output wire [ENG_WORD_W-1:0] dmem_rd_data;
  output wire [ENG_WORD_W-1:0] bank_load_data;
  input wire dispatch_write;
  input wire [KN_TID_W-1:0] disp_tid;
  input wire disp_beat;
  input wire [ENG_BEAT_W-1:0] disp_data;
  input wire [KN_TID_W-1:0] retire_tid;
  input wire retire_beat;
  output wire [ENG_BEAT_W-1:0] ret_data;
  input wire csr_dmem_we;
  input wire csr_dmem_re;
  input wire [DMEM_WIDE_ADDR_W-1:0] csr_dmem_addr;
  input wire [ENG_WORD_W-1:0] csr_dmem_wdata;
  output wire mtr_req_valid;
  input wire mtr_req_ready;
  output wire [KN_TID_W-1:0] mtr_req_tid;
  output wire [KN_METER_W-1:0] mtr_req_index;
  output wire [ENG_BYTES_W-1:0] mtr_req_bytes;
  output wire [ENG_COLOR_W-1:0] mtr_req_color;
  output wire [KN_TS_W-1:0] mtr_req_ts;
  output wire [KN_CTX_W-1:0] mtr_req_ctx;
  output wire [KN_SEQ_W-1:0] mtr_req_seq;
  output wire [KN_METER_CALL_W-1:0] mtr_req_call;
  output wire mtr_req_reissue;

  integer lane;

  // Address checks
  wire [ENG_WORD_W-1:0] address = memory_result;
  wire [ENG_OFFSET_W-1:0] offset = address[ENG_OFFSET_W-1:0];
  wire [ENG_BANK_WORD_W-1:0] bank_word = address[ENG_OFFSET_W+:ENG_BANK_WORD_W];
  wire access = memory_is_load | memory_is_store;
  wire in_dmem = address[ENG_WORD_W-1:ENG_DMEM_BYTE_W] == {(ENG_WORD_W - ENG_DMEM_BYTE_W) {1'b0}};
  wire in_bank = address[ENG_WORD_W-1:ENG_BANK_BYTE_W] == KN_BANK_BASE[ENG_WORD_W-1:ENG_BANK_BYTE_W];
  wire access_misaligned = access & (((memory_mem_size == SIZE_HALF) & offset[0]) |
                                     ((memory_mem_size == SIZE_WORD) & (offset != {ENG_OFFSET_W{1'b0}})));
  wire access_outside = access & ~in_dmem & ~in_bank;
  wire emit_overflow = memory_is_emit & (memory_results == ENG_RESULT_LIMIT);

  assign memory_in_bank = in_bank;

  // Faults of earlier stages first, then alignment, range and emit count
  always @(*) begin
    if (memory_fault != KN_FAULT_NONE) begin
      memory_fault_now = memory_fault;
    end else if (access_misaligned | memory_target_misaligned) begin
      memory_fault_now = KN_FAULT_MISALIGNED;
    end else if (access_outside) begin
      memory_fault_now = KN_FAULT_ACCESS;
    end else if (emit_overflow) begin
      memory_fault_now = KN_FAULT_EMIT;
    end else begin
      memory_fault_now = KN_FAULT_NONE;
    end
  end

  assign memory_kill = memory_valid & (memory_fault_now != KN_FAULT_NONE);
  wire memory_good = memory_valid & (memory_fault_now == KN_FAULT_NONE);

  // dmem port, the load window has priority and the thread retries
  wire csr_dmem_access = csr_dmem_we | csr_dmem_re;
  wire dmem_needed = memory_good & access & in_dmem;
  wire dmem_blocked = dmem_needed & csr_dmem_access;
  wire subword_store = memory_is_store & (memory_mem_size != SIZE_WORD);
  wire merge_first = dmem_needed & subword_store & ~memory_merge_ready;

  assign memory_capture = merge_first & ~csr_dmem_access;

  // Divider
  wire div_busy;
  wire div_collect = memory_good & memory_is_div & div_done & (div_owner == memory_tid);
  wire div_retry = memory_good & memory_is_div & div_busy & ~div_collect;

  assign div_start = memory_good & memory_is_div & ~div_busy;

  // Meter request register
  reg meter_request;
  reg [KN_TID_W-1:0] meter_request_tid;
  reg [KN_METER_W-1:0] meter_request_index;
  reg [ENG_BYTES_W-1:0] meter_request_bytes;
  reg [ENG_COLOR_W-1:0] meter_request_color;
  reg [KN_TS_W-1:0] meter_request_ts;
  reg [KN_CTX_W-1:0] meter_request_ctx;
  reg [KN_SEQ_W-1:0] meter_request_seq;
  reg [KN_METER_CALL_W-1:0] meter_request_call;
  reg meter_request_reissue;
  wire meter_retry = memory_good & memory_is_meter & ~memory_meter_ready & meter_request;

  assign meter_issue = memory_good & memory_is_meter & ~memory_meter_ready & ~meter_request;

  // Commit unless a resource makes the instruction replay
  wire memory_replay = dmem_blocked | merge_first | div_start | div_retry | meter_issue | meter_retry;

  assign memory_commit = memory_good & ~memory_replay;

  // Store lanes and data
  reg [ENG_LANES-1:0] store_strobe;
  reg [ENG_WORD_W-1:0] store_lanes;

  always @(*) begin
    case (memory_mem_size)
      SIZE_BYTE: begin
        store_strobe = LANE_BYTE << offset;
        store_lanes  = {ENG_LANES{memory_rs2[7:0]}};
      end
      SIZE_HALF: begin
        store_strobe = offset[1] ? ~LANES_LOW : LANES_LOW;
        store_lanes  = {(ENG_LANES / 2) {memory_rs2[ENG_WORD_W/2-1:0]}};
      end
      default: begin
        store_strobe = {ENG_LANES{1'b1}};
        store_lanes  = memory_rs2;
      end
    endcase
  end

  reg [ENG_WORD_W-1:0] merged_store;

  always @(*) begin
    for (lane = 0; lane < ENG_LANES; lane = lane + 1) begin
      merged_store[lane*8+:8] = store_strobe[lane] ? store_lanes[lane*8+:8] : memory_merge_word[lane*8+:8];
    end
  end

  // Thread data memory
  wire dmem_read = csr_dmem_re | (~csr_dmem_access & dmem_needed & (memory_is_load | merge_first));
  wire dmem_write = csr_dmem_we | (~csr_dmem_access & memory_commit & in_dmem & memory_is_store);
  wire [DMEM_WIDE_ADDR_W-1:0] dmem_thread_addr = {memory_tid, address[ENG_OFFSET_W+:KN_DMEM_ADDR_W]};

  kn_ram_sp #(
      .WIDTH(ENG_WORD_W),
      .DEPTH(THREADS * KN_DMEM_WORDS)
  ) u_dmem (
      .clk    (clk),
      .rd_en  (dmem_read),
      .wr_en  (dmem_write),
      .addr   (csr_dmem_access ? csr_dmem_addr : dmem_thread_addr),
      .wr_data(csr_dmem_access ? csr_dmem_wdata : (subword_store ? merged_store : store_lanes)),
      .rd_data(dmem_rd_data)
  );

  // I/O bank
  kn_eng_bank u_bank (
      .clk           (clk),
      .dispatch_write(dispatch_write),
      .dispatch_tid  (disp_tid),
      .dispatch_beat (disp_beat),
      .dispatch_data (disp_data),
      .store_write   (memory_commit & in_bank & memory_is_store),
      .store_tid     (memory_tid),
      .store_word    (bank_word),
      .store_strobe  (store_strobe),
      .store_data    (store_lanes),
      .load_tid      (memory_tid),
      .load_word     (bank_word),
      .load_data     (bank_load_data),
      .retire_tid    (retire_tid),
      .retire_beat   (retire_beat),
      .retire_data   (ret_data)
  );

  kn_eng_div u_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (div_start),
      .start_tid     (memory_tid),
      .op            (memory_op),
      .dividend      (memory_rs1),
      .divisor       (memory_rs2),
      .release_result(div_collect | (memory_kill & div_done & (div_owner == memory_tid))),
      .busy          (div_busy),
      .done          (div_done),
      .wake          (div_wake),
      .owner         (div_owner),
      .result        (div_result)
  );

  // Meter request, one per engine in flight to the network
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_request <= 1'b0;
    end else if (meter_issue) begin
      meter_request <= 1'b1;
    end else if (mtr_req_ready) begin
      meter_request <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (meter_issue) begin
      meter_request_tid     <= memory_tid;
      meter_request_index   <= memory_rs1[KN_METER_W-1:0];
      meter_request_bytes   <= memory_rs2[KN_MTRQ_BYTES_LSB+:ENG_BYTES_W];
      meter_request_color   <= memory_rs2[KN_MTRQ_COLOR_LSB+:ENG_COLOR_W];
      meter_request_ts      <= memory_timestamp;
      meter_request_ctx     <= memory_ctx;
      meter_request_seq     <= memory_seq;
      meter_request_call    <= memory_call;
      meter_request_reissue <= memory_reissue;
    end
  end

  assign mtr_req_valid   = meter_request;
  assign mtr_req_tid     = meter_request_tid;
  assign mtr_req_index   = meter_request_index;
  assign mtr_req_bytes   = meter_request_bytes;
  assign mtr_req_color   = meter_request_color;
  assign mtr_req_ts      = meter_request_ts;
  assign mtr_req_ctx     = meter_request_ctx;
  assign mtr_req_seq     = meter_request_seq;
  assign mtr_req_call    = meter_request_call;
  assign mtr_req_reissue = meter_request_reissue;

endmodule
