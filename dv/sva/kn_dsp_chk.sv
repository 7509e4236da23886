// Dispatcher checkers

// The lock checker shares this file with the unit checker
/* verilator lint_off DECLFILENAME */

// Dispatcher ports and queues
module kn_dsp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         dsp_fsc_valid,
    input logic         dsp_fsc_ready,
    input logic [  1:0] dsp_fsc_op,
    input logic [  7:0] dsp_fsc_ctx,
    input logic         dsp_fex_ctx_valid,
    input logic         dsp_fex_ctx_ready,
    input logic [  7:0] dsp_fex_ctx,
    input logic         fex_dsp_ready,
    input logic         dsp_cl_valid,
    input logic [  5:0] dsp_cl_thread,
    input logic         dsp_cl_beat,
    input logic [ 63:0] cl_dsp_idle,
    input logic         rel_push,
    input logic         rel_push_ready,
    input logic [  8:0] ready_count,
    input logic [255:0] ctx_free,
    input logic         age_dsp_valid,
    input logic         age_dsp_ready,
    input logic         fex_dsp_valid,
    input logic         rel_valid,
    input logic         dsp_age_valid,
    input logic [  2:0] age_state,
    input logic         status_drained,
    input logic [  8:0] free_count,
    input logic         pair_push,
    input logic         pair_room,
    input logic         pair_key_push,
    input logic         pair_key_room,
    input logic         pair_enter,
    input logic         dsp_ord_valid,
    input logic         pair_rel_push,
    input logic         rel_push_any,
    input logic         offer_load,
    input logic [  7:0] offer_pick,
    input logic         age_take,
    input logic [  7:0] age_pick,
    input logic         hand_due,
    input logic         hand_direct,
    input logic         entry_need_a,
    input logic         entry_write_a,
    input logic         pair_mark,
    input logic [  7:0] pair_mark_ctx,
    input logic [  7:0] ready_head
);

  // Cache commands hold until taken
  a_fsc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_fsc_valid && !dsp_fsc_ready |=> dsp_fsc_valid && $stable(
      dsp_fsc_op
  ) && $stable(
      dsp_fsc_ctx
  ));

  // Context offers hold until taken and never name a free context
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_fex_ctx_valid && !dsp_fex_ctx_ready |=> dsp_fex_ctx_valid && $stable(
      dsp_fex_ctx
  ));
  a_ctx_taken :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_fex_ctx_valid |-> !ctx_free[dsp_fex_ctx]);

  // The picks made a cycle ahead still name free contexts when they are taken
  a_offer_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_load |-> ctx_free[offer_pick]);
  a_age_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) age_take |-> ctx_free[age_pick]);

  // Beat 0 goes to a free thread, and beat 1 of the same thread follows at once
  a_beat0_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_cl_valid && !dsp_cl_beat |-> cl_dsp_idle[dsp_cl_thread]);
  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_cl_valid && !dsp_cl_beat |=> dsp_cl_valid && dsp_cl_beat && $stable(
      dsp_cl_thread
  ));

  // Retire never waits
  a_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> rel_push_ready);

  // The ready list never holds more than the pool
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count <= 9'd256);

  // The ready list's copy of the handoff's direct state never differs from it
  a_hand_due :
  assert property (@(posedge clk) disable iff (!rst_n) hand_due == hand_direct);

  // The fields array's own write flag never differs from the entry's
  a_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_a == entry_need_a);

  // Drained only with at most the offered and the parser's idle context out of the pool
  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) status_drained |-> $past(
      $countones(~ctx_free)
  ) <= 2);

  // Age checks take spare lock cycles only, one at a time, and each gets one outcome
  a_age_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_dsp_ready |-> $past(!fex_dsp_valid && !rel_valid));
  a_age_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_dsp_valid && age_dsp_ready |=> !age_dsp_ready);
  a_age_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_age_valid |-> $past(age_state) != 3'd0);

  // The free count follows the pool exactly
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == $countones(ctx_free));

  // Partner commands never find their queues full, and each held record leaves the cycle
  // after its command enters the lock stage
  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> pair_room);
  a_pair_key_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_key_push |-> pair_key_room);
  a_pair_record :
  assert property (@(posedge clk) disable iff (!rst_n) pair_enter |=> dsp_ord_valid);
  a_pair_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_rel_push |-> rel_push_any);

  // A partner flag is never read at the head of the ready list while its mark is pending
  a_pair_mark_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_mark && ready_count != 0 |-> ready_head != pair_mark_ctx);

  // Nothing is accepted in reset or in the first cycle after it
  a_reset_ready :
  assert property (@(posedge clk) $rose(rst_n) |-> !fex_dsp_ready);

  // Partner command enters the lock stage
  c_pair_enter :
  cover property (@(posedge clk) disable iff (!rst_n) pair_enter);

endmodule

