// Dispatcher layouts

// Port field widths
localparam integer KN_DSP_ENTRY_ADDR_W = 13;
localparam integer KN_DSP_OP_W = 2;
localparam integer KN_DSP_DISP_W = 3;
localparam integer KN_DSP_WORD_W = 32;
localparam integer KN_DSP_RESULTS_W = 2;
localparam integer KN_DSP_FAULT_W = 4;
localparam integer KN_DSP_PUNT_W = 8;
localparam integer KN_DSP_AGE_RESULT_W = 2;
localparam integer KN_DSP_COMMAND_W = 2;

// Internal code widths: retire queue kinds and lock results, handoff modes, age check states
localparam integer KN_DSP_KIND_W = 2;
localparam integer KN_DSP_MODE_W = 2;
localparam integer KN_DSP_AGE_STATE_W = 3;

// Flow entry index with its valid bit on top
localparam integer KN_DSP_ENTRY_W = KN_BUCKET_LOG2_MAX + 4;

// Context arrays: fields, key and sequence number, line, retire view, waiter view
localparam integer KN_DSP_A_KEY_LSB = 512;
localparam integer KN_DSP_A_SEQ_LSB = KN_DSP_A_KEY_LSB + KN_KEY_W;
localparam integer KN_DSP_A_W = KN_DSP_A_SEQ_LSB + KN_SEQ_W;
localparam integer KN_DSP_B_STATUS_LSB = KN_LINE_W;
localparam integer KN_DSP_B_ENTRY_LSB = KN_DSP_B_STATUS_LSB + KN_STATUS_W;
localparam integer KN_DSP_B_W = KN_DSP_B_ENTRY_LSB + KN_DSP_ENTRY_W;
localparam integer KN_DSP_C_KEY_LSB = 0;
localparam integer KN_DSP_C_HASH_LSB = KN_KEY_W;
localparam integer KN_DSP_C_DESC_LSB = KN_KEY_W + KN_HASH_W;
localparam integer KN_DSP_C_W = KN_DSP_C_DESC_LSB + KN_DESC_W;
localparam integer KN_DSP_D_HASH_LSB = KN_KEY_W;
localparam integer KN_DSP_D_STAMP_LSB = KN_DSP_D_HASH_LSB + KN_HASH_W;
localparam integer KN_DSP_D_SYN = KN_DSP_D_STAMP_LSB + KN_STAMP_W;
localparam integer KN_DSP_D_SEQ_LSB = KN_DSP_D_SYN + 1;
localparam integer KN_DSP_D_PARTNER = KN_DSP_D_SEQ_LSB + KN_SEQ_W;
localparam integer KN_DSP_D_W = KN_DSP_D_PARTNER + 1;

// Thread record, written at dispatch and read at retire
localparam integer KN_DSP_T_TAIL_LSB = 0;
localparam integer KN_DSP_T_HDR_LSB = 192;
localparam integer KN_DSP_T_NOLOCK = 224;
localparam integer KN_DSP_T_STATUS_LSB = 225;
localparam integer KN_DSP_T_CTX_LSB = 229;
localparam integer KN_DSP_T_ENTRY_LSB = 237;
localparam integer KN_DSP_T_DIR = KN_DSP_T_ENTRY_LSB + KN_DSP_ENTRY_W;
localparam integer KN_DSP_T_W = KN_DSP_T_DIR + 1;

// Lock operation payload: line (key in bits 319:0 for an arrival), hash, stamp, class,
// disposition, auto-insert flag, handoff mode, handoff status, entry index, sequence number,
// partner flag and the keep flag of a release whose context goes on to a partner command
localparam integer KN_DSP_PAY_LINE_LSB = 0;
localparam integer KN_DSP_PAY_HASH_LSB = KN_LINE_W;
localparam integer KN_DSP_PAY_STAMP_LSB = KN_DSP_PAY_HASH_LSB + KN_HASH_W;
localparam integer KN_DSP_PAY_CLASS_LSB = KN_DSP_PAY_STAMP_LSB + KN_STAMP_W;
localparam integer KN_DSP_PAY_DISP_LSB = KN_DSP_PAY_CLASS_LSB + KN_AGE_CLASS_W;
localparam integer KN_DSP_PAY_SYN = KN_DSP_PAY_DISP_LSB + KN_DSP_DISP_W;
localparam integer KN_DSP_PAY_MODE_LSB = KN_DSP_PAY_SYN + 1;
localparam integer KN_DSP_PAY_HSTATUS_LSB = KN_DSP_PAY_MODE_LSB + KN_DSP_MODE_W;
localparam integer KN_DSP_PAY_ENTRY_LSB = KN_DSP_PAY_HSTATUS_LSB + KN_STATUS_W;
localparam integer KN_DSP_PAY_SEQ_LSB = KN_DSP_PAY_ENTRY_LSB + KN_DSP_ENTRY_W;
localparam integer KN_DSP_PAY_PARTNER = KN_DSP_PAY_SEQ_LSB + KN_SEQ_W;
localparam integer KN_DSP_PAY_KEEP = KN_DSP_PAY_PARTNER + 1;
localparam integer KN_DSP_PAY_W = KN_DSP_PAY_KEEP + 1;

