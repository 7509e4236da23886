// Engine internal encodings

// Each engine module uses only part of this set
/* verilator lint_off UNUSEDPARAM */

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
