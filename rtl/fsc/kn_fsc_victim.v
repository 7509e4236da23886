// Victim choice and pseudo-LRU update
module kn_fsc_victim (
    valid,
    pin,
    plru,
    touch_way,
    victim,
    found,
    plru_next
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire [KN_FSC_WAYS-1:0] valid;
  input wire [KN_FSC_WAYS-1:0] pin;
  input wire [FS_PLRU_W-1:0] plru;
  input wire [KN_FSC_WAY_W-1:0] touch_way;
  output reg [KN_FSC_WAY_W-1:0] victim;
  output wire found;
  output wire [FS_PLRU_W-1:0] plru_next;

  wire [KN_FSC_WAY_W-1:0] preferred;
  wire [KN_FSC_WAYS-1:0] free_ways = ~valid;
  wire [KN_FSC_WAYS-1:0] open_ways = ~pin;
  wire [2*KN_FSC_WAYS-1:0] open_twice = {open_ways, open_ways};
  wire [KN_FSC_WAYS-1:0] open_rotated = open_twice[{1'b0, preferred}+:KN_FSC_WAYS];
  reg [KN_FSC_WAY_W-1:0] lowest_free;
  reg [KN_FSC_WAY_W-1:0] rotated_first;
  integer way_1;
  integer way_2;

  // Walk the tree towards the least recently used way
  assign preferred[2] = plru[0];
  assign preferred[1] = plru[0] ? plru[2] : plru[1];
  assign preferred[0] = plru[3+{preferred[2], preferred[1]}];

  // Take an empty way first
  always @(*) begin
    lowest_free = {KN_FSC_WAY_W{1'b0}};
    for (way_1 = KN_FSC_WAYS - 1; way_1 >= 0; way_1 = way_1 - 1) begin
      if (free_ways[way_1]) begin
        lowest_free = way_1[KN_FSC_WAY_W-1:0];
      end
    end
  end

  // Otherwise the first unpinned way from the preferred one on
  always @(*) begin
    rotated_first = {KN_FSC_WAY_W{1'b0}};
    for (way_2 = KN_FSC_WAYS - 1; way_2 >= 0; way_2 = way_2 - 1) begin
      if (open_rotated[way_2]) begin
        rotated_first = way_2[KN_FSC_WAY_W-1:0];
      end
    end
  end

  always @(*) begin
    if (|free_ways) begin
      victim = lowest_free;
    end else begin
      victim = preferred + rotated_first;
    end
  end

  assign found = |free_ways | |open_ways;

  // Point every node on the path away from the touched way
  assign plru_next[0] = ~touch_way[2];
  assign plru_next[1] = touch_way[2] ? plru[1] : ~touch_way[1];
  assign plru_next[2] = touch_way[2] ? ~touch_way[1] : plru[2];
  assign plru_next[3] = (touch_way[2:1] == 2'd0) ? ~touch_way[0] : plru[3];
  assign plru_next[4] = (touch_way[2:1] == 2'd1) ? ~touch_way[0] : plru[4];
  assign plru_next[5] = (touch_way[2:1] == 2'd2) ? ~touch_way[0] : plru[5];
  assign plru_next[6] = (touch_way[2:1] == 2'd3) ? ~touch_way[0] : plru[6];
endmodule
