// Flow-state path local definitions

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

// The lookup unit uses only part of the cache's set
/* verilator lint_off UNUSEDPARAM */

// Hardware word of a line: byte 40 and the spare bytes 41 to 43
localparam integer FS_HW_WORD_W = 32;
localparam integer FS_HW_SPARE_LSB = FS_HW_LSB + 8;
localparam integer FS_HW_SPARE_W = 24;
/* verilator lint_on UNUSEDPARAM */
