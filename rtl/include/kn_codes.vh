// Kalocsa-NPU codes

// Lookup status in bank word 0
localparam [3:0] KN_ST_HIT = 4'd0;
localparam [3:0] KN_ST_NEW = 4'd1;
localparam [3:0] KN_ST_NOT_FOUND = 4'd2;
localparam [3:0] KN_ST_TABLE_FULL = 4'd3;
localparam [3:0] KN_ST_LOOKUP_ERROR = 4'd4;
localparam [3:0] KN_ST_POISONED = 4'd5;
localparam [3:0] KN_ST_ALIAS = 4'd6;
localparam [3:0] KN_ST_NO_FLOW = 4'd7;

// Key types
localparam [1:0] KN_KEY_NONE = 2'd0;
localparam [1:0] KN_KEY_IPV4 = 2'd1;
localparam [1:0] KN_KEY_IPV6 = 2'd2;

// Packet classes (dispatch table index)
localparam [3:0] KN_CLASS_OTHER = 4'd0;
localparam [3:0] KN_CLASS_IPV4_TCP = 4'd1;
localparam [3:0] KN_CLASS_IPV4_UDP = 4'd2;
localparam [3:0] KN_CLASS_IPV4_ICMP = 4'd3;
localparam [3:0] KN_CLASS_IPV4_OTHER = 4'd4;
localparam [3:0] KN_CLASS_IPV6_TCP = 4'd5;
localparam [3:0] KN_CLASS_IPV6_UDP = 4'd6;
localparam [3:0] KN_CLASS_IPV6_ICMP = 4'd7;
localparam [3:0] KN_CLASS_IPV6_OTHER = 4'd8;
localparam [3:0] KN_CLASS_MALFORMED = 4'd9;
localparam [3:0] KN_CLASS_ARP = 4'd10;

// Malformed codes
localparam [4:0] KN_MAL_NONE = 5'd0;
localparam [4:0] KN_MAL_L2_TRUNC = 5'd1;
localparam [4:0] KN_MAL_VLAN_DEPTH = 5'd2;
localparam [4:0] KN_MAL_IPV4_TRUNC = 5'd3;
localparam [4:0] KN_MAL_IPV4_VERSION = 5'd4;
localparam [4:0] KN_MAL_IPV4_IHL = 5'd5;
localparam [4:0] KN_MAL_IPV4_CSUM = 5'd6;
localparam [4:0] KN_MAL_IPV4_LEN_LONG = 5'd7;
localparam [4:0] KN_MAL_IPV4_LEN_SHORT = 5'd8;
localparam [4:0] KN_MAL_IPV6_TRUNC = 5'd9;
localparam [4:0] KN_MAL_IPV6_VERSION = 5'd10;
localparam [4:0] KN_MAL_IPV6_LEN_LONG = 5'd11;
localparam [4:0] KN_MAL_IPV6_EXT_DEPTH = 5'd12;
localparam [4:0] KN_MAL_IPV6_EXT_TRUNC = 5'd13;
localparam [4:0] KN_MAL_TCP_TRUNC = 5'd14;
localparam [4:0] KN_MAL_TCP_OFFSET = 5'd15;
localparam [4:0] KN_MAL_UDP_TRUNC = 5'd16;
localparam [4:0] KN_MAL_UDP_LEN = 5'd17;
localparam [4:0] KN_MAL_ICMP_TRUNC = 5'd18;
localparam [4:0] KN_MAL_L4_CSUM = 5'd19;
localparam [4:0] KN_MAL_BEYOND_WINDOW = 5'd20;
localparam [4:0] KN_MAL_BUFFER_ERROR = 5'd21;

// Actions for malformed codes
localparam [1:0] KN_MACT_FLOW = 2'd0;
localparam [1:0] KN_MACT_NO_FLOW = 2'd1;
localparam [1:0] KN_MACT_DROP = 2'd2;
localparam [1:0] KN_MACT_PUNT = 2'd3;

// done dispositions
localparam [2:0] KN_DISP_WRITE = 3'd0;
localparam [2:0] KN_DISP_DISCARD = 3'd1;
localparam [2:0] KN_DISP_INSERT = 3'd2;
localparam [2:0] KN_DISP_DELETE = 3'd3;
localparam [2:0] KN_DISP_RELEARN = 3'd4;

