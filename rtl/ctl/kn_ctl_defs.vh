// Control path sizes

// AXI4-Lite slave
localparam integer KN_CTL_DATA_W = 32;
localparam integer KN_CTL_STRB_W = KN_CTL_DATA_W / 8;
localparam integer KN_CTL_RESP_W = 2;

// Register fields
localparam integer KN_CTL_WATCHDOG_W = 16;
localparam integer KN_CTL_FRAME_W = 16;
localparam integer KN_CTL_BUCKET_LOG2_W = 5;
localparam integer KN_CTL_AGE_CTRL_W = 32;
localparam integer KN_CTL_SCRUB_CTRL_W = 32;
localparam integer KN_CTL_INTERVAL_W = 24;
localparam integer KN_CTL_AGE_TIMEOUT_W = 32;
localparam integer KN_CTL_DISPATCH_W = 13;
localparam integer KN_CTL_HOST_QUEUE_W = 32;

// Error events and log
localparam integer KN_CTL_IRQ_W = KN_IRQ_LOG_OVERFLOW + 1;
localparam integer KN_CTL_EV_CODE_W = 5;
localparam integer KN_CTL_UNIT_W = 4;
localparam integer KN_CTL_EV_WORD_W = 32;
localparam integer KN_CTL_LOG_ENTRIES = 32;
localparam integer KN_CTL_LOG_COUNT_W = 6;
localparam integer KN_CTL_LOG_W = 4 * KN_CTL_EV_WORD_W;
localparam integer KN_CTL_LOG_UNIT_LSB = 8;
localparam integer KN_CTL_LOG_ENGINE_LSB = 16;
localparam integer KN_CTL_LOG_THREAD_LSB = 20;

// Error sources in log port order
localparam integer KN_CTL_SRC_PBUF = 0;
localparam integer KN_CTL_SRC_FSC = 1;
localparam integer KN_CTL_SRC_FLK = 2;
localparam integer KN_CTL_SRC_ENG = 3;
localparam integer KN_CTL_SRC_MTR = 4;
localparam integer KN_CTL_SRC_TX = 5;
localparam integer KN_CTL_SRC_HIF = 6;
localparam integer KN_CTL_SRC_AGE = 7;
localparam integer KN_CTL_SRC_DSP = 8;
localparam integer KN_CTL_ERR_SOURCES = 9;

// Counter event sources
localparam integer KN_CTL_CNT_SOURCES = 12;
localparam integer KN_CTL_CNT_SUM_W = 4;

// Register file request states
localparam [1:0] KN_CTL_ST_IDLE = 2'd0;
localparam [1:0] KN_CTL_ST_ACCESS = 2'd1;
localparam [1:0] KN_CTL_ST_WAIT = 2'd2;
localparam [1:0] KN_CTL_ST_BCAST = 2'd3;

// Decoded register targets
localparam integer KN_CTL_TARGET_W = 6;
localparam integer KN_CTL_INDEX_W = 11;
localparam [5:0] KN_CTL_T_NONE = 6'd0;
localparam [5:0] KN_CTL_T_ID = 6'd1;
localparam [5:0] KN_CTL_T_CTRL = 6'd2;
localparam [5:0] KN_CTL_T_STATUS = 6'd3;
localparam [5:0] KN_CTL_T_QUARANTINE = 6'd4;
localparam [5:0] KN_CTL_T_WATCHDOG = 6'd5;
localparam [5:0] KN_CTL_T_SEED_LO = 6'd6;
localparam [5:0] KN_CTL_T_SEED_HI = 6'd7;
localparam [5:0] KN_CTL_T_BUCKET_BASE_LO = 6'd8;
localparam [5:0] KN_CTL_T_BUCKET_BASE_HI = 6'd9;
localparam [5:0] KN_CTL_T_ENTRY_BASE_LO = 6'd10;
localparam [5:0] KN_CTL_T_ENTRY_BASE_HI = 6'd11;
localparam [5:0] KN_CTL_T_BUCKET_LOG2 = 6'd12;
localparam [5:0] KN_CTL_T_MIN_FRAME = 6'd13;
localparam [5:0] KN_CTL_T_MAX_FRAME = 6'd14;
localparam [5:0] KN_CTL_T_AGE_CTRL = 6'd15;
localparam [5:0] KN_CTL_T_ENG_FAILED = 6'd16;
localparam [5:0] KN_CTL_T_AGE_TIMEOUT = 6'd17;
localparam [5:0] KN_CTL_T_DISPATCH = 6'd18;
localparam [5:0] KN_CTL_T_MAL_ACTION_LO = 6'd19;
localparam [5:0] KN_CTL_T_MAL_ACTION_HI = 6'd20;
localparam [5:0] KN_CTL_T_HOST_QUEUE = 6'd21;
localparam [5:0] KN_CTL_T_MTR = 6'd22;
localparam [5:0] KN_CTL_T_COUNTER = 6'd23;
localparam [5:0] KN_CTL_T_IRQ_CAUSE = 6'd24;
localparam [5:0] KN_CTL_T_IRQ_ENABLE = 6'd25;
localparam [5:0] KN_CTL_T_LOG_COUNT = 6'd26;
localparam [5:0] KN_CTL_T_LOG_DATA = 6'd27;
localparam [5:0] KN_CTL_T_LOG_POP = 6'd28;
localparam [5:0] KN_CTL_T_UCODE = 6'd29;
localparam [5:0] KN_CTL_T_IMEM = 6'd30;
localparam [5:0] KN_CTL_T_IMEM_ALL = 6'd31;
localparam [5:0] KN_CTL_T_DMEM = 6'd32;
localparam [5:0] KN_CTL_T_DMEM_ALL = 6'd33;
localparam [5:0] KN_CTL_T_SCRUB_CTRL = 6'd34;
