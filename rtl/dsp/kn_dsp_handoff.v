// Dispatcher handoff to the head waiter and ready list
module kn_dsp_handoff (
    clk,
    rst_n,
    hand_in_valid,
    hand_in_ready,
    hand_in_data,
    answer,
    answer_ctx,
    cmd_ready,
    hand_lookup,
    hand_cmd,
    b_hand,
    hand_waiter,
    hand_b_data,
    b_rd_req,
    b_rd_grant,
    pair_b_req,
    pair_b_grant,
    entry_ready_valid,
    entry_ctx,
    ready_entry_grant,
    dispatch_pop,
    pair_pop,
    ready_push,
    ready_push_ctx,
    ready_pop,
    ready_head,
    ready_count
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire hand_in_valid;
  output wire hand_in_ready;
  input wire [KN_DSP_HAND_W-1:0] hand_in_data;
  input wire answer;
  input wire [KN_CTX_W-1:0] answer_ctx;
  input wire cmd_ready;
  output wire hand_lookup;
  output wire [KN_DSP_CMD_W-1:0] hand_cmd;
  output wire b_hand;
  output wire [KN_CTX_W-1:0] hand_waiter;
  output wire [KN_DSP_B_W-1:0] hand_b_data;
  input wire b_rd_req;
  output wire b_rd_grant;
  input wire pair_b_req;
  output wire pair_b_grant;
  input wire entry_ready_valid;
  input wire [KN_CTX_W-1:0] entry_ctx;
  output wire ready_entry_grant;
  input wire dispatch_pop;
  input wire pair_pop;
  output wire ready_push;
  output wire [KN_CTX_W-1:0] ready_push_ctx;
  output wire ready_pop;
  output reg [KN_CTX_W-1:0] ready_head;
  output reg [KN_CTX_W:0] ready_count;

  localparam integer HAND_DEPTH = 2;
  localparam integer HAND_COUNT_W = $clog2(HAND_DEPTH) + 1;

  localparam H_EMPTY = 1'b0;
  localparam H_DECIDE = 1'b1;

  // Queue handoffs behind the lock stage
  wire hand_valid;
  wire hand_pop;
  wire [HAND_COUNT_W-1:0] hand_count;
  wire [KN_DSP_HAND_W-1:0] hand_head;

  kn_fifo #(
      .WIDTH  (KN_DSP_HAND_W),
      .DEPTH  (HAND_DEPTH),
      .USE_RAM(0)
  ) u_handoff_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hand_in_valid),
      .in_ready (hand_in_ready),
      .in_data  (hand_in_data),
      .out_valid(hand_valid),
      .out_ready(hand_pop),
      .out_data (hand_head),
      .count    (hand_count)
  );

  reg hand_state;
  reg [KN_CTX_W-1:0] hand_w;
  reg [KN_DSP_PAY_W-1:0] hand_payload;
  reg [KN_DSP_D_W-1:0] hand_view;

  wire [KN_LINE_W-1:0] hand_line = hand_payload[KN_DSP_PAY_LINE_LSB+:KN_LINE_W];
  wire [KN_DSP_MODE_W-1:0] hand_mode = hand_payload[KN_DSP_PAY_MODE_LSB+:KN_DSP_MODE_W];
  wire [KN_STATUS_W-1:0] hand_status = hand_payload[KN_DSP_PAY_HSTATUS_LSB+:KN_STATUS_W];
  wire [KN_DSP_ENTRY_W-1:0] hand_entry = hand_payload[KN_DSP_PAY_ENTRY_LSB+:KN_DSP_ENTRY_W];

  // Keep the direct decision in a second register (hand_due) for everything but the line write.
  // The line array's write enable (answer || hand_direct) drives nine macro pins inside a kept
  // RAM module, which ABC takes for one light load, so no other logic may share its gate.
  reg hand_due;

  wire deciding = hand_state == H_DECIDE;
  wire hand_direct = deciding && hand_mode == KN_DSP_MODE_DIRECT;
  wire hand_relookup = deciding && !hand_direct;

  // Line writes and ready pushes wait for answers from the cache
  assign b_hand = hand_direct && !answer;
  assign b_rd_grant = b_rd_req && !answer && !hand_due;
  assign pair_b_grant = pair_b_req && !answer && !hand_due && !b_rd_req;
  assign hand_waiter = hand_w;
  assign hand_b_data = {hand_entry, hand_status, hand_line};

  assign hand_lookup = hand_relookup && cmd_ready;
  assign hand_cmd = {
    KN_DSP_OP_LOOKUP,
    hand_w,
    1'b0,
    1'b0,
    hand_view[KN_DSP_D_PARTNER],
    hand_view[KN_DSP_D_SEQ_LSB+:KN_SEQ_W],
    {KN_DSP_ENTRY_W{1'b0}},
    {KN_STATUS_W{1'b0}},
    {KN_DSP_MODE_W{1'b0}},
    hand_view[KN_DSP_D_SYN],
    {KN_DSP_DISP_W{1'b0}},
    {KN_AGE_CLASS_W{1'b0}},
    hand_view[KN_DSP_D_STAMP_LSB+:KN_STAMP_W],
    hand_view[KN_DSP_D_HASH_LSB+:KN_HASH_W],
    {(KN_LINE_W - KN_KEY_W) {1'b0}},
    hand_view[KN_KEY_W-1:0]
  };

  wire decide_done = (hand_due && !answer) || hand_lookup;

  assign hand_pop = hand_valid && (hand_state == H_EMPTY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_state <= H_EMPTY;
    end else begin
      case (hand_state)
        H_EMPTY: if (hand_pop) hand_state <= H_DECIDE;
        default: if (decide_done) hand_state <= H_EMPTY;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_due <= 1'b0;
    end else if (hand_pop) begin
      hand_due <= hand_head[KN_DSP_PAY_MODE_LSB+:KN_DSP_MODE_W] == KN_DSP_MODE_DIRECT;
    end else begin
      hand_due <= hand_due && answer;
    end
  end

  always @(posedge clk) begin
    if (hand_pop) begin
      hand_view <= hand_head[KN_DSP_HAND_W-1-:KN_DSP_D_W];
      hand_w <= hand_head[KN_CTX_W+KN_DSP_PAY_W-1-:KN_CTX_W];
      hand_payload <= hand_head[KN_DSP_PAY_W-1:0];
    end
  end

  // Ready list, linked through the contexts
  reg [KN_CTX_W-1:0] ready_next [0:KN_CTXS-1];
  reg [KN_CTX_W-1:0] ready_tail;

  assign ready_pop = dispatch_pop || pair_pop;

  // Answers push first, then handoffs, then the parser side
  assign ready_entry_grant = !answer && !hand_due;
  wire held_push = hand_due || entry_ready_valid;
  wire [KN_CTX_W-1:0] held_ctx = hand_due ? hand_w : entry_ctx;
  assign ready_push = answer || held_push;
  assign ready_push_ctx = answer ? answer_ctx : held_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_head  <= {KN_CTX_W{1'b0}};
      ready_tail  <= {KN_CTX_W{1'b0}};
      ready_count <= {(KN_CTX_W + 1) {1'b0}};
    end else begin
      if (ready_push && (ready_count == 0 || (ready_pop && ready_count == 1))) begin
        ready_head <= ready_push_ctx;
      end else if (ready_pop) begin
        ready_head <= ready_next[ready_head];
      end
      if (ready_push) begin
        ready_tail <= ready_push_ctx;
      end
      if (ready_push && !ready_pop) begin
        ready_count <= ready_count + 1'b1;
      end else if (ready_pop && !ready_push) begin
        ready_count <= ready_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ready_push && ready_count != 0) begin
      ready_next[ready_tail] <= ready_push_ctx;
    end
  end

  wire unused = ^{hand_count, hand_payload};

endmodule
