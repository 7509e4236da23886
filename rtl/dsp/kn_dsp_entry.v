// Dispatcher entry from the parser
module kn_dsp_entry (
    clk,
    rst_n,
    active,
    cfg_mal_action,
    cfg_auto_insert,
    fex_dsp_valid,
    fex_dsp_ready,
    fex_dsp_ctx,
    fex_dsp_desc,
    fex_dsp_fields,
    fex_dsp_key,
    fex_dsp_hash,
    fex_dsp_reissue,
    owner,
    entry_take,
    in_owner,
    in_no_flow,
    in_ended,
    entry_valid,
    entry_ctx,
    entry_desc,
    entry_hdr_info,
    entry_punt_reason,
    entry_payload,
    a_rd_en,
    a_wr_en,
    a_wr_data,
    c_rd_en,
    c_wr_en,
    c_wr_data,
    d_rd_en,
    d_wr_en,
    d_wr_data,
    pair_claim,
    lock_valid,
    lock_ready,
    ready_valid,
    ready_grant,
    drop_valid,
    drop_taken,
    entry_ended
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire [2*KN_MAL_CODES-1:0] cfg_mal_action;
  input wire cfg_auto_insert;
  input wire fex_dsp_valid;
  output wire fex_dsp_ready;
  input wire [KN_CTX_W-1:0] fex_dsp_ctx;
  input wire [KN_DESC_W-1:0] fex_dsp_desc;
  input wire [KN_DATA_W-1:0] fex_dsp_fields;
  input wire [KN_KEY_W-1:0] fex_dsp_key;
  input wire [KN_HASH_W-1:0] fex_dsp_hash;
  input wire fex_dsp_reissue;
  input wire [KN_CTXS-1:0] owner;
  output wire entry_take;
  output wire in_owner;
  output wire in_no_flow;
  output wire in_ended;
  output reg entry_valid;
  output reg [KN_CTX_W-1:0] entry_ctx;
  output reg [KN_DESC_W-1:0] entry_desc;
  output reg [KN_DSP_WORD_W-1:0] entry_hdr_info;
  output reg [KN_DSP_PUNT_W-1:0] entry_punt_reason;
  output reg [KN_DSP_PAY_W-1:0] entry_payload;
  input wire a_rd_en;
  output wire a_wr_en;
  output reg [KN_DSP_A_W-1:0] a_wr_data;
  input wire c_rd_en;
  output wire c_wr_en;
  output reg [KN_DSP_C_W-1:0] c_wr_data;
  input wire d_rd_en;
  output wire d_wr_en;
  output reg [KN_DSP_D_W-1:0] d_wr_data;
  input wire pair_claim;
  output wire lock_valid;
  input wire lock_ready;
  output wire ready_valid;
  input wire ready_grant;
  output wire drop_valid;
  input wire drop_taken;
  output wire entry_ended;

  localparam integer ACT_W = 2;
  localparam integer MAL_ACTION_W = 2;
  localparam integer KEY_TYPE_W = 2;
  localparam integer FLAGS_W = 8;
  localparam integer PROTO_W = 8;
  localparam [PROTO_W-1:0] PROTO_TCP = 8'd6;
  localparam integer FLAG_SYN = 1;
  localparam integer FLAG_ACK = 4;

  localparam [ACT_W-1:0] ACT_LOCK = 2'd0;
  localparam [ACT_W-1:0] ACT_READY = 2'd1;
  localparam [ACT_W-1:0] ACT_RECORD = 2'd2;

  reg [ACT_W-1:0] entry_action;
  reg entry_need_a;
  reg entry_write_a;
  reg entry_need_c;
  reg entry_need_d;
  wire entry_done;

  wire [KN_DSP_WORD_W-1:0] in_word0 = fex_dsp_fields[KN_DSP_WORD_W-1:0];
  wire [KN_DSP_WORD_W-1:0] in_word5 = fex_dsp_fields[KN_BW_L4*KN_DSP_WORD_W+:KN_DSP_WORD_W];
  wire [KN_MAL_W-1:0] in_code = in_word0[KN_INFO_MAL_LSB+:KN_MAL_W];
  wire [MAL_ACTION_W-1:0] in_action = in_code == KN_MAL_NONE ? KN_MACT_FLOW :
      cfg_mal_action[in_code*MAL_ACTION_W+:MAL_ACTION_W];
  wire [KEY_TYPE_W-1:0] in_key_type = in_word0[KN_INFO_KEY_TYPE_LSB+:KEY_TYPE_W];
  wire [PROTO_W-1:0] in_proto = in_word5[KN_L4W_PROTO_LSB+:PROTO_W];
  wire [FLAGS_W-1:0] in_flags = in_word5[KN_L4W_FLAGS_LSB+:FLAGS_W];

  // Tell a SYN by its protocol and flags, because the class is the program's choice. The flags
  // are zero unless the TCP header passed.
  wire in_syn = cfg_auto_insert && (in_proto == PROTO_TCP) && in_flags[FLAG_SYN] && !in_flags[FLAG_ACK];
  assign in_owner = fex_dsp_reissue && owner[fex_dsp_ctx];
  assign in_ended = !in_owner && (in_action == KN_MACT_DROP || in_action == KN_MACT_PUNT);
  assign in_no_flow = !in_owner && !in_ended && (in_key_type == KN_KEY_NONE ||
                    in_action == KN_MACT_NO_FLOW || fex_dsp_reissue);

  assign fex_dsp_ready = active && !entry_valid;
  assign entry_take = fex_dsp_valid && fex_dsp_ready;

  wire [KN_STAMP_W-1:0] in_stamp = {
    {(KN_STAMP_W - KN_DSP_STAMP_BITS) {1'b0}},
    fex_dsp_desc[KN_DESC_TS_LSB+KN_STAMP_SHIFT+:KN_DSP_STAMP_BITS]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= 1'b0;
      entry_need_a  <= 1'b0;
      entry_write_a <= 1'b0;
      entry_need_c  <= 1'b0;
      entry_need_d  <= 1'b0;
    end else begin
      if (entry_take) begin
        entry_valid   <= 1'b1;
        entry_need_a  <= !in_ended;
        entry_write_a <= !in_ended;
        entry_need_c  <= !in_ended && !in_owner;
        entry_need_d  <= !in_ended && !in_owner && !in_no_flow;
      end else begin
        if (entry_valid && !a_rd_en) entry_need_a <= 1'b0;

        // Form the copy's next state differently from entry_need_a's, because synthesis merges
        // two flops with the same inputs and the copy would be lost
        entry_write_a <= entry_need_a && entry_valid && a_rd_en;
        if (c_wr_en) entry_need_c <= 1'b0;
        if (d_wr_en) entry_need_d <= 1'b0;
        if (entry_done) entry_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (entry_take) begin
      entry_ctx <= fex_dsp_ctx;
      entry_desc <= fex_dsp_desc;
      entry_action <= in_ended ? ACT_RECORD : ((in_owner || in_no_flow) ? ACT_READY : ACT_LOCK);
      entry_hdr_info <= {in_word0[27:21], 1'b0, in_word5[31:16], in_word5[7:0]};
      entry_punt_reason <= in_action == KN_MACT_PUNT ?
          (KN_PUNT_MALFORMED | {{(KN_DSP_PUNT_W - KN_MAL_W) {1'b0}}, in_code}) : {KN_DSP_PUNT_W{1'b0}};
      entry_payload <= {
        1'b0,
        1'b0,
        fex_dsp_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W],
        {KN_DSP_ENTRY_W{1'b0}},
        {KN_STATUS_W{1'b0}},
        {KN_DSP_MODE_W{1'b0}},
        in_syn,
        {KN_DSP_DISP_W{1'b0}},
        {KN_AGE_CLASS_W{1'b0}},
        in_stamp,
        fex_dsp_hash,
        {(KN_LINE_W - KN_KEY_W) {1'b0}},
        fex_dsp_key
      };
      a_wr_data <= {fex_dsp_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W], fex_dsp_key, fex_dsp_fields};
      c_wr_data <= {fex_dsp_desc, fex_dsp_hash, fex_dsp_key};
      d_wr_data <= {
        1'b0, fex_dsp_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W], in_syn, in_stamp, fex_dsp_hash, fex_dsp_key
      };
    end
  end

  // Write each array when its port is free. The fields array's enable drives seven macro pins
  // inside a kept RAM module, which ABC takes for one light load, so it reads a register of its
  // own (entry_write_a, equal to entry_need_a) and no other logic can share its gate.
  assign a_wr_en = entry_valid && entry_write_a && !a_rd_en;
  assign c_wr_en = entry_valid && entry_need_c && !c_rd_en;
  assign d_wr_en = entry_valid && entry_need_d && !d_rd_en && !pair_claim;
  wire entry_written = (!entry_need_a || !a_rd_en) && (!entry_need_c || c_wr_en) &&
                       (!entry_need_d || d_wr_en);

  // Hand the packet on to the lock stage, the ready list or the record port
  assign lock_valid = entry_valid && entry_action == ACT_LOCK && entry_written;
  assign ready_valid = entry_valid && entry_action == ACT_READY && entry_written;
  assign drop_valid = entry_valid && entry_action == ACT_RECORD;
  assign entry_done = (lock_valid && lock_ready) || (ready_valid && ready_grant) || (drop_valid && drop_taken);
  assign entry_ended = drop_valid && drop_taken;


  wire unused = ^{in_word0, in_flags};

endmodule
