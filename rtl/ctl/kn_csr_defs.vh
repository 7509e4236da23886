// Register file local definitions

// Free-count registers, one decoded target indexed by word
localparam [5:0] KN_CSR_T_FREE = 6'd48;
localparam integer KN_CSR_FREE_REGS = 6;
localparam integer KN_CSR_FREE_CELLS = 0;
localparam integer KN_CSR_FREE_CONTEXTS = 1;
localparam integer KN_CSR_FREE_LOCKS = 2;
localparam integer KN_CSR_FREE_READ_SLOTS = 3;
localparam integer KN_CSR_FREE_THREADS = 4;
localparam integer KN_CSR_FREE_ORDER_SLOTS = 5;

// Count widths
localparam integer KN_CSR_CELLS_W = KN_CELL_IDX_W + 1;
localparam integer KN_CSR_CONTEXTS_W = KN_CTX_W + 1;
localparam integer KN_CSR_LOCKS_W = KN_LOCK_W + 1;
localparam integer KN_CSR_READ_SLOTS_W = KN_AXI_ID_W + 1;
localparam integer KN_CSR_THREADS_W = KN_THREAD_W + 1;
localparam integer KN_CSR_ORDER_SLOTS_W = KN_SEQ_W + 1;

// Idle threads, counted in groups of eight
localparam integer KN_CSR_IDLE_GROUP = 8;
localparam integer KN_CSR_IDLE_GROUPS = KN_THREADS / KN_CSR_IDLE_GROUP;
localparam integer KN_CSR_IDLE_GROUP_W = 4;
