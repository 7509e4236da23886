// Register address decode
module kn_csr_decode (
    req_addr,
    req_write,
    req_wstrb,
    cfg_rx_enable,
    cfg_quarantine,
    mtr_busy,
    decode_target,
    decode_index,
    decode_engine,
    decode_refused
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"
  `include "kn_csr_defs.vh"

  input wire [KN_CSR_ADDR_W-1:0] req_addr;
  input wire req_write;
  input wire [KN_CTL_STRB_W-1:0] req_wstrb;
  input wire cfg_rx_enable;
  input wire [KN_ENGINES-1:0] cfg_quarantine;
  input wire mtr_busy;
  output reg [KN_CTL_TARGET_W-1:0] decode_target;
  output reg [KN_CTL_INDEX_W-1:0] decode_index;
  output wire [KN_ENG_W-1:0] decode_engine;
  output reg decode_refused;

  localparam integer ADDR_W = KN_CSR_ADDR_W;
  localparam integer WORD_W = KN_CSR_ADDR_W - 2;

  // Window sizes in bytes
  localparam integer AGE_BYTES = 4 * KN_AGE_CLASSES;
  localparam integer DISPATCH_BYTES = 4 * KN_CLASSES;
  localparam integer COUNTER_BYTES = 4 * KN_CNT_NUM;
  localparam integer LOG_BYTES = KN_CTL_LOG_W / 8;
  localparam integer FREE_BYTES = 4 * KN_CSR_FREE_REGS;
  localparam [ADDR_W-1:0] MTR_LAST_OFFSET = KN_REG_MTR_LAST_HI - KN_REG_MTR_INDEX;
  localparam [ADDR_W-1:0] MTR_CMD_OFFSET = KN_REG_MTR_CMD - KN_REG_MTR_INDEX;
  localparam integer UCODE_BYTES = 4 * KN_UCODE_WORDS;
  localparam integer IMEM_BYTES = 4 * KN_IMEM_WORDS;
  localparam integer IMEM_WINDOW_BYTES = 4 * KN_IMEM_WORDS * KN_ENGINES;
  localparam integer DMEM_BYTES = 4 * KN_DMEM_WORDS;
  localparam integer DMEM_WINDOW_BYTES = 4 * KN_DMEM_WORDS * KN_THREADS;

  // Engine field of the per-engine windows
  localparam integer ENGINE_LSB = $clog2(IMEM_BYTES);

  wire [ADDR_W-1:0] age_offset = req_addr - KN_REG_AGE_TIMEOUT;
  wire [ADDR_W-1:0] dispatch_offset = req_addr - KN_REG_DISPATCH;
  wire [ADDR_W-1:0] counter_offset = req_addr - KN_REG_COUNTERS;
  wire [ADDR_W-1:0] log_offset = req_addr - KN_REG_LOG_DATA;
  wire [ADDR_W-1:0] free_offset = req_addr - KN_REG_FREE_CELLS;
  wire [ADDR_W-1:0] mtr_offset = req_addr - KN_REG_MTR_INDEX;
  wire [ADDR_W-1:0] ucode_offset = req_addr - KN_WIN_UCODE;
  wire [ADDR_W-1:0] imem_offset = req_addr - KN_WIN_IMEM;
  wire [ADDR_W-1:0] imem_all_offset = req_addr - KN_WIN_IMEM_ALL;
  wire [ADDR_W-1:0] dmem_offset = req_addr - KN_WIN_DMEM;
  wire [ADDR_W-1:0] dmem_all_offset = req_addr - KN_WIN_DMEM_ALL;
  wire [WORD_W-1:0] word = req_addr[ADDR_W-1:2];

  // Match single registers, then windows
  always @(*) begin
    decode_target = KN_CTL_T_NONE;
    decode_index  = {KN_CTL_INDEX_W{1'b0}};
    if (word == KN_REG_ID[ADDR_W-1:2]) decode_target = KN_CTL_T_ID;
    if (word == KN_REG_CTRL[ADDR_W-1:2]) decode_target = KN_CTL_T_CTRL;
    if (word == KN_REG_STATUS[ADDR_W-1:2]) decode_target = KN_CTL_T_STATUS;
    if (word == KN_REG_QUARANTINE[ADDR_W-1:2]) decode_target = KN_CTL_T_QUARANTINE;
    if (word == KN_REG_WATCHDOG[ADDR_W-1:2]) decode_target = KN_CTL_T_WATCHDOG;
    if (word == KN_REG_SEED_LO[ADDR_W-1:2]) decode_target = KN_CTL_T_SEED_LO;
    if (word == KN_REG_SEED_HI[ADDR_W-1:2]) decode_target = KN_CTL_T_SEED_HI;
    if (word == KN_REG_BUCKET_BASE_LO[ADDR_W-1:2]) decode_target = KN_CTL_T_BUCKET_BASE_LO;
    if (word == KN_REG_BUCKET_BASE_HI[ADDR_W-1:2]) decode_target = KN_CTL_T_BUCKET_BASE_HI;
    if (word == KN_REG_ENTRY_BASE_LO[ADDR_W-1:2]) decode_target = KN_CTL_T_ENTRY_BASE_LO;
    if (word == KN_REG_ENTRY_BASE_HI[ADDR_W-1:2]) decode_target = KN_CTL_T_ENTRY_BASE_HI;
    if (word == KN_REG_BUCKET_LOG2[ADDR_W-1:2]) decode_target = KN_CTL_T_BUCKET_LOG2;
    if (word == KN_REG_MIN_FRAME[ADDR_W-1:2]) decode_target = KN_CTL_T_MIN_FRAME;
    if (word == KN_REG_MAX_FRAME[ADDR_W-1:2]) decode_target = KN_CTL_T_MAX_FRAME;
    if (word == KN_REG_AGE_CTRL[ADDR_W-1:2]) decode_target = KN_CTL_T_AGE_CTRL;
    if (word == KN_REG_ENG_FAILED[ADDR_W-1:2]) decode_target = KN_CTL_T_ENG_FAILED;
    if (word == KN_REG_SCRUB_CTRL[ADDR_W-1:2]) decode_target = KN_CTL_T_SCRUB_CTRL;
    if (word == KN_REG_MAL_ACTION_LO[ADDR_W-1:2]) decode_target = KN_CTL_T_MAL_ACTION_LO;
    if (word == KN_REG_MAL_ACTION_HI[ADDR_W-1:2]) decode_target = KN_CTL_T_MAL_ACTION_HI;
    if (word == KN_REG_HOST_QUEUE[ADDR_W-1:2]) decode_target = KN_CTL_T_HOST_QUEUE;
    if (word == KN_REG_IRQ_CAUSE[ADDR_W-1:2]) decode_target = KN_CTL_T_IRQ_CAUSE;
    if (word == KN_REG_IRQ_ENABLE[ADDR_W-1:2]) decode_target = KN_CTL_T_IRQ_ENABLE;
    if (word == KN_REG_LOG_COUNT[ADDR_W-1:2]) decode_target = KN_CTL_T_LOG_COUNT;
    if (word == KN_REG_LOG_POP[ADDR_W-1:2]) decode_target = KN_CTL_T_LOG_POP;
    if (age_offset < AGE_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_AGE_TIMEOUT;
      decode_index  = age_offset[KN_CTL_INDEX_W+1:2];
    end
    if (dispatch_offset < DISPATCH_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_DISPATCH;
      decode_index  = dispatch_offset[KN_CTL_INDEX_W+1:2];
    end
    if (counter_offset < COUNTER_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_COUNTER;
      decode_index  = counter_offset[KN_CTL_INDEX_W+1:2];
    end
    if (free_offset < FREE_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CSR_T_FREE;
      decode_index  = free_offset[KN_CTL_INDEX_W+1:2];
    end
    if (mtr_offset <= MTR_LAST_OFFSET) begin
      decode_target = KN_CTL_T_MTR;
      decode_index  = mtr_offset[KN_CTL_INDEX_W+1:2];
    end
    if (log_offset < LOG_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_LOG_DATA;
      decode_index  = log_offset[KN_CTL_INDEX_W+1:2];
    end
    if (ucode_offset < UCODE_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_UCODE;
      decode_index  = ucode_offset[KN_CTL_INDEX_W+1:2];
    end
    if (imem_offset < IMEM_WINDOW_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_IMEM;
      decode_index  = imem_offset[KN_CTL_INDEX_W+1:2];
    end
    if (imem_all_offset < IMEM_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_IMEM_ALL;
      decode_index  = imem_all_offset[KN_CTL_INDEX_W+1:2];
    end
    if (dmem_offset < DMEM_WINDOW_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_DMEM;
      decode_index  = dmem_offset[KN_CTL_INDEX_W+1:2];
    end
    if (dmem_all_offset < DMEM_BYTES[ADDR_W-1:0]) begin
      decode_target = KN_CTL_T_DMEM_ALL;
      decode_index  = dmem_all_offset[KN_CTL_INDEX_W+1:2];
    end
  end

  wire [KN_ENG_W-1:0] imem_engine = imem_offset[ENGINE_LSB+:KN_ENG_W];
  wire [KN_ENG_W-1:0] dmem_engine = dmem_offset[ENGINE_LSB+:KN_ENG_W];

  assign decode_engine = (decode_target == KN_CTL_T_DMEM) ? dmem_engine : imem_engine;

  // Refusals, from the window offsets so the engine lookup runs beside the target decode
  wire engine_in_service = (imem_offset < IMEM_WINDOW_BYTES[ADDR_W-1:0]) ?
      !cfg_quarantine[imem_engine] : !cfg_quarantine[dmem_engine];
  wire any_in_service = !(&cfg_quarantine);
  wire mtr_locked = mtr_busy && mtr_offset <= MTR_CMD_OFFSET;

  always @(*) begin
    decode_refused = decode_target == KN_CTL_T_NONE;
    if (req_write) begin
      if (req_wstrb != {KN_CTL_STRB_W{1'b1}}) decode_refused = 1'b1;
      if (decode_target == KN_CTL_T_UCODE && cfg_rx_enable) decode_refused = 1'b1;
      if ((decode_target == KN_CTL_T_IMEM || decode_target == KN_CTL_T_DMEM) && engine_in_service)
        decode_refused = 1'b1;
      if ((decode_target == KN_CTL_T_IMEM_ALL || decode_target == KN_CTL_T_DMEM_ALL) &&
          any_in_service)
        decode_refused = 1'b1;
      if (decode_target == KN_CTL_T_MTR && mtr_locked) decode_refused = 1'b1;
    end
  end

endmodule
