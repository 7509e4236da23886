// Aging and scrub local definitions

// Every aging module includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */

// Register fields
localparam integer AGE_CTRL_W = 32;
localparam integer AGE_INTERVAL_W = 24;
localparam integer AGE_LOG2_W = 5;

// Walk sizes
localparam integer AGE_BUCKET_W = KN_BUCKET_LOG2_MAX;
localparam integer AGE_SLOT_W = 3;
localparam integer AGE_BUCKET_CREDITS = 16;
localparam integer AGE_ENTRY_CREDITS = 48;
localparam integer AGE_TRACK_DEPTH = 64;
localparam integer AGE_CHECK_DEPTH = 64;
localparam integer AGE_RESULT_W = 2;
localparam integer AGE_INFLIGHT_W = 9;

// Read kinds on the flow table channel
localparam AGE_RD_BUCKET = 1'b0;
localparam AGE_RD_ENTRY = 1'b1;

// Scrub rows per array
localparam integer AGE_PBUF_ROWS = 2 * KN_CELLS;
localparam integer AGE_PBUF_ROW_W = KN_CELL_IDX_W + 1;
localparam integer AGE_FSC_ROWS = KN_FSC_SETS * KN_FSC_WAYS;
localparam integer AGE_FSC_ROW_W = KN_FSC_SET_W + KN_FSC_WAY_W;
localparam integer AGE_MTR_ROWS = KN_METERS;
localparam integer AGE_MTR_ROW_W = KN_METER_W;

/* verilator lint_on UNUSEDPARAM */
