// Meter refill product
module kn_mtr_rate (
    clk,
    dt,
    cir,
    cbs,
    ebs,
    bytes,
    refill,
    refill_minus_cbs,
    cbs_covers,
    ebs_covers,
    cbs_left,
    ebs_left
);

  `include "kn_defs.vh"
  `include "kn_mtr_defs.vh"

  localparam integer PART_W = 8;
  localparam integer PARTS = KN_METER_DT_W / PART_W;
  localparam integer PRODUCT_W = PART_W + KN_RATE_W;
  localparam integer PAIR_W = PRODUCT_W + PART_W;
  localparam integer FULL_W = KN_METER_DT_W + KN_RATE_W;
  localparam integer REFILL_W = KN_TOKEN_W + 1;
  localparam integer SIGNED_W = KN_TOKEN_W + 3;

  input wire clk;
  input wire [KN_METER_DT_W-1:0] dt;
  input wire [KN_RATE_W-1:0] cir;
  input wire [KN_BURST_W-1:0] cbs;
  input wire [KN_BURST_W-1:0] ebs;
  input wire [MTR_BYTES_W-1:0] bytes;
  output reg [REFILL_W-1:0] refill;
  output reg [SIGNED_W-1:0] refill_minus_cbs;
  output reg cbs_covers;
  output reg ebs_covers;
  output reg [KN_BURST_W-1:0] cbs_left;
  output reg [KN_BURST_W-1:0] ebs_left;

  // Byte-wide partial products
  reg [PRODUCT_W-1:0] product[0:PARTS-1];
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      product[part] <= dt[part*PART_W+:PART_W] * cir;
    end
  end

  // Pairwise sums
  reg [PAIR_W-1:0] low_pair;
  reg [PAIR_W-1:0] high_pair;

  always @(posedge clk) begin
    low_pair  <= {{PART_W{1'b0}}, product[0]} + {product[1], {PART_W{1'b0}}};
    high_pair <= {{PART_W{1'b0}}, product[2]} + {product[3], {PART_W{1'b0}}};
  end

  // Full product
  reg [FULL_W-1:0] full;

  always @(posedge clk) begin
    full <= {{(FULL_W - PAIR_W) {1'b0}}, low_pair} + {high_pair, {(2 * PART_W) {1'b0}}};
  end

  // Clamp at 2^41 - 1, which already fills both buckets from empty, so results do not change
  wire clamp = |full[FULL_W-1:REFILL_W];
  wire [REFILL_W-1:0] clamped = clamp ? {REFILL_W{1'b1}} : full[REFILL_W-1:0];

  always @(posedge clk) begin
    refill <= clamped;
    refill_minus_cbs <= {2'b00, clamped} - {3'b000, cbs, {KN_TOKEN_FRAC{1'b0}}};
    cbs_covers <= cbs >= {{(KN_BURST_W - MTR_BYTES_W) {1'b0}}, bytes};
    ebs_covers <= ebs >= {{(KN_BURST_W - MTR_BYTES_W) {1'b0}}, bytes};
    cbs_left <= cbs - {{(KN_BURST_W - MTR_BYTES_W) {1'b0}}, bytes};
    ebs_left <= ebs - {{(KN_BURST_W - MTR_BYTES_W) {1'b0}}, bytes};
  end

endmodule
