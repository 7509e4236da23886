// Meter row and operation codes

// Every meter module includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */

localparam integer MTR_BYTES_W = 16;
localparam integer MTR_WORD_W = 72;
localparam integer MTR_WORDS = 4;
localparam integer MTR_ROW_W = MTR_WORDS * MTR_WORD_W;

// Row memory banks, one macro row each, with their own address and enable registers
localparam integer MTR_BANKS = 8;
localparam integer MTR_BANK_W = 3;
localparam integer MTR_BANK_ROWS = KN_METERS / MTR_BANKS;
localparam integer MTR_BANK_ADDR_W = KN_METER_W - MTR_BANK_W;

// Pending ECC counter pulses. A row read adds up to MTR_WORDS of each kind, so requests wait
// while a backlog is at MTR_ECC_ROOM or above, which leaves room for two rows in flight.
localparam integer MTR_ECC_BACKLOG_W = 4;
localparam integer MTR_ECC_ROOM = 8;

// Configuration vector, stored as data bits 63:0 of word 0 and 9:0 of word 1
localparam integer MTR_CFG_CIR_LSB = 0;
localparam integer MTR_CFG_CBS_LSB = 24;
localparam integer MTR_CFG_EBS_LSB = 48;
localparam integer MTR_CFG_AWARE = 72;
localparam integer MTR_CFG_LOST = 73;
localparam integer MTR_CFG_W = 74;

// State, stored as {last[23:0], Tc} in word 2 and {last[47:24], Te} in word 3
localparam integer MTR_LAST_SPLIT = 24;
localparam integer MTR_TOKENS_W = 2 * KN_TOKEN_W;

// Journal row of one context: a color per call, the number of calls journaled and the
// sequence number of the packet that made them
localparam integer MTR_JNL_COUNT_W = KN_METER_CALL_W;
localparam integer MTR_JNL_INDEX_W = KN_METER_CALL_W - 1;
localparam integer MTR_JNL_COLORS_LSB = 0;
localparam integer MTR_JNL_COUNT_LSB = MTR_JNL_COLORS_LSB + 2 * KN_METER_CALLS;
localparam integer MTR_JNL_SEQ_LSB = MTR_JNL_COUNT_LSB + MTR_JNL_COUNT_W;
localparam integer MTR_JNL_W = MTR_JNL_SEQ_LSB + KN_SEQ_W;

// Operation kinds in the pipeline
localparam [1:0] MTR_OP_METER = 2'd0;
localparam [1:0] MTR_OP_READ = 2'd1;
localparam [1:0] MTR_OP_CONFIG = 2'd2;
localparam [1:0] MTR_OP_INIT = 2'd3;

// Stage of the row read, of the first front stage, of the first bucket stage and of the write
localparam integer MTR_READ_STAGE = 1;
localparam integer MTR_FRONT_STAGE = 3;
localparam integer MTR_BUCKET_STAGE = 9;
localparam integer MTR_RESULT_STAGE = 11;
localparam integer MTR_WRITE_STAGE = 12;

/* verilator lint_on UNUSEDPARAM */
