// Victim choice and pseudo-LRU update
module kn_fsc_victim (
    input  wire [7:0] valid,
    input  wire [7:0] pin,
    input  wire [6:0] plru,
    input  wire [2:0] touch_way,
    output reg  [2:0] victim,
    output wire       found,
    output wire [6:0] plru_next
);
  wire [2:0] preferred;
  wire [7:0] free_ways = ~valid;
  wire [7:0] open_ways = ~pin;
  wire [15:0] open_twice = {open_ways, open_ways};
  wire [7:0] open_rotated = open_twice[{1'b0, preferred}+:8];
  reg [2:0] lowest_free;
  reg [2:0] rotated_first;
  integer way_1;
  integer way_2;

  // Walk the tree towards the least recently used way
  assign preferred[2] = plru[0];
  assign preferred[1] = plru[0] ? plru[2] : plru[1];
  assign preferred[0] = plru[3+{preferred[2], preferred[1]}];

  // Take an empty way first
  always @(*) begin
    lowest_free = 3'd0;
    for (way_1 = 7; way_1 >= 0; way_1 = way_1 - 1) begin
      if (free_ways[way_1]) begin
        lowest_free = way_1[2:0];
      end
    end
  end

  // Otherwise the first unpinned way from the preferred one on
  always @(*) begin
    rotated_first = 3'd0;
    for (way_2 = 7; way_2 >= 0; way_2 = way_2 - 1) begin
      if (open_rotated[way_2]) begin
        rotated_first = way_2[2:0];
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
