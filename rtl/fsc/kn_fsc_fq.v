// Fetch queue
module kn_fsc_fq #(
    parameter DEPTH   = 8,
    parameter INDEX_W = 3,
    parameter HASH_W  = 41,
    parameter ENTRY_W = 22,
    parameter LINE_W  = 512,
    parameter STAMP_W = 32,
    parameter CLASS_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               push,
    input  wire [ HASH_W-1:0] push_hash,
    input  wire [ENTRY_W-1:0] push_entry,
    input  wire [ LINE_W-1:0] push_line,
    input  wire [STAMP_W-1:0] push_stamp,
    input  wire [CLASS_W-1:0] push_class,
    input  wire               push_poison,
    input  wire               push_pin,
    input  wire [ HASH_W-1:0] search_hash,
    output reg                hit,
    output reg  [INDEX_W-1:0] hit_index,
    input  wire               update,
    input  wire [INDEX_W-1:0] update_index,
    input  wire               update_line,
    input  wire [ LINE_W-1:0] update_line_data,
    input  wire               update_stamp,
    input  wire [STAMP_W-1:0] update_stamp_data,
    input  wire               update_class,
    input  wire [CLASS_W-1:0] update_class_data,
    input  wire               update_pin,
    input  wire               update_pin_data,
    input  wire               update_poison,
    input  wire               update_poison_data,
    input  wire               update_kill,
    input  wire               drop,
    input  wire [INDEX_W-1:0] drop_index,
    input  wire               pop,
    output wire               head_valid,
    output wire [INDEX_W-1:0] head_index,
    output wire [INDEX_W-1:0] tail_index,
    output wire [ HASH_W-1:0] head_hash,
    output wire               head_live,
    input  wire [INDEX_W-1:0] pend_index,
    output wire               pend_live,
    output wire               pend_pin,
    output wire               pend_dirty,
    output wire               pend_poison,
    output wire [ LINE_W-1:0] pend_line,
    output wire [STAMP_W-1:0] pend_stamp,
    output wire [CLASS_W-1:0] pend_class,
    output wire               full,
    output wire [  INDEX_W:0] count,
    output wire               entry_live,
    output wire               entry_pin,
    output wire               entry_dirty,
    output wire               entry_poison,
    output wire [ HASH_W-1:0] entry_hash,
    output wire [ENTRY_W-1:0] entry_entry,
    output wire [ LINE_W-1:0] entry_line,
    output wire [STAMP_W-1:0] entry_stamp,
    output wire [CLASS_W-1:0] entry_class,
    input  wire               read_install,
    input  wire [INDEX_W-1:0] install_index
);

  reg clear_q;
  reg [DEPTH-1:0] live_q;
  reg [DEPTH-1:0] pin_q;
  reg [DEPTH-1:0] dirty_q;
  reg [DEPTH-1:0] poison_q;
  reg [HASH_W-1:0] hash_q[0:DEPTH-1];
  reg [ENTRY_W-1:0] entry_q[0:DEPTH-1];
  reg [LINE_W-1:0] line_q[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp_q[0:DEPTH-1];
  reg [CLASS_W-1:0] class_q[0:DEPTH-1];
  reg [INDEX_W-1:0] head_q;
  reg [INDEX_W-1:0] tail_q;
  reg [INDEX_W:0] count_q;
  integer index;

  assign head_valid = count_q != {(INDEX_W + 1) {1'b0}};
  assign head_index = head_q;
  assign tail_index = tail_q;
  assign head_hash = hash_q[head_q];
  assign head_live = live_q[head_q];
  assign full = count_q == DEPTH[INDEX_W:0];
  assign count = count_q;

  // Read port for the deferred install write
  assign pend_live = live_q[pend_index];
  assign pend_pin = pin_q[pend_index];
  assign pend_dirty = dirty_q[pend_index];
  assign pend_poison = poison_q[pend_index];
  assign pend_line = line_q[pend_index];
  assign pend_stamp = stamp_q[pend_index];
  assign pend_class = class_q[pend_index];

  // Search every live entry by lock identity
  reg [DEPTH-1:0] match;
  reg [DEPTH-1:0] hit_select;
  reg above;

  always @(*) begin
    hit = 1'b0;
    hit_index = {INDEX_W{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      match[index] = live_q[index] && hash_q[index] == search_hash;
      if (match[index]) begin
        hit = 1'b1;
        hit_index = index[INDEX_W-1:0];
      end
    end

    // Keep the highest entry that matches, as the index does
    above = 1'b0;
    for (index = DEPTH - 1; index >= 0; index = index - 1) begin
      hit_select[index] = match[index] && !above;
      above = above || match[index];
    end
  end

  // Read the execute stage's entry, its own for an install and the hit otherwise, through a
  // one-hot select, so that the read does not wait for the hit's index
  wire [DEPTH-1:0] read_select = read_install ? {{(DEPTH - 1) {1'b0}}, 1'b1} << install_index : hit_select;
  reg read_live;
  reg read_pin;
  reg read_dirty;
  reg read_poison;
  reg [HASH_W-1:0] read_hash;
  reg [ENTRY_W-1:0] read_entry;
  reg [LINE_W-1:0] read_line;
  reg [STAMP_W-1:0] read_stamp;
  reg [CLASS_W-1:0] read_class;
  integer read_slot;

  always @(*) begin
    read_live   = 1'b0;
    read_pin    = 1'b0;
    read_dirty  = 1'b0;
    read_poison = 1'b0;
    read_hash   = {HASH_W{1'b0}};
    read_entry  = {ENTRY_W{1'b0}};
    read_line   = {LINE_W{1'b0}};
    read_stamp  = {STAMP_W{1'b0}};
    read_class  = {CLASS_W{1'b0}};
    for (read_slot = 0; read_slot < DEPTH; read_slot = read_slot + 1) begin
      read_live   = read_live || (read_select[read_slot] && live_q[read_slot]);
      read_pin    = read_pin || (read_select[read_slot] && pin_q[read_slot]);
      read_dirty  = read_dirty || (read_select[read_slot] && dirty_q[read_slot]);
      read_poison = read_poison || (read_select[read_slot] && poison_q[read_slot]);
      read_hash   = read_hash | ({HASH_W{read_select[read_slot]}} & hash_q[read_slot]);
      read_entry  = read_entry | ({ENTRY_W{read_select[read_slot]}} & entry_q[read_slot]);
      read_line   = read_line | ({LINE_W{read_select[read_slot]}} & line_q[read_slot]);
      read_stamp  = read_stamp | ({STAMP_W{read_select[read_slot]}} & stamp_q[read_slot]);
      read_class  = read_class | ({CLASS_W{read_select[read_slot]}} & class_q[read_slot]);
    end
  end

  assign entry_live   = read_live;
  assign entry_pin    = read_pin;
  assign entry_dirty  = read_dirty;
  assign entry_poison = read_poison;
  assign entry_hash   = read_hash;
  assign entry_entry  = read_entry;
  assign entry_line   = read_line;
  assign entry_stamp  = read_stamp;
  assign entry_class  = read_class;

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {INDEX_W{1'b0}};
      tail_q  <= {INDEX_W{1'b0}};
      count_q <= {(INDEX_W + 1) {1'b0}};
    end else if (clear_q) begin
      head_q  <= {INDEX_W{1'b0}};
      tail_q  <= {INDEX_W{1'b0}};
      count_q <= {(INDEX_W + 1) {1'b0}};
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Entry state bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= {DEPTH{1'b0}};
      pin_q    <= {DEPTH{1'b0}};
      dirty_q  <= {DEPTH{1'b0}};
      poison_q <= {DEPTH{1'b0}};
    end else if (clear_q) begin
      live_q <= {DEPTH{1'b0}};
      pin_q  <= {DEPTH{1'b0}};
    end else begin
      if (pop) begin
        live_q[head_q] <= 1'b0;
        pin_q[head_q]  <= 1'b0;
      end
      if (update) begin
        if (update_stamp || update_class || update_line) begin
          dirty_q[update_index] <= 1'b1;
        end
        if (update_pin) begin
          pin_q[update_index] <= update_pin_data;
        end
        if (update_poison) begin
          poison_q[update_index] <= update_poison_data;
        end
        if (update_kill) begin
          live_q[update_index] <= 1'b0;
        end
      end
      if (drop) begin
        live_q[drop_index] <= 1'b0;
        pin_q[drop_index]  <= 1'b0;
      end
      if (push) begin
        live_q[tail_q]   <= 1'b1;
        pin_q[tail_q]    <= push_pin;
        dirty_q[tail_q]  <= 1'b0;
        poison_q[tail_q] <= push_poison;
      end
    end
  end

  // Entry payload
  always @(posedge clk) begin
    if (update && update_line) begin
      line_q[update_index] <= update_line_data;
    end
    if (update && update_stamp) begin
      stamp_q[update_index] <= update_stamp_data;
    end
    if (update && update_class) begin
      class_q[update_index] <= update_class_data;
    end
    if (push) begin
      hash_q[tail_q]  <= push_hash;
      entry_q[tail_q] <= push_entry;
      line_q[tail_q]  <= push_line;
      stamp_q[tail_q] <= push_stamp;
      class_q[tail_q] <= push_class;
    end
  end

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
