// ECC rewrite queue
module kn_fsc_rewrite #(
    parameter integer INDEX_W = 9,
    parameter integer DATA_W  = 64,
    parameter integer DEPTH   = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [INDEX_W-1:0] push_index,
    input  wire [ DATA_W-1:0] push_data,
    input  wire               write,
    input  wire [INDEX_W-1:0] write_index,
    output wire               out_valid,
    input  wire               out_take,
    output wire [INDEX_W-1:0] out_index,
    output wire [ DATA_W-1:0] out_data
);

  integer slot;

  reg [DEPTH-1:0] used;
  reg [INDEX_W-1:0] index[0:DEPTH-1];
  reg [DATA_W-1:0] data[0:DEPTH-1];

  // Register the array's writes. A write makes the corrected copy of its row stale, also when
  // it comes in the cycle of the push, so the slot is dropped in the next cycle and is not
  // issued in that cycle. This keeps the write off the paths into the queue's data.
  reg write_q;
  reg [INDEX_W-1:0] write_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write;
    end
  end

  always @(posedge clk) begin
    if (write) begin
      write_index_q <= write_index;
    end
  end

  // Pick the lowest live slot to issue and the lowest free slot to fill
  reg [$clog2(DEPTH)-1:0] head;
  reg [$clog2(DEPTH)-1:0] free_slot;
  reg free_any;
  reg pending;
  reg [DEPTH-1:0] cancel;
  wire [DEPTH-1:0] live = used & ~cancel;

  always @(*) begin
    head = {$clog2(DEPTH) {1'b0}};
    free_slot = {$clog2(DEPTH) {1'b0}};
    free_any = 1'b0;
    pending = 1'b0;
    cancel = {DEPTH{1'b0}};
    for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (write_q && index[slot] == write_index_q) cancel[slot] = 1'b1;
      if (used[slot] && !cancel[slot]) head = slot[$clog2(DEPTH)-1:0];
      if (!used[slot]) free_slot = slot[$clog2(DEPTH)-1:0];
      if (!used[slot]) free_any = 1'b1;
      if (used[slot] && index[slot] == push_index) pending = 1'b1;
    end
  end

  assign out_valid = |live;
  assign out_index = index[head];
  assign out_data  = data[head];

  wire fill = push && free_any && !pending;

  wire [DEPTH-1:0] taken = {{(DEPTH - 1) {1'b0}}, out_valid && out_take} << head;
  wire [DEPTH-1:0] filled = {{(DEPTH - 1) {1'b0}}, fill} << free_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {DEPTH{1'b0}};
    end else if (flush) begin
      used <= {DEPTH{1'b0}};
    end else begin
      used <= (used & ~cancel & ~taken) | filled;
    end
  end

  always @(posedge clk) begin
    if (fill) begin
      index[free_slot] <= push_index;
      data[free_slot]  <= push_data;
    end
  end

endmodule