// Partner commands in done
localparam [1:0] KN_PARTNER_NONE = 2'd0;
localparam [1:0] KN_PARTNER_PAIR = 2'd1;
localparam [1:0] KN_PARTNER_UNPAIR = 2'd2;

// Output destinations in a result word
localparam [1:0] KN_DEST_DROP = 2'd0;
localparam [1:0] KN_DEST_MAC = 2'd1;
localparam [1:0] KN_DEST_HOST = 2'd2;

// Meter colors
localparam [1:0] KN_GREEN = 2'd0;
localparam [1:0] KN_YELLOW = 2'd1;
localparam [1:0] KN_RED = 2'd2;
localparam [1:0] KN_REFUSED = 2'd3;

// Thread fault reasons
localparam [3:0] KN_FAULT_NONE = 4'd0;
localparam [3:0] KN_FAULT_WATCHDOG = 4'd1;
localparam [3:0] KN_FAULT_ILLEGAL = 4'd2;
localparam [3:0] KN_FAULT_MISALIGNED = 4'd3;
localparam [3:0] KN_FAULT_ACCESS = 4'd4;
localparam [3:0] KN_FAULT_ECALL = 4'd5;
localparam [3:0] KN_FAULT_EBREAK = 4'd6;
localparam [3:0] KN_FAULT_EMIT = 4'd7;
localparam [3:0] KN_FAULT_PARITY = 4'd8;

// Punt reasons on the host stream (tuser bits 15:8)
localparam [7:0] KN_PUNT_FIRMWARE = 8'h00;
localparam [7:0] KN_PUNT_FAULT = 8'h80;
localparam [7:0] KN_PUNT_MALFORMED = 8'hC0;

// Receive drop reasons
localparam [2:0] KN_DROP_MAC_ERROR = 3'd0;
localparam [2:0] KN_DROP_NO_CELL = 3'd1;
localparam [2:0] KN_DROP_RUNT = 3'd2;
localparam [2:0] KN_DROP_OVERSIZE = 3'd3;
localparam [2:0] KN_DROP_DISABLED = 3'd4;

// Units in error log entries
localparam [3:0] KN_UNIT_RX = 4'd0;
localparam [3:0] KN_UNIT_PBUF = 4'd1;
localparam [3:0] KN_UNIT_FEX = 4'd2;
localparam [3:0] KN_UNIT_DSP = 4'd3;
localparam [3:0] KN_UNIT_FSC = 4'd4;
localparam [3:0] KN_UNIT_FLK = 4'd5;
localparam [3:0] KN_UNIT_ENG = 4'd6;
localparam [3:0] KN_UNIT_MTR = 4'd7;
localparam [3:0] KN_UNIT_FMO = 4'd8;
localparam [3:0] KN_UNIT_ORD = 4'd9;
localparam [3:0] KN_UNIT_TX = 4'd10;
localparam [3:0] KN_UNIT_HIF = 4'd11;
localparam [3:0] KN_UNIT_AGE = 4'd12;

// Error log event codes
localparam [4:0] KN_EV_ECC_CORR = 5'd0;
localparam [4:0] KN_EV_ECC_UNCORR = 5'd1;
localparam [4:0] KN_EV_PARITY = 5'd2;
localparam [4:0] KN_EV_THREAD_FAULT = 5'd3;
localparam [4:0] KN_EV_AXI_RD_ERR = 5'd4;
localparam [4:0] KN_EV_AXI_WR_ERR = 5'd5;
localparam [4:0] KN_EV_TABLE_FULL = 5'd6;
localparam [4:0] KN_EV_PUNT_DROP = 5'd7;
localparam [4:0] KN_EV_TX_ABORT = 5'd8;
localparam [4:0] KN_EV_PAIR_FAILED = 5'd9;
localparam [4:0] KN_EV_POISON_WRITE = 5'd10;

// Age check outcomes
localparam [1:0] KN_AGE_KEPT = 2'd0;
localparam [1:0] KN_AGE_EXPIRED = 2'd1;
localparam [1:0] KN_AGE_SKIPPED = 2'd2;
localparam [1:0] KN_AGE_GONE = 2'd3;
