// Free cell list and link walker
module kn_pbuf_free #(
    parameter PREFETCH = 4
) (
    clk,
    rst_n,
    init_valid,
    init_row,
    init_done,
    link_wr_valid,
    link_wr_cell,
    link_wr_code,
    alloc_valid,
    alloc_cell,
    alloc_ready,
    rx_free_valid,
    rx_free_ready,
    rx_free_head,
    rx_free_cells,
    tx_free_valid,
    tx_free_ready,
    tx_free_head,
    tx_free_cells,
    scrub_valid,
    scrub_ready,
    scrub_cell,
    free_count,
    lost_count,
    release_valid,
    release_cell,
    walk_event_valid,
    walk_event_uncorr,
    walk_event_row,
    walk_event_syndrome,
    list_event_valid,
    list_event_uncorr,
    list_event_row,
    list_event_syndrome
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = KN_CELL_IDX_W;
  localparam integer LINK_W = 19;
  localparam integer COUNT_W = IDX_W + 1;
  localparam integer PF_W = $clog2(PREFETCH);
  localparam [1:0] MEM_WALK = 2'd1;
  localparam [1:0] MEM_LIST = 2'd2;
  localparam integer FREE_CELLS_W = 8;
  localparam integer SYNDROME_W = 32;

  input wire clk;
  input wire rst_n;
  input wire init_valid;
  input wire [IDX_W-1:0] init_row;
  input wire init_done;
  input wire link_wr_valid;
  input wire [IDX_W-1:0] link_wr_cell;
  input wire [LINK_W-1:0] link_wr_code;
  output wire alloc_valid;
  output wire [IDX_W-1:0] alloc_cell;
  input wire alloc_ready;
  input wire rx_free_valid;
  output wire rx_free_ready;
  input wire [IDX_W-1:0] rx_free_head;
  input wire [FREE_CELLS_W-1:0] rx_free_cells;
  input wire tx_free_valid;
  output wire tx_free_ready;
  input wire [IDX_W-1:0] tx_free_head;
  input wire [FREE_CELLS_W-1:0] tx_free_cells;
  input wire scrub_valid;
  output wire scrub_ready;
  input wire [IDX_W-1:0] scrub_cell;
  output reg [COUNT_W-1:0] free_count;
  output reg [COUNT_W-1:0] lost_count;
  output wire release_valid;
  output wire [IDX_W-1:0] release_cell;
  output reg walk_event_valid;
  output reg walk_event_uncorr;
  output reg [IDX_W-1:0] walk_event_row;
  output reg [SYNDROME_W-1:0] walk_event_syndrome;
  output reg list_event_valid;
  output reg list_event_uncorr;
  output reg [IDX_W-1:0] list_event_row;
  output reg [SYNDROME_W-1:0] list_event_syndrome;

  // Walker state
  reg               walk_active;
  reg  [       7:0] walk_left;
  reg  [ IDX_W-1:0] walk_cell_q;
  reg               walk_from_ram;
  reg  [ IDX_W-1:0] walk_prev;
  reg               walk_turn;

  wire [LINK_W-1:0] walk_code;
  wire [ IDX_W-1:0] walk_link;
  wire [LINK_W-1:0] walk_fixed;
  wire [       7:0] walk_syndrome;
  wire              walk_correctable;
  wire              walk_uncorrectable;

  // Follow one link per cycle
  wire              walk_checked = walk_active & walk_from_ram;
  wire [ IDX_W-1:0] walk_cell = walk_from_ram ? walk_link : walk_cell_q;
  wire              walk_bad = walk_checked & walk_uncorrectable;
  wire              walk_emit = walk_active & ~walk_bad;
  wire              walk_more = walk_left > 8'd1;
  wire              walk_going = walk_active & walk_more;
  wire              walk_read = walk_emit & walk_more;
  wire              walk_done = walk_active & (walk_bad | ~walk_more);
  wire              walk_open = init_done & (~walk_active | ~walk_more);
  wire              rx_first = ~tx_free_valid | ~walk_turn;
  wire              tx_first = ~rx_free_valid | walk_turn;
  wire              rx_accept = rx_free_valid & walk_open & rx_first;
  wire              tx_accept = tx_free_valid & walk_open & tx_first;
  wire              accept = rx_accept | tx_accept;
  wire [       7:0] accept_cells = rx_accept ? rx_free_cells : tx_free_cells;
  wire [ IDX_W-1:0] accept_head = rx_accept ? rx_free_head : tx_free_head;

  // Scrub reads take both link arrays in a cycle that neither read port uses
  reg               scrub_busy;
  reg  [ IDX_W-1:0] scrub_row;
  reg               walk_fix_valid;
  reg  [ IDX_W-1:0] walk_fix_row;
  reg  [LINK_W-1:0] walk_fix_code;
  reg               list_fix_valid;
  reg  [ IDX_W-1:0] list_fix_row;
  reg  [LINK_W-1:0] list_fix_code;
  wire              list_read;
  wire              scrub_take = scrub_valid & scrub_ready;
  wire              walk_fix_write = walk_fix_valid & ~link_wr_valid;
  wire              walk_ram_write = link_wr_valid | walk_fix_write;
  wire [ IDX_W-1:0] walk_ram_row = link_wr_valid ? link_wr_cell : walk_fix_row;
  wire [LINK_W-1:0] walk_ram_code = link_wr_valid ? link_wr_code : walk_fix_code;

  // Select the read address without the link's error check, which comes late out of the walk
  // loop. A scrub read therefore also waits while a walk stops on an uncorrectable link.
  wire [ IDX_W-1:0] walk_rd_addr = walk_going ? walk_cell : scrub_cell;

  // Register the link array's write port, so that the write address reaches all 16 tiles
  // straight from flops. A link lands one cycle after kn_pbuf_cells writes its cell, still
  // before any walk can read it, and a scrub read waits one cycle after initialization for
  // the last initial link.
  reg               walk_port_write;
  reg  [ IDX_W-1:0] walk_port_row;
  reg  [LINK_W-1:0] walk_port_code;
  reg               links_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_port_write <= 1'b0;
      walk_port_row   <= {IDX_W{1'b0}};
      links_ready     <= 1'b0;
    end else begin
      walk_port_write <= walk_ram_write;
      if (walk_ram_write) begin
        walk_port_row <= walk_ram_row;
      end
      links_ready <= init_done;
    end
  end

  always @(posedge clk) begin
    if (walk_ram_write) begin
      walk_port_code <= walk_ram_code;
    end
  end

  assign scrub_ready = links_ready & ~walk_going & ~list_read & ~scrub_busy & ~walk_fix_valid & ~list_fix_valid;

  kn_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(KN_CELLS)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (walk_port_write),
      .wr_addr(walk_port_row),
      .wr_data(walk_port_code),
      .rd_en  (walk_read | scrub_take),
      .rd_addr(walk_rd_addr),
      .rd_data(walk_code)
  );

  kn_pbuf_link_dec u_walk_dec (
      .code         (walk_code),
      .cell_index   (walk_link),
      .fixed        (walk_fixed),
      .syndrome     (walk_syndrome),
      .correctable  (walk_correctable),
      .uncorrectable(walk_uncorrectable)
  );

  assign rx_free_ready = walk_open & rx_first;
  assign tx_free_ready = walk_open & tx_first;
  assign release_valid = walk_emit;
  assign release_cell  = walk_cell;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_left <= 8'd0;
      walk_cell_q <= {IDX_W{1'b0}};
      walk_from_ram <= 1'b0;
      walk_prev <= {IDX_W{1'b0}};
      walk_turn <= 1'b0;
    end else begin
      if (accept) begin
        walk_active <= accept_cells != 8'd0;
        walk_left <= accept_cells;
        walk_cell_q <= accept_head;
        walk_from_ram <= 1'b0;
        walk_turn <= rx_accept;
      end else if (walk_done) begin
        walk_active <= 1'b0;
      end else if (walk_read) begin
        walk_left <= walk_left - 1'b1;
        walk_from_ram <= 1'b1;
      end
      if (walk_read) begin
        walk_prev <= walk_cell;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_event_valid <= 1'b0;
      walk_event_uncorr <= 1'b0;
      walk_event_row <= {IDX_W{1'b0}};
      walk_event_syndrome <= 32'd0;
    end else begin
      walk_event_valid <= (walk_checked | scrub_busy) & (walk_correctable | walk_uncorrectable);
      if (walk_checked | scrub_busy) begin
        walk_event_uncorr <= walk_uncorrectable;
        walk_event_row <= scrub_busy ? scrub_row : walk_prev;
        walk_event_syndrome <= {16'd0, 1'b0, MEM_WALK, 5'd16, walk_syndrome};
      end
    end
  end

  // Push released and initial cells
  reg                push_valid;
  reg  [  IDX_W-1:0] push_cell;
  wire [ LINK_W-1:0] push_code;
  reg  [  IDX_W-1:0] list_head;
  reg  [  IDX_W-1:0] list_tail;
  reg  [COUNT_W-1:0] list_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_cell  <= {IDX_W{1'b0}};
    end else begin
      push_valid <= init_valid | walk_emit;
      if (init_valid | walk_emit) begin
        push_cell <= init_valid ? init_row : walk_cell;
      end
    end
  end

  kn_pbuf_link_enc u_push_enc (
      .cell_index(push_cell),
      .code(push_code)
  );

  // Read ahead into the allocation buffer
  reg [PF_W:0] pf_count;
  reg [PF_W-1:0] pf_wr_ptr;
  reg [PF_W-1:0] pf_rd_ptr;
  reg [PREFETCH*IDX_W-1:0] pf_cell;
  reg list_pending;
  reg [IDX_W-1:0] list_entry;
  wire [LINK_W-1:0] list_code;
  wire [IDX_W-1:0] list_cell;
  wire [LINK_W-1:0] list_fixed;
  wire [7:0] list_syndrome;
  wire list_correctable;
  wire list_uncorrectable;
  assign              list_read = init_done & (list_count != {COUNT_W{1'b0}})
      & (({1'b0, pf_count} + {{PF_W{1'b0}}, list_pending}) < PREFETCH[PF_W+1:0]);
  wire pf_push = list_pending & ~list_uncorrectable;
  wire list_fix_write = list_fix_valid & ~push_valid;
  wire list_ram_write = push_valid | list_fix_write;
  wire [IDX_W-1:0] list_ram_row = push_valid ? list_tail : list_fix_row;
  wire [LINK_W-1:0] list_ram_code = push_valid ? push_code : list_fix_code;
  wire [IDX_W-1:0] list_rd_addr = list_read ? list_head : scrub_cell;
  wire pf_pop = alloc_valid & alloc_ready;
  wire list_lost = list_pending & list_uncorrectable;

  kn_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(KN_CELLS)
  ) u_list_ram (
      .clk    (clk),
      .wr_en  (list_ram_write),
      .wr_addr(list_ram_row),
      .wr_data(list_ram_code),
      .rd_en  (list_read | scrub_take),
      .rd_addr(list_rd_addr),
      .rd_data(list_code)
  );

  kn_pbuf_link_dec u_list_dec (
      .code         (list_code),
      .cell_index   (list_cell),
      .fixed        (list_fixed),
      .syndrome     (list_syndrome),
      .correctable  (list_correctable),
      .uncorrectable(list_uncorrectable)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head <= {IDX_W{1'b0}};
      list_tail <= {IDX_W{1'b0}};
      list_count <= {COUNT_W{1'b0}};
      list_pending <= 1'b0;
      list_entry <= {IDX_W{1'b0}};
    end else begin
      if (push_valid) begin
        list_tail <= list_tail + 1'b1;
      end
      if (list_read) begin
        list_head  <= list_head + 1'b1;
        list_entry <= list_head;
      end
      if (push_valid != list_read) begin
        list_count <= push_valid ? list_count + 1'b1 : list_count - 1'b1;
      end
      list_pending <= list_read;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_count  <= {(PF_W + 1) {1'b0}};
      pf_wr_ptr <= {PF_W{1'b0}};
      pf_rd_ptr <= {PF_W{1'b0}};
      pf_cell   <= {(PREFETCH * IDX_W) {1'b0}};
    end else begin
      if (pf_push) begin
        pf_cell[pf_wr_ptr*IDX_W+:IDX_W] <= list_cell;
        pf_wr_ptr <= pf_wr_ptr + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_ptr <= pf_rd_ptr + 1'b1;
      end
      if (pf_push != pf_pop) begin
        pf_count <= pf_push ? pf_count + 1'b1 : pf_count - 1'b1;
      end
    end
  end

  assign alloc_valid = pf_count != {(PF_W + 1) {1'b0}};
  assign alloc_cell  = pf_cell[pf_rd_ptr*IDX_W+:IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_event_valid <= 1'b0;
      list_event_uncorr <= 1'b0;
      list_event_row <= {IDX_W{1'b0}};
      list_event_syndrome <= 32'd0;
    end else begin
      list_event_valid <= (list_pending | scrub_busy) & (list_correctable | list_uncorrectable);
      if (list_pending | scrub_busy) begin
        list_event_uncorr <= list_uncorrectable;
        list_event_row <= scrub_busy ? scrub_row : list_entry;
        list_event_syndrome <= {16'd0, 1'b0, MEM_LIST, 5'd16, list_syndrome};
      end
    end
  end

  // Free and lost cell counts
  wire [COUNT_W-1:0] walk_lost = walk_bad ? {{(COUNT_W - 8) {1'b0}}, walk_left} : {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= {COUNT_W{1'b0}};
      lost_count <= {COUNT_W{1'b0}};
    end else begin
      free_count <= free_count + {{(COUNT_W - 1) {1'b0}}, init_valid | walk_emit}
          - {{(COUNT_W - 1) {1'b0}}, pf_pop} - {{(COUNT_W - 1) {1'b0}}, list_lost};
      lost_count <= lost_count + walk_lost + {{(COUNT_W - 1) {1'b0}}, list_lost};
    end
  end

  // Read of each link array in flight, then a rewrite of a corrected copy. A write of the row
  // between the read and the rewrite makes the corrected copy stale, so it drops the rewrite.
  reg              walk_rd_valid;
  reg  [IDX_W-1:0] walk_rd_row;
  reg              list_rd_valid;
  reg  [IDX_W-1:0] list_rd_row;
  reg              list_rd_stale;
  wire             walk_hit = link_wr_valid & (link_wr_cell == walk_rd_row);

  // A link write in the cycle of the read, or a registered write landing in it, makes the read
  // stale. Both are compared a cycle later against the registered read row, because the read
  // address comes out of the walk loop with no time to spare. The copy of the write is taken
  // only in read cycles, so that synthesis cannot merge it with the cell array's write enable
  // flop, which drives all 32 tiles.
  reg              walk_same_write;
  reg  [IDX_W-1:0] walk_same_row;
  reg              walk_landed_write;
  reg  [IDX_W-1:0] walk_landed_row;
  wire             walk_rd_stale = walk_same_write & (walk_same_row == walk_rd_row);
  wire             walk_landed = walk_landed_write & (walk_landed_row == walk_rd_row);

  wire             list_hit = push_valid & (list_tail == list_rd_row);
  wire walk_fix_load = walk_rd_valid & walk_correctable & ~walk_uncorrectable & ~walk_rd_stale & ~walk_landed
      & ~walk_hit & ~walk_fix_valid;
  wire list_fix_load = list_rd_valid & list_correctable & ~list_uncorrectable & ~list_rd_stale & ~list_hit
      & ~list_fix_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy <= 1'b0;
      scrub_row <= {IDX_W{1'b0}};
      walk_same_write <= 1'b0;
      walk_same_row <= {IDX_W{1'b0}};
      walk_landed_write <= 1'b0;
      walk_landed_row <= {IDX_W{1'b0}};
      walk_rd_valid <= 1'b0;
      walk_rd_row <= {IDX_W{1'b0}};
      list_rd_valid <= 1'b0;
      list_rd_row <= {IDX_W{1'b0}};
      list_rd_stale <= 1'b0;
      walk_fix_valid <= 1'b0;
      walk_fix_row <= {IDX_W{1'b0}};
      list_fix_valid <= 1'b0;
      list_fix_row <= {IDX_W{1'b0}};
    end else begin
      scrub_busy <= scrub_take;
      if (scrub_take) begin
        scrub_row <= scrub_cell;
      end
      walk_same_write <= link_wr_valid & (walk_going | scrub_take);
      if (walk_going | scrub_take) begin
        walk_same_row <= link_wr_cell;
      end
      walk_landed_write <= walk_port_write;
      walk_landed_row <= walk_port_row;
      walk_rd_valid <= walk_read | scrub_take;
      if (walk_going | scrub_take) begin
        walk_rd_row <= walk_rd_addr;
      end
      list_rd_valid <= list_read | scrub_take;
      if (list_read | scrub_take) begin
        list_rd_row <= list_rd_addr;
        list_rd_stale <= push_valid & (list_tail == list_rd_addr);
      end
      if (walk_fix_load) begin
        walk_fix_valid <= 1'b1;
        walk_fix_row <= walk_rd_row;
      end else if (walk_fix_valid & (~link_wr_valid | (link_wr_cell == walk_fix_row))) begin
        walk_fix_valid <= 1'b0;
      end
      if (list_fix_load) begin
        list_fix_valid <= 1'b1;
        list_fix_row <= list_rd_row;
      end else if (list_fix_valid & (~push_valid | (list_tail == list_fix_row))) begin
        list_fix_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_fix_load) begin
      walk_fix_code <= walk_fixed;
    end
    if (list_fix_load) begin
      list_fix_code <= list_fixed;
    end
  end

endmodule
