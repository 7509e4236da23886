// Back-end layouts

// Header info word of a retire record
localparam integer KN_HI_PROTO_LSB = 0;
localparam integer KN_HI_L3_LSB = 8;
localparam integer KN_HI_L4_LSB = 16;
localparam integer KN_HI_KEY_TYPE_LSB = 25;
localparam integer KN_HI_VLANS_LSB = 28;
localparam integer KN_HI_IPV4_OPTIONS = 30;
localparam integer KN_HI_FRAGMENT = 31;

// Length change applied by the realigner
localparam [1:0] KN_SHIFT_NONE = 2'd0;
localparam [1:0] KN_SHIFT_INSERT = 2'd1;
localparam [1:0] KN_SHIFT_REMOVE = 2'd2;

// Job from the editor to transmit
localparam integer KN_JOB_SEND = 0;
localparam integer KN_JOB_FREE = 1;
localparam integer KN_JOB_HOST = 2;
localparam integer KN_JOB_TUSER_LSB = 3;
localparam integer KN_JOB_LEN_LSB = KN_JOB_TUSER_LSB + 64;
localparam integer KN_JOB_HEAD_LSB = KN_JOB_LEN_LSB + 14;
localparam integer KN_JOB_NEXT_LSB = KN_JOB_HEAD_LSB + 11;
localparam integer KN_JOB_CELLS_LSB = KN_JOB_NEXT_LSB + 11;
localparam integer KN_JOB_UNCORR_LSB = KN_JOB_CELLS_LSB + 8;
localparam integer KN_JOB_SEQ_LSB = KN_JOB_UNCORR_LSB + 2;
localparam integer KN_JOB_SIDE_W = KN_JOB_SEQ_LSB + KN_SEQ_W;
