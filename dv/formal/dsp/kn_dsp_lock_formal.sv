// Lock table proof harness
module kn_dsp_lock_formal (
    input wire       clk,
    input wire       op_valid,
    input wire       op_release,
    input wire [1:0] op_ctx,
    input wire [1:0] op_hash,
    input wire       res_ready
);

  localparam LOCKS = 2;
  localparam CTXS = 4;
  localparam [1:0] RES_ALLOC = 2'd0;
  localparam [1:0] RES_JOIN = 2'd1;
  localparam [1:0] RES_FREE = 2'd2;
  localparam [1:0] RES_PASS = 2'd3;

  // Context states of the reference
  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] ARRIVING = 3'd1;
  localparam [2:0] WAITING = 3'd2;
  localparam [2:0] OWNER = 3'd3;
  localparam [2:0] RELEASING = 3'd4;

  integer i;
  integer j;

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire op_ready;
  wire res_valid;
  wire [1:0] res_kind;
  wire [1:0] res_ctx;
  wire [1:0] res_waiter;
  wire [1:0] res_hash;
  wire res_lock;
  wire res_payload;
  wire [1:0] used;
  wire peek_valid;
  wire [1:0] peek_waiter;
  wire peek_move;

  kn_dsp_lock #(
      .LOCKS    (LOCKS),
      .LOCK_W   (1),
      .CTXS     (CTXS),
      .CTX_W    (2),
      .HASH_W   (2),
      .PAYLOAD_W(1)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_release (op_release),
      .op_probe   (1'b0),
      .op_ctx     (op_ctx),
      .op_hash    (op_hash),
      .op_payload (1'b0),
      .res_valid  (res_valid),
      .res_ready  (res_ready),
      .res_kind   (res_kind),
      .res_ctx    (res_ctx),
      .res_waiter (res_waiter),
      .res_hash   (res_hash),
      .res_lock   (res_lock),
      .res_payload(res_payload),
      .peek_valid (peek_valid),
      .peek_waiter(peek_waiter),
      .peek_move  (peek_move),
      .used       (used)
  );

  // Reference state of every context
  reg [2:0] state[CTXS];
  reg [1:0] flow[CTXS];
  reg [CTXS-1:0] older[CTXS];

  wire op_fire = op_valid && op_ready;
  wire res_fire = res_valid && res_ready;

  // Drive only legal operations: an arrival from an idle context, a release from an owner
  always @(*) begin
    if (rst_n && op_valid) begin
      if (op_release) begin
        assume (state[op_ctx] == OWNER);
        assume (flow[op_ctx] == op_hash);
      end else begin
        assume (state[op_ctx] == IDLE);
      end
    end
  end

  // Count the live holders and waiters of the result's flow
  reg holder;
  reg waiter;
  reg oldest;

  always @(*) begin
    holder = 1'b0;
    waiter = 1'b0;
    oldest = 1'b1;
    for (i = 0; i < CTXS; i = i + 1) begin
      if (i != res_ctx && flow[i] == res_hash) begin
        if (state[i] == OWNER || state[i] == RELEASING) holder = 1'b1;
        if (state[i] == WAITING) begin
          waiter = 1'b1;
          if (i != res_waiter && older[i][res_waiter]) oldest = 1'b0;
        end
      end
    end
  end

  // Check every result against the reference
  always @(*) begin
    if (rst_n && res_valid) begin
      case (res_kind)
        RES_ALLOC: begin
          assert (state[res_ctx] == ARRIVING);
          assert (!holder && !waiter);
        end
        RES_JOIN: begin
          assert (state[res_ctx] == ARRIVING);
          assert (holder);
        end
        RES_FREE: begin
          assert (state[res_ctx] == RELEASING);
          assert (!waiter);
        end
        default: begin
          assert (state[res_ctx] == RELEASING);
          assert (state[res_waiter] == WAITING);
          assert (flow[res_waiter] == res_hash);
          assert (oldest);
        end
      endcase
    end
  end

  // One owner per flow
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < CTXS; i = i + 1) begin
        for (j = 0; j < CTXS; j = j + 1) begin
          if (i != j && flow[i] == flow[j]) begin
            assert (!((state[i] == OWNER || state[i] == RELEASING)
                      && (state[j] == OWNER || state[j] == RELEASING)));
          end
        end
      end
    end
  end

  // Every lock in use has a holder, so no entry leaks
  reg [LOCKS:0] holders;

  always @(*) begin
    holders = 0;
    for (i = 0; i < CTXS; i = i + 1) begin
      if (state[i] == OWNER || state[i] == RELEASING) holders = holders + 1'b1;
    end
    if (rst_n) begin
      assert (used == holders);
    end
  end

  // Track the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CTXS; i = i + 1) begin
        state[i] <= IDLE;
        flow[i]  <= 2'd0;
        older[i] <= {CTXS{1'b0}};
      end
    end else begin
      if (res_fire) begin
        case (res_kind)
          RES_ALLOC: state[res_ctx] <= OWNER;
          RES_JOIN:  state[res_ctx] <= WAITING;
          RES_FREE:  state[res_ctx] <= IDLE;
          default: begin
            state[res_ctx] <= IDLE;
            state[res_waiter] <= OWNER;
          end
        endcase
      end
      if (op_fire) begin
        state[op_ctx] <= op_release ? RELEASING : ARRIVING;
        if (!op_release) begin
          flow[op_ctx] <= op_hash;
          for (i = 0; i < CTXS; i = i + 1) begin
            older[i][op_ctx] <= state[i] == ARRIVING || state[i] == WAITING;
            older[op_ctx][i] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
