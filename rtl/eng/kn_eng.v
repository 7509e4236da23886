// Four-thread RV32IM engine
module kn_eng (
    clk,
    rst_n,
    cfg_watchdog,
    eng_quarantine,
    disp_valid,
    disp_tid,
    disp_beat,
    disp_data,
    disp_entry,
    disp_ctx,
    disp_seq,
    ret_valid,
    ret_ready,
    ret_tid,
    ret_beat,
    ret_data,
    ret_done,
    ret_result0,
    ret_result1,
    ret_results,
    ret_fault,
    ret_seq,
    idle,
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
    mtr_req_reissue,
    mtr_rsp_valid,
    mtr_rsp_tid,
    mtr_rsp_color,
    csr_imem_we,
    csr_imem_re,
    csr_imem_addr,
    csr_imem_wdata,
    csr_dmem_we,
    csr_dmem_re,
    csr_dmem_addr,
    csr_dmem_wdata,
    csr_rdata,
    csr_rvalid,
    parity_error,
    trace_valid,
    trace_tid,
    trace_pc,
    trace_insn,
    trace_rd,
    trace_rd_data,
    trace_mem_we,
    trace_mem_addr,
    trace_mem_data,
    trace_mem_size
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  localparam integer THREADS = KN_THREADS_PER_ENG;
  localparam integer IMEM_W = ENG_WORD_W + 1;
  localparam integer DMEM_WIDE_ADDR_W = KN_TID_W + KN_DMEM_ADDR_W;
  localparam [ENG_WORD_W-1:0] STACK_TOP = KN_DMEM_BYTES;
  localparam [ENG_REG_W-1:0] REG_ZERO = 5'd0;
  localparam [ENG_REG_W-1:0] REG_SP = 5'd2;

  input wire clk;
  input wire rst_n;
  input wire [ENG_WATCHDOG_W-1:0] cfg_watchdog;
  input wire eng_quarantine;
  input wire disp_valid;
  input wire [KN_TID_W-1:0] disp_tid;
  input wire disp_beat;
  input wire [ENG_BEAT_W-1:0] disp_data;
  input wire [ENG_ENTRY_W-1:0] disp_entry;
  input wire [KN_CTX_W-1:0] disp_ctx;
  input wire [KN_SEQ_W-1:0] disp_seq;
  output wire ret_valid;
  input wire ret_ready;
  output wire [KN_TID_W-1:0] ret_tid;
  output wire ret_beat;
  output wire [ENG_BEAT_W-1:0] ret_data;
  output wire [ENG_WORD_W-1:0] ret_done;
  output wire [ENG_WORD_W-1:0] ret_result0;
  output wire [ENG_WORD_W-1:0] ret_result1;
  output wire [ENG_RESULTS_W-1:0] ret_results;
  output wire [ENG_FAULT_W-1:0] ret_fault;
  output wire [KN_SEQ_W-1:0] ret_seq;
  output wire [THREADS-1:0] idle;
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
  input wire mtr_rsp_valid;
  input wire [KN_TID_W-1:0] mtr_rsp_tid;
  input wire [ENG_COLOR_W-1:0] mtr_rsp_color;
  input wire csr_imem_we;
  input wire csr_imem_re;
  input wire [KN_IMEM_ADDR_W-1:0] csr_imem_addr;
  input wire [ENG_WORD_W-1:0] csr_imem_wdata;
  input wire csr_dmem_we;
  input wire csr_dmem_re;
  input wire [DMEM_WIDE_ADDR_W-1:0] csr_dmem_addr;
  input wire [ENG_WORD_W-1:0] csr_dmem_wdata;
  output wire [ENG_WORD_W-1:0] csr_rdata;
  output wire csr_rvalid;
  output wire parity_error;
  output wire trace_valid;
  output wire [KN_TID_W-1:0] trace_tid;
  output wire [ENG_WORD_W-1:0] trace_pc;
  output wire [ENG_WORD_W-1:0] trace_insn;
  output wire [ENG_REG_W-1:0] trace_rd;
  output wire [ENG_WORD_W-1:0] trace_rd_data;
  output wire trace_mem_we;
  output wire [ENG_WORD_W-1:0] trace_mem_addr;
  output wire [ENG_WORD_W-1:0] trace_mem_data;
  output wire [ENG_SIZE_W-1:0] trace_mem_size;

  // Thread views
  wire dispatch_first;
  wire dispatch_start;
  wire [ENG_STATE_W-1:0] fetch_state;
  wire [ENG_WORD_W-1:0] fetch_pc;
  wire [ENG_WATCHDOG_W-1:0] fetch_executed;
  wire [ENG_REGS-1:0] decode_reg_valid;
  wire [ENG_RESULTS_W-1:0] memory_results;
  wire memory_meter_ready;
  wire [ENG_COLOR_W-1:0] memory_meter_color;
  wire memory_merge_ready;
  wire [ENG_WORD_W-1:0] memory_merge_word;
  wire [KN_TS_W-1:0] memory_timestamp;
  wire [KN_CTX_W-1:0] memory_ctx;
  wire [KN_SEQ_W-1:0] memory_seq;
  wire [KN_METER_CALL_W-1:0] memory_call;
  wire memory_reissue;

  // Writeback thread and register, used by the register files
  reg [KN_TID_W-1:0] writeback_tid;
  reg [ENG_REG_W-1:0] writeback_rd;

  // Fetch

  reg [KN_TID_W-1:0] fetch_tid;
  wire csr_imem_access = csr_imem_we | csr_imem_re;
  wire fetch_expired = fetch_executed >= cfg_watchdog;
  wire fetch_valid = (fetch_state == TS_RUN) & ~csr_imem_access;
  reg [ENG_FAULT_W-1:0] fetch_fault;

  // A thread at its limit is killed before its next fetch
  always @(*) begin
    if (fetch_expired) begin
      fetch_fault = KN_FAULT_WATCHDOG;
    end else if (fetch_pc[ENG_OFFSET_W-1:0] != {ENG_OFFSET_W{1'b0}}) begin
      fetch_fault = KN_FAULT_MISALIGNED;
    end else if (fetch_pc[ENG_WORD_W-1:ENG_ENTRY_W] != {(ENG_WORD_W - ENG_ENTRY_W) {1'b0}}) begin
      fetch_fault = KN_FAULT_ACCESS;
    end else begin
      fetch_fault = KN_FAULT_NONE;
    end
  end

  wire fetch_read = fetch_valid & (fetch_fault == KN_FAULT_NONE);
  wire [IMEM_W-1:0] imem_rd_data;

  kn_ram_sp #(
      .WIDTH(IMEM_W),
      .DEPTH(KN_IMEM_WORDS)
  ) u_imem (
      .clk    (clk),
      .rd_en  (fetch_read | csr_imem_re),
      .wr_en  (csr_imem_we),
      .addr   (csr_imem_access ? csr_imem_addr : fetch_pc[ENG_OFFSET_W+:KN_IMEM_ADDR_W]),
      .wr_data({^csr_imem_wdata, csr_imem_wdata}),
      .rd_data(imem_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_tid <= {KN_TID_W{1'b0}};
    end else begin
      fetch_tid <= fetch_tid + 1'b1;
    end
  end

  // Decode and register read

  reg decode_valid;
  reg [KN_TID_W-1:0] decode_tid;
  reg [ENG_WORD_W-1:0] decode_pc;
  reg [ENG_FAULT_W-1:0] decode_fetch_fault;
  reg decode_fetched;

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

  wire [ENG_WORD_W-1:0] decode_insn = imem_rd_data[ENG_WORD_W-1:0];
  wire decode_parity_bad = decode_valid & decode_fetched & (^imem_rd_data);
  wire [ENG_REG_W-1:0] decode_rs1 = decode_insn[ENG_RS1_LSB+:ENG_REG_W];
  wire [ENG_REG_W-1:0] decode_rs2 = decode_insn[ENG_RS2_LSB+:ENG_REG_W];

  wire [ENG_ALU_OP_W-1:0] dec_alu_op;
  wire dec_use_imm;
  wire [ENG_SEL_W-1:0] dec_result_sel;
  wire [ENG_WORD_W-1:0] dec_imm;
  wire        dec_rd_write;
  wire        dec_is_branch;
  wire        dec_is_jal;
  wire        dec_is_jalr;
  wire        dec_is_load;
  wire        dec_is_store;
  wire [ENG_SIZE_W-1:0] dec_mem_size;
  wire        dec_load_unsigned;
  wire        dec_is_mul;
  wire        dec_is_div;
  wire        dec_is_done;
  wire        dec_is_meter;
  wire        dec_is_emit;
  wire [ENG_FAULT_W-1:0] dec_fault;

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
  reg [ENG_FAULT_W-1:0] decode_fault;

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
  wire writeback_write;
  wire [ENG_WORD_W-1:0] writeback_data;
  wire [ENG_WORD_W-1:0] rs1_ram;
  wire [ENG_WORD_W-1:0] rs2_ram;

  kn_ram_1r1w #(
      .WIDTH(ENG_WORD_W),
      .DEPTH(THREADS * ENG_REGS)
  ) u_regs_a (
      .clk    (clk),
      .wr_en  (writeback_write),
      .wr_addr({writeback_tid, writeback_rd}),
      .wr_data(writeback_data),
      .rd_en  (decode_valid),
      .rd_addr({decode_tid, decode_rs1}),
      .rd_data(rs1_ram)
  );

  kn_ram_1r1w #(
      .WIDTH(ENG_WORD_W),
      .DEPTH(THREADS * ENG_REGS)
  ) u_regs_b (
      .clk    (clk),
      .wr_en  (writeback_write),
      .wr_addr({writeback_tid, writeback_rd}),
      .wr_data(writeback_data),
      .rd_en  (decode_valid),
      .rd_addr({decode_tid, decode_rs2}),
      .rd_data(rs2_ram)
  );

  // Execute stage registers
  reg        execute_valid;
  reg [KN_TID_W-1:0] execute_tid;
  reg [ENG_WORD_W-1:0] execute_pc;
  reg [ENG_WORD_W-1:0] execute_insn;
  reg [ENG_FAULT_W-1:0] execute_fault;
  reg [ENG_ALU_OP_W-1:0] execute_alu_op;
  reg        execute_use_imm;
  reg [ENG_SEL_W-1:0] execute_result_sel;
  reg [ENG_WORD_W-1:0] execute_imm;
  reg        execute_rd_write;
  reg        execute_is_branch;
  reg        execute_is_jal;
  reg        execute_is_jalr;
  reg        execute_is_load;
  reg        execute_is_store;
  reg [ENG_SIZE_W-1:0] execute_mem_size;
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
    execute_rs1_valid     <= decode_reg_valid[decode_rs1];
    execute_rs1_sp        <= decode_rs1 == REG_SP;
    execute_rs2_valid     <= decode_reg_valid[decode_rs2];
    execute_rs2_sp        <= decode_rs2 == REG_SP;
  end

  // Execute

  // Registers not written since dispatch read as zero, and sp as the stack top
  wire [ENG_WORD_W-1:0] rs1_value = execute_rs1_valid ? rs1_ram :
      (execute_rs1_sp ? STACK_TOP : {ENG_WORD_W{1'b0}});
  wire [ENG_WORD_W-1:0] rs2_value = execute_rs2_valid ? rs2_ram :
      (execute_rs2_sp ? STACK_TOP : {ENG_WORD_W{1'b0}});
  wire [ENG_WORD_W-1:0] alu_result;
  wire [ENG_WORD_W-1:0] alu_next_pc;
  wire alu_jump;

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
      .funct3    (execute_insn[ENG_F3_LSB+:ENG_F3_W]),
      .result    (alu_result),
      .next_pc   (alu_next_pc),
      .jump      (alu_jump)
  );

  reg        memory_valid;
  reg [KN_TID_W-1:0] memory_tid;
  reg [ENG_WORD_W-1:0] memory_pc;
  reg [ENG_WORD_W-1:0] memory_insn;
  reg [ENG_FAULT_W-1:0] memory_fault;
  reg [ENG_WORD_W-1:0] memory_result;
  reg [ENG_WORD_W-1:0] memory_next_pc;
  reg        memory_jump;
  reg [ENG_WORD_W-1:0] memory_rs1;
  reg [ENG_WORD_W-1:0] memory_rs2;
  reg        memory_rd_write;
  reg        memory_is_load;
  reg        memory_is_store;
  reg [ENG_SIZE_W-1:0] memory_mem_size;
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
  wire [ENG_WORD_W-1:0] mul_product;

  kn_eng_mul u_mul (
      .clk           (clk),
      .execute_enable(execute_valid & execute_is_mul),
      .op            (execute_insn[ENG_F3_LSB+:ENG_OP_W]),
      .operand_a     (rs1_value),
      .operand_b     (rs2_value),
      .memory_enable (memory_valid & memory_is_mul),
      .product       (mul_product)
  );

  // Memory stage
  wire [ENG_FAULT_W-1:0] memory_fault_now;
  wire memory_kill;
  wire memory_commit;
  wire memory_in_bank;
  wire memory_capture;
  wire meter_issue;
  wire div_start;
  wire div_wake;
  wire div_done;
  wire [KN_TID_W-1:0] div_owner;
  wire [ENG_WORD_W-1:0] div_result;
  wire [ENG_WORD_W-1:0] dmem_rd_data;
  wire [ENG_WORD_W-1:0] bank_load_data;

  kn_eng_memory u_memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .memory_valid      (memory_valid),
      .memory_tid        (memory_tid),
      .memory_op         (memory_insn[ENG_F3_LSB+:ENG_OP_W]),
      .memory_fault      (memory_fault),
      .memory_result     (memory_result),
      .memory_target_misaligned(memory_jump & memory_next_pc[1]),
      .memory_rs1        (memory_rs1),
      .memory_rs2        (memory_rs2),
      .memory_is_load    (memory_is_load),
      .memory_is_store   (memory_is_store),
      .memory_mem_size   (memory_mem_size),
      .memory_is_div     (memory_is_div),
      .memory_is_meter   (memory_is_meter),
      .memory_is_emit    (memory_is_emit),
      .memory_results    (memory_results),
      .memory_meter_ready(memory_meter_ready),
      .memory_merge_ready(memory_merge_ready),
      .memory_merge_word (memory_merge_word),
      .memory_timestamp  (memory_timestamp),
      .memory_ctx        (memory_ctx),
      .memory_seq        (memory_seq),
      .memory_call       (memory_call),
      .memory_reissue    (memory_reissue),
      .memory_fault_now  (memory_fault_now),
      .memory_kill       (memory_kill),
      .memory_commit     (memory_commit),
      .memory_in_bank    (memory_in_bank),
      .memory_capture    (memory_capture),
      .meter_issue       (meter_issue),
      .div_start         (div_start),
      .div_wake          (div_wake),
      .div_done          (div_done),
      .div_owner         (div_owner),
      .div_result        (div_result),
      .dmem_rd_data      (dmem_rd_data),
      .bank_load_data    (bank_load_data),
      .dispatch_write    (dispatch_first | dispatch_start),
      .disp_tid          (disp_tid),
      .disp_beat         (disp_beat),
      .disp_data         (disp_data),
      .retire_tid        (ret_tid),
      .retire_beat       (ret_beat),
      .ret_data          (ret_data),
      .csr_dmem_we       (csr_dmem_we),
      .csr_dmem_re       (csr_dmem_re),
      .csr_dmem_addr     (csr_dmem_addr),
      .csr_dmem_wdata    (csr_dmem_wdata),
      .mtr_req_valid     (mtr_req_valid),
      .mtr_req_ready     (mtr_req_ready),
      .mtr_req_tid       (mtr_req_tid),
      .mtr_req_index     (mtr_req_index),
      .mtr_req_bytes     (mtr_req_bytes),
      .mtr_req_color     (mtr_req_color),
      .mtr_req_ts        (mtr_req_ts),
      .mtr_req_ctx       (mtr_req_ctx),
      .mtr_req_seq       (mtr_req_seq),
      .mtr_req_call      (mtr_req_call),
      .mtr_req_reissue   (mtr_req_reissue)
  );

  // Writeback stage registers
  reg        writeback_valid;
  reg        writeback_capture;
  reg [ENG_WORD_W-1:0] writeback_pc;
  reg [ENG_WORD_W-1:0] writeback_insn;
  reg [ENG_WORD_W-1:0] writeback_result;
  reg        writeback_is_load;
  reg        writeback_from_bank;
  reg [ENG_SIZE_W-1:0] writeback_mem_size;
  reg        writeback_load_unsigned;
  reg [ENG_OFFSET_W-1:0] writeback_offset;
  reg [ENG_WORD_W-1:0] writeback_bank_data;
  reg        writeback_is_mul;
  reg        writeback_is_store;
  reg [ENG_WORD_W-1:0] writeback_address;
  reg [ENG_WORD_W-1:0] writeback_store_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_valid   <= 1'b0;
      writeback_capture <= 1'b0;
    end else begin
      writeback_valid   <= memory_commit;
      writeback_capture <= memory_capture;
    end
  end

  always @(posedge clk) begin
    writeback_tid <= memory_tid;
    writeback_pc <= memory_pc;
    writeback_insn <= memory_insn;
    writeback_rd <= memory_rd_write ? memory_insn[ENG_RD_LSB+:ENG_REG_W] : REG_ZERO;
    writeback_is_load <= memory_is_load;
    writeback_from_bank <= memory_in_bank;
    writeback_mem_size <= memory_mem_size;
    writeback_load_unsigned <= memory_load_unsigned;
    writeback_offset <= memory_result[ENG_OFFSET_W-1:0];
    writeback_bank_data <= bank_load_data;
    writeback_is_mul <= memory_is_mul;
    writeback_is_store <= memory_is_store;
    writeback_address <= memory_result;
    if (memory_mem_size == SIZE_BYTE) begin
      writeback_store_data <= {{(ENG_WORD_W - 8) {1'b0}}, memory_rs2[7:0]};
    end else if (memory_mem_size == SIZE_HALF) begin
      writeback_store_data <= {{(ENG_WORD_W / 2) {1'b0}}, memory_rs2[ENG_WORD_W/2-1:0]};
    end else begin
      writeback_store_data <= memory_rs2;
    end
    if (memory_is_div) begin
      writeback_result <= div_result;
    end else if (memory_is_meter) begin
      writeback_result <= {{(ENG_WORD_W - ENG_COLOR_W) {1'b0}}, memory_meter_color};
    end else begin
      writeback_result <= memory_result;
    end
  end

  // Writeback

  localparam integer HALF_W = ENG_WORD_W / 2;
  wire [ENG_WORD_W-1:0] load_word = writeback_from_bank ? writeback_bank_data : dmem_rd_data;
  wire [ENG_WORD_W-1:0] load_shifted = load_word >> {writeback_offset, 3'b000};
  wire byte_sign = ~writeback_load_unsigned & load_shifted[7];
  wire half_sign = ~writeback_load_unsigned & load_shifted[HALF_W-1];
  reg [ENG_WORD_W-1:0] load_value;

  always @(*) begin
    case (writeback_mem_size)
      SIZE_BYTE: load_value = {{(ENG_WORD_W - 8) {byte_sign}}, load_shifted[7:0]};
      SIZE_HALF: load_value = {{HALF_W{half_sign}}, load_shifted[HALF_W-1:0]};
      default: load_value = load_shifted;
    endcase
  end

  assign writeback_data  = writeback_is_load ? load_value : (writeback_is_mul ? mul_product : writeback_result);
  assign writeback_write = writeback_valid & (writeback_rd != REG_ZERO);

  // Trace, one cycle after writeback
  reg trace_valid_q;
  reg [KN_TID_W-1:0] trace_tid_q;
  reg [ENG_WORD_W-1:0] trace_pc_q;
  reg [ENG_WORD_W-1:0] trace_insn_q;
  reg [ENG_REG_W-1:0] trace_rd_q;
  reg [ENG_WORD_W-1:0] trace_rd_data_q;
  reg trace_mem_we_q;
  reg [ENG_WORD_W-1:0] trace_mem_addr_q;
  reg [ENG_WORD_W-1:0] trace_mem_data_q;
  reg [ENG_SIZE_W-1:0] trace_mem_size_q;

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
    trace_rd_data_q  <= writeback_rd != REG_ZERO ? writeback_data : {ENG_WORD_W{1'b0}};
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

  // Threads
  kn_eng_threads u_threads (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_quarantine    (eng_quarantine),
      .disp_valid        (disp_valid),
      .disp_tid          (disp_tid),
      .disp_beat         (disp_beat),
      .disp_data         (disp_data),
      .disp_entry        (disp_entry),
      .disp_ctx          (disp_ctx),
      .disp_seq          (disp_seq),
      .dispatch_first    (dispatch_first),
      .dispatch_start    (dispatch_start),
      .idle              (idle),
      .fetch_tid         (fetch_tid),
      .fetch_state       (fetch_state),
      .fetch_pc          (fetch_pc),
      .fetch_executed    (fetch_executed),
      .decode_tid        (decode_tid),
      .decode_reg_valid  (decode_reg_valid),
      .memory_tid        (memory_tid),
      .memory_commit     (memory_commit),
      .memory_kill       (memory_kill),
      .memory_fault_now  (memory_fault_now),
      .memory_next_pc    (memory_next_pc),
      .memory_is_emit    (memory_is_emit),
      .memory_is_done    (memory_is_done),
      .memory_is_meter   (memory_is_meter),
      .memory_is_store   (memory_is_store),
      .memory_rs1        (memory_rs1),
      .memory_results    (memory_results),
      .memory_meter_ready(memory_meter_ready),
      .memory_meter_color(memory_meter_color),
      .memory_merge_ready(memory_merge_ready),
      .memory_merge_word (memory_merge_word),
      .memory_timestamp  (memory_timestamp),
      .memory_ctx        (memory_ctx),
      .memory_seq        (memory_seq),
      .memory_call       (memory_call),
      .memory_reissue    (memory_reissue),
      .div_start         (div_start),
      .div_wake          (div_wake),
      .div_done          (div_done),
      .div_owner         (div_owner),
      .meter_issue       (meter_issue),
      .mtr_rsp_valid     (mtr_rsp_valid),
      .mtr_rsp_tid       (mtr_rsp_tid),
      .mtr_rsp_color     (mtr_rsp_color),
      .writeback_write   (writeback_write),
      .writeback_capture (writeback_capture),
      .writeback_tid     (writeback_tid),
      .writeback_rd      (writeback_rd),
      .dmem_rd_data      (dmem_rd_data),
      .ret_valid         (ret_valid),
      .ret_ready         (ret_ready),
      .ret_tid           (ret_tid),
      .ret_beat          (ret_beat),
      .ret_done          (ret_done),
      .ret_result0       (ret_result0),
      .ret_result1       (ret_result1),
      .ret_results       (ret_results),
      .ret_fault         (ret_fault),
      .ret_seq           (ret_seq)
  );

  // Load window answers and parity

  reg csr_imem_pending;
  reg csr_dmem_pending;
  reg csr_rvalid_q;
  reg [ENG_WORD_W-1:0] csr_rdata_q;
  reg parity_error_q;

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
    csr_rdata_q <= csr_imem_pending ? imem_rd_data[ENG_WORD_W-1:0] : dmem_rd_data;
  end

  assign csr_rvalid   = csr_rvalid_q;
  assign csr_rdata    = csr_rdata_q;
  assign parity_error = parity_error_q;

endmodule
