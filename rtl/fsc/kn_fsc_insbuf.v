// Insert lines awaiting their decision
module kn_fsc_insbuf #(
    parameter DEPTH   = 4,
    parameter CTX_W   = 8,
    parameter HASH_W  = 41,
    parameter LINE_W  = 512,
    parameter STAMP_W = 32,
    parameter CLASS_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               capture,
    input  wire [  CTX_W-1:0] capture_ctx,
    input  wire [ HASH_W-1:0] capture_hash,
    input  wire [ LINE_W-1:0] capture_line,
    input  wire [STAMP_W-1:0] capture_stamp,
    input  wire [CLASS_W-1:0] capture_class,
    input  wire               capture_poison,
    input  wire               capture_pin,
    input  wire               release_valid,
    input  wire [  CTX_W-1:0] release_ctx,
    output reg                found,
    output reg  [ HASH_W-1:0] found_hash,
    output reg  [ LINE_W-1:0] found_line,
    output reg  [STAMP_W-1:0] found_stamp,
    output reg  [CLASS_W-1:0] found_class,
    output reg                found_poison,
    output reg                found_pin
);
  reg [DEPTH-1:0] valid_q;
  reg [CTX_W-1:0] ctx_q[0:DEPTH-1];
  reg [HASH_W-1:0] hash_q[0:DEPTH-1];
  reg [LINE_W-1:0] line_q[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp_q[0:DEPTH-1];
  reg [CLASS_W-1:0] class_q[0:DEPTH-1];
  reg [DEPTH-1:0] poison_q;
  reg [DEPTH-1:0] pin_q;
  reg [DEPTH-1:0] match;
  reg [DEPTH-1:0] free_slot;
  reg free_found;
  integer index_1;
  integer index_2;

  // Match the decision's context
  always @(*) begin
    found = 1'b0;
    found_hash = hash_q[0];
    found_line = line_q[0];
    found_stamp = stamp_q[0];
    found_class = class_q[0];
    found_poison = poison_q[0];
    found_pin = pin_q[0];
    for (index_1 = 0; index_1 < DEPTH; index_1 = index_1 + 1) begin
      match[index_1] = valid_q[index_1] && ctx_q[index_1] == release_ctx;
      if (match[index_1]) begin
        found = 1'b1;
        found_hash = hash_q[index_1];
        found_line = line_q[index_1];
        found_stamp = stamp_q[index_1];
        found_class = class_q[index_1];
        found_poison = poison_q[index_1];
        found_pin = pin_q[index_1];
      end
    end
  end

  // Pick the lowest free slot
  always @(*) begin
    free_slot  = {DEPTH{1'b0}};
    free_found = 1'b0;
    for (index_2 = 0; index_2 < DEPTH; index_2 = index_2 + 1) begin
      if (!valid_q[index_2] && !free_found) begin
        free_slot[index_2] = 1'b1;
        free_found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (clear) begin
      valid_q <= {DEPTH{1'b0}};
    end else begin
      if (release_valid) begin
        valid_q <= valid_q & ~match;
      end
      if (capture) begin
        valid_q <= (release_valid ? valid_q & ~match : valid_q) | free_slot;
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (capture && free_slot[slot]) begin
          ctx_q[slot]    <= capture_ctx;
          hash_q[slot]   <= capture_hash;
          line_q[slot]   <= capture_line;
          stamp_q[slot]  <= capture_stamp;
          class_q[slot]  <= capture_class;
          poison_q[slot] <= capture_poison;
          pin_q[slot]    <= capture_pin;
        end
      end
    end
  endgenerate
endmodule
