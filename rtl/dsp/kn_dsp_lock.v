// Flow lock table
module kn_dsp_lock #(
    parameter LOCKS     = 256,
    parameter LOCK_W    = 8,
    parameter CTXS      = 256,
    parameter CTX_W     = 8,
    parameter HASH_W    = 41,
    parameter PAYLOAD_W = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 op_valid,
    output wire                 op_ready,
    input  wire                 op_release,
    input  wire                 op_probe,
    input  wire [    CTX_W-1:0] op_ctx,
    input  wire [   HASH_W-1:0] op_hash,
    input  wire [PAYLOAD_W-1:0] op_payload,
    output wire                 res_valid,
    input  wire                 res_ready,
    output wire [          1:0] res_kind,
    output wire [    CTX_W-1:0] res_ctx,
    output wire [    CTX_W-1:0] res_waiter,
    output wire [   HASH_W-1:0] res_hash,
    output wire [   LOCK_W-1:0] res_lock,
    output wire [PAYLOAD_W-1:0] res_payload,
    output wire                 peek_valid,
    output wire [    CTX_W-1:0] peek_waiter,
    output wire                 peek_move,
    output reg  [     LOCK_W:0] used
);

  localparam [1:0] RES_ALLOC = 2'd0;
  localparam [1:0] RES_JOIN = 2'd1;
  localparam [1:0] RES_FREE = 2'd2;
  localparam [1:0] RES_PASS = 2'd3;

  integer i;
  integer j;

  // Table and waiter links
  reg [LOCKS-1:0] entry_valid;
  reg [HASH_W-1:0] entry_hash[0:LOCKS-1];
  reg [CTX_W-1:0] entry_head[0:LOCKS-1];
  reg [CTX_W-1:0] entry_tail[0:LOCKS-1];
  reg [CTX_W-1:0] next_waiter[0:CTXS-1];

  // Search stage
  reg s1_valid;
  reg s1_release;
  reg s1_probe;
  reg [CTX_W-1:0] s1_ctx;
  reg [HASH_W-1:0] s1_hash;
  reg [PAYLOAD_W-1:0] s1_payload;

  // Update stage
  reg s2_valid;
  reg s2_release;
  reg s2_probe;
  reg [CTX_W-1:0] s2_ctx;
  reg [HASH_W-1:0] s2_hash;
  reg [PAYLOAD_W-1:0] s2_payload;
  reg [LOCKS-1:0] s2_match;

  // Result stage
  reg s3_valid;
  reg [1:0] s3_kind;
  reg [CTX_W-1:0] s3_ctx;
  reg [CTX_W-1:0] s3_waiter;
  reg [HASH_W-1:0] s3_hash;
  reg [LOCK_W-1:0] s3_lock;
  reg [PAYLOAD_W-1:0] s3_payload;

  reg [LOCK_W-1:0] free_index;
  wire [LOCKS-1:0] alloc_mask = {{(LOCKS - 1) {1'b0}}, 1'b1} << free_index;

  // Compare every entry with the searching hash
  reg [LOCKS-1:0] s1_match;

  always @(*) begin
    for (i = 0; i < LOCKS; i = i + 1) begin
      s1_match[i] = entry_valid[i] && (entry_hash[i] == s1_hash);
    end
  end

  wire s1_same = s2_valid && (s2_hash == s1_hash);

  // Read the matching entry
  reg [ CTX_W-1:0] hit_head;
  reg [ CTX_W-1:0] hit_tail;
  reg [LOCK_W-1:0] hit_index;

  always @(*) begin
    hit_head  = {CTX_W{1'b0}};
    hit_tail  = {CTX_W{1'b0}};
    hit_index = {LOCK_W{1'b0}};
    for (j = 0; j < LOCKS; j = j + 1) begin
      hit_head  = hit_head | ({CTX_W{s2_match[j]}} & entry_head[j]);
      hit_tail  = hit_tail | ({CTX_W{s2_match[j]}} & entry_tail[j]);
      hit_index = hit_index | ({LOCK_W{s2_match[j]}} & j[LOCK_W-1:0]);
    end
  end

  wire hit = |s2_match;
  wire last_waiter = hit_head == hit_tail;
  wire need_alloc = !s2_release && !hit;

  reg [1:0] kind;

  always @(*) begin
    if (!s2_release) begin
      kind = hit ? RES_JOIN : RES_ALLOC;
    end else begin
      kind = last_waiter ? RES_FREE : RES_PASS;
    end
  end

  // Handshakes. The update stage never waits for a free entry, because arrivals are admitted
  // only while one is left for each of them, so the ready path does not see the table's match.
  assign res_valid = s3_valid;
  wire s3_free = !s3_valid || res_ready;
  wire s2_done = s2_valid && s3_free;
  wire s2_free = !s2_valid || s3_free;
  wire s1_move = s1_valid && s2_free;

  // Keep one entry per arrival in flight, so an allocation never finds the table full
  wire [LOCK_W+1:0] claimed = {1'b0, used} + {{(LOCK_W + 1) {1'b0}}, s1_valid && !s1_release}
                              + {{(LOCK_W + 1) {1'b0}}, s2_valid && !s2_release};
  wire room = claimed < LOCKS;
  assign op_ready = (!s1_valid || s2_free) && (op_release || room);
  wire op_fire = op_valid && op_ready;

  assign res_kind = s3_kind;
  assign res_ctx = s3_ctx;
  assign res_waiter = s3_waiter;
  assign res_hash = s3_hash;
  assign res_lock = s3_lock;
  assign res_payload = s3_payload;

  wire [CTX_W-1:0] s2_waiter = next_waiter[s2_ctx];

  wire do_alloc = s2_done && kind == RES_ALLOC;
  // A probe that meets a held lock is answered JOIN but never queued
  wire do_join = s2_done && kind == RES_JOIN && !s2_probe;
  wire do_free = s2_done && kind == RES_FREE;
  wire do_pass = s2_done && kind == RES_PASS;

  // Name the head waiter of a release in the update stage, so the caller can read its key for
  // the result stage. Joins are made in the update stage only, so the link is final there.
  assign peek_valid  = s2_valid && s2_release;
  assign peek_waiter = s2_waiter;
  assign peek_move   = s2_done && s2_release;

  // Pipeline registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s2_match <= {LOCKS{1'b0}};
    end else begin
      if (op_fire) begin
        s1_valid <= 1'b1;
      end else if (s1_move) begin
        s1_valid <= 1'b0;
      end

      // The search does not see the update made in the same cycle, so correct its match as it
      // is registered. A stalled update stage changes nothing in the table.
      if (s1_move) begin
        s2_valid <= 1'b1;
        if (s1_same && do_alloc) begin
          s2_match <= alloc_mask;
        end else begin
          s2_match <= s1_match & ~(s2_match & {LOCKS{do_free}});
        end
      end else if (s2_done) begin
        s2_valid <= 1'b0;
      end

      if (s2_done) begin
        s3_valid <= 1'b1;
      end else if (res_ready) begin
        s3_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (op_fire) begin
      s1_release <= op_release;
      s1_probe <= op_probe && !op_release;
      s1_ctx <= op_ctx;
      s1_hash <= op_hash;
      s1_payload <= op_payload;
    end
    if (s1_move) begin
      s2_release <= s1_release;
      s2_probe <= s1_probe;
      s2_ctx <= s1_ctx;
      s2_hash <= s1_hash;
      s2_payload <= s1_payload;
    end
    if (s2_done) begin
      s3_kind <= kind;
      s3_ctx <= s2_ctx;
      s3_waiter <= s2_waiter;
      s3_hash <= s2_hash;
      s3_lock <= need_alloc ? free_index : hit_index;
      s3_payload <= s2_payload;
    end
  end

  // Table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {LOCKS{1'b0}};
      used <= {(LOCK_W + 1) {1'b0}};
    end else begin
      if (do_alloc) begin
        entry_valid[free_index] <= 1'b1;
      end
      if (do_free) begin
        entry_valid <= entry_valid & ~s2_match;
      end
      if (do_alloc) begin
        used <= used + 1'b1;
      end else if (do_free) begin
        used <= used - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_alloc) begin
      entry_hash[free_index] <= s2_hash;
      entry_head[free_index] <= s2_ctx;
      entry_tail[free_index] <= s2_ctx;
    end
    if (do_join) begin
      entry_tail[hit_index] <= s2_ctx;
      next_waiter[hit_tail] <= s2_ctx;
    end
    if (do_pass) begin
      entry_head[hit_index] <= s2_waiter;
    end
  end

  // Lowest clear flag, as a tree of LOCK_W levels
  localparam PICK_N = 1 << LOCK_W;

  function [LOCK_W-1:0] lowest_clear;
    input [LOCKS-1:0] flags;
    reg [PICK_N-1:0] found;
    reg [PICK_N*LOCK_W-1:0] index;
    integer level;
    integer node;
    begin
      found = {PICK_N{1'b0}};
      found[LOCKS-1:0] = ~flags;
      index = {(PICK_N * LOCK_W) {1'b0}};
      for (level = 0; level < LOCK_W; level = level + 1) begin
        for (node = 0; node < (PICK_N >> (level + 1)); node = node + 1) begin
          if (found[2*node]) begin
            index[node*LOCK_W+:LOCK_W] = index[2*node*LOCK_W+:LOCK_W];
          end else begin
            index[node*LOCK_W+:LOCK_W] = index[(2*node+1)*LOCK_W+:LOCK_W];
            index[node*LOCK_W+level] = 1'b1;
          end
          found[node] = found[2*node] || found[2*node+1];
        end
      end
      lowest_clear = index[LOCK_W-1:0];
    end
  endfunction

  // Pick a free entry for the next cycle, skipping the one allocated now. Both picks are formed
  // from registers, and the allocation only selects between them.
  wire [LOCK_W-1:0] pick_kept = lowest_clear(entry_valid);
  wire [LOCK_W-1:0] pick_after = lowest_clear(entry_valid | alloc_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_index <= {LOCK_W{1'b0}};
    end else begin
      free_index <= do_alloc ? pick_after : pick_kept;
    end
  end

endmodule
