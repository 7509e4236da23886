// Kalocsa-NPU field layouts

// Stream tuser
localparam integer KN_TU_PORT_LSB = 0;
localparam integer KN_TU_ERROR = 4;
localparam integer KN_TU_REASON_LSB = 8;
localparam integer KN_TU_REASON_W = 8;
localparam integer KN_TU_TS_LSB = 16;

// Receive descriptor
localparam integer KN_DESC_HEAD_LSB = 0;
localparam integer KN_DESC_LEN_LSB = KN_DESC_HEAD_LSB + 11;
localparam integer KN_DESC_PORT_LSB = KN_DESC_LEN_LSB + 14;
localparam integer KN_DESC_TS_LSB = KN_DESC_PORT_LSB + 4;
localparam integer KN_DESC_SEQ_LSB = KN_DESC_TS_LSB + 48;
localparam integer KN_DESC_SUM_LSB = KN_DESC_SEQ_LSB + 9;
localparam integer KN_DESC_HOST = KN_DESC_SUM_LSB + 16;
localparam integer KN_DESC_W = KN_DESC_HOST + 1;

// Bank words, dispatch view
localparam integer KN_BW_INFO = 0;
localparam integer KN_BW_LEN = 1;
localparam integer KN_BW_TS_LO = 2;
localparam integer KN_BW_TS_HI = 3;
localparam integer KN_BW_L3 = 4;
localparam integer KN_BW_L4 = 5;
localparam integer KN_BW_PORTS = 6;
localparam integer KN_BW_TCP_SEQ = 7;
localparam integer KN_BW_SRC_ADDR = 8;
localparam integer KN_BW_DST_ADDR = 12;
localparam integer KN_BW_KEY = 16;
localparam integer KN_BW_HW = 26;
localparam integer KN_BW_STATE = 28;
localparam integer KN_STATE_WORDS = 4;

// Bank words, retire view
localparam integer KN_BW_NEW_SRC_ADDR = 8;
localparam integer KN_BW_NEW_DST_ADDR = 12;
localparam integer KN_BW_NEW_PORTS = 16;
localparam integer KN_BW_VLAN_PUSH = 17;
localparam integer KN_BW_NEW_DST_MAC = 18;
localparam integer KN_BW_NEW_SRC_MAC = 20;

// Info word (bank word 0)
localparam integer KN_INFO_STATUS_LSB = 0;
localparam integer KN_INFO_CLASS_LSB = 4;
localparam integer KN_INFO_MAL_LSB = 8;
localparam integer KN_INFO_PORT_LSB = 16;
localparam integer KN_INFO_DIR = 20;
localparam integer KN_INFO_KEY_TYPE_LSB = 21;
localparam integer KN_INFO_VLANS_LSB = 24;
localparam integer KN_INFO_IPV4_OPTIONS = 26;
localparam integer KN_INFO_FRAGMENT = 27;
localparam integer KN_INFO_REISSUED = 28;

// Length word (bank word 1)
localparam integer KN_LENW_LEN_LSB = 0;
localparam integer KN_LENW_ETYPE_LSB = 16;

// Timestamp high word (bank word 3)
localparam integer KN_TSW_OUTER_TCI_LSB = 16;

// L3 word (bank word 4)
localparam integer KN_L3W_INNER_TCI_LSB = 0;
localparam integer KN_L3W_TTL_LSB = 16;
localparam integer KN_L3W_TOS_LSB = 24;

// L4 word (bank word 5)
localparam integer KN_L4W_PROTO_LSB = 0;
localparam integer KN_L4W_FLAGS_LSB = 8;
localparam integer KN_L4W_L3_OFF_LSB = 16;
localparam integer KN_L4W_L4_OFF_LSB = 24;

// Ports word (bank word 6)
localparam integer KN_PORTW_SRC_LSB = 0;
localparam integer KN_PORTW_DST_LSB = 16;

// Flow key bytes
localparam integer KN_KEY_ADDR_A = 0;
localparam integer KN_KEY_ADDR_B = 16;
localparam integer KN_KEY_PORT_A = 32;
localparam integer KN_KEY_PORT_B = 34;
localparam integer KN_KEY_PROTO = 36;
localparam integer KN_KEY_TYPE = 37;

// Entry line bytes
localparam integer KN_LINE_KEY = 0;
localparam integer KN_LINE_HW = 40;
localparam integer KN_LINE_STAMP = 44;
localparam integer KN_LINE_STATE = 48;

// Hardware word bits (entry byte 40)
localparam integer KN_HW_VALID = 0;
localparam integer KN_HW_POISON = 1;
localparam integer KN_HW_CLASS_LSB = 2;
localparam integer KN_HW_REPLY = 5;

// Bucket slot bits (8 bytes per slot)
localparam integer KN_SLOT_SIG_LSB = 0;
localparam integer KN_SLOT_VALID = 32;
localparam integer KN_SLOT_POISON = 33;
localparam integer KN_SLOT_W = 64;

// Flow hash bits
localparam integer KN_HASH_SET_LSB = 0;
localparam integer KN_HASH_TAG_LSB = 9;
localparam integer KN_HASH_SIG_LSB = 32;

// Result word
localparam integer KN_RES_DEST_LSB = 0;
localparam integer KN_RES_REASON_LSB = 2;
localparam integer KN_RES_REASON_W = 6;
localparam integer KN_RES_DST_MAC = 8;
localparam integer KN_RES_SRC_MAC = 9;
localparam integer KN_RES_SRC_ADDR = 10;
localparam integer KN_RES_DST_ADDR = 11;
localparam integer KN_RES_SRC_PORT = 12;
localparam integer KN_RES_DST_PORT = 13;
localparam integer KN_RES_TTL_DEC = 14;
localparam integer KN_RES_DSCP = 15;
localparam integer KN_RES_DSCP_LSB = 16;
localparam integer KN_RES_VLAN_PUSH = 22;
localparam integer KN_RES_VLAN_POP = 23;

// done operand
localparam integer KN_DONE_DISP_LSB = 0;
localparam integer KN_DONE_CLASS_LSB = 4;
localparam integer KN_DONE_PARTNER_LSB = 8;
localparam integer KN_DONE_PARTNER_CLASS_LSB = 12;
localparam integer KN_BANK_ENTRY_WORD = 26;
localparam integer KN_BANK_ENTRY_LSB = 8;

// meter operand rs2
localparam integer KN_MTRQ_BYTES_LSB = 0;
localparam integer KN_MTRQ_COLOR_LSB = 16;

// custom-0 encodings (opcode 0001011, R-type, funct7 zero)
localparam [6:0] KN_OP_CUSTOM0 = 7'b0001011;
localparam [2:0] KN_F3_DONE = 3'b000;
localparam [2:0] KN_F3_METER = 3'b001;
localparam [2:0] KN_F3_EMIT = 3'b010;

// Thread address map (byte addresses)
localparam [31:0] KN_DMEM_BASE = 32'h0000_0000;
localparam [31:0] KN_DMEM_BYTES = 32'h0000_0800;
localparam [31:0] KN_BANK_BASE = 32'h0000_1000;
localparam [31:0] KN_BANK_BYTES = 32'h0000_0080;