// Lock table against a reference of every context's lock state
module kn_dsp_lock_chk #(
    parameter int LOCK_W = 8,
    parameter int CTXS   = 256,
    parameter int CTX_W  = 8,
    parameter int HASH_W = 41
) (
    input logic              clk,
    input logic              rst_n,
    input logic              op_valid,
    input logic              op_ready,
    input logic              op_release,
    input logic              op_probe,
    input logic [ CTX_W-1:0] op_ctx,
    input logic [HASH_W-1:0] op_hash,
    input logic              res_valid,
    input logic              res_ready,
    input logic [       1:0] res_kind,
    input logic [ CTX_W-1:0] res_ctx,
    input logic [ CTX_W-1:0] res_waiter,
    input logic [HASH_W-1:0] res_hash,
    input logic [  LOCK_W:0] used
);

  typedef enum logic [2:0] {
    IDLE,
    ARRIVING,
    WAITING,
    OWNER,
    RELEASING
  } state_t;

  state_t                       state                             [CTXS];
  logic            [HASH_W-1:0] flow                              [CTXS];
  longint unsigned              arrival                           [CTXS];
  longint unsigned              arrivals;
  logic            [  CTXS-1:0] probing;
  logic                         holder;
  logic                         waiter;
  logic                         oldest;
  int                           holders;
  int                           flow_holders;
  logic            [       2:0] answer_wait                       [CTXS];
  logic                         answer_late;

  wire                          op_fire = op_valid && op_ready;
  wire                          res_fire = res_valid && res_ready;

  // Holders and waiters of the result's flow
  always_comb begin
    holder  = 1'b0;
    waiter  = 1'b0;
    oldest  = 1'b1;
    holders = 0;
    flow_holders = 0;
    answer_late = 1'b0;
    for (int c = 0; c < CTXS; c++) begin
      if (answer_wait[c] > 3'd2) answer_late = 1'b1;
      if (state[c] == OWNER || state[c] == RELEASING) holders++;
      if ((state[c] == OWNER || state[c] == RELEASING) && flow[c] == res_hash) flow_holders++;
      if (c != int'(res_ctx) && flow[c] == res_hash) begin
        if (state[c] == OWNER || state[c] == RELEASING) holder = 1'b1;
        if (state[c] == WAITING) begin
          waiter = 1'b1;
          if (c != int'(res_waiter) && arrival[c] < arrival[res_waiter]) oldest = 1'b0;
        end
      end
    end
  end

  // Track the reference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        state[c] <= IDLE;
        flow[c] <= '0;
        arrival[c] <= 0;
      end
      arrivals <= 0;
      probing <= '0;
    end else begin
      if (res_fire) begin
        case (res_kind)
          2'd0: state[res_ctx] <= OWNER;
          2'd1: state[res_ctx] <= probing[res_ctx] ? IDLE : WAITING;
          2'd2: state[res_ctx] <= IDLE;
          default: begin
            state[res_ctx] <= IDLE;
            state[res_waiter] <= OWNER;
          end
        endcase
      end
      if (op_fire) begin
        state[op_ctx] <= op_release ? RELEASING : ARRIVING;
        if (!op_release) begin
          probing[op_ctx] <= op_probe;
          flow[op_ctx] <= op_hash;
          arrival[op_ctx] <= arrivals;
          arrivals <= arrivals + 1;
        end
      end
    end
  end

  // Legal operations: arrivals from idle contexts, releases from owners of their own lock
  a_arrive_idle :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && !op_release |-> state[op_ctx] == IDLE);
  a_release_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire && op_release |-> state[op_ctx] == OWNER && flow[op_ctx] == op_hash);

  // Every result names its context's own flow
  a_result_flow :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> flow[res_ctx] == res_hash);

  // One owner per lock
  a_alloc_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_kind == 2'd0 |-> state[res_ctx] == ARRIVING && !holder && !waiter);
  a_join_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_kind == 2'd1 |-> state[res_ctx] == ARRIVING && holder);

  // No lost waiter: a lock is freed only without waiters, and passes to the oldest
  a_free_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_kind == 2'd2 |-> state[res_ctx] == RELEASING && !waiter);
  a_pass_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_kind == 2'd3 |-> state[res_ctx] == RELEASING && state[res_waiter] == WAITING
      && flow[res_waiter] == res_hash && oldest);

  // Every lock is freed with its last holder. An allocation or a free in the result stage is in
  // the table already.
  a_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(used) == holders + int'(res_valid && res_kind == 2'd0) - int'(res_valid && res_kind == 2'd2));

  // At most one owner of the result's lock, and a pass leaves the waiter as the only one
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> flow_holders <= 1);
  a_pass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_kind == 2'd3 |-> !holder);

  // Count the cycles with res_ready high that each taken operation waits, outside the cycle
  // it is answered in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) answer_wait[c] <= 3'd0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (res_fire && int'(res_ctx) == c) begin
          answer_wait[c] <= 3'd0;
        end else if ((state[c] == ARRIVING || state[c] == RELEASING) && res_ready && answer_wait[c] != 3'd7) begin
          answer_wait[c] <= answer_wait[c] + 3'd1;
        end
      end
    end
  end

  // Every operation, a release included, waits at most two cycles of res_ready high
  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !answer_late);

endmodule

