// Flow-state path local definitions

// The lookup unit and each cache module use only part of this set
/* verilator lint_off UNUSEDPARAM */

// Entry index width
localparam integer FS_ENTRY_W = KN_BUCKET_LOG2_MAX + 3;

// Write channel kinds
localparam [1:0] FS_WR_LINE = 2'd0;
localparam [1:0] FS_WR_INSERT = 2'd1;
localparam [1:0] FS_WR_DELETE = 2'd2;
localparam [1:0] FS_WR_POISON = 2'd3;

// Line byte positions as bit offsets
localparam integer FS_HW_LSB = KN_LINE_HW * 8;
localparam integer FS_STAMP_LSB = KN_LINE_STAMP * 8;

// Hardware word of a line: byte 40 and the spare bytes 41 to 43
localparam integer FS_HW_WORD_W = 32;
localparam integer FS_HW_SPARE_LSB = FS_HW_LSB + 8;
localparam integer FS_HW_SPARE_W = 24;

// Line index (set and way) of the cache arrays
localparam integer FS_LINE_INDEX_W = KN_FSC_SET_W + KN_FSC_WAY_W;

// SECDED words of the cache arrays
localparam integer FS_WORD_W = 64;
localparam integer FS_CHECK_W = 8;
localparam integer FS_CODEWORD_W = FS_WORD_W + FS_CHECK_W;
localparam integer FS_TAG_FIELD_W = KN_FSC_TAG_W + FS_ENTRY_W;
localparam integer FS_TAG_ROW_W = KN_FSC_WAYS * FS_CODEWORD_W;
localparam integer FS_LINE_WORDS = KN_LINE_W / FS_WORD_W;
localparam integer FS_LINE_ROW_W = FS_LINE_WORDS * FS_CODEWORD_W;
localparam integer FS_PLRU_W = KN_FSC_WAYS - 1;

// Sets of line state in one kn_fsc_sets module
localparam integer FS_GROUP_SETS = 8;
localparam integer FS_GROUP_SET_W = 3;

// Command fields and internal operations
localparam integer FS_OP_W = 2;
localparam integer FS_DISP_W = 3;
localparam [FS_OP_W-1:0] FS_OP_LOOKUP = 2'd0;
localparam [FS_OP_W-1:0] FS_OP_RETIRE = 2'd1;
localparam [FS_OP_W-1:0] FS_OP_AGE = 2'd2;
localparam [FS_OP_W-1:0] FS_OP_INSTALL = 2'd3;
localparam integer FS_WR_KIND_W = 2;

// Error-log event fields
localparam integer FS_EV_CODE_W = 5;
localparam integer FS_EV_WORD_W = 32;

// Error-log queue, one slot for the reports of one cycle
localparam integer FS_LOG_SOURCES = 5;
localparam integer FS_LOG_DATA = 0;
localparam integer FS_LOG_STAMP = 1;
localparam integer FS_LOG_CLASS = 2;
localparam integer FS_LOG_TAG = 3;
localparam integer FS_LOG_SCRUB = 4;
localparam integer FS_LOG_DEPTH = 8;
localparam integer FS_LOG_PTR_W = 3;

// Fetch queue
localparam integer FS_FQ_DEPTH = 8;
localparam integer FS_FQ_INDEX_W = 3;

// Spare bytes 41 to 43 of a line, kept zero in every stored line
localparam [KN_LINE_W-1:0] FS_SPARE_MASK = {{(KN_LINE_W - FS_HW_SPARE_LSB - FS_HW_SPARE_W) {1'b0}},
    {FS_HW_SPARE_W{1'b1}}, {FS_HW_SPARE_LSB{1'b0}}};
/* verilator lint_on UNUSEDPARAM */
