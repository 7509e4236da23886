// Poison writes of lines with a lost tag word
module kn_fsc_poison (
    clk,
    rst_n,
    clear,
    demand_found,
    demand_set,
    demand_ways,
    scrub_check,
    scrub_ways,
    scrub_set,
    exec_set,
    way_done,
    go,
    read,
    set,
    way,
    hold,
    full,
    overflow
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  // Room for the sets found by the reads in flight when the queue is declared full: the
  // execute and tag stages' commands and one scrub read, found in up to two cycles
  localparam integer WAIT_DEPTH = 8;
  localparam integer WAIT_PTR_W = 3;
  localparam integer WAIT_ROOM = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire demand_found;
  input wire [KN_FSC_SET_W-1:0] demand_set;
  input wire [KN_FSC_WAYS-1:0] demand_ways;
  input wire scrub_check;
  input wire [KN_FSC_WAYS-1:0] scrub_ways;
  input wire [KN_FSC_SET_W-1:0] scrub_set;
  input wire [KN_FSC_SET_W-1:0] exec_set;
  input wire way_done;
  input wire go;
  output reg read;
  output reg [KN_FSC_SET_W-1:0] set;
  output reg [KN_FSC_WAY_W-1:0] way;
  output wire hold;
  output wire full;
  output wire overflow;

  reg busy_q;
  reg [KN_FSC_WAYS-1:0] left_q;
  reg [WAIT_DEPTH-1:0] wait_valid_q;
  reg [KN_FSC_SET_W-1:0] wait_set_q[0:WAIT_DEPTH-1];
  reg [KN_FSC_WAYS-1:0] wait_ways_q[0:WAIT_DEPTH-1];
  reg [WAIT_PTR_W-1:0] head_q;
  reg [WAIT_PTR_W-1:0] tail_q;
  reg [WAIT_PTR_W:0] count_q;
  reg [WAIT_DEPTH-1:0] wait_match;
  integer way_1;
  integer slot_1;

  // Take this cycle's finds in order, the command's first, and merge two of one set
  wire scrub_found = |scrub_ways;
  wire same_set = demand_found && scrub_found && demand_set == scrub_set;
  wire first_valid = demand_found || scrub_found;
  wire [KN_FSC_SET_W-1:0] first_set = demand_found ? demand_set : scrub_set;
  wire [KN_FSC_WAYS-1:0] first_ways = demand_found ? (demand_ways | (same_set ? scrub_ways : {KN_FSC_WAYS{1'b0}})) :
      scrub_ways;
  wire second_valid = demand_found && scrub_found && !same_set;

  // Write the lowest way left
  always @(*) begin
    way = {KN_FSC_WAY_W{1'b0}};
    for (way_1 = KN_FSC_WAYS - 1; way_1 >= 0; way_1 = way_1 - 1) begin
      if (left_q[way_1]) begin
        way = way_1[KN_FSC_WAY_W-1:0];
      end
    end
  end

  // Sequence the active set and the sets that wait
  wire [KN_FSC_WAYS-1:0] way_bit = {{(KN_FSC_WAYS - 1) {1'b0}}, 1'b1} << way;
  wire [KN_FSC_WAYS-1:0] left_next = left_q & ~way_bit;
  wire this_done = busy_q && way_done && !read;
  wire next_way = this_done && |left_next;
  wire set_ends = this_done && !(|left_next);
  wire active_free = !busy_q || set_ends;
  wire wait_empty = count_q == {(WAIT_PTR_W + 1) {1'b0}};
  wire promote = active_free && !wait_empty;
  wire start = active_free && wait_empty && first_valid;
  wire push_first = first_valid && !start;
  wire push_second = second_valid;
  wire [WAIT_PTR_W-1:0] tail_next = tail_q + 1'b1;
  wire [WAIT_PTR_W:0] pushes = {{WAIT_PTR_W{1'b0}}, push_first} + {{WAIT_PTR_W{1'b0}}, push_second};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      read   <= 1'b0;
      left_q <= {KN_FSC_WAYS{1'b0}};
    end else if (clear) begin
      busy_q <= 1'b0;
      read   <= 1'b0;
      left_q <= {KN_FSC_WAYS{1'b0}};
    end else if (start) begin
      busy_q <= 1'b1;
      read   <= 1'b1;
      left_q <= first_ways;
    end else if (promote) begin
      busy_q <= 1'b1;
      read   <= 1'b1;
      left_q <= wait_ways_q[head_q];
    end else if (next_way) begin
      read   <= 1'b1;
      left_q <= left_next;
    end else if (set_ends) begin
      busy_q <= 1'b0;
      left_q <= {KN_FSC_WAYS{1'b0}};
    end else if (go) begin
      read <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      set <= first_set;
    end else if (promote) begin
      set <= wait_set_q[head_q];
    end
  end

  // Queue of sets that wait their turn
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {WAIT_PTR_W{1'b0}};
      tail_q       <= {WAIT_PTR_W{1'b0}};
      count_q      <= {(WAIT_PTR_W + 1) {1'b0}};
      wait_valid_q <= {WAIT_DEPTH{1'b0}};
    end else if (clear) begin
      head_q       <= {WAIT_PTR_W{1'b0}};
      tail_q       <= {WAIT_PTR_W{1'b0}};
      count_q      <= {(WAIT_PTR_W + 1) {1'b0}};
      wait_valid_q <= {WAIT_DEPTH{1'b0}};
    end else begin
      if (promote) begin
        head_q               <= head_q + 1'b1;
        wait_valid_q[head_q] <= 1'b0;
      end
      if (push_first || push_second) begin
        wait_valid_q[tail_q] <= 1'b1;
      end
      if (push_first && push_second) begin
        wait_valid_q[tail_next] <= 1'b1;
      end
      tail_q  <= tail_q + pushes[WAIT_PTR_W-1:0];
      count_q <= count_q + pushes - {{WAIT_PTR_W{1'b0}}, promote};
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      wait_set_q[tail_q]  <= first_set;
      wait_ways_q[tail_q] <= first_ways;
    end else if (push_second) begin
      wait_set_q[tail_q]  <= scrub_set;
      wait_ways_q[tail_q] <= scrub_ways;
    end
    if (push_first && push_second) begin
      wait_set_q[tail_next]  <= scrub_set;
      wait_ways_q[tail_next] <= scrub_ways;
    end
  end

  // Hold the execute stage's command while its set has poison writes found or pending. A
  // command of the set that a scrub read checks is held for that cycle whatever the scrub
  // finds, so the hold never waits for the tag word's decode.
  always @(*) begin
    for (slot_1 = 0; slot_1 < WAIT_DEPTH; slot_1 = slot_1 + 1) begin
      wait_match[slot_1] = wait_valid_q[slot_1] && wait_set_q[slot_1] == exec_set;
    end
  end

  assign hold = (demand_found && exec_set == demand_set) || (scrub_check && exec_set == scrub_set) ||
      (busy_q && exec_set == set) || |wait_match;

  // Hold the issue of commands and scrub reads while the queue has less room than the reads in
  // flight can fill, so a dirty line with a lost tag word always finds a place
  assign full = count_q > WAIT_DEPTH[WAIT_PTR_W:0] - WAIT_ROOM[WAIT_PTR_W:0] - 1'b1;
  assign overflow = count_q + pushes > WAIT_DEPTH[WAIT_PTR_W:0] + {{WAIT_PTR_W{1'b0}}, promote};
endmodule
