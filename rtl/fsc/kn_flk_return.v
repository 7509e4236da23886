// Flow lookup return pipeline
module kn_flk_return #(
    parameter ENTRY_W    = 22,
    parameter HW_LSB     = 320,
    parameter WB_INDEX_W = 6,
    parameter CLAIM_W    = 2
) (
    clk,
    rst_n,
    cfg_auto_insert,
    bucket_mask,
    ctx_write,
    ctx_write_id,
    ctx_write_miss,
    ctx_write_syn,
    r0_take,
    r0_ctx,
    r0_bucket,
    r0_data,
    r0_error,
    r0_poison,
    r0_addr,
    ctx_row,
    poison_row,
    r1_valid,
    r1_age_entry,
    r1_age_index,
    patch_addr,
    patch_valid,
    patch_word,
    patch_flags,
    patch_flag_byte,
    row_bucket_out,
    claim_patch_valid,
    claim_patch_sig,
    claimed_mask,
    claims_free,
    claims_open,
    held_mask,
    wb_free,
    fix_pending,
    age_answer_write,
    age_answer_data,
    r2_valid_q,
    r2_ctx_q,
    r2_error_q,
    r2_flagged_q,
    r2_line_q,
    r2_hash_q,
    r2_bucket_index_q,
    r2_seq_q,
    r2_addr_q,
    r2_found,
    r2_insert,
    r2_auto_insert,
    r2_claim,
    r2_overwrite,
    r2_full,
    claim_slot,
    r2_current_entry,
    r2_claim_entry,
    r2_bucket_push,
    poison_end,
    poison_line_push,
    entry_push,
    entry_push_data,
    fill_push,
    fill_push_data,
    ins_push,
    ins_push_data,
    lookup_end
);
  `include "kn_defs.vh"

  localparam ADDR_W = KN_DRAM_ADDR_W - 6;
  localparam POISON_ROOM = 3;
  localparam BUCKET_W = KN_BUCKET_LOG2_MAX;
  localparam ROW_W = KN_HASH_W + KN_LINE_W;
  localparam CTX_ROW_W = KN_SEQ_W + ROW_W;
  localparam FILL_W = KN_CTX_W + KN_STATUS_W + ENTRY_W + KN_HASH_W + KN_LINE_W;
  localparam INS_W = KN_CTX_W + 1 + ENTRY_W;
  localparam ID_W = KN_CTX_W + 1;
  localparam IDS = KN_CTXS + 2;
  localparam [ID_W-1:0] POISON_ID = KN_CTXS[ID_W-1:0];
  localparam AGES = 8;
  localparam AGE_W = 3;
  localparam [ID_W-1:0] AGE_ID_BASE = KN_CTXS[ID_W-1:0] + AGES[ID_W-1:0];
  localparam AGE_ANSWER_W = KN_LINE_W + 1;
  localparam ENTRY_REQ_W = ID_W + ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_auto_insert;
  input wire [BUCKET_W-1:0] bucket_mask;
  input wire ctx_write;
  input wire [ID_W-1:0] ctx_write_id;
  input wire ctx_write_miss;
  input wire ctx_write_syn;
  input wire r0_take;
  input wire [ID_W-1:0] r0_ctx;
  input wire r0_bucket;
  input wire [KN_LINE_W-1:0] r0_data;
  input wire r0_error;
  input wire r0_poison;
  input wire [ADDR_W-1:0] r0_addr;
  input wire [CTX_ROW_W-1:0] ctx_row;
  input wire [ROW_W-1:0] poison_row;
  output wire r1_valid;
  output wire [AGE_W-1:0] r1_age_entry;
  input wire [ENTRY_W-1:0] r1_age_index;
  output wire [ADDR_W-1:0] patch_addr;
  input wire [7:0] patch_valid;
  input wire [8*64-1:0] patch_word;
  input wire [7:0] patch_flags;
  input wire [8*8-1:0] patch_flag_byte;
  output wire [BUCKET_W-1:0] row_bucket_out;
  input wire [7:0] claim_patch_valid;
  input wire [8*KN_SIG_W-1:0] claim_patch_sig;
  input wire [7:0] claimed_mask;
  input wire [CLAIM_W:0] claims_free;
  input wire [CLAIM_W:0] claims_open;
  input wire [7:0] held_mask;
  input wire [WB_INDEX_W:0] wb_free;
  input wire fix_pending;
  output wire age_answer_write;
  output wire [AGE_ANSWER_W-1:0] age_answer_data;
  output reg r2_valid_q;
  output reg [ID_W-1:0] r2_ctx_q;
  output reg r2_error_q;
  output reg r2_flagged_q;
  output reg [KN_LINE_W-1:0] r2_line_q;
  output reg [KN_HASH_W-1:0] r2_hash_q;
  output reg [BUCKET_W-1:0] r2_bucket_index_q;
  output reg [KN_SEQ_W-1:0] r2_seq_q;
  output reg [ADDR_W-1:0] r2_addr_q;
  output wire r2_found;
  output wire r2_insert;
  output wire r2_auto_insert;
  output wire r2_claim;
  output wire r2_overwrite;
  output wire r2_full;
  output reg [2:0] claim_slot;
  output wire [ENTRY_W-1:0] r2_current_entry;
  output wire [ENTRY_W-1:0] r2_claim_entry;
  output wire r2_bucket_push;
  output wire poison_end;
  output wire poison_line_push;
  output wire entry_push;
  output wire [ENTRY_REQ_W-1:0] entry_push_data;
  output wire fill_push;
  output wire [FILL_W-1:0] fill_push_data;
  output wire ins_push;
  output wire [INS_W-1:0] ins_push_data;
  output wire lookup_end;
  integer index_2;
  integer index_3;
  integer index_4;

  wire unused = |r1_age_index[ENTRY_W-1:BUCKET_W];

  // Per-context lookup state
  reg [IDS-1:0] ctx_syn_q;
  reg [IDS-1:0] ctx_insert_q;
  reg [IDS-1:0] ctx_retire_q;
  reg [IDS-1:0] ctx_auto_q;
  reg [7:0] ctx_match_q[0:IDS-1];
  reg [2:0] ctx_slot_q[0:IDS-1];
  reg [7:0] ctx_flagged_q[0:IDS-1];

  // Final return stage
  reg r2_bucket_q;
  reg [7:0] r2_match_q;
  reg [7:0] r2_free_q;
  reg r2_key_match_q;
  reg r2_poison_q;
  reg [7:0] r2_slot_flagged_q;
  reg [KN_LINE_W-1:0] r2_data_q;
  reg [2:0] r2_next_slot_after;
  wire r2_reread;
  wire r2_poison_id = r2_ctx_q == POISON_ID;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_syn_q    <= {IDS{1'b0}};
      ctx_insert_q <= {IDS{1'b0}};
      ctx_retire_q <= {IDS{1'b0}};
      ctx_auto_q   <= {IDS{1'b0}};
    end else begin
      if (ctx_write) begin
        ctx_syn_q[ctx_write_id]    <= ctx_write_syn;
        ctx_insert_q[ctx_write_id] <= 1'b0;
        ctx_retire_q[ctx_write_id] <= !ctx_write_miss;
        ctx_auto_q[ctx_write_id]   <= 1'b0;
      end
      if (r2_reread) begin
        ctx_insert_q[r2_ctx_q] <= 1'b1;
        ctx_auto_q[r2_ctx_q]   <= !r2_insert;
      end
    end
  end

  // Return stage 1: context row read
  reg r1_valid_q;
  reg [ID_W-1:0] r1_ctx_q;
  reg r1_poison_id_q;
  reg r1_age_q;
  reg [AGE_W-1:0] r1_age_entry_q;
  assign r1_age_entry = r1_age_entry_q;
  assign r1_valid = r1_valid_q;
  reg r1_bucket_q;
  reg [KN_LINE_W-1:0] r1_data_q;
  reg r1_error_q;
  reg r1_poison_q;
  reg [ADDR_W-1:0] r1_addr_q;
  wire r0_poison_id = r0_ctx == POISON_ID;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r0_take;
    end
  end

  always @(posedge clk) begin
    if (r0_take) begin
      r1_ctx_q    <= r0_ctx;
      r1_poison_id_q <= r0_poison_id;
      r1_age_q       <= r0_ctx >= AGE_ID_BASE;
      r1_age_entry_q <= r0_ctx[AGE_W-1:0];
      r1_bucket_q <= r0_bucket;
      r1_data_q   <= r0_data;
      r1_error_q  <= r0_error;
      r1_poison_q <= r0_poison;
      r1_addr_q   <= r0_addr;
    end
  end

  // Return stage 2: patch the bucket, compare signatures or the key
  wire [KN_HASH_W-1:0] age_row_hash = {{(KN_HASH_W - BUCKET_W) {1'b0}}, r1_age_index[BUCKET_W-1:0]};
  wire [ROW_W-1:0] row_data = r1_poison_id_q ? poison_row :
      (r1_age_q ? {age_row_hash, {KN_LINE_W{1'b0}}} : ctx_row[ROW_W-1:0]);
  wire [KN_SEQ_W-1:0] row_seq = r1_poison_id_q || r1_age_q ? {KN_SEQ_W{1'b0}} : ctx_row[ROW_W+:KN_SEQ_W];
  wire [KN_HASH_W-1:0] row_hash = row_data[KN_LINE_W+:KN_HASH_W];
  wire [KN_LINE_W-1:0] row_line = row_data[KN_LINE_W-1:0];
  wire [BUCKET_W-1:0] row_bucket = row_hash[BUCKET_W-1:0] & bucket_mask;
  assign row_bucket_out = row_bucket;
  wire [KN_SIG_W-1:0] row_sig = row_hash[KN_HASH_SIG_LSB+:KN_SIG_W];
  reg [8*64-1:0] bucket_words;
  reg [7:0] slot_valid;
  reg [7:0] slot_flagged;
  reg [7:0] sig_match;
  assign patch_addr = r1_addr_q;

  always @(*) begin
    for (index_2 = 0; index_2 < 8; index_2 = index_2 + 1) begin
      bucket_words[index_2*64+:64] = patch_valid[index_2] ? patch_word[index_2*64+:64] :
          r1_data_q[index_2*64+:64];
      if (patch_flags[index_2]) begin
        bucket_words[index_2*64+KN_SLOT_VALID+:8] = patch_flag_byte[index_2*8+:8];
      end
    end

    // A claimed slot counts as valid until its own slot write is queued
    if (r1_age_q || !ctx_insert_q[r1_ctx_q]) begin
      for (index_2 = 0; index_2 < 8; index_2 = index_2 + 1) begin
        if (claim_patch_valid[index_2]) begin
          bucket_words[index_2*64+:64] = {30'd0, 1'b0, 1'b1, claim_patch_sig[index_2*KN_SIG_W+:KN_SIG_W]};
        end
      end
    end
    for (index_2 = 0; index_2 < 8; index_2 = index_2 + 1) begin
      slot_valid[index_2] = bucket_words[index_2*64+KN_SLOT_VALID];
      slot_flagged[index_2] = bucket_words[index_2*64+KN_SLOT_POISON];
      sig_match[index_2] = slot_valid[index_2] &&
          bucket_words[index_2*64+KN_SLOT_SIG_LSB+:KN_SIG_W] == row_sig;
    end
  end

  wire key_match = r1_data_q[KN_KEY_W-1:0] == row_line[KN_KEY_W-1:0] &&
      r1_data_q[HW_LSB+KN_HW_VALID];
  // A poison flag in the slot means the entry line in DRAM is older than a failed write
  wire [7:0] r1_ctx_flagged = ctx_flagged_q[r1_ctx_q];
  wire slot_poison = !r1_bucket_q && r1_ctx_flagged[ctx_slot_q[r1_ctx_q]];
  wire entry_flagged = r1_poison_q || slot_poison;
  wire entry_poison = entry_flagged || r1_data_q[HW_LSB+KN_HW_POISON];

  // Answer an aging read with the patched bucket, or the entry line marked poisoned when it
  // was served from a failed write
  assign age_answer_write = r1_valid_q && r1_age_q;
  wire [KN_LINE_W-1:0] age_entry_line = r1_data_q |
      ({{(KN_LINE_W - 1) {1'b0}}, r1_poison_q} << (HW_LSB + KN_HW_POISON));
  assign age_answer_data = {r1_error_q, r1_bucket_q ? bucket_words : age_entry_line};


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q && !r1_age_q;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_q) begin
      r2_ctx_q          <= r1_ctx_q;
      r2_bucket_q       <= r1_bucket_q;
      r2_error_q        <= r1_error_q;
      r2_match_q        <= r1_bucket_q ? sig_match : ctx_match_q[r1_ctx_q];
      r2_free_q         <= ~slot_valid;
      r2_key_match_q    <= key_match;
      r2_poison_q       <= entry_poison;
      r2_flagged_q      <= entry_flagged;
      r2_slot_flagged_q <= slot_flagged;
      r2_data_q         <= r1_data_q;
      r2_line_q         <= row_line;
      r2_hash_q         <= row_hash;
      r2_bucket_index_q <= row_bucket;
      r2_seq_q          <= row_seq;
      r2_addr_q         <= r1_addr_q;
    end
  end

  // Return stage 3: decide. An insert retire first looks its key up like a miss, and decides
  // on a second bucket read only when no entry holds the key.
  wire r2_deciding = ctx_insert_q[r2_ctx_q];
  assign r2_insert = ctx_retire_q[r2_ctx_q];
  wire r2_auto = ctx_auto_q[r2_ctx_q] || (ctx_syn_q[r2_ctx_q] && cfg_auto_insert);
  wire [7:0] candidates = r2_free_q & ~claimed_mask & ~held_mask;

  always @(*) begin
    claim_slot = 3'd0;
    for (index_3 = 7; index_3 >= 0; index_3 = index_3 - 1) begin
      if (candidates[index_3]) begin
        claim_slot = index_3[2:0];
      end
    end
  end

  wire [ENTRY_W-1:0] r2_entry_base = {
    {(ENTRY_W - 3 - BUCKET_W) {1'b0}}, r2_bucket_index_q, 3'd0
  };
  assign r2_current_entry = r2_entry_base | {{(ENTRY_W - 3) {1'b0}},
      ctx_slot_q[r2_ctx_q]};
  assign r2_claim_entry = r2_entry_base | {{(ENTRY_W - 3) {1'b0}}, claim_slot};
  wire [7:0] r2_remaining = r2_bucket_q ? r2_match_q : r2_match_q & ~(8'd1 << ctx_slot_q[r2_ctx_q]);
  assign r2_found = r2_valid_q && !r2_error_q && !r2_bucket_q && r2_key_match_q;
  wire r2_more = |r2_remaining;
  wire r2_decide = r2_valid_q && !r2_error_q && r2_bucket_q && r2_deciding;
  wire r2_none = r2_valid_q && !r2_error_q && !r2_found && !r2_decide && !r2_more;
  // A claim needs two write-buffer entries besides those reserved for the slot words of earlier
  // claims. Without them it reads the bucket again instead of holding the return pipeline.
  wire claim_room = wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + 1'b1 &&
      claims_free != {(CLAIM_W + 1) {1'b0}};

  wire r2_try_insert = r2_decide || (r2_none && r2_bucket_q && (r2_auto || r2_insert));
  wire r2_want_claim = r2_try_insert && |candidates;
  assign r2_claim = r2_want_claim && claim_room;

  // A slot that a pending delete has freed is not claimed yet, but it is not full either. The
  // insert reads the bucket again until the delete's write has completed.
  wire [7:0] delete_wait = r2_free_q & ~claimed_mask & held_mask;
  wire r2_delete_wait = r2_try_insert && !(|candidates) && |delete_wait;
  // A found poison write waits for room for its two writes by reading the bucket again
  wire poison_room = wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open} + POISON_ROOM[WB_INDEX_W:0] && !fix_pending;
  wire poison_hold = r2_valid_q && r2_poison_id && r2_found && !poison_room;
  // An insert retire that finds a clean entry of its key writes its line over that entry
  wire overwrite_room = wb_free > {{(WB_INDEX_W - CLAIM_W) {1'b0}}, claims_open};
  wire r2_found_insert = r2_found && r2_insert && !r2_poison_q;
  wire overwrite_hold = r2_found_insert && !overwrite_room;
  assign r2_overwrite = r2_found_insert && overwrite_room;
  wire r2_retry = r2_valid_q && !r2_error_q && ((r2_want_claim && !claim_room) || r2_delete_wait ||
      poison_hold || overwrite_hold);
  assign r2_full = r2_try_insert && !(|candidates) && !(|delete_wait);
  assign r2_reread = r2_none && !r2_bucket_q && (r2_auto || r2_insert);
  wire [2:0] r2_read_slot = r2_next_slot_after;

  always @(*) begin
    r2_next_slot_after = 3'd0;
    for (index_4 = 7; index_4 >= 0; index_4 = index_4 - 1) begin
      if (r2_remaining[index_4]) begin
        r2_next_slot_after = index_4[2:0];
      end
    end
  end

  wire r2_entry_read = r2_valid_q && !r2_error_q && !r2_found && !r2_decide && r2_more;
  assign entry_push = r2_entry_read;
  assign entry_push_data = {r2_ctx_q, r2_entry_base | {{(ENTRY_W - 3) {1'b0}}, r2_read_slot}};
  assign r2_bucket_push = r2_reread || r2_retry;

  always @(posedge clk) begin
    if (r2_entry_read) begin
      ctx_match_q[r2_ctx_q] <= r2_remaining & ~(8'd1 << r2_read_slot);
      ctx_slot_q[r2_ctx_q]  <= r2_read_slot;
    end
    if (r2_entry_read && r2_bucket_q) begin
      ctx_flagged_q[r2_ctx_q] <= r2_slot_flagged_q;
    end
  end

  // Answers
  wire [KN_LINE_W-1:0] new_line = r2_line_q;
  wire [KN_LINE_W-1:0] found_line;
  assign found_line[HW_LSB-1:0] = r2_data_q[HW_LSB-1:0];
  assign found_line[HW_LSB+7:HW_LSB] = r2_data_q[HW_LSB+7:HW_LSB] |
      ({7'd0, r2_poison_q} << KN_HW_POISON);
  assign found_line[KN_LINE_W-1:HW_LSB+8] = r2_data_q[KN_LINE_W-1:HW_LSB+8];

  wire r2_lookup_end = r2_valid_q && !r2_deciding && !poison_hold && !overwrite_hold &&
      (r2_error_q || r2_found || (r2_none && !r2_reread && !r2_retry));
  assign poison_end = r2_lookup_end && r2_poison_id;
  assign poison_line_push = poison_end && r2_found;
  reg [KN_STATUS_W-1:0] fill_status;
  always @(*) begin
    if (r2_error_q) begin
      fill_status = KN_ST_LOOKUP_ERROR;
    end else if (r2_found) begin
      fill_status = r2_poison_q ? KN_ST_POISONED : KN_ST_HIT;
    end else if (r2_claim) begin
      fill_status = KN_ST_NEW;
    end else if (r2_full) begin
      fill_status = KN_ST_TABLE_FULL;
    end else begin
      fill_status = KN_ST_NOT_FOUND;
    end
  end

  assign r2_auto_insert = r2_deciding && ctx_auto_q[r2_ctx_q];
  assign fill_push = (r2_lookup_end && !r2_poison_id && !r2_insert) ||
      (r2_valid_q && r2_auto_insert && (r2_claim || r2_full || r2_error_q));
  assign fill_push_data = {
    r2_ctx_q[KN_CTX_W-1:0],
    r2_auto_insert && r2_error_q ? KN_ST_LOOKUP_ERROR : fill_status,
    r2_found ? r2_current_entry : r2_claim_entry,
    r2_hash_q,
    r2_found ? found_line : new_line
  };
  // A poisoned entry of the key fails the insert without a write, so the flow stays poisoned
  assign ins_push = r2_valid_q && r2_insert &&
      (r2_claim || r2_full || r2_error_q || (r2_found && !overwrite_hold));
  assign ins_push_data = {
    r2_ctx_q[KN_CTX_W-1:0], r2_claim || r2_overwrite, r2_found ? r2_current_entry : r2_claim_entry
  };
  assign lookup_end = fill_push || ins_push || poison_end;

endmodule
