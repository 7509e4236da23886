// Kalocsa-NPU sizes

// Streams
localparam integer KN_DATA_W = 512;
localparam integer KN_KEEP_W = KN_DATA_W / 8;
localparam integer KN_TUSER_W = 64;
localparam integer KN_PORT_W = 4;
localparam integer KN_TS_W = 48;
localparam integer KN_LEN_W = 14;
localparam integer KN_PORT_HOST = 15;

// Packet buffer
localparam integer KN_CELL_BYTES = 128;
localparam integer KN_CELL_W = KN_CELL_BYTES * 8;
localparam integer KN_CELLS = 2048;
localparam integer KN_CELL_IDX_W = 11;
localparam integer KN_HDR_BYTES = 128;
localparam integer KN_HDR_W = KN_HDR_BYTES * 8;

// Sequence numbers and contexts
localparam integer KN_SEQ_W = 9;
localparam integer KN_SEQ_SLOTS = 512;
localparam integer KN_CTX_W = 8;
localparam integer KN_CTXS = 256;

// Engines and threads
localparam integer KN_ENGINES = 16;
localparam integer KN_ENG_W = 4;
localparam integer KN_THREADS_PER_ENG = 4;
localparam integer KN_TID_W = 2;
localparam integer KN_THREADS = 64;
localparam integer KN_THREAD_W = 6;
localparam integer KN_BANK_WORDS = 32;
localparam integer KN_BANK_W = KN_BANK_WORDS * 32;
localparam integer KN_IMEM_WORDS = 2048;
localparam integer KN_IMEM_ADDR_W = 11;
localparam integer KN_DMEM_WORDS = 512;
localparam integer KN_DMEM_ADDR_W = 9;
localparam integer KN_WATCHDOG_RESET = 256;

// Flow keys and hashes
localparam integer KN_KEY_BYTES = 40;
localparam integer KN_KEY_W = KN_KEY_BYTES * 8;
localparam integer KN_HASH_W = 64;
localparam integer KN_LOCK_HASH_W = 41;
localparam integer KN_LINE_BYTES = 64;
localparam integer KN_LINE_W = KN_LINE_BYTES * 8;

// Lock table and flow-state cache
localparam integer KN_LOCKS = 256;
localparam integer KN_LOCK_W = 8;
localparam integer KN_FSC_SETS = 512;
localparam integer KN_FSC_SET_W = 9;
localparam integer KN_FSC_WAYS = 8;
localparam integer KN_FSC_WAY_W = 3;
localparam integer KN_FSC_TAG_W = 32;

// Flow table in DRAM
localparam integer KN_DRAM_ADDR_W = 40;
localparam integer KN_AXI_ID_W = 7;
localparam integer KN_READ_SLOTS = 128;
localparam integer KN_WBUF_ENTRIES = 64;
localparam integer KN_BUCKET_SLOTS = 8;
localparam integer KN_BUCKET_LOG2_MAX = 19;
localparam integer KN_SIG_W = 32;
localparam integer KN_STAMP_W = 32;
localparam integer KN_STAMP_SHIFT = 20;
localparam integer KN_AGE_CLASSES = 8;
localparam integer KN_AGE_CLASS_W = 3;
localparam integer KN_ENTRY_W = KN_BUCKET_LOG2_MAX + 3;

// Meters
localparam integer KN_METERS = 16384;
localparam integer KN_METER_W = 14;
localparam integer KN_RATE_W = 24;
localparam integer KN_RATE_FRAC = 16;
localparam integer KN_BURST_W = 24;
localparam integer KN_TOKEN_W = 40;
localparam integer KN_TOKEN_FRAC = 16;
localparam integer KN_METER_DT_W = 32;
localparam integer KN_METER_CALLS = 4;
localparam integer KN_METER_CALL_W = 3;

// Field extraction engine
localparam integer KN_FEX_SLOTS = 4;
localparam integer KN_UCODE_WORDS = 64;
localparam integer KN_UCODE_ADDR_W = 6;
localparam integer KN_UCODE_W = 32;
localparam integer KN_CLASSES = 16;
localparam integer KN_CLASS_W = 4;
localparam integer KN_MAL_W = 5;
localparam integer KN_MAL_CODES = 32;
localparam integer KN_STATUS_W = 4;

// Control interface
localparam integer KN_CSR_ADDR_W = 20;
localparam integer KN_CNT_W = 32;
