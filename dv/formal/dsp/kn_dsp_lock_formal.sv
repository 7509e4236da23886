// Lock table proof harness
module kn_dsp_lock_formal (
    input wire       clk,
    input wire       op_valid,
    input wire       op_release,
    input wire       op_probe,
    input wire [1:0] op_ctx,
    input wire [1:0] op_hash,
    input wire       res_ready,
    input wire [1:0] watch_first,
    input wire [1:0] watch_second
);

  localparam LOCKS = 2;
  localparam CTXS = 4;
  localparam [1:0] RES_ALLOC = 2'd0;
  localparam [1:0] RES_JOIN = 2'd1;
  localparam [1:0] RES_FREE = 2'd2;
  localparam [1:0] RES_PASS = 2'd3;

  // Result within this many cycles of res_ready high after the operation is taken
  localparam [2:0] ANSWER_BOUND = 3'd2;

  // Context states of the reference
  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] ARRIVING = 3'd1;
  localparam [2:0] WAITING = 3'd2;
  localparam [2:0] OWNER = 3'd3;
  localparam [2:0] RELEASING = 3'd4;

  integer i;
  integer j;

  // Hold reset in the first cycle only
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
      .op_probe   (op_probe),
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
  reg [CTXS-1:0] probing;

  // Watched pair: set while the first context arrived before the second and still waits
  reg [1:0] first_q;
  reg [1:0] second_q;
  reg first_older;
  reg [2:0] answer_wait;

  wire op_fire = op_valid && op_ready;
  wire res_fire = res_valid && res_ready;

  // Drive only legal operations: an arrival from an idle context, a release from an owner
  always @(*) begin
    if (rst_n) begin
      assume (watch_first == first_q);
      assume (watch_second == second_q);
      if (op_valid) begin
        if (op_release) begin
          assume (state[op_ctx] == OWNER);
          assume (flow[op_ctx] == op_hash);
        end else begin
          assume (state[op_ctx] == IDLE);
        end
      end
    end
  end

  // Holders and waiters of the result's flow
  reg holder;
  reg waiter;

  always @(*) begin
    holder = 1'b0;
    waiter = 1'b0;
    for (i = 0; i < CTXS; i = i + 1) begin
      if (i != res_ctx && flow[i] == res_hash) begin
        if (state[i] == OWNER || state[i] == RELEASING) holder = 1'b1;
        if (state[i] == WAITING) waiter = 1'b1;
      end
    end
  end

  // Every result names a context in the state its kind needs, so none is lost or doubled
  always @(*) begin
    if (rst_n && res_valid) begin
      assert (res_hash == flow[res_ctx]);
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
        end
      endcase
    end
  end

  // Waiters are served in arrival order
  always @(*) begin
    if (rst_n && res_valid && res_kind == RES_PASS && res_waiter == watch_second) begin
      assert (!(first_older && state[watch_first] == WAITING && flow[watch_first] == res_hash));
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
    // An allocation or a free in the result stage is in the table already
    if (res_valid && res_kind == RES_ALLOC) holders = holders + 1'b1;
    if (res_valid && res_kind == RES_FREE) holders = holders - 1'b1;
    if (rst_n) begin
      assert (used == holders);
    end
  end

  // A taken operation of the watched context is answered within the bound
  always @(*) begin
    if (rst_n) begin
      assert (answer_wait <= ANSWER_BOUND);
    end
  end

  // Entry freed in the last cycle
  reg last_free = 1'b0;
  reg last_free_index = 1'b0;

  always @(posedge clk) begin
    last_free <= rst_n && u_lock.do_free;
    last_free_index <= u_lock.hit_index;
  end

  // Invariants that tie the table and its pipeline to the reference. They are proved with the
  // properties above and let the unbounded engines close the induction.
  reg [1:0] head;
  reg [1:0] walk;
  reg [2:0] position[CTXS];
  reg [CTXS-1:0] on_chain;
  reg chain_ends;
  reg pipeline_has;
  reg pick_open;
  reg [CTXS-1:0] queued;
  reg [CTXS-1:0] heads;
  reg [LOCKS:0] arrivals_in_flight;

  always @(*) begin
    if (rst_n) begin
      // Pipeline stages hold the contexts that are arriving or releasing
      if (u_lock.s1_valid) begin
        assert (state[u_lock.s1_ctx] == (u_lock.s1_release ? RELEASING : ARRIVING));
        assert (flow[u_lock.s1_ctx] == u_lock.s1_hash);
        assert (u_lock.s1_release ? !u_lock.s1_probe : probing[u_lock.s1_ctx] == u_lock.s1_probe);
      end
      if (u_lock.s2_valid) begin
        assert (state[u_lock.s2_ctx] == (u_lock.s2_release ? RELEASING : ARRIVING));
        assert (flow[u_lock.s2_ctx] == u_lock.s2_hash);
        assert (u_lock.s2_release ? !u_lock.s2_probe : probing[u_lock.s2_ctx] == u_lock.s2_probe);
      end
      if (res_valid) begin
        assert (state[res_ctx] == (res_kind == RES_FREE || res_kind == RES_PASS ? RELEASING : ARRIVING));
      end
      if (u_lock.s1_valid && u_lock.s2_valid) begin
        assert (u_lock.s1_ctx != u_lock.s2_ctx);
      end
      if (u_lock.s1_valid && res_valid) begin
        assert (u_lock.s1_ctx != res_ctx);
      end
      if (u_lock.s2_valid && res_valid) begin
        assert (u_lock.s2_ctx != res_ctx);
      end
      for (i = 0; i < CTXS; i = i + 1) begin
        pipeline_has = (u_lock.s1_valid && u_lock.s1_ctx == i) || (u_lock.s2_valid && u_lock.s2_ctx == i)
            || (res_valid && res_ctx == i);
        assert ((state[i] == ARRIVING || state[i] == RELEASING) == pipeline_has);
      end

      // Arrivals in flight never outnumber the free entries, counting an entry freed in the
      // last cycle as taken
      arrivals_in_flight = used + last_free + (u_lock.s1_valid && !u_lock.s1_release)
          + (u_lock.s2_valid && !u_lock.s2_release);
      assert (arrivals_in_flight <= LOCKS);

      // The corrected match of the update stage is the set of entries of its flow
      if (u_lock.s2_valid) begin
        for (i = 0; i < LOCKS; i = i + 1) begin
          assert (u_lock.s2_match[i] == (u_lock.entry_valid[i] && u_lock.entry_hash[i] == u_lock.s2_hash));
        end
      end

      // Free entry bookkeeping. The free pick lags a freed entry by one cycle, which the
      // arrival count above covers, so an allocation never waits for an entry.
      pick_open = !(&(u_lock.entry_valid | (last_free << last_free_index)));
      if (pick_open) assert (!u_lock.entry_valid[u_lock.free_index]);
      if (pick_open && last_free) assert (u_lock.free_index != last_free_index);
      if (u_lock.s2_valid && u_lock.need_alloc) assert (pick_open);
      if (last_free) assert (!u_lock.entry_valid[last_free_index]);
      if (u_lock.entry_valid[0] && u_lock.entry_valid[1]) begin
        assert (u_lock.entry_hash[0] != u_lock.entry_hash[1]);
      end
    end
  end

  // Walk each entry's waiter chain from its owner to its tail
  always @(*) begin
    // Waiters, with a join in the result stage that is on its chain already
    for (i = 0; i < CTXS; i = i + 1) begin
      queued[i] = state[i] == WAITING
          || (res_valid && res_kind == RES_JOIN && !probing[i] && res_ctx == i);
    end
    heads = {CTXS{1'b0}};
    on_chain = {CTXS{1'b0}};
    for (i = 0; i < CTXS; i = i + 1) position[i] = 3'd0;
    for (i = 0; i < LOCKS; i = i + 1) begin
      if (u_lock.entry_valid[i]) begin
        head = u_lock.entry_head[i];
        walk = head;
        chain_ends = head == u_lock.entry_tail[i];
        heads[head] = 1'b1;
        if (rst_n) begin
          assert (state[head] == OWNER || state[head] == RELEASING
                  || (res_valid && res_kind == RES_ALLOC && head == res_ctx)
                  || (res_valid && res_kind == RES_PASS && head == res_waiter));
          assert (flow[head] == u_lock.entry_hash[i]);
        end
        for (j = 1; j < CTXS; j = j + 1) begin
          if (!chain_ends) begin
            walk = u_lock.next_waiter[walk];
            if (rst_n) begin
              assert (queued[walk]);
              assert (flow[walk] == u_lock.entry_hash[i]);
              assert (!on_chain[walk]);
            end
            on_chain[walk] = 1'b1;
            position[walk] = j;
            chain_ends = walk == u_lock.entry_tail[i];
          end
        end
        if (rst_n) begin
          assert (chain_ends);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < CTXS; i = i + 1) begin
        // Every waiter is on its lock's chain and every holder heads an entry, except where
        // the result stage has moved the head already
        if (queued[i] && !(res_valid && res_kind == RES_PASS && res_waiter == i)) assert (on_chain[i]);
        if ((state[i] == OWNER || state[i] == RELEASING)
            && !(res_valid && (res_kind == RES_FREE || res_kind == RES_PASS) && res_ctx == i)) begin
          assert (heads[i]);
        end
      end
      if (res_valid && res_kind == RES_ALLOC) assert (heads[res_ctx]);
      if (res_valid && res_kind == RES_PASS) assert (heads[res_waiter] && !on_chain[res_waiter]);
      if (res_valid && (res_kind == RES_FREE || res_kind == RES_PASS)) begin
        assert (!heads[res_ctx] && !on_chain[res_ctx]);
      end

      // The watched pair's chain order follows its arrival order
      if (first_older && queued[watch_first] && queued[watch_second]
          && flow[watch_first] == flow[watch_second]) begin
        assert (position[watch_first] < position[watch_second]);
      end
      if (first_older && state[watch_first] == ARRIVING) begin
        assert (state[watch_second] == ARRIVING);
        if (res_valid && res_ctx == watch_first) begin
          assert ((u_lock.s2_valid && u_lock.s2_ctx == watch_second)
                  || (u_lock.s1_valid && u_lock.s1_ctx == watch_second));
        end else begin
          assert (u_lock.s2_valid && u_lock.s2_ctx == watch_first);
          assert (u_lock.s1_valid && u_lock.s1_ctx == watch_second);
        end
      end
      // The watched operation's wait so far, by stage
      if (!(state[watch_first] == ARRIVING || state[watch_first] == RELEASING)) begin
        assert (answer_wait == 3'd0);
      end
      if (u_lock.s1_valid && u_lock.s1_ctx == watch_first) begin
        assert (answer_wait == 3'd0);
      end
      if (u_lock.s2_valid && u_lock.s2_ctx == watch_first) begin
        assert (answer_wait <= 3'd1);
      end
    end
  end

  // Track the reference
  always @(posedge clk) begin
    first_q  <= watch_first;
    second_q <= watch_second;
    if (!rst_n) begin
      for (i = 0; i < CTXS; i = i + 1) begin
        state[i] <= IDLE;
        flow[i]  <= 2'd0;
      end
      probing <= {CTXS{1'b0}};
      first_older <= 1'b0;
      answer_wait <= 3'd0;
    end else begin
      if (res_fire) begin
        case (res_kind)
          RES_ALLOC: state[res_ctx] <= OWNER;
          RES_JOIN:  state[res_ctx] <= probing[res_ctx] ? IDLE : WAITING;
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
          probing[op_ctx] <= op_probe;
        end
      end

      // Order of the watched pair
      if (op_fire && !op_release && op_ctx == watch_second) begin
        first_older <= state[watch_first] == ARRIVING || state[watch_first] == WAITING;
      end else if (op_fire && !op_release && op_ctx == watch_first) begin
        first_older <= 1'b0;
      end

      // Cycles with res_ready high that the watched context's operation has waited
      if (res_fire && res_ctx == watch_first) begin
        answer_wait <= 3'd0;
      end else if ((state[watch_first] == ARRIVING || state[watch_first] == RELEASING) && res_ready
                   && answer_wait != 3'd7) begin
        answer_wait <= answer_wait + 1'b1;
      end
    end
  end

endmodule
