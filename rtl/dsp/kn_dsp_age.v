// Age checks
module kn_dsp_age (
    clk,
    rst_n,
    active,
    cfg_age_timeout,
    age_dsp_valid,
    age_dsp_ready,
    age_dsp_hash,
    age_dsp_key,
    age_dsp_now,
    dsp_age_valid,
    dsp_age_result,
    spare,
    lock_free,
    free_ctx,
    age_take,
    age_held,
    age_room,
    age_payload,
    age_state,
    res_fire,
    res_ctx,
    res_kind,
    age_probe_result,
    age_skip,
    res_quiet,
    fsc_dsp_valid,
    fsc_dsp_op,
    fsc_dsp_ctx,
    fsc_dsp_status,
    fsc_dsp_line,
    fsc_dsp_entry,
    age_answer,
    rel_push,
    age_rel_push,
    age_rel_data
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire [KN_AGE_CLASSES*KN_STAMP_W-1:0] cfg_age_timeout;
  input wire age_dsp_valid;
  output reg age_dsp_ready;
  input wire [KN_HASH_W-1:0] age_dsp_hash;
  input wire [KN_KEY_W-1:0] age_dsp_key;
  input wire [KN_STAMP_W-1:0] age_dsp_now;
  output reg dsp_age_valid;
  output reg [1:0] dsp_age_result;
  input wire spare;
  input wire lock_free;
  input wire [KN_CTX_W-1:0] free_ctx;
  output wire age_take;
  output wire age_held;
  output wire age_room;
  output wire [KN_DSP_PAY_W-1:0] age_payload;
  output reg [2:0] age_state;
  input wire res_fire;
  input wire [KN_CTX_W-1:0] res_ctx;
  input wire [1:0] res_kind;
  output wire age_probe_result;
  output wire age_skip;
  output wire res_quiet;
  input wire fsc_dsp_valid;
  input wire [KN_DSP_OP_W-1:0] fsc_dsp_op;
  input wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  input wire [KN_STATUS_W-1:0] fsc_dsp_status;
  input wire [KN_LINE_W-1:0] fsc_dsp_line;
  input wire [KN_DSP_ENTRY_W-1:0] fsc_dsp_entry;
  output wire age_answer;
  input wire rel_push;
  output wire age_rel_push;
  output wire [KN_DSP_REL_W-1:0] age_rel_data;

  localparam [2:0] AGE_IDLE = 3'd0;
  localparam [2:0] AGE_LOCK = 3'd1;
  localparam [2:0] AGE_WAIT = 3'd2;
  localparam [2:0] AGE_JUDGE = 3'd3;
  localparam [2:0] AGE_RELEASE = 3'd4;
  localparam [2:0] AGE_FREE = 3'd5;
  localparam [2:0] AGE_HELD = 3'd6;

  reg [KN_CTX_W-1:0] age_ctx;
  reg [KN_HASH_W-1:0] age_hash;
  reg [KN_KEY_W-1:0] age_key;
  reg [KN_STAMP_W-1:0] age_now;
  reg age_present;
  reg age_expired;
  reg [KN_STAMP_W-1:0] age_stamp;
  reg [KN_STAMP_W-1:0] age_idle;
  reg [KN_AGE_CLASS_W-1:0] age_class;
  reg [KN_DSP_ENTRY_W-1:0] age_entry;

  // Offer to take a check after a cycle in which no packet and no release wanted the lock
  // stage, one at a time. The ready is a register so that no path runs from the parser or the
  // cache to kn_age. A taken check is held until the lock stage is free, and a packet that the
  // parser offers in the cycle of the take queues behind it.
  wire age_accept = age_dsp_valid && age_dsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_dsp_ready <= 1'b0;
    end else begin
      age_dsp_ready <= active && age_state == AGE_IDLE && !age_accept && spare;
    end
  end

  assign age_held = age_state == AGE_HELD;
  assign age_take = age_held && lock_free;
  assign age_room = age_state != AGE_IDLE && age_state != AGE_FREE;

  assign age_payload = {
    2'd0,
    {KN_SEQ_W{1'b0}},
    {KN_DSP_ENTRY_W{1'b0}},
    {KN_STATUS_W{1'b0}},
    2'd0,
    1'b0,
    3'd0,
    {KN_AGE_CLASS_W{1'b0}},
    {KN_STAMP_W{1'b0}},
    age_hash,
    {(KN_LINE_W - KN_KEY_W) {1'b0}},
    age_key
  };

  // Lock stage results of the check
  wire age_result_ctx = res_fire && res_ctx == age_ctx;
  assign age_probe_result = age_state == AGE_LOCK && res_ctx == age_ctx;
  assign age_skip = age_probe_result && res_kind == KN_DSP_RES_JOIN;
  assign res_quiet = age_state == AGE_FREE && res_ctx == age_ctx && !age_expired;

  // Answer from the cache
  assign age_answer = age_state == AGE_WAIT && fsc_dsp_valid && fsc_dsp_op == KN_DSP_OP_LOOKUP &&
                      fsc_dsp_ctx == age_ctx;
  wire answer_found = fsc_dsp_status == KN_ST_HIT || fsc_dsp_status == KN_ST_POISONED;
  wire answer_same = fsc_dsp_line[KN_KEY_W-1:0] == age_key;

  // Compare the idle time with the class timeout. The check's current stamp was sampled when
  // kn_age queued it, so a packet that arrived since can leave the flow a newer stamp. A negative
  // difference means no idle time, and its wrapped value must not expire the flow.
  wire [KN_STAMP_W-1:0] age_timeout = cfg_age_timeout[age_class*KN_STAMP_W+:KN_STAMP_W];
  wire [KN_STAMP_W-1:0] answer_stamp = fsc_dsp_line[KN_LINE_STAMP*8+:KN_STAMP_W];
  wire [KN_STAMP_W-1:0] answer_idle = age_now - answer_stamp;
  wire age_ahead = age_idle[KN_STAMP_W-1];

  // Release the lock through the retire queue. An expired flow is deleted as a delete
  // retire does, and every other check releases without a cache command.
  wire [KN_DSP_PAY_W-1:0] age_rel_payload = {
    2'd0,
    {KN_SEQ_W{1'b0}},
    age_expired ? age_entry : {KN_DSP_ENTRY_W{1'b0}},
    KN_ST_HIT,
    KN_DSP_MODE_RELOOKUP,
    1'b0,
    age_expired ? KN_DISP_DELETE : KN_DISP_DISCARD,
    age_class,
    age_stamp,
    age_hash,
    {(KN_LINE_W - KN_KEY_W) {1'b0}},
    age_key
  };

  assign age_rel_push = age_state == AGE_RELEASE && !rel_push;
  assign age_rel_data = {KN_DSP_REL_LOCK, age_ctx, {KN_DESC_W{1'b0}}, age_rel_payload};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_state <= AGE_IDLE;
      dsp_age_valid <= 1'b0;
      dsp_age_result <= KN_AGE_KEPT;
    end else begin
      dsp_age_valid <= 1'b0;
      case (age_state)
        AGE_IDLE: if (age_accept) age_state <= AGE_HELD;
        AGE_HELD: if (age_take) age_state <= AGE_LOCK;
        AGE_LOCK: begin
          if (age_result_ctx) begin
            if (res_kind == KN_DSP_RES_JOIN) begin
              age_state <= AGE_IDLE;
              dsp_age_valid <= 1'b1;
              dsp_age_result <= KN_AGE_SKIPPED;
            end else begin
              age_state <= AGE_WAIT;
            end
          end
        end
        AGE_WAIT: if (age_answer) age_state <= AGE_JUDGE;
        AGE_JUDGE: age_state <= AGE_RELEASE;
        AGE_RELEASE: if (age_rel_push) age_state <= AGE_FREE;
        default: begin
          if (age_result_ctx) begin
            age_state <= AGE_IDLE;
            dsp_age_valid <= 1'b1;
            dsp_age_result <= !age_present ? KN_AGE_GONE :
                (age_expired ? KN_AGE_EXPIRED : KN_AGE_KEPT);
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (age_accept) begin
      age_hash <= age_dsp_hash;
      age_key <= age_dsp_key;
      age_now <= age_dsp_now;
    end
    if (age_take) begin
      age_ctx <= free_ctx;
    end
    if (age_answer) begin
      age_present <= answer_found && answer_same;
      age_stamp <= answer_stamp;
      age_idle <= answer_idle;
      age_class <= fsc_dsp_line[KN_LINE_HW*8+KN_HW_CLASS_LSB+:KN_AGE_CLASS_W];
      age_entry <= fsc_dsp_entry;
    end
    if (age_state == AGE_JUDGE) begin
      age_expired <= age_present && !age_ahead && age_idle > age_timeout;
    end
  end

  wire unused = ^{fsc_dsp_line[KN_LINE_W-1:KN_LINE_STATE*8], fsc_dsp_line[KN_LINE_STAMP*8-1:KN_LINE_HW*8+5],
                 fsc_dsp_line[KN_LINE_HW*8+1:KN_KEY_W]};

endmodule
