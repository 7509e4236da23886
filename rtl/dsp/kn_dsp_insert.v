// Insert decisions in flight
module kn_dsp_insert (
    clk,
    rst_n,
    cfg_bucket_log2,
    head_valid,
    head_ctx,
    head_payload,
    send_ok,
    take,
    fsc_dsp_valid,
    fsc_dsp_op,
    fsc_dsp_ctx,
    fsc_dsp_status,
    fsc_dsp_entry,
    fail_ready,
    release_valid,
    release_ready,
    release_ctx,
    release_payload,
    release_failed_pair,
    waiting
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [KN_DSP_BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  input wire head_valid;
  input wire [KN_CTX_W-1:0] head_ctx;
  input wire [KN_DSP_PAY_W-1:0] head_payload;
  input wire send_ok;
  output wire take;
  input wire fsc_dsp_valid;
  input wire [KN_DSP_OP_W-1:0] fsc_dsp_op;
  input wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  input wire [KN_STATUS_W-1:0] fsc_dsp_status;
  input wire [KN_DSP_ENTRY_W-1:0] fsc_dsp_entry;
  input wire fail_ready;
  output wire release_valid;
  input wire release_ready;
  output wire [KN_CTX_W-1:0] release_ctx;
  output reg [KN_DSP_PAY_W-1:0] release_payload;
  output wire release_failed_pair;
  output wire [KN_DSP_INSERT_COUNT_W-1:0] waiting;

  integer free_index;
  integer match_index;
  integer pick_index;
  integer mux_index;
  integer count_index;
  integer bucket_index;

  reg [KN_DSP_INSERTS-1:0] used;
  reg [KN_DSP_INSERTS-1:0] decided;
  reg [KN_DSP_INSERTS-1:0] ok;
  reg [KN_CTX_W-1:0] ctx[0:KN_DSP_INSERTS-1];
  reg [KN_DSP_PAY_W-1:0] payload[0:KN_DSP_INSERTS-1];
  reg [KN_DSP_ENTRY_W-1:0] entry[0:KN_DSP_INSERTS-1];

  // Pick a free slot for the retire queue head
  reg [KN_DSP_INSERTS-1:0] free_slot;
  reg free_found;

  always @(*) begin
    free_slot  = {KN_DSP_INSERTS{1'b0}};
    free_found = 1'b0;
    for (free_index = 0; free_index < KN_DSP_INSERTS; free_index = free_index + 1) begin
      if (!used[free_index] && !free_found) begin
        free_slot[free_index] = 1'b1;
        free_found   = 1'b1;
      end
    end
  end

  // Hold an insert while an earlier one of its bucket waits, so inserts into one bucket are
  // still decided in retire order
  wire [KN_BUCKET_LOG2_MAX-1:0] bucket_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < KN_BUCKET_LOG2_MAX; bit_index = bit_index + 1) begin : g_mask
      assign bucket_mask[bit_index] = bit_index < cfg_bucket_log2;
    end
  endgenerate

  wire [KN_BUCKET_LOG2_MAX-1:0] head_bucket = head_payload[KN_DSP_PAY_HASH_LSB+:KN_BUCKET_LOG2_MAX] &
      bucket_mask;
  reg same_bucket;

  always @(*) begin
    same_bucket = 1'b0;
    for (bucket_index = 0; bucket_index < KN_DSP_INSERTS; bucket_index = bucket_index + 1) begin
      if (used[bucket_index] && !decided[bucket_index] &&
          (payload[bucket_index][KN_DSP_PAY_HASH_LSB+:KN_BUCKET_LOG2_MAX] & bucket_mask) == head_bucket) begin
        same_bucket = 1'b1;
      end
    end
  end

  assign take = head_valid && send_ok && free_found && !same_bucket;

  // Match each retire outcome with the insert that waits for it
  wire outcome = fsc_dsp_valid && fsc_dsp_op == KN_DSP_OP_RETIRE;
  reg [KN_DSP_INSERTS-1:0] match;

  always @(*) begin
    for (match_index = 0; match_index < KN_DSP_INSERTS; match_index = match_index + 1) begin
      match[match_index] = outcome && used[match_index] && !decided[match_index] && ctx[match_index] == fsc_dsp_ctx;
    end
  end

  // Release the lowest decided slot. A failed pair waits until its failure can be logged.
  reg [KN_DSP_INSERTS-1:0] pick;
  reg pick_found;

  always @(*) begin
    pick = {KN_DSP_INSERTS{1'b0}};
    pick_found = 1'b0;
    for (pick_index = 0; pick_index < KN_DSP_INSERTS; pick_index = pick_index + 1) begin
      if (used[pick_index] && decided[pick_index] && !pick_found &&
          (ok[pick_index] || !payload[pick_index][KN_DSP_PAY_PARTNER] || fail_ready)) begin
        pick[pick_index] = 1'b1;
        pick_found = 1'b1;
      end
    end
  end

  reg [KN_CTX_W-1:0] pick_ctx;
  reg [KN_DSP_PAY_W-1:0] pick_payload;
  reg [KN_DSP_ENTRY_W-1:0] pick_entry;
  reg pick_ok;

  always @(*) begin
    pick_ctx = ctx[0];
    pick_payload = payload[0];
    pick_entry = entry[0];
    pick_ok = ok[0];
    for (mux_index = 0; mux_index < KN_DSP_INSERTS; mux_index = mux_index + 1) begin
      if (pick[mux_index]) begin
        pick_ctx = ctx[mux_index];
        pick_payload = payload[mux_index];
        pick_entry = entry[mux_index];
        pick_ok = ok[mux_index];
      end
    end
  end

  assign release_valid = pick_found;
  assign release_ctx = pick_ctx;
  assign release_failed_pair = release_valid && release_ready && !pick_ok &&
                               pick_payload[KN_DSP_PAY_PARTNER];
  wire release_fire = release_valid && release_ready;

  // Turn the insert into a write of the inserted line, or a discard when it failed
  always @(*) begin
    release_payload = pick_payload;
    release_payload[KN_DSP_PAY_DISP_LSB+:3] = pick_ok ? KN_DISP_WRITE : KN_DISP_DISCARD;
    release_payload[KN_DSP_PAY_MODE_LSB+:2] = pick_ok ? KN_DSP_MODE_DIRECT : KN_DSP_MODE_RELOOKUP;
    release_payload[KN_DSP_PAY_HSTATUS_LSB+:KN_STATUS_W] = KN_ST_HIT;
    release_payload[KN_DSP_PAY_ENTRY_LSB+:KN_DSP_ENTRY_W] = pick_ok ? pick_entry :
        {KN_DSP_ENTRY_W{1'b0}};
    release_payload[KN_DSP_PAY_LINE_LSB+KN_LINE_HW*8+KN_HW_VALID] = pick_ok;
  end

  // Slot flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used    <= {KN_DSP_INSERTS{1'b0}};
      decided <= {KN_DSP_INSERTS{1'b0}};
    end else begin
      used    <= (used & ~(release_fire ? pick : {KN_DSP_INSERTS{1'b0}})) |
          (take ? free_slot : {KN_DSP_INSERTS{1'b0}});
      decided <= (decided | match) & ~(take ? free_slot : {KN_DSP_INSERTS{1'b0}});
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < KN_DSP_INSERTS; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (take && free_slot[slot]) begin
          ctx[slot] <= head_ctx;
          payload[slot] <= head_payload;
        end
        if (match[slot]) begin
          ok[slot] <= fsc_dsp_status == KN_ST_HIT;
          entry[slot] <= fsc_dsp_entry;
        end
      end
    end
  endgenerate

  // Count the inserts in flight for the checker and the probes
  reg [KN_DSP_INSERT_COUNT_W-1:0] count;

  always @(*) begin
    count = {KN_DSP_INSERT_COUNT_W{1'b0}};
    for (count_index = 0; count_index < KN_DSP_INSERTS; count_index = count_index + 1) begin
      count = count + {{(KN_DSP_INSERT_COUNT_W - 1) {1'b0}}, used[count_index]};
    end
  end

  assign waiting = count;

endmodule