// Cache command and handoff queue entries
localparam integer KN_DSP_CMD_W = KN_DSP_OP_W + KN_CTX_W + 1 + KN_DSP_PAY_W;
localparam integer KN_DSP_HAND_W = KN_DSP_D_W + KN_CTX_W + KN_DSP_PAY_W;

// Retire queue entry
localparam integer KN_DSP_REL_PAY_LSB = 0;
localparam integer KN_DSP_REL_DESC_LSB = KN_DSP_PAY_W;
localparam integer KN_DSP_REL_CTX_LSB = KN_DSP_REL_DESC_LSB + KN_DESC_W;
localparam integer KN_DSP_REL_KIND_LSB = KN_DSP_REL_CTX_LSB + KN_CTX_W;
localparam integer KN_DSP_REL_W = KN_DSP_REL_KIND_LSB + KN_DSP_KIND_W;

localparam [1:0] KN_DSP_REL_LOCK = 2'd0;
localparam [1:0] KN_DSP_REL_FREE = 2'd1;
localparam [1:0] KN_DSP_REL_REISSUE = 2'd2;

// How the head waiter gets its state. An insert is decided by the cache at the retire queue
// head and leaves as DIRECT or RELOOKUP before it reaches the lock table.
localparam [1:0] KN_DSP_MODE_DIRECT = 2'd0;
localparam [1:0] KN_DSP_MODE_RELOOKUP = 2'd1;
localparam [1:0] KN_DSP_MODE_INSERT = 2'd2;

// Lock results
localparam [1:0] KN_DSP_RES_ALLOC = 2'd0;
localparam [1:0] KN_DSP_RES_JOIN = 2'd1;
localparam [1:0] KN_DSP_RES_FREE = 2'd2;
localparam [1:0] KN_DSP_RES_PASS = 2'd3;

// Cache commands
localparam [1:0] KN_DSP_OP_LOOKUP = 2'd0;
localparam [1:0] KN_DSP_OP_RETIRE = 2'd1;
localparam [1:0] KN_DSP_OP_AGE = 2'd2;

// Last-seen stamp bits taken from an ingress timestamp (bits 51:20, of which 47:20 exist)
localparam integer KN_DSP_STAMP_BITS = KN_TS_W - KN_STAMP_SHIFT;

// Insert decisions in flight, one per insert retire that the cache can hold
localparam integer KN_DSP_INSERTS = 4;
localparam integer KN_DSP_INSERT_COUNT_W = 3;

// Retire record held back behind a partner command
localparam integer KN_DSP_REC_EDIT_LSB = 0;
localparam integer KN_DSP_REC_DESC_LSB = KN_DATA_W;
localparam integer KN_DSP_REC_RESULT0_LSB = KN_DSP_REC_DESC_LSB + KN_DESC_W;
localparam integer KN_DSP_REC_RESULT1_LSB = KN_DSP_REC_RESULT0_LSB + KN_DSP_WORD_W;
localparam integer KN_DSP_REC_RESULTS_LSB = KN_DSP_REC_RESULT1_LSB + KN_DSP_WORD_W;
localparam integer KN_DSP_REC_HDR_LSB = KN_DSP_REC_RESULTS_LSB + KN_DSP_RESULTS_W;
localparam integer KN_DSP_REC_W = KN_DSP_REC_HDR_LSB + KN_DSP_WORD_W;

// Partner commands waiting for the lock stage
localparam integer KN_DSP_PAIR_DEPTH = 64;
localparam integer KN_DSP_PAIR_COUNT_W = $clog2(KN_DSP_PAIR_DEPTH) + 1;

// Partner command fields from the retire: bank words 8 to 16 and 22 to 25
localparam integer KN_DSP_EDIT_WORDS = 9;
localparam integer KN_DSP_PAIR_STATE_WORD = 22;
localparam integer KN_DSP_ADDR_W = 128;
localparam integer KN_DSP_L4PORT_W = 16;

// Hardware byte of an entry line
localparam integer KN_DSP_HW_W = 8;
localparam integer KN_DSP_HW_PAD_W = (KN_LINE_STAMP - KN_LINE_HW) * 8 - KN_DSP_HW_W;

// Bucket count register
localparam integer KN_DSP_BUCKET_LOG2_W = 5;

// Free counts
localparam integer KN_DSP_FREE_W = KN_CTX_W + 1;

// Error log words
localparam integer KN_DSP_EV_WORD_W = 32;
localparam integer KN_DSP_EV_CODE_W = 5;
