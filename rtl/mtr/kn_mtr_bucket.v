// Meter bucket update
module kn_mtr_bucket (
    clk,
    kind,
    pre_color,
    aware,
    lost,
    newer,
    restart,
    tc_in,
    te_in,
    cbs,
    ebs,
    bytes,
    refill,
    refill_minus_cbs,
    cbs_covers,
    ebs_covers,
    cbs_left,
    ebs_left,
    tc_out,
    te_out,
    color
);

  `include "kn_defs.vh"
  `include "kn_mtr_defs.vh"

  localparam integer REFILL_W = KN_TOKEN_W + 1;
  localparam integer SUM_W = KN_TOKEN_W + 2;
  localparam integer SIGNED_W = KN_TOKEN_W + 3;
  localparam integer WHOLE_W = KN_TOKEN_W - KN_TOKEN_FRAC;
  localparam [KN_TOKEN_FRAC-1:0] NO_FRACTION = {KN_TOKEN_FRAC{1'b0}};

  input wire clk;
  input wire [1:0] kind;
  input wire [1:0] pre_color;
  input wire aware;
  input wire lost;
  input wire newer;
  input wire restart;
  input wire [KN_TOKEN_W-1:0] tc_in;
  input wire [KN_TOKEN_W-1:0] te_in;
  input wire [KN_BURST_W-1:0] cbs;
  input wire [KN_BURST_W-1:0] ebs;
  input wire [MTR_BYTES_W-1:0] bytes;
  input wire [REFILL_W-1:0] refill;
  input wire [SIGNED_W-1:0] refill_minus_cbs;
  input wire cbs_covers;
  input wire ebs_covers;
  input wire [KN_BURST_W-1:0] cbs_left;
  input wire [KN_BURST_W-1:0] ebs_left;
  output reg [KN_TOKEN_W-1:0] tc_out;
  output reg [KN_TOKEN_W-1:0] te_out;
  output reg [1:0] color;

  // Start from full buckets after a restart or a new configuration
  wire [KN_TOKEN_W-1:0] tc_start = restart ? {cbs, NO_FRACTION} : tc_in;
  wire [KN_TOKEN_W-1:0] te_start = restart ? {ebs, NO_FRACTION} : te_in;

  // First stage: refilled Tc, excess into Te, and tests on the old Te
  wire [SUM_W-1:0] sum = {2'b00, tc_start} + {1'b0, refill};
  wire [SIGNED_W-1:0] excess = {3'b000, te_start} + {3'b000, tc_start} + refill_minus_cbs;
  wire [WHOLE_W-1:0] te_whole = te_start[KN_TOKEN_W-1:KN_TOKEN_FRAC];
  wire [WHOLE_W-1:0] bytes_whole = {{(WHOLE_W - MTR_BYTES_W) {1'b0}}, bytes};

  reg [SUM_W-1:0] sum_q;
  reg [SIGNED_W-1:0] excess_q;
  reg [KN_TOKEN_W-1:0] te_q;
  reg [KN_TOKEN_W-1:0] te_less_bytes_q;
  reg te_full_q;
  reg te_covers_q;
  reg [KN_BURST_W-1:0] cbs_q;
  reg [KN_BURST_W-1:0] ebs_q;
  reg [MTR_BYTES_W-1:0] bytes_q;
  reg cbs_covers_q;
  reg ebs_covers_q;
  reg [KN_BURST_W-1:0] cbs_left_q;
  reg [KN_BURST_W-1:0] ebs_left_q;
  reg newer_q;
  reg meter_q;
  reg aware_q;
  reg lost_q;
  reg [1:0] pre_color_q;

  always @(posedge clk) begin
    sum_q <= sum;
    excess_q <= excess;
    te_q <= te_start;
    te_less_bytes_q <= {te_whole - bytes_whole, te_start[KN_TOKEN_FRAC-1:0]};
    te_full_q <= te_whole >= ebs;
    te_covers_q <= te_whole >= bytes_whole;
    cbs_q <= cbs;
    ebs_q <= ebs;
    bytes_q <= bytes;
    cbs_covers_q <= cbs_covers;
    ebs_covers_q <= ebs_covers;
    cbs_left_q <= cbs_left;
    ebs_left_q <= ebs_left;
    newer_q <= newer;
    meter_q <= kind == MTR_OP_METER;
    aware_q <= aware;
    lost_q <= lost;
    pre_color_q <= pre_color;
  end

  // Second stage: cap Tc at CBS, then Te at EBS
  wire [SUM_W-1:0] cbs_tokens = {2'b00, cbs_q, NO_FRACTION};
  wire [SIGNED_W-1:0] ebs_tokens = {3'b000, ebs_q, NO_FRACTION};
  wire [SIGNED_W-1:0] bytes_tokens = {
    {(SIGNED_W - MTR_BYTES_W - KN_TOKEN_FRAC) {1'b0}}, bytes_q, NO_FRACTION
  };
  wire overflow = newer_q && sum_q > cbs_tokens;
  wire excess_full = excess_q >= ebs_tokens;
  wire sum_covers = sum_q >= bytes_tokens[SUM_W-1:0];
  wire excess_covers = excess_q >= bytes_tokens;

  // Te after the refill is the old Te, EBS or the excess
  wire te_is_ebs = newer_q && (overflow ? excess_full : te_full_q);
  wire te_is_excess = overflow && !excess_full;

  wire tc_covers = overflow ? cbs_covers_q : sum_covers;
  reg te_covers;

  always @(*) begin
    if (te_is_ebs) begin
      te_covers = ebs_covers_q;
    end else if (te_is_excess) begin
      te_covers = excess_covers;
    end else begin
      te_covers = te_covers_q;
    end
  end

  // Pick the color
  wire green = meter_q && !lost_q && tc_covers && (!aware_q || pre_color_q == KN_GREEN);
  wire yellow = meter_q && !lost_q && !green && te_covers &&
      (!aware_q || pre_color_q == KN_GREEN || pre_color_q == KN_YELLOW);

  // Charge the chosen bucket
  wire [KN_TOKEN_W-1:0] sum_less_bytes = sum_q[KN_TOKEN_W-1:0] - bytes_tokens[KN_TOKEN_W-1:0];
  wire [KN_TOKEN_W-1:0] excess_less_bytes = excess_q[KN_TOKEN_W-1:0] - bytes_tokens[KN_TOKEN_W-1:0];

  always @(posedge clk) begin
    if (overflow) begin
      tc_out <= green ? {cbs_left_q, NO_FRACTION} : {cbs_q, NO_FRACTION};
    end else begin
      tc_out <= green ? sum_less_bytes : sum_q[KN_TOKEN_W-1:0];
    end

    if (te_is_ebs) begin
      te_out <= yellow ? {ebs_left_q, NO_FRACTION} : {ebs_q, NO_FRACTION};
    end else if (te_is_excess) begin
      te_out <= yellow ? excess_less_bytes : excess_q[KN_TOKEN_W-1:0];
    end else begin
      te_out <= yellow ? te_less_bytes_q : te_q;
    end

    if (green) begin
      color <= KN_GREEN;
    end else if (yellow) begin
      color <= KN_YELLOW;
    end else begin
      color <= KN_RED;
    end
  end

endmodule
