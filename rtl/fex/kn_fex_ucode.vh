// Field extraction engine microcode and local constants

// Every parser module includes the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Instruction fields
localparam integer KN_FEX_UC_OP_LSB = 0;
localparam integer KN_FEX_UC_BASE_LSB = 4;
localparam integer KN_FEX_UC_STOP_LSB = 10;
localparam integer KN_FEX_UC_CLASS_LSB = 18;
localparam integer KN_FEX_UC_CSUM = 22;
localparam integer KN_FEX_UC_PORTS = 23;
localparam integer KN_FEX_UC_ECHO = 24;

// Header operations
localparam [3:0] KN_FEX_OP_END = 4'd0;
localparam [3:0] KN_FEX_OP_ETH = 4'd1;
localparam [3:0] KN_FEX_OP_IPV4 = 4'd2;
localparam [3:0] KN_FEX_OP_IPV6 = 4'd3;
localparam [3:0] KN_FEX_OP_EXT = 4'd4;
localparam [3:0] KN_FEX_OP_TCP = 4'd5;
localparam [3:0] KN_FEX_OP_UDP = 4'd6;
localparam [3:0] KN_FEX_OP_ICMP = 4'd7;
localparam [3:0] KN_FEX_OP_ICMP6 = 4'd8;
localparam [3:0] KN_FEX_OP_ARP = 4'd9;

// Jump-table selectors
localparam [2:0] KN_FEX_SEL_ETH_IPV4 = 3'd0;
localparam [2:0] KN_FEX_SEL_ETH_IPV6 = 3'd1;
localparam [2:0] KN_FEX_SEL_ETH_ARP = 3'd2;
localparam [2:0] KN_FEX_SEL_ETH_OTHER = 3'd3;
localparam [2:0] KN_FEX_SEL_L3_TCP = 3'd0;
localparam [2:0] KN_FEX_SEL_L3_UDP = 3'd1;
localparam [2:0] KN_FEX_SEL_L3_ICMP = 3'd2;
localparam [2:0] KN_FEX_SEL_L3_OTHER = 3'd3;
localparam [2:0] KN_FEX_SEL_L3_EXT = 3'd4;

// Protocol numbers
localparam [15:0] KN_FEX_TPID_CTAG = 16'h8100;
localparam [15:0] KN_FEX_TPID_STAG = 16'h88A8;
localparam [15:0] KN_FEX_ETYPE_IPV4 = 16'h0800;
localparam [15:0] KN_FEX_ETYPE_IPV6 = 16'h86DD;
localparam [15:0] KN_FEX_ETYPE_ARP = 16'h0806;
localparam [7:0] KN_FEX_PROTO_HOP = 8'd0;
localparam [7:0] KN_FEX_PROTO_ICMP = 8'd1;
localparam [7:0] KN_FEX_PROTO_TCP = 8'd6;
localparam [7:0] KN_FEX_PROTO_UDP = 8'd17;
localparam [7:0] KN_FEX_PROTO_ROUTING = 8'd43;
localparam [7:0] KN_FEX_PROTO_FRAGMENT = 8'd44;
localparam [7:0] KN_FEX_PROTO_ICMP6 = 8'd58;
localparam [7:0] KN_FEX_PROTO_DEST_OPTS = 8'd60;
localparam [7:0] KN_FEX_ICMP_ECHO_REPLY = 8'd0;
localparam [7:0] KN_FEX_ICMP_ECHO_REQUEST = 8'd8;
localparam [7:0] KN_FEX_ICMP6_ECHO_REQUEST = 8'd128;
localparam [7:0] KN_FEX_ICMP6_ECHO_REPLY = 8'd129;

// Parse state widths
localparam integer KN_FEX_SLOT_W = 2;
localparam integer KN_FEX_OP_W = 4;
localparam integer KN_FEX_SEL_W = 3;
localparam integer KN_FEX_STOP_W = 8;
localparam integer KN_FEX_STEP_W = 3;
localparam integer KN_FEX_OFFSET_W = 8;
localparam integer KN_FEX_END_W = 17;
localparam integer KN_FEX_ROOM_W = 9;
localparam integer KN_FEX_EXT_COUNT_W = 2;
localparam integer KN_FEX_WIN_BYTES = 24;
localparam integer KN_FEX_CHUNK_BYTES = 32;

// Uncorrectable flags of a head-cell read, one per half of the cell
localparam integer KN_FEX_HALVES = 2;

// Header field widths
localparam integer KN_FEX_VLANS_W = 2;
localparam integer KN_FEX_TCI_W = 16;
localparam integer KN_FEX_ETYPE_W = 16;
localparam integer KN_FEX_L3_TYPE_W = 2;
localparam integer KN_FEX_IHL_W = 4;
localparam integer KN_FEX_BYTE_W = 8;
localparam integer KN_FEX_PORT_W = 16;
localparam integer KN_FEX_SEQ_W = 32;

// Output buffer entries
localparam integer KN_FEX_ENTRIES = 16;
localparam integer KN_FEX_ENTRY_W = 4;

// Packet metadata carried beside the header
localparam integer KN_FEX_META_DESC_LSB = 0;
localparam integer KN_FEX_META_CTX_LSB = KN_DESC_W;
localparam integer KN_FEX_META_REISSUE = KN_FEX_META_CTX_LSB + KN_CTX_W;
localparam integer KN_FEX_META_BUFERR = KN_FEX_META_REISSUE + 1;
localparam integer KN_FEX_META_ENTRY_LSB = KN_FEX_META_BUFERR + 1;
localparam integer KN_FEX_META_W = KN_FEX_META_ENTRY_LSB + KN_FEX_ENTRY_W;
/* verilator lint_on UNUSEDPARAM */
