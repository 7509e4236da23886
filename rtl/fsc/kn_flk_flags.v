// Flow lookup slot poison flags
module kn_flk_flags #(
    parameter ADDR_W  = 34,
    parameter INDEX_W = 6,
    parameter ENTRIES = 64,
    parameter ENTRY_W = 22,
    parameter MARKS   = 1024,
    parameter MARK_W  = 10,
    parameter FLAG_W  = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               cfg_table_init_start,
    input  wire [ ADDR_W-1:0] entry_base,
    input  wire               wb_flag_valid,
    input  wire [INDEX_W-1:0] wb_flag_index,
    input  wire [ ADDR_W-1:0] wb_flag_addr,
    input  wire [ENTRIES-1:0] wb_superseded,
    output wire               wb_flag_drop,
    input  wire               push_blocked,
    input  wire               claims_waiting,
    input  wire [  INDEX_W:0] wb_free,
    input  wire               intake_line,
    input  wire               intake_line_poison,
    input  wire [ENTRY_W-1:0] intake_entry,
    input  wire               found_flagged,
    input  wire [ENTRY_W-1:0] found_entry,
    input  wire               poison_take,
    input  wire               poison_line_push,
    input  wire               poison_missed,
    output reg                poison_busy,
    output reg                poison_done,
    output wire               busy,
    output wire               fix_pending,
    output wire               flags_want,
    output wire [        2:0] flags_slot,
    output wire [ENTRY_W-4:0] fix_bucket,
    output wire [ENTRY_W-4:0] flag_bucket,
    output wire [ FLAG_W-1:0] flags_byte,
    output wire               flags_cover,
    output reg  [INDEX_W-1:0] flags_cover_index
);
  localparam [7:0] FLAG_POISON = 8'h03;
  localparam [7:0] FLAG_CLEAR = 8'h01;

  // Stage the poison flag of a failed line write, or drop it when a later write replaced the line
  reg flag_valid_q;
  reg [ENTRY_W-1:0] flag_entry_q;
  reg fix_pending_q;
  reg fix_poison_q;
  reg [ENTRY_W-1:0] fix_entry_q;
  reg [7:0] fix_byte_q;
  wire flag_load = !flag_valid_q && wb_flag_valid;
  wire [ADDR_W-1:0] flag_offset = wb_flag_addr - entry_base;
  wire flag_stale = flag_valid_q && wb_superseded[flags_cover_index];

  // Keep flag writes behind the slot words of open claims, so that no slot word of an insert
  // overwrites the poison flag of its own failed entry line
  wire push_room = !push_blocked && !claims_waiting && wb_free > 3;
  wire fix_push = fix_pending_q && push_room;
  wire flag_push = flag_valid_q && !flag_stale && !fix_pending_q && push_room;
  assign wb_flag_drop = flag_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_valid_q <= 1'b0;
    end else if (flag_load) begin
      flag_valid_q <= 1'b1;
    end else if (flag_push || flag_stale) begin
      flag_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (flag_load) begin
      flags_cover_index <= wb_flag_index;
      flag_entry_q <= flag_offset[ENTRY_W-1:0];
    end
  end

  // Mark the entries whose slot may hold a poison flag. A mark stands for every entry with the
  // same low index bits and is cleared only by table initialization, so a clean line write of
  // a marked entry may write a flag clear that was not needed, but never misses one.
  reg [MARKS-1:0] mark_q;
  wire intake_marked = mark_q[intake_entry[MARK_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= {MARKS{1'b0}};
    end else if (cfg_table_init_start) begin
      mark_q <= {MARKS{1'b0}};
    end else begin
      if (found_flagged) begin
        mark_q[found_entry[MARK_W-1:0]] <= 1'b1;
      end
      if (flag_push) begin
        mark_q[flag_entry_q[MARK_W-1:0]] <= 1'b1;
      end
    end
  end

  // Clear the slot flag right behind a clean line write of a marked entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_pending_q <= 1'b0;
      fix_poison_q  <= 1'b0;
    end else if (cfg_table_init_start) begin
      fix_pending_q <= 1'b0;
      fix_poison_q  <= 1'b0;
    end else begin
      if (poison_line_push) begin
        fix_pending_q <= 1'b1;
        fix_poison_q  <= 1'b1;
      end else if (intake_line && !intake_line_poison && intake_marked) begin
        fix_pending_q <= 1'b1;
        fix_poison_q  <= 1'b0;
      end else if (fix_push) begin
        fix_pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (poison_line_push) begin
      fix_entry_q <= found_entry;
      fix_byte_q  <= FLAG_POISON;
    end else if (intake_line) begin
      fix_entry_q <= intake_entry;
      fix_byte_q  <= FLAG_CLEAR;
    end
  end

  // Answer a poison write once both writes are queued, or at once when its key is not found
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_busy <= 1'b0;
      poison_done <= 1'b0;
    end else begin
      poison_done <= (fix_push && fix_poison_q) || poison_missed;
      if (poison_take) begin
        poison_busy <= 1'b1;
      end else if (poison_done) begin
        poison_busy <= 1'b0;
      end
    end
  end

  // A fix pushes before a staged flag, and only a staged flag releases a failed line. The push
  // fields are selected by the pending fix alone, so they need not wait for the push room.
  assign flags_want = (fix_pending_q || (flag_valid_q && !flag_stale)) && !claims_waiting &&
      wb_free > 3;
  assign flags_slot = fix_pending_q ? fix_entry_q[2:0] : flag_entry_q[2:0];
  assign fix_bucket = fix_entry_q[ENTRY_W-1:3];
  assign flag_bucket = flag_entry_q[ENTRY_W-1:3];
  assign flags_byte = fix_pending_q ? fix_byte_q : FLAG_POISON;
  assign flags_cover = !fix_pending_q;
  assign fix_pending = fix_pending_q;
  assign busy = flag_valid_q || fix_pending_q;

  wire unused = |flag_offset[ADDR_W-1:ENTRY_W];
endmodule
