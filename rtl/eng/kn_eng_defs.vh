// Engine internal encodings

// Each engine module uses only part of this set
/* verilator lint_off UNUSEDPARAM */

// Widths
localparam integer ENG_WORD_W = 32;
localparam integer ENG_LANES = ENG_WORD_W / 8;
localparam integer ENG_OFFSET_W = 2;
localparam integer ENG_REGS = 32;
localparam integer ENG_REG_W = 5;
localparam integer ENG_BEAT_W = KN_BANK_W / 2;
localparam integer ENG_ENTRY_W = KN_IMEM_ADDR_W + ENG_OFFSET_W;
localparam integer ENG_WATCHDOG_W = 16;
localparam integer ENG_FAULT_W = 4;
localparam integer ENG_EVENT_W = 5;
localparam integer ENG_STATE_W = 3;
localparam integer ENG_ALU_OP_W = 4;
localparam integer ENG_SEL_W = 2;
localparam integer ENG_SIZE_W = 2;
localparam integer ENG_RESULTS_W = 2;
localparam integer ENG_COLOR_W = 2;
localparam integer ENG_BYTES_W = 16;
localparam integer ENG_OP_W = 2;
localparam integer ENG_BANK_WORD_W = 5;

// Instruction fields
localparam integer ENG_RD_LSB = 7;
localparam integer ENG_F3_LSB = 12;
localparam integer ENG_F3_W = 3;
localparam integer ENG_RS1_LSB = 15;
localparam integer ENG_RS2_LSB = 20;

// Data addresses: dmem bytes from 0, bank bytes from KN_BANK_BASE
localparam integer ENG_DMEM_BYTE_W = KN_DMEM_ADDR_W + ENG_OFFSET_W;
localparam integer ENG_BANK_BYTE_W = ENG_BANK_WORD_W + ENG_OFFSET_W;

// Result registers by emit count
localparam [ENG_RESULTS_W-1:0] ENG_RESULT_FIRST = 2'd0;
localparam [ENG_RESULTS_W-1:0] ENG_RESULT_SECOND = 2'd1;
localparam [ENG_RESULTS_W-1:0] ENG_RESULT_LIMIT = 2'd2;

// ALU operations
localparam [3:0] ALU_ADD = 4'd0;
localparam [3:0] ALU_SUB = 4'd1;
localparam [3:0] ALU_SLL = 4'd2;
localparam [3:0] ALU_SLT = 4'd3;
localparam [3:0] ALU_SLTU = 4'd4;
localparam [3:0] ALU_XOR = 4'd5;
localparam [3:0] ALU_SRL = 4'd6;
localparam [3:0] ALU_SRA = 4'd7;
localparam [3:0] ALU_OR = 4'd8;
localparam [3:0] ALU_AND = 4'd9;
localparam [3:0] ALU_PASS_B = 4'd10;

// Execute result select
localparam [1:0] RES_ALU = 2'd0;
localparam [1:0] RES_LINK = 2'd1;
localparam [1:0] RES_TARGET = 2'd2;

// Access sizes
localparam [1:0] SIZE_BYTE = 2'd0;
localparam [1:0] SIZE_HALF = 2'd1;
localparam [1:0] SIZE_WORD = 2'd2;

// Thread states
localparam [2:0] TS_FREE = 3'd0;
localparam [2:0] TS_RUN = 3'd1;
localparam [2:0] TS_DIV_WAIT = 3'd2;
localparam [2:0] TS_METER_WAIT = 3'd3;
localparam [2:0] TS_RETIRE = 3'd4;
/* verilator lint_on UNUSEDPARAM */
