// Four-thread RV32IM engine
module kn_eng (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 15:0] cfg_watchdog,
    input  wire         eng_quarantine,
    input  wire         disp_valid,
    input  wire [  1:0] disp_tid,
    input  wire         disp_beat,
    input  wire [511:0] disp_data,
    input  wire [ 12:0] disp_entry,
    input  wire [  7:0] disp_ctx,
    input  wire [  8:0] disp_seq,
    output wire         ret_valid,
    input  wire         ret_ready,
    output wire [  1:0] ret_tid,
    output wire         ret_beat,
    output wire [511:0] ret_data,
    output wire [ 31:0] ret_done,
    output wire [ 31:0] ret_result0,
    output wire [ 31:0] ret_result1,
    output wire [  1:0] ret_results,
    output wire [  3:0] ret_fault,
    output wire [  8:0] ret_seq,
    output wire [  3:0] idle,
    output wire         mtr_req_valid,
    input  wire         mtr_req_ready,
    output wire [  1:0] mtr_req_tid,
    output wire [ 13:0] mtr_req_index,
    output wire [ 15:0] mtr_req_bytes,
    output wire [  1:0] mtr_req_color,
    output wire [ 47:0] mtr_req_ts,
    output wire [  7:0] mtr_req_ctx,
    output wire [  8:0] mtr_req_seq,
    output wire [  1:0] mtr_req_call,
    output wire         mtr_req_reissue,
    input  wire         mtr_rsp_valid,
    input  wire [  1:0] mtr_rsp_tid,
    input  wire [  1:0] mtr_rsp_color,
    input  wire         csr_imem_we,
    input  wire         csr_imem_re,
    input  wire [ 10:0] csr_imem_addr,
    input  wire [ 31:0] csr_imem_wdata,
    input  wire         csr_dmem_we,
    input  wire         csr_dmem_re,
    input  wire [ 10:0] csr_dmem_addr,
    input  wire [ 31:0] csr_dmem_wdata,
    output wire [ 31:0] csr_rdata,
    output wire         csr_rvalid,
    output wire         parity_error,
    output wire         trace_valid,
    output wire [  1:0] trace_tid,
    output wire [ 31:0] trace_pc,
    output wire [ 31:0] trace_insn,
    output wire [  4:0] trace_rd,
    output wire [ 31:0] trace_rd_data,
    output wire         trace_mem_we,
    output wire [ 31:0] trace_mem_addr,
    output wire [ 31:0] trace_mem_data,
    output wire [  1:0] trace_mem_size
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  localparam integer THREADS = KN_THREADS_PER_ENG;
  localparam [31:0] STACK_TOP = KN_DMEM_BYTES;

  genvar thread;
  integer lane;
  integer offset;

  // Per-thread state

  reg [2:0] state[0:THREADS-1];
  reg [31:0] pc[0:THREADS-1];
  reg [15:0] executed[0:THREADS-1];
  reg [31:0] reg_valid[0:THREADS-1];
  reg [1:0] result_count[0:THREADS-1];
  reg [31:0] result0[0:THREADS-1];
  reg [31:0] result1[0:THREADS-1];
  reg [31:0] done_word[0:THREADS-1];
  reg [3:0] fault_code[0:THREADS-1];
  reg [47:0] timestamp[0:THREADS-1];
  reg meter_ready[0:THREADS-1];
  reg [1:0] meter_color[0:THREADS-1];
  reg merge_ready[0:THREADS-1];
  reg [31:0] merge_word[0:THREADS-1];
  reg [KN_CTX_W-1:0] packet_ctx[0:THREADS-1];
  reg [KN_SEQ_W-1:0] packet_seq[0:THREADS-1];
  reg reissued[0:THREADS-1];
  reg [KN_METER_CALL_W:0] meter_calls[0:THREADS-1];

  // Dispatch

  reg loading;
  reg [1:0] loading_tid;

  wire dispatch_first = disp_valid & ~disp_beat & (state[disp_tid] == TS_FREE) & ~eng_quarantine;
  wire dispatch_start = disp_valid & disp_beat & loading & (loading_tid == disp_tid);

  // Beat 1 is taken only right after an accepted beat 0 of the same thread
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading     <= 1'b0;
      loading_tid <= 2'd0;
    end else begin
      loading     <= dispatch_first;
      loading_tid <= disp_tid;
    end
  end

  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_idle
      assign idle[thread] = (state[thread] == TS_FREE) & ~(loading & (loading_tid == thread));
    end
  endgenerate

  // Fetch

  reg  [ 1:0] fetch_tid;
  wire        csr_imem_access = csr_imem_we | csr_imem_re;
  wire [31:0] fetch_pc = pc[fetch_tid];
  wire        fetch_expired = executed[fetch_tid] >= cfg_watchdog;
  wire        fetch_valid = (state[fetch_tid] == TS_RUN) & ~csr_imem_access;
  reg  [ 3:0] fetch_fault;

  // A thread at its limit is killed before its next fetch
  always @(*) begin
    if (fetch_expired) begin
      fetch_fault = KN_FAULT_WATCHDOG;
    end else if (fetch_pc[1:0] != 2'b00) begin
      fetch_fault = KN_FAULT_MISALIGNED;
    end else if (fetch_pc[31:KN_IMEM_ADDR_W+2] != 0) begin
      fetch_fault = KN_FAULT_ACCESS;
    end else begin
      fetch_fault = KN_FAULT_NONE;
    end
  end

  wire        fetch_read = fetch_valid & (fetch_fault == KN_FAULT_NONE);
  wire [32:0] imem_rd_data;

  kn_ram_sp #(
      .WIDTH(33),
      .DEPTH(KN_IMEM_WORDS)
  ) u_imem (
      .clk    (clk),
      .rd_en  (fetch_read | csr_imem_re),
      .wr_en  (csr_imem_we),
      .addr   (csr_imem_access ? csr_imem_addr : fetch_pc[KN_IMEM_ADDR_W+1:2]),
      .wr_data({^csr_imem_wdata, csr_imem_wdata}),
      .rd_data(imem_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_tid <= 2'd0;
    end else begin
      fetch_tid <= fetch_tid + 2'd1;
    end
  end

  // Decode and register read

  reg        decode_valid;
  reg [ 1:0] decode_tid;
  reg [31:0] decode_pc;
  reg [ 3:0] decode_fetch_fault;
  reg        decode_fetched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else begin
      decode_valid <= fetch_valid;
    end
  end

  always @(posedge clk) begin
    decode_tid         <= fetch_tid;
    decode_pc          <= fetch_pc;
    decode_fetch_fault <= fetch_fault;
    decode_fetched     <= fetch_read;
  end

  wire [31:0] decode_insn = imem_rd_data[31:0];
  wire        decode_parity_bad = decode_valid & decode_fetched & (^imem_rd_data);
  wire [ 4:0] decode_rs1 = decode_insn[19:15];
  wire [ 4:0] decode_rs2 = decode_insn[24:20];

  wire [ 3:0] dec_alu_op;
  wire        dec_use_imm;
  wire [ 1:0] dec_result_sel;
  wire [31:0] dec_imm;
  wire        dec_rd_write;
  wire        dec_is_branch;
  wire        dec_is_jal;
  wire        dec_is_jalr;
  wire        dec_is_load;
  wire        dec_is_store;
  wire [ 1:0] dec_mem_size;
  wire        dec_load_unsigned;
  wire        dec_is_mul;
  wire        dec_is_div;
  wire        dec_is_done;
  wire        dec_is_meter;
  wire        dec_is_emit;
  wire [ 3:0] dec_fault;

  kn_eng_decode u_decode (
      .insn         (decode_insn),
      .alu_op       (dec_alu_op),
      .use_imm      (dec_use_imm),
      .result_sel   (dec_result_sel),
      .imm          (dec_imm),
      .rd_write     (dec_rd_write),
      .is_branch    (dec_is_branch),
      .is_jal       (dec_is_jal),
      .is_jalr      (dec_is_jalr),
      .is_load      (dec_is_load),
      .is_store     (dec_is_store),
      .mem_size     (dec_mem_size),
      .load_unsigned(dec_load_unsigned),
      .is_mul       (dec_is_mul),
      .is_div       (dec_is_div),
      .is_done      (dec_is_done),
      .is_meter     (dec_is_meter),
      .is_emit      (dec_is_emit),
      .fault        (dec_fault)
  );

  // Fetch faults, then parity, then the word itself
  reg [3:0] decode_fault;

  always @(*) begin
    if (decode_fetch_fault != KN_FAULT_NONE) begin
      decode_fault = decode_fetch_fault;
    end else if (decode_parity_bad) begin
      decode_fault = KN_FAULT_PARITY;
    end else begin
      decode_fault = dec_fault;
    end
  end

  // Register file, one copy per read port
  wire        writeback_write;
  wire [ 1:0] writeback_tid_w;
  wire [ 4:0] writeback_rd_w;
  wire [31:0] writeback_data;
  wire [31:0] rs1_ram;
  wire [31:0] rs2_ram;

  kn_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(THREADS * 32)
  ) u_regs_a (
      .clk    (clk),
      .wr_en  (writeback_write),
      .wr_addr({writeback_tid_w, writeback_rd_w}),
      .wr_data(writeback_data),
      .rd_en  (decode_valid),
      .rd_addr({decode_tid, decode_rs1}),
      .rd_data(rs1_ram)
  );

  kn_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(THREADS * 32)
  ) u_regs_b (
      .clk    (clk),
      .wr_en  (writeback_write),
      .wr_addr({writeback_tid_w, writeback_rd_w}),
      .wr_data(writeback_data),
      .rd_en  (decode_valid),
      .rd_addr({decode_tid, decode_rs2}),
      .rd_data(rs2_ram)
  );

  // Execute stage registers
  reg        execute_valid;
  reg [ 1:0] execute_tid;
  reg [31:0] execute_pc;
  reg [31:0] execute_insn;
  reg [ 3:0] execute_fault;
  reg [ 3:0] execute_alu_op;
  reg        execute_use_imm;
  reg [ 1:0] execute_result_sel;
  reg [31:0] execute_imm;
  reg        execute_rd_write;
  reg        execute_is_branch;
  reg        execute_is_jal;
  reg        execute_is_jalr;
  reg        execute_is_load;
  reg        execute_is_store;
  reg [ 1:0] execute_mem_size;
  reg        execute_load_unsigned;
  reg        execute_is_mul;
  reg        execute_is_div;
  reg        execute_is_done;
  reg        execute_is_meter;
  reg        execute_is_emit;
  reg        execute_rs1_valid;
  reg        execute_rs1_sp;
  reg        execute_rs2_valid;
  reg        execute_rs2_sp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      execute_valid <= 1'b0;
    end else begin
      execute_valid <= decode_valid;
    end
  end

  always @(posedge clk) begin
    execute_tid           <= decode_tid;
    execute_pc            <= decode_pc;
    execute_insn          <= decode_insn;
    execute_fault         <= decode_fault;
    execute_alu_op        <= dec_alu_op;
    execute_use_imm       <= dec_use_imm;
    execute_result_sel    <= dec_result_sel;
    execute_imm           <= dec_imm;
    execute_rd_write      <= dec_rd_write;
    execute_is_branch     <= dec_is_branch;
    execute_is_jal        <= dec_is_jal;
    execute_is_jalr       <= dec_is_jalr;
    execute_is_load       <= dec_is_load;
    execute_is_store      <= dec_is_store;
    execute_mem_size      <= dec_mem_size;
    execute_load_unsigned <= dec_load_unsigned;
    execute_is_mul        <= dec_is_mul;
    execute_is_div        <= dec_is_div;
    execute_is_done       <= dec_is_done;
    execute_is_meter      <= dec_is_meter;
    execute_is_emit       <= dec_is_emit;
    execute_rs1_valid     <= reg_valid[decode_tid][decode_rs1];
    execute_rs1_sp        <= decode_rs1 == 5'd2;
    execute_rs2_valid     <= reg_valid[decode_tid][decode_rs2];
    execute_rs2_sp        <= decode_rs2 == 5'd2;
  end

  // Execute

  // Registers not written since dispatch read as zero, and sp as the stack top
  wire [31:0] rs1_value = execute_rs1_valid ? rs1_ram : (execute_rs1_sp ? STACK_TOP : 32'd0);
  wire [31:0] rs2_value = execute_rs2_valid ? rs2_ram : (execute_rs2_sp ? STACK_TOP : 32'd0);
  wire [31:0] alu_result;
  wire [31:0] alu_next_pc;
  wire        alu_jump;

  kn_eng_alu u_alu (
      .alu_op    (execute_alu_op),
      .use_imm   (execute_use_imm),
      .result_sel(execute_result_sel),
      .operand_a (rs1_value),
      .operand_b (rs2_value),
      .imm       (execute_imm),
      .pc        (execute_pc),
      .is_branch (execute_is_branch),
      .is_jal    (execute_is_jal),
      .is_jalr   (execute_is_jalr),
      .funct3    (execute_insn[14:12]),
      .result    (alu_result),
      .next_pc   (alu_next_pc),
      .jump      (alu_jump)
  );

  reg        memory_valid;
  reg [ 1:0] memory_tid;
  reg [31:0] memory_pc;
  reg [31:0] memory_insn;
  reg [ 3:0] memory_fault;
  reg [31:0] memory_result;
  reg [31:0] memory_next_pc;
  reg        memory_jump;
  reg [31:0] memory_rs1;
  reg [31:0] memory_rs2;
  reg        memory_rd_write;
  reg        memory_is_load;
  reg        memory_is_store;
  reg [ 1:0] memory_mem_size;
  reg        memory_load_unsigned;
  reg        memory_is_mul;
  reg        memory_is_div;
  reg        memory_is_done;
  reg        memory_is_meter;
  reg        memory_is_emit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_valid <= 1'b0;
    end else begin
      memory_valid <= execute_valid;
    end
  end

  always @(posedge clk) begin
    memory_tid           <= execute_tid;
    memory_pc            <= execute_pc;
    memory_insn          <= execute_insn;
    memory_fault         <= execute_fault;
    memory_result        <= alu_result;
    memory_next_pc       <= alu_next_pc;
    memory_jump          <= alu_jump;
    memory_rs1           <= rs1_value;
    memory_rs2           <= rs2_value;
    memory_rd_write      <= execute_rd_write;
    memory_is_load       <= execute_is_load;
    memory_is_store      <= execute_is_store;
    memory_mem_size      <= execute_mem_size;
    memory_load_unsigned <= execute_load_unsigned;
    memory_is_mul        <= execute_is_mul;
    memory_is_div        <= execute_is_div;
    memory_is_done       <= execute_is_done;
    memory_is_meter      <= execute_is_meter;
    memory_is_emit       <= execute_is_emit;
  end

  // Multiplier spans execute, memory and writeback
  wire [31:0] mul_product;

  kn_eng_mul u_mul (
      .clk           (clk),
      .execute_enable(execute_valid & execute_is_mul),
      .op            (execute_insn[13:12]),
      .operand_a     (rs1_value),
      .operand_b     (rs2_value),
      .memory_enable (memory_valid & memory_is_mul),
      .product       (mul_product)
  );

  // Memory

  wire [31:0] address = memory_result;
  wire access = memory_is_load | memory_is_store;
  wire in_dmem = address[31:11] == 21'd0;
  wire in_bank = address[31:7] == KN_BANK_BASE[31:7];
  wire        access_misaligned = access & (((memory_mem_size == SIZE_HALF) & address[0]) |
                                             ((memory_mem_size == SIZE_WORD) & (address[1:0] != 2'b00)));
  wire access_outside = access & ~in_dmem & ~in_bank;
  wire target_misaligned = memory_jump & memory_next_pc[1];
  wire emit_overflow = memory_is_emit & (result_count[memory_tid] == 2'd2);
  reg [3:0] memory_fault_now;

  always @(*) begin
    if (memory_fault != KN_FAULT_NONE) begin
      memory_fault_now = memory_fault;
    end else if (access_misaligned | target_misaligned) begin
      memory_fault_now = KN_FAULT_MISALIGNED;
    end else if (access_outside) begin
      memory_fault_now = KN_FAULT_ACCESS;
    end else if (emit_overflow) begin
      memory_fault_now = KN_FAULT_EMIT;
    end else begin
      memory_fault_now = KN_FAULT_NONE;
    end
  end

  wire memory_kill = memory_valid & (memory_fault_now != KN_FAULT_NONE);
  wire memory_good = memory_valid & (memory_fault_now == KN_FAULT_NONE);

  // dmem port, the load window has priority and the thread retries
  wire csr_dmem_access = csr_dmem_we | csr_dmem_re;
  wire dmem_needed = memory_good & access & in_dmem;
  wire dmem_blocked = dmem_needed & csr_dmem_access;
  wire subword_store = memory_is_store & (memory_mem_size != SIZE_WORD);
  wire merge_first = dmem_needed & subword_store & ~merge_ready[memory_tid];

  // Divider
  wire div_busy;
  wire div_done;
  wire div_wake;
  wire [1:0] div_owner;
  wire [31:0] div_result;
  wire div_collect = memory_good & memory_is_div & div_done & (div_owner == memory_tid);
  wire div_start = memory_good & memory_is_div & ~div_busy;
  wire div_retry = memory_good & memory_is_div & div_busy & ~div_collect;

  // Meter request register
  reg meter_request;
  reg [1:0] meter_request_tid;
  reg [13:0] meter_request_index;
  reg [15:0] meter_request_bytes;
  reg [1:0] meter_request_color;
  reg [47:0] meter_request_ts;
  reg [KN_CTX_W-1:0] meter_request_ctx;
  reg [KN_SEQ_W-1:0] meter_request_seq;
  reg [KN_METER_CALL_W-1:0] meter_request_call;
  reg meter_request_reissue;

  wire meter_issue = memory_good & memory_is_meter & ~meter_ready[memory_tid] & ~meter_request;
  wire meter_retry = memory_good & memory_is_meter & ~meter_ready[memory_tid] & meter_request;

  wire        memory_replay = dmem_blocked | merge_first | div_start | div_retry | meter_issue | meter_retry;
  wire memory_commit = memory_good & ~memory_replay;

  // Store lanes and data
  reg [3:0] store_strobe;
  reg [31:0] store_lanes;

  always @(*) begin
    case (memory_mem_size)
      SIZE_BYTE: begin
        store_strobe = 4'b0001 << address[1:0];
        store_lanes  = {4{memory_rs2[7:0]}};
      end
      SIZE_HALF: begin
        store_strobe = address[1] ? 4'b1100 : 4'b0011;
        store_lanes  = {2{memory_rs2[15:0]}};
      end
      default: begin
        store_strobe = 4'b1111;
        store_lanes  = memory_rs2;
      end
    endcase
  end

  reg [31:0] merged_store;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      merged_store[lane*8+:8] = store_strobe[lane] ? store_lanes[lane*8+:8] : merge_word[memory_tid][lane*8+:8];
    end
  end

  wire dmem_read = csr_dmem_re | (~csr_dmem_access & dmem_needed & (memory_is_load | merge_first));
  wire dmem_write = csr_dmem_we | (~csr_dmem_access & memory_commit & in_dmem & memory_is_store);
  wire [31:0] dmem_rd_data;

  kn_ram_sp #(
      .WIDTH(32),
      .DEPTH(THREADS * KN_DMEM_WORDS)
  ) u_dmem (
      .clk    (clk),
      .rd_en  (dmem_read),
      .wr_en  (dmem_write),
      .addr   (csr_dmem_access ? csr_dmem_addr : {memory_tid, address[KN_DMEM_ADDR_W+1:2]}),
      .wr_data(csr_dmem_access ? csr_dmem_wdata : (subword_store ? merged_store : store_lanes)),
      .rd_data(dmem_rd_data)
  );

  // I/O bank
  wire [31:0] bank_load_data;
  wire [ 1:0] retire_tid;
  wire        retire_beat;

  kn_eng_bank u_bank (
      .clk           (clk),
      .dispatch_write(dispatch_first | dispatch_start),
      .dispatch_tid  (disp_tid),
      .dispatch_beat (disp_beat),
      .dispatch_data (disp_data),
      .store_write   (memory_commit & in_bank & memory_is_store),
      .store_tid     (memory_tid),
      .store_word    (address[6:2]),
      .store_strobe  (store_strobe),
      .store_data    (store_lanes),
      .load_tid      (memory_tid),
      .load_word     (address[6:2]),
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
      .op            (memory_insn[13:12]),
      .dividend      (memory_rs1),
      .divisor       (memory_rs2),
      .release_result(div_collect | (memory_kill & div_done & (div_owner == memory_tid))),
      .busy          (div_busy),
      .done          (div_done),
      .wake          (div_wake),
      .owner         (div_owner),
      .result        (div_result)
  );

  // Calls past the journal's depth go out as the last journaled call, marked as not reissued,
  // because the call field cannot count further and such a call must be charged again
  localparam [KN_METER_CALL_W:0] JOURNAL_CALLS = KN_METER_CALLS[KN_METER_CALL_W:0];
  wire meter_call_beyond = meter_calls[memory_tid] >= JOURNAL_CALLS;
  wire [KN_METER_CALL_W-1:0] meter_call_number = meter_call_beyond ?
      JOURNAL_CALLS[KN_METER_CALL_W-1:0] - 1'b1 : meter_calls[memory_tid][KN_METER_CALL_W-1:0];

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
      meter_request_tid   <= memory_tid;
      meter_request_index <= memory_rs1[KN_METER_W-1:0];
      meter_request_bytes <= memory_rs2[KN_MTRQ_BYTES_LSB+:16];
      meter_request_color <= memory_rs2[KN_MTRQ_COLOR_LSB+:2];
      meter_request_ts    <= timestamp[memory_tid];
      meter_request_ctx   <= packet_ctx[memory_tid];
      meter_request_seq   <= packet_seq[memory_tid];
      meter_request_call  <= meter_call_number;
      meter_request_reissue <= reissued[memory_tid] & ~meter_call_beyond;
    end
  end

  assign mtr_req_valid = meter_request;
  assign mtr_req_tid   = meter_request_tid;
  assign mtr_req_index = meter_request_index;
  assign mtr_req_bytes = meter_request_bytes;
  assign mtr_req_color = meter_request_color;
  assign mtr_req_ts    = meter_request_ts;
  assign mtr_req_ctx   = meter_request_ctx;
  assign mtr_req_seq   = meter_request_seq;
  assign mtr_req_call  = meter_request_call;
  assign mtr_req_reissue = meter_request_reissue;

  // Writeback stage registers
  reg        writeback_valid;
  reg        writeback_capture;
  reg [ 1:0] writeback_tid;
  reg [31:0] writeback_pc;
  reg [31:0] writeback_insn;
  reg [ 4:0] writeback_rd;
  reg [31:0] writeback_result;
  reg        writeback_is_load;
  reg        writeback_from_bank;
  reg [ 1:0] writeback_mem_size;
  reg        writeback_load_unsigned;
  reg [ 1:0] writeback_offset;
  reg [31:0] writeback_bank_data;
  reg        writeback_is_mul;
  reg        writeback_is_store;
  reg [31:0] writeback_address;
  reg [31:0] writeback_store_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_valid   <= 1'b0;
      writeback_capture <= 1'b0;
    end else begin
      writeback_valid   <= memory_commit;
      writeback_capture <= merge_first & ~csr_dmem_access;
    end
  end

  always @(posedge clk) begin
    writeback_tid <= memory_tid;
    writeback_pc <= memory_pc;
    writeback_insn <= memory_insn;
    writeback_rd <= memory_rd_write ? memory_insn[11:7] : 5'd0;
    writeback_is_load <= memory_is_load;
    writeback_from_bank <= in_bank;
    writeback_mem_size <= memory_mem_size;
    writeback_load_unsigned <= memory_load_unsigned;
    writeback_offset <= address[1:0];
    writeback_bank_data <= bank_load_data;
    writeback_is_mul <= memory_is_mul;
    writeback_is_store <= memory_is_store;
    writeback_address <= address;
    writeback_store_data    <= memory_mem_size == SIZE_BYTE ? {24'd0, memory_rs2[7:0]} :
                               memory_mem_size == SIZE_HALF ? {16'd0, memory_rs2[15:0]} : memory_rs2;
    if (memory_is_div) begin
      writeback_result <= div_result;
    end else if (memory_is_meter) begin
      writeback_result <= {30'd0, meter_color[memory_tid]};
    end else begin
      writeback_result <= memory_result;
    end
  end

  // Writeback

  wire [31:0] load_word = writeback_from_bank ? writeback_bank_data : dmem_rd_data;
  wire [31:0] load_shifted = load_word >> {writeback_offset, 3'b000};
  reg  [31:0] load_value;

  always @(*) begin
    case (writeback_mem_size)
      SIZE_BYTE: load_value = {{24{~writeback_load_unsigned & load_shifted[7]}}, load_shifted[7:0]};
      SIZE_HALF:
      load_value = {{16{~writeback_load_unsigned & load_shifted[15]}}, load_shifted[15:0]};
      default: load_value = load_shifted;
    endcase
  end

  assign writeback_data  = writeback_is_load ? load_value : (writeback_is_mul ? mul_product : writeback_result);
  assign writeback_write = writeback_valid & (writeback_rd != 5'd0);
  assign writeback_tid_w = writeback_tid;
  assign writeback_rd_w = writeback_rd;

  // Trace, one cycle after writeback
  reg        trace_valid_q;
  reg [ 1:0] trace_tid_q;
  reg [31:0] trace_pc_q;
  reg [31:0] trace_insn_q;
  reg [ 4:0] trace_rd_q;
  reg [31:0] trace_rd_data_q;
  reg        trace_mem_we_q;
  reg [31:0] trace_mem_addr_q;
  reg [31:0] trace_mem_data_q;
  reg [ 1:0] trace_mem_size_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid_q  <= 1'b0;
      trace_mem_we_q <= 1'b0;
    end else begin
      trace_valid_q  <= writeback_valid;
      trace_mem_we_q <= writeback_valid & writeback_is_store;
    end
  end

  always @(posedge clk) begin
    trace_tid_q      <= writeback_tid;
    trace_pc_q       <= writeback_pc;
    trace_insn_q     <= writeback_insn;
    trace_rd_q       <= writeback_rd;
    trace_rd_data_q  <= writeback_rd != 5'd0 ? writeback_data : 32'd0;
    trace_mem_addr_q <= writeback_address;
    trace_mem_data_q <= writeback_store_data;
    trace_mem_size_q <= writeback_mem_size;
  end

  assign trace_valid    = trace_valid_q;
  assign trace_tid      = trace_tid_q;
  assign trace_pc       = trace_pc_q;
  assign trace_insn     = trace_insn_q;
  assign trace_rd       = trace_rd_q;
  assign trace_rd_data  = trace_rd_data_q;
  assign trace_mem_we   = trace_mem_we_q;
  assign trace_mem_addr = trace_mem_addr_q;
  assign trace_mem_data = trace_mem_data_q;
  assign trace_mem_size = trace_mem_size_q;

  // Retire

  reg        retire_busy;
  reg  [1:0] retire_tid_q;
  reg        retire_beat_q;
  reg  [1:0] retire_last;
  reg        retire_found;
  reg  [1:0] retire_pick;
  wire       retire_end = retire_busy & retire_beat_q & ret_ready;

  // Pick the waiting thread after the last one retired
  always @(*) begin
    retire_found = 1'b0;
    retire_pick  = retire_last;
    for (offset = 4; offset >= 1; offset = offset - 1) begin
      if (state[retire_last+offset[1:0]] == TS_RETIRE) begin
        retire_found = 1'b1;
        retire_pick  = retire_last + offset[1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_busy   <= 1'b0;
      retire_tid_q  <= 2'd0;
      retire_beat_q <= 1'b0;
      retire_last   <= 2'd3;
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

  assign retire_tid  = retire_tid_q;
  assign retire_beat = retire_beat_q;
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
          pc[thread]           <= 32'd0;
          executed[thread]     <= 16'd0;
          reg_valid[thread]    <= 32'd0;
          result_count[thread] <= 2'd0;
          meter_ready[thread]  <= 1'b0;
          merge_ready[thread]  <= 1'b0;
          fault_code[thread]   <= KN_FAULT_NONE;
          meter_calls[thread]  <= {(KN_METER_CALL_W + 1) {1'b0}};
        end else begin
          // Start on dispatch beat 1
          if (start) begin
            state[thread]        <= TS_RUN;
            pc[thread]           <= {19'd0, disp_entry};
            executed[thread]     <= 16'd0;
            reg_valid[thread]    <= 32'd0;
            result_count[thread] <= 2'd0;
            meter_ready[thread]  <= 1'b0;
            merge_ready[thread]  <= 1'b0;
            fault_code[thread]   <= KN_FAULT_NONE;
            meter_calls[thread]  <= {(KN_METER_CALL_W + 1) {1'b0}};
          end

          // Commit or kill in the memory stage
          if (commit) begin
            pc[thread] <= memory_next_pc;
            if (executed[thread] != 16'hFFFF) begin
              executed[thread] <= executed[thread] + 16'd1;
            end
            if (memory_is_emit) begin
              result_count[thread] <= result_count[thread] + 2'd1;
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
          timestamp[thread] <= {disp_data[KN_BW_TS_HI*32+:16], disp_data[KN_BW_TS_LO*32+:32]};
          packet_ctx[thread]   <= disp_ctx;
          packet_seq[thread]  <= disp_seq;
          reissued[thread]  <= disp_data[KN_BW_INFO*32+KN_INFO_REISSUED];
        end
        if (start) begin
          done_word[thread] <= 32'd0;
        end
        if (commit & memory_is_done) begin
          done_word[thread] <= memory_rs1;
        end
        if (commit & memory_is_emit & (result_count[thread] == 2'd0)) begin
          result0[thread] <= memory_rs1;
        end
        if (commit & memory_is_emit & (result_count[thread] == 2'd1)) begin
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

  // Load window answers and parity

  reg        csr_imem_pending;
  reg        csr_dmem_pending;
  reg        csr_rvalid_q;
  reg [31:0] csr_rdata_q;
  reg        parity_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_imem_pending <= 1'b0;
      csr_dmem_pending <= 1'b0;
      csr_rvalid_q     <= 1'b0;
      parity_error_q   <= 1'b0;
    end else begin
      csr_imem_pending <= csr_imem_re;
      csr_dmem_pending <= csr_dmem_re;
      csr_rvalid_q     <= csr_imem_pending | csr_dmem_pending;
      parity_error_q   <= decode_parity_bad;
    end
  end

  always @(posedge clk) begin
    csr_rdata_q <= csr_imem_pending ? imem_rd_data[31:0] : dmem_rd_data;
  end

  assign csr_rvalid   = csr_rvalid_q;
  assign csr_rdata    = csr_rdata_q;
  assign parity_error = parity_error_q;

endmodule
