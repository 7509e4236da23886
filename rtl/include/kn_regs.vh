// Kalocsa-NPU register map

// Control and status
localparam [19:0] KN_REG_ID = 20'h00000;
localparam [19:0] KN_REG_CTRL = 20'h00004;
localparam [19:0] KN_REG_STATUS = 20'h00008;
localparam [19:0] KN_REG_QUARANTINE = 20'h0000C;
localparam [19:0] KN_REG_WATCHDOG = 20'h00010;
localparam [19:0] KN_REG_SEED_LO = 20'h00014;
localparam [19:0] KN_REG_SEED_HI = 20'h00018;
localparam [19:0] KN_REG_BUCKET_BASE_LO = 20'h0001C;
localparam [19:0] KN_REG_BUCKET_BASE_HI = 20'h00020;
localparam [19:0] KN_REG_ENTRY_BASE_LO = 20'h00024;
localparam [19:0] KN_REG_ENTRY_BASE_HI = 20'h00028;
localparam [19:0] KN_REG_BUCKET_LOG2 = 20'h0002C;
localparam [19:0] KN_REG_MIN_FRAME = 20'h00030;
localparam [19:0] KN_REG_MAX_FRAME = 20'h00034;
localparam [19:0] KN_REG_AGE_CTRL = 20'h00038;
localparam [19:0] KN_REG_ENG_FAILED = 20'h0003C;
localparam [19:0] KN_REG_AGE_TIMEOUT = 20'h00040;
localparam [19:0] KN_REG_SCRUB_CTRL = 20'h00060;
localparam [19:0] KN_REG_FREE_CELLS = 20'h00064;
localparam [19:0] KN_REG_FREE_CONTEXTS = 20'h00068;
localparam [19:0] KN_REG_FREE_LOCKS = 20'h0006C;
localparam [19:0] KN_REG_FREE_READ_SLOTS = 20'h00070;
localparam [19:0] KN_REG_FREE_THREADS = 20'h00074;
localparam [19:0] KN_REG_FREE_ORDER_SLOTS = 20'h00078;
localparam [19:0] KN_REG_DISPATCH = 20'h00080;
localparam [19:0] KN_REG_MAL_ACTION_LO = 20'h000C0;
localparam [19:0] KN_REG_MAL_ACTION_HI = 20'h000C4;
localparam [19:0] KN_REG_HOST_QUEUE = 20'h000C8;

// Meter configuration window
localparam [19:0] KN_REG_MTR_INDEX = 20'h00100;
localparam [19:0] KN_REG_MTR_CIR = 20'h00104;
localparam [19:0] KN_REG_MTR_CBS = 20'h00108;
localparam [19:0] KN_REG_MTR_EBS = 20'h0010C;
localparam [19:0] KN_REG_MTR_CMD = 20'h00110;
localparam [19:0] KN_REG_MTR_TC_LO = 20'h00114;
localparam [19:0] KN_REG_MTR_TC_HI = 20'h00118;
localparam [19:0] KN_REG_MTR_TE_LO = 20'h0011C;
localparam [19:0] KN_REG_MTR_TE_HI = 20'h00120;
localparam [19:0] KN_REG_MTR_LAST_LO = 20'h00124;
localparam [19:0] KN_REG_MTR_LAST_HI = 20'h00128;

// Counters, interrupt and error log
localparam [19:0] KN_REG_COUNTERS = 20'h01000;
localparam [19:0] KN_REG_IRQ_CAUSE = 20'h02000;
localparam [19:0] KN_REG_IRQ_ENABLE = 20'h02004;
localparam [19:0] KN_REG_LOG_COUNT = 20'h02008;
localparam [19:0] KN_REG_LOG_DATA = 20'h0200C;
localparam [19:0] KN_REG_LOG_POP = 20'h0201C;

// Load windows
localparam [19:0] KN_WIN_UCODE = 20'h04000;
localparam [19:0] KN_WIN_IMEM = 20'h20000;
localparam [19:0] KN_WIN_IMEM_ALL = 20'h40000;
localparam [19:0] KN_WIN_DMEM = 20'h80000;
localparam [19:0] KN_WIN_DMEM_ALL = 20'hA0000;

