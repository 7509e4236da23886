// Flow lookup pending-insert table
module kn_flk_claims #(
    parameter CLAIMS   = 4,
    parameter CLAIM_W  = 2,
    parameter BUCKET_W = 19,
    parameter SIG_W    = 32,
    parameter SLOTS    = 8,
    parameter SLOT_W   = 3
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   claim,
    input  wire [   BUCKET_W-1:0] claim_bucket,
    input  wire [     SLOT_W-1:0] claim_slot,
    input  wire [      SIG_W-1:0] claim_sig,
    input  wire                   push,
    input  wire [   BUCKET_W-1:0] patch_bucket,
    output reg  [      SLOTS-1:0] patch_valid,
    output reg  [SLOTS*SIG_W-1:0] patch_sig,
    input  wire [   BUCKET_W-1:0] decide_bucket,
    output reg  [      SLOTS-1:0] claimed_mask,
    output reg  [      CLAIM_W:0] claims_free,
    output reg                    ready_found,
    output wire [   BUCKET_W-1:0] ready_bucket,
    output wire [     SLOT_W-1:0] ready_slot,
    output wire [      SIG_W-1:0] ready_sig,
    output reg  [     CLAIMS-1:0] claim_valid_q
);
  integer index_1;
  integer index_2;
  integer index_3;

  reg [BUCKET_W-1:0] bucket_q[0:CLAIMS-1];
  reg [SLOT_W-1:0] slot_q[0:CLAIMS-1];
  reg [SIG_W-1:0] sig_q[0:CLAIMS-1];
  reg [CLAIM_W-1:0] free_index;
  reg [CLAIM_W-1:0] ready_claim;

  // Claimed slots of a returning bucket
  always @(*) begin
    patch_valid = {SLOTS{1'b0}};
    patch_sig = {SLOTS * SIG_W{1'b0}};
    for (index_1 = 0; index_1 < CLAIMS; index_1 = index_1 + 1) begin
      if (claim_valid_q[index_1] && bucket_q[index_1] == patch_bucket) begin
        patch_valid[slot_q[index_1]] = 1'b1;
        patch_sig[slot_q[index_1]*SIG_W+:SIG_W] = sig_q[index_1];
      end
    end
  end

  // Claimed slots of the deciding bucket, and the lowest free place
  always @(*) begin
    claimed_mask = {SLOTS{1'b0}};
    claims_free = {(CLAIM_W + 1) {1'b0}};
    free_index = {CLAIM_W{1'b0}};
    for (index_2 = CLAIMS - 1; index_2 >= 0; index_2 = index_2 - 1) begin
      if (claim_valid_q[index_2] && bucket_q[index_2] == decide_bucket) begin
        claimed_mask[slot_q[index_2]] = 1'b1;
      end
      if (!claim_valid_q[index_2]) begin
        claims_free = claims_free + 1'b1;
        free_index = index_2[CLAIM_W-1:0];
      end
    end
  end

  // Next claim whose slot word goes to the write buffer
  always @(*) begin
    ready_found = 1'b0;
    ready_claim = {CLAIM_W{1'b0}};
    for (index_3 = CLAIMS - 1; index_3 >= 0; index_3 = index_3 - 1) begin
      if (claim_valid_q[index_3]) begin
        ready_found = 1'b1;
        ready_claim = index_3[CLAIM_W-1:0];
      end
    end
  end

  assign ready_bucket = bucket_q[ready_claim];
  assign ready_slot   = slot_q[ready_claim];
  assign ready_sig    = sig_q[ready_claim];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= {CLAIMS{1'b0}};
    end else begin
      if (push) begin
        claim_valid_q[ready_claim] <= 1'b0;
      end
      if (claim) begin
        claim_valid_q[free_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      bucket_q[free_index] <= claim_bucket;
      slot_q[free_index]   <= claim_slot;
      sig_q[free_index]    <= claim_sig;
    end
  end
endmodule
