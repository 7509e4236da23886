// Flow table walk
module kn_age_walk (
    clk,
    rst_n,
    walk_enable,
    walk_interval,
    bucket_log2,
    seed,
    now,
    age_flk_rd_valid,
    age_flk_rd_ready,
    age_flk_rd_kind,
    age_flk_rd_index,
    flk_age_rd_valid,
    flk_age_rd_ready,
    flk_age_rd_line,
    flk_age_rd_error,
    age_dsp_valid,
    age_dsp_ready,
    age_dsp_hash,
    age_dsp_key,
    age_dsp_entry,
    age_dsp_now,
    walk_busy
);

  `include "kn_defs.vh"
  `include "kn_age_defs.vh"

  localparam integer TRACK_W = 1 + KN_ENTRY_W;
  localparam integer PEND_W = AGE_BUCKET_W + KN_BUCKET_SLOTS;
  localparam integer CHECK_W = KN_ENTRY_W + KN_KEY_W + KN_HASH_W;
  localparam integer BUCKET_USED_W = $clog2(AGE_BUCKET_CREDITS) + 1;
  localparam integer ENTRY_USED_W = $clog2(AGE_ENTRY_CREDITS) + 1;
  localparam integer PEND_COUNT_W = $clog2(AGE_BUCKET_CREDITS) + 1;
  localparam integer TRACK_COUNT_W = $clog2(AGE_TRACK_DEPTH) + 1;
  localparam integer CHECK_COUNT_W = $clog2(AGE_CHECK_DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire walk_enable;
  input wire [AGE_INTERVAL_W-1:0] walk_interval;
  input wire [AGE_LOG2_W-1:0] bucket_log2;
  input wire [KN_HASH_W-1:0] seed;
  input wire [KN_STAMP_W-1:0] now;
  output reg age_flk_rd_valid;
  input wire age_flk_rd_ready;
  output reg age_flk_rd_kind;
  output reg [KN_ENTRY_W-1:0] age_flk_rd_index;
  input wire flk_age_rd_valid;
  output wire flk_age_rd_ready;
  input wire [KN_LINE_W-1:0] flk_age_rd_line;
  input wire flk_age_rd_error;
  output wire age_dsp_valid;
  input wire age_dsp_ready;
  output wire [KN_HASH_W-1:0] age_dsp_hash;
  output wire [KN_KEY_W-1:0] age_dsp_key;
  output wire [KN_ENTRY_W-1:0] age_dsp_entry;
  output reg [KN_STAMP_W-1:0] age_dsp_now;
  output wire walk_busy;

  // Bucket pacing. Count the cycles since the last bucket read rather than down from the
  // interval, so a new interval applies at once.
  reg  [  AGE_INTERVAL_W-1:0] pace_elapsed;
  wire                        pace_due = pace_elapsed >= walk_interval;

  // Buckets with valid slots still to read
  wire                        pend_valid;
  wire [          PEND_W-1:0] pend_data;
  wire                        pend_in_ready;
  wire [    PEND_COUNT_W-1:0] pend_count;
  reg  [ KN_BUCKET_SLOTS-1:0] pend_done;
  wire [    AGE_BUCKET_W-1:0] pend_bucket = pend_data[PEND_W-1:KN_BUCKET_SLOTS];
  wire [ KN_BUCKET_SLOTS-1:0] pend_mask = pend_data[KN_BUCKET_SLOTS-1:0];
  wire [ KN_BUCKET_SLOTS-1:0] pend_left = pend_mask & ~pend_done;
  wire [ KN_BUCKET_SLOTS-1:0] pend_first = pend_left & ~(pend_left - 1'b1);
  wire                        pend_last = (pend_left & ~pend_first) == {KN_BUCKET_SLOTS{1'b0}};
  reg  [      AGE_SLOT_W-1:0] pend_slot;
  integer                     slot;

  always @(*) begin
    pend_slot = {AGE_SLOT_W{1'b0}};
    for (slot = 0; slot < KN_BUCKET_SLOTS; slot = slot + 1) begin
      pend_slot = pend_slot | ({AGE_SLOT_W{pend_first[slot]}} & slot[AGE_SLOT_W-1:0]);
    end
  end

  // Credits for reads in flight and their results
  reg  [   BUCKET_USED_W-1:0] bucket_used;
  reg  [    ENTRY_USED_W-1:0] entry_used;
  wire                        track_in_ready;
  wire                        bucket_room = bucket_used < AGE_BUCKET_CREDITS[BUCKET_USED_W-1:0];
  wire                        entry_room = entry_used < AGE_ENTRY_CREDITS[ENTRY_USED_W-1:0];

  // Pick the next read, entry lines ahead of buckets
  reg  [    AGE_BUCKET_W-1:0] walk_bucket;
  wire [    AGE_BUCKET_W-1:0] bucket_mask = ~({AGE_BUCKET_W{1'b1}} << bucket_log2);
  wire [    AGE_BUCKET_W-1:0] bucket_now = walk_bucket & bucket_mask;
  wire                        req_open = ~age_flk_rd_valid | age_flk_rd_ready;
  wire                        load_entry = req_open & pend_valid & entry_room & track_in_ready;
  wire                        load_bucket = req_open & ~load_entry & walk_enable & pace_due
      & bucket_room & track_in_ready;
  wire                        load = load_entry | load_bucket;
  wire [      KN_ENTRY_W-1:0] load_index = load_entry ? {pend_bucket, pend_slot}
      : {{AGE_SLOT_W{1'b0}}, bucket_now};
  wire                        pend_pop = load_entry & pend_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_flk_rd_valid <= 1'b0;
      age_flk_rd_kind  <= AGE_RD_BUCKET;
      age_flk_rd_index <= {KN_ENTRY_W{1'b0}};
    end else if (req_open) begin
      age_flk_rd_valid <= load;
      if (load) begin
        age_flk_rd_kind  <= load_entry ? AGE_RD_ENTRY : AGE_RD_BUCKET;
        age_flk_rd_index <= load_index;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_bucket <= {AGE_BUCKET_W{1'b0}};
      pace_elapsed <= {AGE_INTERVAL_W{1'b1}};
      pend_done   <= {KN_BUCKET_SLOTS{1'b0}};
    end else begin
      if (load_bucket) begin
        walk_bucket <= (bucket_now + 1'b1) & bucket_mask;
      end
      if (load_bucket) begin
        pace_elapsed <= {{(AGE_INTERVAL_W - 1) {1'b0}}, 1'b1};
      end else if (pace_elapsed != {AGE_INTERVAL_W{1'b1}}) begin
        pace_elapsed <= pace_elapsed + 1'b1;
      end
      if (pend_pop) begin
        pend_done <= {KN_BUCKET_SLOTS{1'b0}};
      end else if (load_entry) begin
        pend_done <= pend_done | pend_first;
      end
    end
  end

  // Reads in flight, in the order of their answers
  wire                 track_valid;
  wire [  TRACK_W-1:0] track_data;
  wire [TRACK_COUNT_W-1:0] track_count;
  wire                 answer = flk_age_rd_valid & flk_age_rd_ready;

  // Take an answer only for a read in flight. Credits keep room for every answer, so the answer
  // channel never waits on the dispatcher.
  assign flk_age_rd_ready = track_valid;

  kn_fifo #(
      .WIDTH  (TRACK_W),
      .DEPTH  (AGE_TRACK_DEPTH),
      .USE_RAM(0)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load),
      .in_ready (track_in_ready),
      .in_data  ({load_entry, load_index}),
      .out_valid(track_valid),
      .out_ready(answer),
      .out_data (track_data),
      .count    (track_count)
  );

  // Register the answer
  reg                       a1_valid;
  reg                       a1_kind;
  reg                       a1_error;
  reg  [    KN_ENTRY_W-1:0] a1_index;
  reg  [ KN_BUCKET_SLOTS-1:0] a1_mask;
  reg  [      KN_KEY_W-1:0] a1_key;
  wire [ KN_BUCKET_SLOTS-1:0] answer_mask;
  genvar                    slot_index;

  generate
    for (slot_index = 0; slot_index < KN_BUCKET_SLOTS; slot_index = slot_index + 1) begin : g_mask
      assign answer_mask[slot_index] = flk_age_rd_line[slot_index*KN_SLOT_W+KN_SLOT_VALID];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a1_kind  <= AGE_RD_BUCKET;
      a1_error <= 1'b0;
      a1_index <= {KN_ENTRY_W{1'b0}};
      a1_mask  <= {KN_BUCKET_SLOTS{1'b0}};
    end else begin
      a1_valid <= answer;
      if (answer) begin
        a1_kind  <= track_data[TRACK_W-1];
        a1_error <= flk_age_rd_error;
        a1_index <= track_data[KN_ENTRY_W-1:0];
        a1_mask  <= answer_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (answer) begin
      a1_key <= flk_age_rd_line[KN_LINE_KEY*8+:KN_KEY_W];
    end
  end

  // Queue a bucket with valid slots, drop an empty or failed one
  wire a1_bucket = a1_valid & (a1_kind == AGE_RD_BUCKET);
  wire a1_entry = a1_valid & (a1_kind == AGE_RD_ENTRY);
  wire pend_push = a1_bucket & ~a1_error & (a1_mask != {KN_BUCKET_SLOTS{1'b0}});
  wire bucket_drop = a1_bucket & ~pend_push;
  wire entry_drop = a1_entry & a1_error;

  kn_fifo #(
      .WIDTH  (PEND_W),
      .DEPTH  (AGE_BUCKET_CREDITS),
      .USE_RAM(0)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push),
      .in_ready (pend_in_ready),
      .in_data  ({a1_index[AGE_BUCKET_W-1:0], a1_mask}),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_data),
      .count    (pend_count)
  );

  // Hash the entry's key, two stages
  wire [KN_HASH_W-1:0] a3_hash;
  reg                  a2_valid;
  reg  [KN_ENTRY_W-1:0] a2_index;
  reg  [  KN_KEY_W-1:0] a2_key;
  reg                  a3_valid;
  reg  [KN_ENTRY_W-1:0] a3_index;
  reg  [  KN_KEY_W-1:0] a3_key;

  kn_fex_hash u_hash (
      .clk (clk),
      .key (a1_key),
      .seed(seed),
      .hash(a3_hash)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
      a2_index <= {KN_ENTRY_W{1'b0}};
      a3_valid <= 1'b0;
      a3_index <= {KN_ENTRY_W{1'b0}};
    end else begin
      a2_valid <= a1_entry & ~a1_error;
      a2_index <= a1_index;
      a3_valid <= a2_valid;
      a3_index <= a2_index;
    end
  end

  always @(posedge clk) begin
    a2_key <= a1_key;
    a3_key <= a2_key;
  end

  // Age checks waiting for the dispatcher
  wire                     check_in_ready;
  wire [      CHECK_W-1:0] check_data;
  wire [CHECK_COUNT_W-1:0] check_count;
  wire                     check_taken = age_dsp_valid & age_dsp_ready;

  kn_fifo #(
      .WIDTH  (CHECK_W),
      .DEPTH  (AGE_CHECK_DEPTH),
      .USE_RAM(1)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a3_valid),
      .in_ready (check_in_ready),
      .in_data  ({a3_index, a3_key, a3_hash}),
      .out_valid(age_dsp_valid),
      .out_ready(age_dsp_ready),
      .out_data (check_data),
      .count    (check_count)
  );

  assign age_dsp_hash  = check_data[KN_HASH_W-1:0];
  assign age_dsp_key   = check_data[KN_HASH_W+:KN_KEY_W];
  assign age_dsp_entry = check_data[CHECK_W-1-:KN_ENTRY_W];

  // Hold the stamp while a check waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_dsp_now <= {KN_STAMP_W{1'b0}};
    end else if (~age_dsp_valid | age_dsp_ready) begin
      age_dsp_now <= now;
    end
  end

  // Credit counts
  wire bucket_free_one = bucket_drop ^ pend_pop;
  wire bucket_free_two = bucket_drop & pend_pop;
  wire entry_free_one = entry_drop ^ check_taken;
  wire entry_free_two = entry_drop & check_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_used <= {BUCKET_USED_W{1'b0}};
      entry_used  <= {ENTRY_USED_W{1'b0}};
    end else begin
      bucket_used <= bucket_used + {{(BUCKET_USED_W - 1) {1'b0}}, load_bucket}
          - {{(BUCKET_USED_W - 1) {1'b0}}, bucket_free_one}
          - {{(BUCKET_USED_W - 2) {1'b0}}, bucket_free_two, 1'b0};
      entry_used <= entry_used + {{(ENTRY_USED_W - 1) {1'b0}}, load_entry}
          - {{(ENTRY_USED_W - 1) {1'b0}}, entry_free_one} - {{(ENTRY_USED_W - 2) {1'b0}}, entry_free_two, 1'b0};
    end
  end

  assign walk_busy = age_flk_rd_valid | (bucket_used != {BUCKET_USED_W{1'b0}})
      | (entry_used != {ENTRY_USED_W{1'b0}});

  wire unused_walk = ^{pend_in_ready, pend_count, track_count, check_in_ready, check_count};

endmodule