// Insert decisions in flight
module kn_dsp_insert_chk #(
    parameter int SLOTS = 4,
    parameter int CTX_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             take,
    input logic [SLOTS-1:0] used,
    input logic [SLOTS-1:0] decided,
    input logic [SLOTS-1:0] match,
    input logic             outcome,
    input logic             release_valid,
    input logic             release_ready,
    input logic             release_failed_pair,
    input logic             fail_ready,
    input logic [CTX_W-1:0] head_ctx,
    input logic [CTX_W-1:0] ctx    [SLOTS]
);

  function automatic logic ctx_waiting(input logic [SLOTS-1:0] flags, input logic [CTX_W-1:0] ctxs[SLOTS],
                                       input logic [CTX_W-1:0] wanted);
    ctx_waiting = 1'b0;
    for (int i = 0; i < SLOTS; i++) if (flags[i] && ctxs[i] == wanted) ctx_waiting = 1'b1;
  endfunction

  // A slot is taken only when one is free, and never for a context that already waits
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !(&used));
  a_take_unique :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !ctx_waiting(used, ctx, head_ctx));

  // An outcome decides at most one slot, and only one that waits
  a_match_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
  a_match_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (match & ~(used & ~decided)) == '0);
  a_match_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) |match |-> outcome);

  // Only decided slots release, and a failed pair only while its log entry can be taken
  a_release_decided :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> |(used & decided));
  a_release_log :
  assert property (@(posedge clk) disable iff (!rst_n) release_failed_pair |-> fail_ready && release_ready);

endmodule

bind kn_dsp_insert kn_dsp_insert_chk #(
    .SLOTS(KN_DSP_INSERTS),
    .CTX_W(KN_CTX_W)
) u_kn_dsp_insert_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .take               (take),
    .used               (used),
    .decided            (decided),
    .match              (match),
    .outcome            (outcome),
    .release_valid      (release_valid),
    .release_ready      (release_ready),
    .release_failed_pair(release_failed_pair),
    .fail_ready         (fail_ready),
    .head_ctx           (head_ctx),
    .ctx                (ctx)
);

bind kn_dsp_lock kn_dsp_lock_chk #(
    .LOCK_W(LOCK_W),
    .CTXS  (CTXS),
    .CTX_W (CTX_W),
    .HASH_W(HASH_W)
) u_kn_dsp_lock_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .op_valid  (op_valid),
    .op_ready  (op_ready),
    .op_release(op_release),
    .op_probe  (op_probe),
    .op_ctx    (op_ctx),
    .op_hash   (op_hash),
    .res_valid (res_valid),
    .res_ready (res_ready),
    .res_kind  (res_kind),
    .res_ctx   (res_ctx),
    .res_waiter(res_waiter),
    .res_hash  (res_hash),
    .used      (used)
);

bind kn_dsp kn_dsp_chk u_kn_dsp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dsp_fsc_valid    (dsp_fsc_valid),
    .dsp_fsc_ready    (dsp_fsc_ready),
    .dsp_fsc_op       (dsp_fsc_op),
    .dsp_fsc_ctx      (dsp_fsc_ctx),
    .dsp_fex_ctx_valid(dsp_fex_ctx_valid),
    .dsp_fex_ctx_ready(dsp_fex_ctx_ready),
    .dsp_fex_ctx      (dsp_fex_ctx),
    .fex_dsp_ready    (fex_dsp_ready),
    .dsp_cl_valid     (dsp_cl_valid),
    .dsp_cl_thread    (dsp_cl_thread),
    .dsp_cl_beat      (dsp_cl_beat),
    .cl_dsp_idle      (cl_dsp_idle),
    .rel_push         (rel_push),
    .rel_push_ready   (rel_push_ready),
    .ready_count      (ready_count),
    .ctx_free         (ctx_free),
    .age_dsp_valid    (age_dsp_valid),
    .age_dsp_ready    (age_dsp_ready),
    .fex_dsp_valid    (fex_dsp_valid),
    .rel_valid        (rel_valid),
    .dsp_age_valid    (dsp_age_valid),
    .age_state        (age_state),
    .status_drained   (status_drained),
    .free_count       (free_count),
    .pair_push        (pair_in_valid),
    .pair_room        (u_partner.hold_in_ready),
    .pair_key_push    (u_partner.s5_valid),
    .pair_key_room    (u_partner.key_in_ready),
    .pair_enter       (pair_enter),
    .dsp_ord_valid    (dsp_ord_valid),
    .pair_rel_push    (pair_rel_push),
    .rel_push_any     (rel_push_ready),
    .offer_load       (offer_load),
    .offer_pick       (u_pool.lowest_free),
    .age_take         (age_take),
    .age_pick         (age_free_ctx),
    .hand_due         (u_handoff.hand_due),
    .hand_direct      (u_handoff.hand_direct),
    .entry_need_a     (u_entry.entry_need_a),
    .entry_write_a    (u_entry.entry_write_a),
    .pair_mark        (pair_mark),
    .pair_mark_ctx    (pair_mark_ctx),
    .ready_head       (ready_head)
);