// Register values
localparam [31:0] KN_ID_VALUE = 32'h4B4E_0100;
localparam integer KN_CTRL_RX_ENABLE = 0;
localparam integer KN_CTRL_AUTO_INSERT = 1;
localparam integer KN_CTRL_TABLE_INIT = 2;
localparam integer KN_STATUS_INIT_DONE = 0;
localparam integer KN_STATUS_DRAINED = 1;
localparam integer KN_STATUS_TABLE_INIT_BUSY = 2;
localparam integer KN_STATUS_RX_ENABLE = 3;
localparam integer KN_STATUS_AGE_BUSY = 4;
localparam integer KN_AGE_CTRL_ENABLE = 31;
localparam integer KN_SCRUB_CTRL_ENABLE = 31;
localparam [31:0] KN_SCRUB_CTRL_RESET = 32'h0000_0100;
localparam [15:0] KN_MIN_FRAME_RESET = 16'd60;
localparam [15:0] KN_MAX_FRAME_RESET = 16'd9216;
localparam integer KN_MTR_CMD_WRITE = 0;
localparam integer KN_MTR_CMD_READ = 1;
localparam integer KN_MTR_CMD_AWARE = 2;
localparam integer KN_MTR_CMD_BUSY = 31;

// Counter indices (word offsets from KN_REG_COUNTERS)
localparam integer KN_CNT_RX_FRAMES = 0;
localparam integer KN_CNT_RX_DROP_MAC_ERROR = 1;
localparam integer KN_CNT_RX_DROP_NO_CELL = 2;
localparam integer KN_CNT_RX_DROP_RUNT = 3;
localparam integer KN_CNT_RX_DROP_OVERSIZE = 4;
localparam integer KN_CNT_RX_DROP_DISABLED = 5;
localparam integer KN_CNT_INJECT_FRAMES = 6;
localparam integer KN_CNT_MALFORMED = 7;
localparam integer KN_CNT_TABLE_FULL = 8;
localparam integer KN_CNT_LOOKUP_ERROR = 9;
localparam integer KN_CNT_INSERTS = 10;
localparam integer KN_CNT_DELETES = 11;
localparam integer KN_CNT_CACHE_HITS = 12;
localparam integer KN_CNT_CACHE_MISSES = 13;
localparam integer KN_CNT_TX_FRAMES = 14;
localparam integer KN_CNT_TX_ABORTED = 15;
localparam integer KN_CNT_PUNT_FRAMES = 16;
localparam integer KN_CNT_PUNT_DROPS = 17;
localparam integer KN_CNT_OUT_DROPS = 18;
localparam integer KN_CNT_THREAD_FAULTS = 19;
localparam integer KN_CNT_ECC_CORRECTED = 20;
localparam integer KN_CNT_ECC_UNCORRECTED = 21;
localparam integer KN_CNT_PARITY = 22;
localparam integer KN_CNT_AXI_ERRORS = 23;
localparam integer KN_CNT_AGED = 24;
localparam integer KN_CNT_METER_OPS = 25;
localparam integer KN_CNT_AGE_CHECKS = 26;
localparam integer KN_CNT_AGE_SKIPPED = 27;
localparam integer KN_CNT_SCRUB_PASSES = 28;
localparam integer KN_CNT_PAIR_FAILED = 29;
localparam integer KN_CNT_METER_REFUSED = 30;
localparam integer KN_CNT_NUM = 32;

// Interrupt cause bits
localparam integer KN_IRQ_LOG = 0;
localparam integer KN_IRQ_ECC_UNCORR = 1;
localparam integer KN_IRQ_PARITY = 2;
localparam integer KN_IRQ_THREAD_FAULT = 3;
localparam integer KN_IRQ_AXI_ERROR = 4;
localparam integer KN_IRQ_TABLE_INIT_DONE = 5;
localparam integer KN_IRQ_LOG_OVERFLOW = 6;
