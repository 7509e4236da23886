// Partner commands
module kn_dsp_partner (
    clk,
    rst_n,
    cfg_seed,
    cfg_bucket_log2,
    in_valid,
    in_fail,
    in_ctx,
    in_seq,
    in_command,
    in_class,
    in_key,
    in_dir,
    in_result0,
    in_edit,
    in_state,
    in_stamp,
    in_marker,
    in_record,
    pending,
    enter_valid,
    enter_head_valid,
    enter_ready,
    enter_ctx,
    enter_seq,
    enter_key,
    enter_hash,
    enter_stamp,
    held_record,
    head_valid,
    head_ctx,
    head_pop,
    b_rd_req,
    b_rd_grant,
    b_rd_addr,
    b_rd_data,
    rel_valid,
    rel_room,
    rel_data,
    insert_fail,
    insert_ready,
    insert_seq,
    insert_hash,
    cnt_pair_failed,
    ev_valid,
    ev_code,
    ev_seq,
    ev_addr,
    ev_syndrome
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"
  `include "kn_key_order.vh"

  localparam integer DEPTH = KN_DSP_PAIR_DEPTH;
  localparam integer COUNT_W = KN_DSP_PAIR_COUNT_W;
  localparam integer CHUNKS = 4;
  localparam integer STRING_W = KN_DSP_ADDR_W + KN_DSP_L4PORT_W;
  localparam integer STATE_W = KN_STATE_WORDS * KN_DSP_WORD_W;
  localparam integer EDIT_W = KN_DSP_EDIT_WORDS * KN_DSP_WORD_W;

  // Held record with the command's own fields
  localparam integer HOLD_REC_LSB = 0;
  localparam integer HOLD_CTX_LSB = KN_DSP_REC_W;
  localparam integer HOLD_SEQ_LSB = HOLD_CTX_LSB + KN_CTX_W;
  localparam integer HOLD_UNPAIR = HOLD_SEQ_LSB + KN_SEQ_W;
  localparam integer HOLD_CLASS_LSB = HOLD_UNPAIR + 1;
  localparam integer HOLD_STATE_LSB = HOLD_CLASS_LSB + KN_AGE_CLASS_W;
  localparam integer HOLD_STAMP_LSB = HOLD_STATE_LSB + STATE_W;
  localparam integer HOLD_MARKER = HOLD_STAMP_LSB + KN_STAMP_W;
  localparam integer HOLD_W = HOLD_MARKER + 1;

  // Per-context command row, read when the partner lookup is answered
  localparam integer ROW_KEY_LSB = 0;
  localparam integer ROW_HASH_LSB = KN_KEY_W;
  localparam integer ROW_STAMP_LSB = ROW_HASH_LSB + KN_HASH_W;
  localparam integer ROW_STATE_LSB = ROW_STAMP_LSB + KN_STAMP_W;
  localparam integer ROW_CLASS_LSB = ROW_STATE_LSB + STATE_W;
  localparam integer ROW_UNPAIR = ROW_CLASS_LSB + KN_AGE_CLASS_W;
  localparam integer ROW_MARKER = ROW_UNPAIR + 1;
  localparam integer ROW_SEQ_LSB = ROW_MARKER + 1;
  localparam integer ROW_W = ROW_SEQ_LSB + KN_SEQ_W;

  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_READ = 2'd1;
  localparam [1:0] P_DATA = 2'd2;
  localparam [1:0] P_PUSH = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [KN_HASH_W-1:0] cfg_seed;
  input wire [KN_DSP_BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  input wire in_valid;
  input wire in_fail;
  input wire [KN_CTX_W-1:0] in_ctx;
  input wire [KN_SEQ_W-1:0] in_seq;
  input wire [1:0] in_command;
  input wire [KN_AGE_CLASS_W-1:0] in_class;
  input wire [KN_KEY_W-1:0] in_key;
  input wire in_dir;
  input wire [KN_DSP_WORD_W-1:0] in_result0;
  input wire [EDIT_W-1:0] in_edit;
  input wire [STATE_W-1:0] in_state;
  input wire [KN_STAMP_W-1:0] in_stamp;
  input wire in_marker;
  input wire [KN_DSP_REC_W-1:0] in_record;
  output wire [COUNT_W-1:0] pending;
  output wire enter_valid;
  output wire enter_head_valid;
  input wire enter_ready;
  output wire [KN_CTX_W-1:0] enter_ctx;
  output wire [KN_SEQ_W-1:0] enter_seq;
  output wire [KN_KEY_W-1:0] enter_key;
  output wire [KN_HASH_W-1:0] enter_hash;
  output wire [KN_STAMP_W-1:0] enter_stamp;
  output wire [KN_DSP_REC_W-1:0] held_record;
  input wire head_valid;
  input wire [KN_CTX_W-1:0] head_ctx;
  output wire head_pop;
  output wire b_rd_req;
  input wire b_rd_grant;
  output wire [KN_CTX_W-1:0] b_rd_addr;
  input wire [KN_DSP_B_W-1:0] b_rd_data;
  output wire rel_valid;
  input wire rel_room;
  output wire [KN_DSP_REL_W-1:0] rel_data;
  input wire insert_fail;
  output wire insert_ready;
  input wire [KN_SEQ_W-1:0] insert_seq;
  input wire [KN_HASH_W-1:0] insert_hash;
  output reg cnt_pair_failed;
  output reg ev_valid;
  output wire [KN_DSP_EV_CODE_W-1:0] ev_code;
  output reg [KN_SEQ_W-1:0] ev_seq;
  output reg [KN_DSP_EV_WORD_W-1:0] ev_addr;
  output wire [KN_DSP_EV_WORD_W-1:0] ev_syndrome;

  genvar chunk;

  // ---------------------------------------------------------------------------
  // Partner key
  // ---------------------------------------------------------------------------

  // Stage 1: addresses and ports of the first output as edited
  wire in_v4 = in_key[KN_KEY_TYPE*8+:2] == KN_KEY_IPV4;
  wire [7:0] in_proto = in_key[KN_KEY_PROTO*8+:8];
  wire in_ports = in_proto == 8'd6 || in_proto == 8'd17;
  wire [KN_DSP_ADDR_W-1:0] key_a = in_key[KN_KEY_ADDR_A*8+:KN_DSP_ADDR_W];
  wire [KN_DSP_ADDR_W-1:0] key_b = in_key[KN_KEY_ADDR_B*8+:KN_DSP_ADDR_W];
  wire [KN_DSP_L4PORT_W-1:0] port_a = byte_swap2(in_key[KN_KEY_PORT_A*8+:KN_DSP_L4PORT_W]);
  wire [KN_DSP_L4PORT_W-1:0] port_b = byte_swap2(in_key[KN_KEY_PORT_B*8+:KN_DSP_L4PORT_W]);
  wire [KN_DSP_ADDR_W-1:0] new_src_addr = in_v4 ?
      {in_edit[0+:KN_DSP_WORD_W], {(KN_DSP_ADDR_W - KN_DSP_WORD_W) {1'b0}}} : in_edit[0+:KN_DSP_ADDR_W];
  wire [KN_DSP_ADDR_W-1:0] new_dst_addr = in_v4 ?
      {in_edit[4*KN_DSP_WORD_W+:KN_DSP_WORD_W], {(KN_DSP_ADDR_W - KN_DSP_WORD_W) {1'b0}}} :
      in_edit[4*KN_DSP_WORD_W+:KN_DSP_ADDR_W];
  wire [KN_DSP_WORD_W-1:0] new_ports = in_edit[8*KN_DSP_WORD_W+:KN_DSP_WORD_W];

  reg s1_valid;
  reg [KN_DSP_ADDR_W-1:0] s1_src_addr;
  reg [KN_DSP_ADDR_W-1:0] s1_dst_addr;
  reg [KN_DSP_L4PORT_W-1:0] s1_src_port;
  reg [KN_DSP_L4PORT_W-1:0] s1_dst_port;
  reg [KN_DSP_WORD_W-1:0] s1_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_src_addr <= in_result0[KN_RES_SRC_ADDR] ? new_src_addr : (in_dir ? key_b : key_a);
      s1_dst_addr <= in_result0[KN_RES_DST_ADDR] ? new_dst_addr : (in_dir ? key_a : key_b);
      s1_src_port <= (in_result0[KN_RES_SRC_PORT] && in_ports) ? new_ports[0+:KN_DSP_L4PORT_W] :
          (in_dir ? port_b : port_a);
      s1_dst_port <= (in_result0[KN_RES_DST_PORT] && in_ports) ? new_ports[16+:KN_DSP_L4PORT_W] :
          (in_dir ? port_a : port_b);
      s1_tail <= in_key[KN_KEY_PROTO*8+:KN_DSP_WORD_W];
    end
  end

  // Stage 2: compare the two 18-byte strings in chunks, with the parser's functions
  wire [STRING_W-1:0] src_string = {byte_swap16(s1_src_addr), s1_src_port};
  wire [STRING_W-1:0] dst_string = {byte_swap16(s1_dst_addr), s1_dst_port};
  wire [CHUNKS-1:0] s1_greater = key_chunk_greater(src_string, dst_string);
  wire [CHUNKS-1:0] s1_equal = key_chunk_equal(src_string, dst_string);

  reg s2_valid;
  reg [KN_DSP_ADDR_W-1:0] s2_src_addr;
  reg [KN_DSP_ADDR_W-1:0] s2_dst_addr;
  reg [KN_DSP_L4PORT_W-1:0] s2_src_port;
  reg [KN_DSP_L4PORT_W-1:0] s2_dst_port;
  reg [KN_DSP_WORD_W-1:0] s2_tail;
  reg [CHUNKS-1:0] s2_greater;
  reg [CHUNKS-1:0] s2_equal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_src_addr <= s1_src_addr;
    s2_dst_addr <= s1_dst_addr;
    s2_src_port <= s1_src_port;
    s2_dst_port <= s1_dst_port;
    s2_tail <= s1_tail;
    s2_greater <= s1_greater;
    s2_equal <= s1_equal;
  end

  // Stage 3: canonical order
  wire swap = key_swap(s2_greater, s2_equal[3:1]);

  reg s3_valid;
  reg [KN_KEY_W-1:0] s3_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    s3_key <= {
      s2_tail,
      byte_swap2(swap ? s2_src_port : s2_dst_port),
      byte_swap2(swap ? s2_dst_port : s2_src_port),
      swap ? s2_src_addr : s2_dst_addr,
      swap ? s2_dst_addr : s2_src_addr
    };
  end

  // Stages 4 and 5: hash
  wire [KN_HASH_W-1:0] s5_hash;
  reg s4_valid;
  reg s5_valid;
  reg [KN_KEY_W-1:0] s4_key;
  reg [KN_KEY_W-1:0] s5_key;

  kn_fex_hash u_hash (
      .clk (clk),
      .key (s3_key),
      .seed(cfg_seed),
      .hash(s5_hash)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    s4_key <= s3_key;
    s5_key <= s4_key;
  end

  // ---------------------------------------------------------------------------
  // Commands waiting for the lock stage
  // ---------------------------------------------------------------------------

  // The held records and the keys move in the same order, so both heads name one command
  wire hold_valid;
  wire key_valid;
  wire [HOLD_W-1:0] hold_head;
  wire [KN_KEY_W+KN_HASH_W-1:0] key_head;
  wire [COUNT_W-1:0] key_count;
  wire hold_in_ready;
  wire key_in_ready;
  wire enter = enter_valid && enter_ready;

  kn_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(DEPTH)
  ) u_hold_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (hold_in_ready),
      .in_data  ({in_marker, in_stamp, in_state, in_class, in_command == KN_PARTNER_UNPAIR, in_seq,
                  in_ctx, in_record}),
      .out_valid(hold_valid),
      .out_ready(enter),
      .out_data (hold_head),
      .count    (pending)
  );

  kn_fifo #(
      .WIDTH(KN_KEY_W + KN_HASH_W),
      .DEPTH(DEPTH)
  ) u_key_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s5_valid),
      .in_ready (key_in_ready),
      .in_data  ({s5_hash, s5_key}),
      .out_valid(key_valid),
      .out_ready(enter),
      .out_data (key_head),
      .count    (key_count)
  );

  assign enter_valid = hold_valid && key_valid;
  assign enter_head_valid = hold_valid;
  assign enter_ctx = hold_head[HOLD_CTX_LSB+:KN_CTX_W];
  assign enter_seq = hold_head[HOLD_SEQ_LSB+:KN_SEQ_W];
  assign enter_key = key_head[KN_KEY_W-1:0];
  assign enter_hash = key_head[KN_KEY_W+:KN_HASH_W];
  assign enter_stamp = hold_head[HOLD_STAMP_LSB+:KN_STAMP_W];
  assign held_record = hold_head[HOLD_REC_LSB+:KN_DSP_REC_W];

  // Keep the command's fields by context until its lookup is answered
  wire row_rd_en;
  wire [ROW_W-1:0] row_data;

  kn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(KN_CTXS)
  ) u_rows (
      .clk    (clk),
      .wr_en  (enter),
      .wr_addr(enter_ctx),
      .wr_data({
        enter_seq,
        hold_head[HOLD_MARKER],
        hold_head[HOLD_UNPAIR],
        hold_head[HOLD_CLASS_LSB+:KN_AGE_CLASS_W],
        hold_head[HOLD_STATE_LSB+:STATE_W],
        enter_stamp,
        enter_hash,
        enter_key
      }),
      .rd_en  (row_rd_en),
      .rd_addr(b_rd_addr),
      .rd_data(row_data)
  );

  // ---------------------------------------------------------------------------
  // Answer and partner retire
  // ---------------------------------------------------------------------------

  reg [1:0] state;
  reg [KN_CTX_W-1:0] ctx;
  reg [KN_DSP_PAY_W-1:0] payload;
  reg failed;
  reg event_slot;

  assign head_pop = state == P_IDLE && head_valid;
  assign b_rd_req = state == P_READ;
  assign b_rd_addr = ctx;
  assign row_rd_en = b_rd_req && b_rd_grant;
  assign rel_valid = state == P_PUSH && rel_room && (!failed || event_slot);
  assign rel_data = {KN_DSP_REL_LOCK, ctx, {KN_DESC_W{1'b0}}, payload};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= P_IDLE;
    end else begin
      case (state)
        P_IDLE:  if (head_pop) state <= P_READ;
        P_READ:  if (b_rd_grant) state <= P_DATA;
        P_DATA:  state <= P_PUSH;
        default: if (rel_valid) state <= P_IDLE;
      endcase
    end
  end

  // Unpack the answer and the command
  wire [KN_LINE_W-1:0] found_line = b_rd_data[KN_LINE_W-1:0];
  wire [KN_STATUS_W-1:0] found_status = b_rd_data[KN_DSP_B_STATUS_LSB+:KN_STATUS_W];
  wire [KN_DSP_ENTRY_W-1:0] found_entry = b_rd_data[KN_DSP_B_ENTRY_LSB+:KN_DSP_ENTRY_W];
  wire [KN_DSP_HW_W-1:0] found_hw = found_line[KN_LINE_HW*8+:KN_DSP_HW_W];
  wire [KN_KEY_W-1:0] row_key = row_data[ROW_KEY_LSB+:KN_KEY_W];
  wire [KN_HASH_W-1:0] row_hash = row_data[ROW_HASH_LSB+:KN_HASH_W];
  wire [KN_STAMP_W-1:0] row_stamp = row_data[ROW_STAMP_LSB+:KN_STAMP_W];
  wire [STATE_W-1:0] row_state = row_data[ROW_STATE_LSB+:STATE_W];
  wire [KN_AGE_CLASS_W-1:0] row_class = row_data[ROW_CLASS_LSB+:KN_AGE_CLASS_W];
  wire row_unpair = row_data[ROW_UNPAIR];
  wire row_marker = row_data[ROW_MARKER];
  wire [KN_SEQ_W-1:0] row_seq = row_data[ROW_SEQ_LSB+:KN_SEQ_W];

  wire found = found_status == KN_ST_HIT;
  wire poisoned = found_status == KN_ST_POISONED;
  wire missing = found_status == KN_ST_NOT_FOUND;
  wire aliased = found_status == KN_ST_ALIAS;
  wire has_line = found || poisoned;
  wire found_reply = found_hw[KN_HW_REPLY];
  wire [KN_AGE_CLASS_W-1:0] found_class = found_hw[KN_HW_CLASS_LSB+:KN_AGE_CLASS_W];

  // Partner line: key, valid and reply marker with the partner class, stamp, state words
  reg [KN_DSP_HW_W-1:0] pair_hw;

  always @(*) begin
    pair_hw = {KN_DSP_HW_W{1'b0}};
    pair_hw[KN_HW_VALID] = 1'b1;
    pair_hw[KN_HW_REPLY] = 1'b1;
    pair_hw[KN_HW_CLASS_LSB+:KN_AGE_CLASS_W] = row_class;
  end

  wire [KN_LINE_W-1:0] pair_line = {row_state, row_stamp, {KN_DSP_HW_PAD_W{1'b0}}, pair_hw, row_key};

  // The line a discard leaves: the answered line with the new stamp, or the key alone
  wire [KN_LINE_W-1:0] kept_line = {
    found_line[KN_LINE_W-1:KN_LINE_STATE*8], row_stamp, {KN_DSP_HW_PAD_W{1'b0}}, found_hw, row_key
  };
  wire [KN_LINE_W-1:0] alias_line = {found_line[KN_LINE_W-1:KN_LINE_HW*8], row_key};
  wire [KN_LINE_W-1:0] empty_line = {
    {(STATE_W) {1'b0}}, row_stamp, {(KN_DSP_HW_PAD_W + KN_DSP_HW_W) {1'b0}}, row_key
  };

  // Choose the retire that the command makes
  reg [2:0] disp;
  reg [1:0] mode;
  reg [KN_LINE_W-1:0] line;
  reg [KN_AGE_CLASS_W-1:0] age_class;
  reg [KN_STAMP_W-1:0] stamp;
  reg fail;

  always @(*) begin
    disp = KN_DISP_DISCARD;
    mode = has_line ? KN_DSP_MODE_DIRECT : KN_DSP_MODE_RELOOKUP;
    line = has_line ? kept_line : (aliased ? alias_line : empty_line);
    age_class = has_line || aliased ? found_class : {KN_AGE_CLASS_W{1'b0}};
    stamp = aliased ? found_line[KN_LINE_STAMP*8+:KN_STAMP_W] : row_stamp;
    fail = 1'b0;
    if (!row_unpair) begin
      if (missing) begin
        disp = KN_DISP_INSERT;
        mode = KN_DSP_MODE_INSERT;
        line = pair_line;
        age_class = row_class;
      end else if (poisoned) begin
        disp = KN_DISP_RELEARN;
        line = pair_line;
        age_class = row_class;
      end else if (found && found_reply) begin
        disp = KN_DISP_WRITE;
        line = pair_line;
        age_class = row_class;
      end else begin
        fail = 1'b1;
      end
    end else if (has_line && found_reply != row_marker) begin
      disp = KN_DISP_DELETE;
      mode = KN_DSP_MODE_RELOOKUP;
    end
  end

  // A poisoned entry stays poisoned unless it is relearned
  wire [KN_STATUS_W-1:0] hand_status = (poisoned && disp != KN_DISP_RELEARN) ? KN_ST_POISONED : KN_ST_HIT;

  always @(posedge clk) begin
    if (head_pop) begin
      ctx <= head_ctx;
    end
    if (state == P_DATA) begin
      payload <= {
        1'b0,
        1'b1,
        row_seq,
        has_line || aliased ? found_entry : {KN_DSP_ENTRY_W{1'b0}},
        hand_status,
        mode,
        1'b0,
        disp,
        age_class,
        stamp,
        row_hash,
        line
      };
      failed <= fail;
    end
  end

  // ---------------------------------------------------------------------------
  // Failed pairs
  // ---------------------------------------------------------------------------

  // Retire failures cannot wait, a failed insert is released only while no other waits, and
  // the answer stage holds its retire until the log port is free
  reg retire_pending;
  reg [KN_SEQ_W-1:0] retire_seq;
  reg insert_pending;
  reg [KN_SEQ_W-1:0] insert_seq_q;
  reg [KN_BUCKET_LOG2_MAX-1:0] insert_bucket;

  wire [KN_BUCKET_LOG2_MAX-1:0] bucket_mask;

  generate
    for (chunk = 0; chunk < KN_BUCKET_LOG2_MAX; chunk = chunk + 1) begin : g_mask
      assign bucket_mask[chunk] = chunk < cfg_bucket_log2;
    end
  endgenerate

  always @(*) begin
    event_slot = !retire_pending && !insert_pending;
  end

  assign insert_ready = !insert_pending;

  wire send_retire = retire_pending;
  wire send_insert = !retire_pending && insert_pending;
  wire send_answer = rel_valid && failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_pending <= 1'b0;
      insert_pending <= 1'b0;
      ev_valid <= 1'b0;
      cnt_pair_failed <= 1'b0;
    end else begin
      retire_pending <= in_fail;
      insert_pending <= insert_fail || (insert_pending && !send_insert);
      ev_valid <= send_retire || send_insert || send_answer;
      cnt_pair_failed <= send_retire || send_insert || send_answer;
    end
  end

  always @(posedge clk) begin
    if (in_fail) begin
      retire_seq <= in_seq;
    end
    if (insert_fail) begin
      insert_seq_q <= insert_seq;
      insert_bucket <= insert_hash[KN_BUCKET_LOG2_MAX-1:0] & bucket_mask;
    end
    if (send_retire) begin
      ev_seq  <= retire_seq;
      ev_addr <= {KN_DSP_EV_WORD_W{1'b0}};
    end else if (send_insert) begin
      ev_seq  <= insert_seq_q;
      ev_addr <= {{(KN_DSP_EV_WORD_W - KN_BUCKET_LOG2_MAX) {1'b0}}, insert_bucket};
    end else if (send_answer) begin
      ev_seq  <= payload[KN_DSP_PAY_SEQ_LSB+:KN_SEQ_W];
      ev_addr <= {
        {(KN_DSP_EV_WORD_W - KN_BUCKET_LOG2_MAX) {1'b0}},
        payload[KN_DSP_PAY_HASH_LSB+:KN_BUCKET_LOG2_MAX] & bucket_mask
      };
    end
  end

  assign ev_code = KN_EV_PAIR_FAILED;
  assign ev_syndrome = {KN_DSP_EV_WORD_W{1'b0}};

  wire unused = ^{
    hold_in_ready,
    key_in_ready,
    key_count,
    insert_hash[KN_HASH_W-1:KN_BUCKET_LOG2_MAX],
    s2_equal[0],
    found_line[KN_KEY_W-1:0]
  };

endmodule
