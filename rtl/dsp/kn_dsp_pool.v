// Context pool and per-context flags
module kn_dsp_pool (
    clk,
    rst_n,
    active,
    dsp_fex_ctx_valid,
    dsp_fex_ctx_ready,
    dsp_fex_ctx,
    offer_load,
    entry_take,
    fex_dsp_ctx,
    fex_dsp_reissue,
    in_owner,
    in_no_flow,
    in_ended,
    entry_ended,
    entry_ctx,
    rel_free,
    rel_ctx,
    keep_due,
    keep_ctx,
    pair_enter,
    pair_enter_ctx,
    res_fire,
    res_kind,
    res_ctx,
    res_waiter,
    res_keep,
    pass_other,
    res_quiet,
    age_skip,
    age_take,
    fsc_dsp_valid,
    fsc_dsp_op,
    fsc_dsp_ctx,
    locks_used,
    ctx_free,
    owner,
    no_lock,
    reissued,
    partner,
    release_due,
    age_free_ctx,
    pick_ready,
    free_count,
    dsp_free_contexts,
    dsp_free_locks,
    status_drained
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire active;
  output wire dsp_fex_ctx_valid;
  input wire dsp_fex_ctx_ready;
  output wire [KN_CTX_W-1:0] dsp_fex_ctx;
  output wire offer_load;
  input wire entry_take;
  input wire [KN_CTX_W-1:0] fex_dsp_ctx;
  input wire fex_dsp_reissue;
  input wire in_owner;
  input wire in_no_flow;
  input wire in_ended;
  input wire entry_ended;
  input wire [KN_CTX_W-1:0] entry_ctx;
  input wire rel_free;
  input wire [KN_CTX_W-1:0] rel_ctx;
  input wire keep_due;
  input wire [KN_CTX_W-1:0] keep_ctx;
  input wire pair_enter;
  input wire [KN_CTX_W-1:0] pair_enter_ctx;
  input wire res_fire;
  input wire [1:0] res_kind;
  input wire [KN_CTX_W-1:0] res_ctx;
  input wire [KN_CTX_W-1:0] res_waiter;
  input wire res_keep;
  input wire pass_other;
  input wire res_quiet;
  input wire age_skip;
  input wire age_take;
  input wire fsc_dsp_valid;
  input wire [KN_DSP_OP_W-1:0] fsc_dsp_op;
  input wire [KN_CTX_W-1:0] fsc_dsp_ctx;
  input wire [KN_LOCK_W:0] locks_used;
  output reg [KN_CTXS-1:0] ctx_free;
  output reg [KN_CTXS-1:0] owner;
  output reg [KN_CTXS-1:0] no_lock;
  output reg [KN_CTXS-1:0] reissued;
  output reg [KN_CTXS-1:0] partner;
  output reg [KN_CTXS-1:0] release_due;
  output reg [KN_CTX_W-1:0] age_free_ctx;
  output wire pick_ready;
  output reg [KN_DSP_FREE_W-1:0] free_count;
  output reg [KN_DSP_FREE_W-1:0] dsp_free_contexts;
  output reg [KN_DSP_FREE_W-1:0] dsp_free_locks;
  output reg status_drained;

  reg [KN_CTXS-1:0] expect_outcome;

  reg offer_valid;
  reg [KN_CTX_W-1:0] offer_ctx;
  reg [KN_CTX_W-1:0] lowest_free;
  reg any_free;

  // Pick the next offer and the next age check context one cycle ahead from the free bits
  // alone, to keep the pick out of the loop that clears a free bit and out of the lock stage's
  // handshake. The picks are one cycle old, so nothing is taken in the cycle after a take. A
  // context freed in this cycle can be picked from the next cycle on.
  wire [KN_CTXS-1:0] pick_flags = ctx_free;
  reg pick_stale;
  wire pick_found;
  wire pick_found_high;
  wire [KN_CTX_W-1:0] pick_lowest;
  wire [KN_CTX_W-1:0] pick_highest;

  kn_pick #(
      .WIDTH  (KN_CTXS),
      .INDEX_W(KN_CTX_W),
      .HIGHEST(0)
  ) u_pick_lowest (
      .flags(pick_flags),
      .found(pick_found),
      .index(pick_lowest)
  );

  kn_pick #(
      .WIDTH  (KN_CTXS),
      .INDEX_W(KN_CTX_W),
      .HIGHEST(1)
  ) u_pick_highest (
      .flags(pick_flags),
      .found(pick_found_high),
      .index(pick_highest)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_free <= 1'b0;
      pick_stale <= 1'b0;
      lowest_free <= {KN_CTX_W{1'b0}};
      age_free_ctx <= {KN_CTX_W{1'b0}};
    end else begin
      any_free <= pick_found;
      pick_stale <= offer_load || age_take;
      lowest_free <= pick_lowest;
      age_free_ctx <= pick_highest;
    end
  end

  assign pick_ready = any_free && !pick_stale;

  // Offer the lowest free context to the parser
  assign offer_load = active && !offer_valid && pick_ready;
  assign dsp_fex_ctx_valid = offer_valid;
  assign dsp_fex_ctx = offer_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_ctx   <= {KN_CTX_W{1'b0}};
    end else if (offer_load) begin
      offer_valid <= 1'b1;
      offer_ctx   <= lowest_free;
    end else if (dsp_fex_ctx_ready) begin
      offer_valid <= 1'b0;
    end
  end

  wire outcome = fsc_dsp_valid && fsc_dsp_op == KN_DSP_OP_RETIRE && expect_outcome[fsc_dsp_ctx];

  // Count the free contexts as the flags change
  wire free_skip = res_fire && res_kind == KN_DSP_RES_JOIN && age_skip;
  wire free_release = res_fire && !res_keep && (res_kind == KN_DSP_RES_FREE ||
                      (res_kind == KN_DSP_RES_PASS && (pass_other || res_quiet)));
  wire [2:0] freed = {2'd0, entry_ended} + {2'd0, rel_free} + {2'd0, free_skip} +
      {2'd0, free_release} + {2'd0, outcome};
  wire [1:0] taken = {1'b0, offer_load} + {1'b0, age_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= KN_CTXS[KN_DSP_FREE_W-1:0];
      dsp_free_contexts <= KN_CTXS[KN_DSP_FREE_W-1:0];
      dsp_free_locks <= KN_LOCKS[KN_DSP_FREE_W-1:0];
    end else begin
      free_count <= free_count + {{(KN_DSP_FREE_W - 3) {1'b0}}, freed} -
          {{(KN_DSP_FREE_W - 2) {1'b0}}, taken};
      dsp_free_contexts <= free_count + {{(KN_DSP_FREE_W - 1) {1'b0}}, offer_valid};
      dsp_free_locks <= KN_LOCKS[KN_DSP_FREE_W-1:0] - locks_used;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_free <= {KN_CTXS{1'b1}};
      owner <= {KN_CTXS{1'b0}};
      no_lock <= {KN_CTXS{1'b0}};
      reissued <= {KN_CTXS{1'b0}};
      expect_outcome <= {KN_CTXS{1'b0}};
      partner <= {KN_CTXS{1'b0}};
      release_due <= {KN_CTXS{1'b0}};
    end else begin
      if (offer_load) begin
        ctx_free[lowest_free] <= 1'b0;
        partner[lowest_free] <= 1'b0;
      end
      if (age_take) begin
        ctx_free[age_free_ctx] <= 1'b0;
        partner[age_free_ctx] <= 1'b0;
      end

      // Partner commands
      if (keep_due) begin
        release_due[keep_ctx] <= 1'b1;
      end
      if (pair_enter) begin
        partner[pair_enter_ctx] <= 1'b1;
      end

      // Entry
      if (entry_take) begin
        reissued[fex_dsp_ctx] <= fex_dsp_reissue;
        if (!in_owner) begin
          no_lock[fex_dsp_ctx] <= in_no_flow || in_ended;
        end
      end
      if (entry_ended) begin
        ctx_free[entry_ctx] <= 1'b1;
      end

      // Retire without a lock
      if (rel_free) begin
        ctx_free[rel_ctx] <= 1'b1;
      end

      // Lock results
      if (res_fire && res_keep) begin
        release_due[res_ctx] <= 1'b0;
        if (res_kind == KN_DSP_RES_PASS) begin
          owner[res_waiter] <= 1'b1;
        end
      end else if (res_fire) begin
        case (res_kind)
          KN_DSP_RES_ALLOC: owner[res_ctx] <= 1'b1;
          KN_DSP_RES_JOIN: if (age_skip) ctx_free[res_ctx] <= 1'b1;
          KN_DSP_RES_FREE: begin
            owner[res_ctx] <= 1'b0;
            ctx_free[res_ctx] <= 1'b1;
          end
          KN_DSP_RES_PASS: begin
            owner[res_ctx] <= 1'b0;
            owner[res_waiter] <= 1'b1;
            if (pass_other || res_quiet) begin
              ctx_free[res_ctx] <= 1'b1;
            end else begin
              expect_outcome[res_ctx] <= 1'b1;
            end
          end
          default: ;
        endcase
      end

      // Retire outcomes of handed-on locks free the context
      if (outcome) begin
        expect_outcome[fsc_dsp_ctx] <= 1'b0;
        ctx_free[fsc_dsp_ctx] <= 1'b1;
      end
    end
  end

  // Track the context the parser took last
  reg parser_valid;
  reg [KN_CTX_W-1:0] parser_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_valid <= 1'b0;
      parser_ctx   <= {KN_CTX_W{1'b0}};
    end else if (offer_valid && dsp_fex_ctx_ready) begin
      parser_valid <= 1'b1;
      parser_ctx   <= offer_ctx;
    end else if (entry_take && !fex_dsp_reissue && fex_dsp_ctx == parser_ctx) begin
      parser_valid <= 1'b0;
    end
  end

  // The offered context and the one the parser holds while idle are not in use. A context the
  // parser has put into a packet is excused here too, so the top level must also see the parser
  // idle before it reports the block drained.
  wire [KN_CTXS-1:0] offer_mask = {{(KN_CTXS - 1) {1'b0}}, offer_valid} << offer_ctx;
  wire [KN_CTXS-1:0] parser_mask = {{(KN_CTXS - 1) {1'b0}}, parser_valid} << parser_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_drained <= 1'b0;
    end else begin
      status_drained <= &(ctx_free | offer_mask | parser_mask);
    end
  end

  wire unused = pick_found_high;

endmodule
