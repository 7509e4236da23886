// Cache miss queue, eviction pipe and write queue
module kn_fsc_wr (
    clk,
    rst_n,
    active,
    miss_send,
    miss_ctx,
    miss_hash,
    miss_key,
    miss_syn,
    miss_age,
    miss_stamp,
    miss_seq,
    miss_room,
    fsc_flk_miss_valid,
    fsc_flk_miss_ready,
    fsc_flk_miss_ctx,
    fsc_flk_miss_hash,
    fsc_flk_miss_key,
    fsc_flk_miss_syn,
    fsc_flk_miss_age,
    fsc_flk_miss_stamp,
    fsc_flk_miss_seq,
    evict_start,
    evict_entry,
    evict_poison,
    evict_index,
    poison_go,
    poison_index,
    read_line,
    read_ue,
    read_stamp,
    read_class,
    ev1_valid_q,
    ev1_index_q,
    wr_send,
    wr_kind,
    wr_ctx,
    wr_entry,
    wr_hash,
    wr_line,
    wr_space,
    fsc_flk_wr_valid,
    fsc_flk_wr_ready,
    fsc_flk_wr_kind,
    fsc_flk_wr_ctx,
    fsc_flk_wr_entry,
    fsc_flk_wr_hash,
    fsc_flk_wr_line
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer MISS_DEPTH = 4;
  localparam integer MISS_COUNT_W = 3;
  localparam integer MISS_W = KN_CTX_W + KN_HASH_W + KN_KEY_W + 2 + KN_STAMP_W + KN_SEQ_W;
  localparam integer WR_DEPTH = 4;
  localparam integer WR_COUNT_W = 3;
  localparam integer WR_W = FS_WR_KIND_W + KN_CTX_W + FS_ENTRY_W + KN_HASH_W + KN_LINE_W;

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire miss_send;
  input wire [KN_CTX_W-1:0] miss_ctx;
  input wire [KN_HASH_W-1:0] miss_hash;
  input wire [KN_KEY_W-1:0] miss_key;
  input wire miss_syn;
  input wire miss_age;
  input wire [KN_STAMP_W-1:0] miss_stamp;
  input wire [KN_SEQ_W-1:0] miss_seq;
  output wire miss_room;
  output wire fsc_flk_miss_valid;
  input wire fsc_flk_miss_ready;
  output wire [KN_CTX_W-1:0] fsc_flk_miss_ctx;
  output wire [KN_HASH_W-1:0] fsc_flk_miss_hash;
  output wire [KN_KEY_W-1:0] fsc_flk_miss_key;
  output wire fsc_flk_miss_syn;
  output wire fsc_flk_miss_age;
  output wire [KN_STAMP_W-1:0] fsc_flk_miss_stamp;
  output wire [KN_SEQ_W-1:0] fsc_flk_miss_seq;
  input wire evict_start;
  input wire [FS_ENTRY_W-1:0] evict_entry;
  input wire evict_poison;
  input wire [FS_LINE_INDEX_W-1:0] evict_index;
  input wire poison_go;
  input wire [FS_LINE_INDEX_W-1:0] poison_index;
  input wire [KN_LINE_W-1:0] read_line;
  input wire read_ue;
  input wire [KN_STAMP_W-1:0] read_stamp;
  input wire [KN_AGE_CLASS_W-1:0] read_class;
  output reg ev1_valid_q;
  output reg [FS_LINE_INDEX_W-1:0] ev1_index_q;
  input wire wr_send;
  input wire [FS_WR_KIND_W-1:0] wr_kind;
  input wire [KN_CTX_W-1:0] wr_ctx;
  input wire [FS_ENTRY_W-1:0] wr_entry;
  input wire [KN_HASH_W-1:0] wr_hash;
  input wire [KN_LINE_W-1:0] wr_line;
  output wire wr_space;
  output wire fsc_flk_wr_valid;
  input wire fsc_flk_wr_ready;
  output wire [FS_WR_KIND_W-1:0] fsc_flk_wr_kind;
  output wire [KN_CTX_W-1:0] fsc_flk_wr_ctx;
  output wire [FS_ENTRY_W-1:0] fsc_flk_wr_entry;
  output wire [KN_HASH_W-1:0] fsc_flk_wr_hash;
  output wire [KN_LINE_W-1:0] fsc_flk_wr_line;

  reg ev2_valid_q;
  wire [WR_COUNT_W-1:0] wr_count;
  wire wr_push_ready;
  assign wr_space = active && wr_push_ready && wr_count < WR_DEPTH[WR_COUNT_W-1:0] - 1'b1 &&
      !ev1_valid_q && !ev2_valid_q;
  wire miss_clear = wr_count == {WR_COUNT_W{1'b0}} && !ev1_valid_q && !ev2_valid_q;

  // Miss queue. Misses wait here for the channel, so the commands, installs and deferred
  // writes behind them go on. The head is offered only once the writes queued before it have
  // left, and stays offered once it is, so a miss never overtakes an eviction of its own line.
  reg miss_offered_q;
  wire miss_held;
  wire [MISS_W-1:0] miss_head;
  wire [MISS_COUNT_W-1:0] miss_count;

  kn_fifo #(
      .WIDTH  (MISS_W),
      .DEPTH  (MISS_DEPTH),
      .USE_RAM(0)
  ) u_miss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (miss_send),
      .in_ready (miss_room),
      .in_data  ({miss_ctx, miss_hash, miss_key, miss_syn, miss_age, miss_stamp, miss_seq}),
      .out_valid(miss_held),
      .out_ready(fsc_flk_miss_ready && (miss_clear || miss_offered_q)),
      .out_data (miss_head),
      .count    (miss_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_offered_q <= 1'b0;
    end else begin
      miss_offered_q <= fsc_flk_miss_valid && !fsc_flk_miss_ready;
    end
  end

  assign fsc_flk_miss_valid = miss_held && (miss_clear || miss_offered_q);
  assign {fsc_flk_miss_ctx, fsc_flk_miss_hash, fsc_flk_miss_key, fsc_flk_miss_syn,
      fsc_flk_miss_age, fsc_flk_miss_stamp, fsc_flk_miss_seq} = miss_head;

  // Eviction pipe
  reg [FS_ENTRY_W-1:0] ev1_entry_q;
  reg ev1_poison_q;
  reg [FS_WR_KIND_W-1:0] ev1_kind_q;
  reg [FS_WR_KIND_W-1:0] ev2_kind_q;
  reg [FS_ENTRY_W-1:0] ev2_entry_q;
  reg [KN_LINE_W-1:0] ev2_line_q;
  wire [KN_LINE_W-1:0] evicted_line;

  kn_fsc_merge u_evict_merge (
      .line       (read_line),
      .poison     (ev1_poison_q | read_ue),
      .class_value(read_class),
      .stamp      (read_stamp),
      .merged     (evicted_line)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev1_valid_q <= 1'b0;
      ev2_valid_q <= 1'b0;
    end else begin
      ev1_valid_q <= evict_start || poison_go;
      ev2_valid_q <= ev1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (evict_start) begin
      ev1_entry_q  <= evict_entry;
      ev1_poison_q <= evict_poison;
      ev1_index_q  <= evict_index;
      ev1_kind_q   <= FS_WR_LINE;
    end
    // The entry index was in the lost tag word, so the lookup unit finds it by the key
    if (poison_go) begin
      ev1_entry_q  <= {FS_ENTRY_W{1'b0}};
      ev1_poison_q <= 1'b1;
      ev1_index_q  <= poison_index;
      ev1_kind_q   <= FS_WR_POISON;
    end
    if (ev1_valid_q) begin
      ev2_entry_q <= ev1_entry_q;
      ev2_kind_q  <= ev1_kind_q;
      ev2_line_q  <= evicted_line;
    end
  end

  // Write channel queue
  wire wr_push = ev2_valid_q || wr_send;
  wire [WR_W-1:0] wr_push_data = ev2_valid_q ?
      {ev2_kind_q, wr_ctx, ev2_entry_q, wr_hash, ev2_line_q} :
      {wr_kind, wr_ctx, wr_entry, wr_hash, wr_line};
  wire [WR_W-1:0] wr_out_data;

  kn_fifo #(
      .WIDTH  (WR_W),
      .DEPTH  (WR_DEPTH),
      .USE_RAM(0),
      .COUNT_W(WR_COUNT_W)
  ) u_wr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_push),
      .in_ready (wr_push_ready),
      .in_data  (wr_push_data),
      .out_valid(fsc_flk_wr_valid),
      .out_ready(fsc_flk_wr_ready),
      .out_data (wr_out_data),
      .count    (wr_count)
  );

  assign {fsc_flk_wr_kind, fsc_flk_wr_ctx, fsc_flk_wr_entry, fsc_flk_wr_hash, fsc_flk_wr_line} =
      wr_out_data;

  wire unused_count = |miss_count;

endmodule
