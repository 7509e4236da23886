// Flow lookup write buffer
module kn_flk_wbuf #(
    parameter ENTRIES = 64,
    parameter INDEX_W = 6,
    parameter SLOTS   = 128,
    parameter SLOT_W  = 7,
    parameter ADDR_W  = 34,
    parameter LINE_W  = 512,
    parameter WORD_W  = 64,
    parameter WAYS    = 8,
    parameter WAY_W   = 3,
    parameter KIND_W  = 2,
    parameter FLAG_W  = 8,
    parameter RESP_W  = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [ KIND_W-1:0] push_kind,
    input  wire [ ADDR_W-1:0] push_addr,
    input  wire [  WAY_W-1:0] push_slot,
    input  wire [ WORD_W-1:0] push_word,
    input  wire [ LINE_W-1:0] push_data,
    input  wire               push_claim,
    input  wire               push_flags,
    input  wire               push_cover,
    input  wire [INDEX_W-1:0] push_cover_index,
    input  wire               kill,
    input  wire [ ADDR_W-1:0] kill_addr,
    output wire               flag_valid,
    output wire [INDEX_W-1:0] flag_index,
    output wire [ ADDR_W-1:0] flag_addr,
    input  wire               flag_drop,
    input  wire [INDEX_W-1:0] flag_drop_index,
    output wire [ENTRIES-1:0] superseded,
    output wire [  INDEX_W:0] free_count,
    output wire               empty,
    output wire               pending,
    input  wire [ ADDR_W-1:0] patch_addr,
    output reg  [   WAYS-1:0] patch_valid,
    output reg  [WAYS*WORD_W-1:0] patch_word,
    output reg  [   WAYS-1:0] patch_flags,
    output reg  [WAYS*FLAG_W-1:0] patch_flag_byte,
    output reg  [   WAYS-1:0] held_mask,
    input  wire [ ADDR_W-1:0] serve_addr,
    output reg                serve_hit,
    output reg  [INDEX_W-1:0] serve_index,
    output reg                serve_error,
    input  wire               serve_request,
    output wire               serve_read,
    output wire [ LINE_W-1:0] serve_data,
    input  wire               read_issue,
    input  wire [ SLOT_W-1:0] read_issue_slot,
    input  wire [ ADDR_W-1:0] read_issue_addr,
    input  wire               read_return,
    input  wire [ SLOT_W-1:0] read_return_slot,
    output wire [ ADDR_W-1:0] return_addr,
    output wire               done_valid,
    output wire               done_error,
    output wire [ ADDR_W-1:0] done_addr,
    output reg                m_axi_awvalid,
    input  wire               m_axi_awready,
    output reg  [ ADDR_W+5:0] m_axi_awaddr,
    output reg                m_axi_wvalid,
    input  wire               m_axi_wready,
    output reg  [ LINE_W-1:0] m_axi_wdata,
    output reg  [LINE_W/8-1:0] m_axi_wstrb,
    input  wire               m_axi_bvalid,
    output wire               m_axi_bready,
    input  wire [ RESP_W-1:0] m_axi_bresp
);
  localparam [1:0] KIND_LINE = 2'd0;
  localparam [1:0] KIND_SLOT = 2'd1;
  localparam [1:0] KIND_ZERO = 2'd2;
  localparam integer FLAG_LSB = 32;
  localparam integer READERS_W = SLOT_W + 1;
  integer                     index_2;
  integer                     index_3;
  integer                     index_4;
  integer                     entry_1;
  integer                     way_1;
  integer                     way_2;
  integer                     merge_1;
  integer                     reader_1;

  reg     [      ENTRIES-1:0] valid_q;
  reg     [      ENTRIES-1:0] done_q;
  reg     [      ENTRIES-1:0] error_q;
  reg     [      ENTRIES-1:0] newer_q;
  reg     [      ENTRIES-1:0] claim_q;
  reg     [      ENTRIES-1:0] retry_q;
  reg     [      ENTRIES-1:0] flags_q;
  reg     [      ENTRIES-1:0] cover_q;
  reg     [      ENTRIES-1:0] covered_q;
  reg     [      ENTRIES-1:0] cover_wait_q;
  reg     [      ENTRIES-1:0] flag_pending_q;
  reg     [      ENTRIES-1:0] kill_mask;
  reg     [      ENTRIES-1:0] merge_mask;
  reg     [      INDEX_W-1:0] cover_index_q[0:ENTRIES-1];
  reg     [              1:0] kind_q       [0:ENTRIES-1];
  reg     [       ADDR_W-1:0] addr_q       [0:ENTRIES-1];
  reg     [              2:0] slot_q       [0:ENTRIES-1];
  reg     [             63:0] word_q       [0:ENTRIES-1];
  reg     [        SLOTS-1:0] slot_busy_q;
  reg     [       ADDR_W-1:0] slot_addr_q  [  0:SLOTS-1];
  reg     [    READERS_W-1:0] readers_q    [0:ENTRIES-1];
  reg     [      ENTRIES-1:0] release_mask;
  reg     [      ENTRIES-1:0] newer_mask;
  reg     [      ENTRIES-1:0] issue_hit;
  reg     [      ENTRIES-1:0] return_hit;
  reg     [      ENTRIES-1:0] retained;
  wire    [ SLOTS*ADDR_W-1:0] slot_addrs;
  wire    [        SLOTS-1:0] reader_line;
  reg                         return_q;
  reg     [       ADDR_W-1:0] return_addr_q;
  reg     [      INDEX_W-1:0] free_index;
  reg                         free_found;
  wire    [      INDEX_W-1:0] next_free_index;
  wire                        next_free_found;
  wire    [        INDEX_W:0] valid_count;
  reg     [        INDEX_W:0] free_q;
  reg                         took_q;
  reg     [      ENTRIES-1:0] patch_hit;
  reg     [      ENTRIES-1:0] held_hit;
  reg     [      ENTRIES-1:0] serve_match;
  reg     [      ENTRIES-1:0] flag_view;
  reg                         word_hit;
  reg                         flag_hit;
  reg     [         WAYS-1:0] word_found;
  reg     [ WAYS*INDEX_W-1:0] word_index;
  reg     [         WAYS-1:0] flag_found;
  reg     [ WAYS*INDEX_W-1:0] flag_byte_index;
  wire    [ENTRIES*WORD_W-1:0] entry_words;
  wire    [ENTRIES*FLAG_W-1:0] entry_flag_bytes;
  wire    [  WAYS*WORD_W-1:0] found_words;
  wire    [  WAYS*FLAG_W-1:0] found_flag_bytes;

  // Stage every push for one cycle, so that no push decision or address sum reaches the entry
  // compares or the data RAM in the cycle it is formed. The searches below add the staged push
  // wherever an entry pushed a cycle earlier would have been seen.
  reg                in_push_q;
  reg                in_write_q;
  reg                in_whole_q;
  reg [  KIND_W-1:0] in_kind_q;
  reg [  ADDR_W-1:0] in_addr_q;
  reg [   WAY_W-1:0] in_slot_q;
  reg [  WORD_W-1:0] in_word_q;
  reg [  LINE_W-1:0] in_data_q;
  reg                in_claim_q;
  reg                in_flags_q;
  reg                in_cover_q;
  reg [ INDEX_W-1:0] in_cover_index_q;
  reg                in_kill_q;
  reg [  ADDR_W-1:0] in_kill_addr_q;

  // Stage the RAM write enable and the whole-line push in flops of their own. ABC leaves the
  // nets to the 19 RAM tiles unbuffered, so the write enable must not also feed the serve and
  // issue choices, and these must not wait for the wide load of in_push_q.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_push_q  <= 1'b0;
      in_write_q <= 1'b0;
      in_whole_q <= 1'b0;
      in_kill_q  <= 1'b0;
    end else begin
      in_push_q  <= push;
      in_write_q <= push && push_kind == KIND_LINE;
      in_whole_q <= push && push_kind != KIND_SLOT;
      in_kill_q  <= kill;
    end
  end

  // Load the stage fields in every cycle. They are read only with in_push_q or in_kill_q set,
  // and a load enable would wait for the push decision, which comes late in the cycle.
  always @(posedge clk) begin
    in_kind_q        <= push_kind;
    in_addr_q        <= push_addr;
    in_slot_q        <= push_slot;
    in_word_q        <= push_word;
    in_data_q        <= push_data;
    in_claim_q       <= push_claim;
    in_flags_q       <= push_flags;
    in_cover_q       <= push_cover;
    in_cover_index_q <= push_cover_index;
    in_kill_addr_q   <= kill_addr;
  end

  // Compare the entry lines with every address that searches the buffer
  wire [ENTRIES*ADDR_W-1:0] entry_addrs;
  wire [       ENTRIES-1:0] patch_line;
  wire [       ENTRIES-1:0] serve_line;
  wire [       ENTRIES-1:0] push_line;
  wire [       ENTRIES-1:0] kill_line;
  wire [       ENTRIES-1:0] read_line;
  wire [       ENTRIES-1:0] return_line;
  genvar entry_index;

  generate
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin : g_entry_addr
      assign entry_addrs[entry_index*ADDR_W+:ADDR_W] = addr_q[entry_index];
    end
  endgenerate

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_patch_match (
      .entry_addrs(entry_addrs),
      .addr       (patch_addr),
      .match      (patch_line)
  );

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_serve_match (
      .entry_addrs(entry_addrs),
      .addr       (serve_addr),
      .match      (serve_line)
  );

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_push_match (
      .entry_addrs(entry_addrs),
      .addr       (in_addr_q),
      .match      (push_line)
  );

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_kill_match (
      .entry_addrs(entry_addrs),
      .addr       (in_kill_addr_q),
      .match      (kill_line)
  );

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_read_match (
      .entry_addrs(entry_addrs),
      .addr       (read_issue_addr),
      .match      (read_line)
  );

  kn_flk_match #(
      .ENTRIES(ENTRIES),
      .ADDR_W (ADDR_W)
  ) u_return_match (
      .entry_addrs(entry_addrs),
      .addr       (return_addr_q),
      .match      (return_line)
  );

  assign empty = ~|valid_q && !in_push_q;
  assign pending = |(valid_q & ~done_q) || in_push_q;

  // Pick the entry of the next push a cycle ahead, the lowest that is free now and not taken in
  // this cycle, so that the entry index leaves a register. An entry released in this cycle can be
  // picked from the next cycle on. The free count lags the releases by the same cycle, so a
  // staged push always finds its entry.
  wire push_take = in_push_q && free_found;
  wire [ENTRIES-1:0] taken = {{(ENTRIES - 1) {1'b0}}, push_take} << free_index;

  kn_pick #(
      .WIDTH  (ENTRIES),
      .INDEX_W(INDEX_W),
      .HIGHEST(0)
  ) u_free_pick (
      .flags(~valid_q & ~taken),
      .found(next_free_found),
      .index(next_free_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_found <= 1'b1;
      free_index <= {INDEX_W{1'b0}};
    end else begin
      free_found <= next_free_found;
      free_index <= next_free_index;
    end
  end

  // Count the free entries from the valid bits of the cycle before, so that the count leaves a
  // register. An entry taken in that cycle and the staged push are taken off at once, and a
  // released entry shows as free one cycle late, so the count never exceeds the free entries.
  kn_flk_count #(
      .WIDTH  (ENTRIES),
      .COUNT_W(INDEX_W + 1)
  ) u_used_count (
      .flags(valid_q),
      .count(valid_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= ENTRIES[INDEX_W:0];
      took_q <= 1'b0;
    end else begin
      free_q <= ENTRIES[INDEX_W:0] - valid_count;
      took_q <= push_take;
    end
  end

  assign free_count = free_q - {{INDEX_W{1'b0}}, took_q} - {{INDEX_W{1'b0}}, in_push_q};

  // Newest slot words and flag bytes of a bucket line for a returning read. At most one current
  // word and one current flag write exist per slot, so each slot encodes its hits into an entry
  // index and reads that entry through a mux tree.
  always @(*) begin
    for (index_2 = 0; index_2 < ENTRIES; index_2 = index_2 + 1) begin
      patch_hit[index_2] = valid_q[index_2] && !newer_q[index_2] && kind_q[index_2] == KIND_SLOT &&
          patch_line[index_2];
    end
    word_found = {WAYS{1'b0}};
    word_index = {WAYS * INDEX_W{1'b0}};
    flag_found = {WAYS{1'b0}};
    flag_byte_index = {WAYS * INDEX_W{1'b0}};
    for (way_1 = 0; way_1 < WAYS; way_1 = way_1 + 1) begin
      for (index_2 = 0; index_2 < ENTRIES; index_2 = index_2 + 1) begin
        word_hit = patch_hit[index_2] && slot_q[index_2] == way_1[WAY_W-1:0] && !flags_q[index_2];
        flag_hit = patch_hit[index_2] && slot_q[index_2] == way_1[WAY_W-1:0] && flags_q[index_2];
        word_found[way_1] = word_found[way_1] | word_hit;
        word_index[way_1*INDEX_W+:INDEX_W] = word_index[way_1*INDEX_W+:INDEX_W] |
            (index_2[INDEX_W-1:0] & {INDEX_W{word_hit}});
        flag_found[way_1] = flag_found[way_1] | flag_hit;
        flag_byte_index[way_1*INDEX_W+:INDEX_W] = flag_byte_index[way_1*INDEX_W+:INDEX_W] |
            (index_2[INDEX_W-1:0] & {INDEX_W{flag_hit}});
      end
    end
  end

  genvar way_index;

  generate
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin : g_entry_word
      assign entry_words[entry_index*WORD_W+:WORD_W] = word_q[entry_index];
      assign entry_flag_bytes[entry_index*FLAG_W+:FLAG_W] = word_q[entry_index][FLAG_LSB+:FLAG_W];
    end

    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_patch_way
      kn_flk_mux #(
          .WIDTH  (WORD_W),
          .INPUTS (ENTRIES),
          .INDEX_W(INDEX_W)
      ) u_word_mux (
          .data (entry_words),
          .index(word_index[way_index*INDEX_W+:INDEX_W]),
          .out  (found_words[way_index*WORD_W+:WORD_W])
      );

      kn_flk_mux #(
          .WIDTH  (FLAG_W),
          .INPUTS (ENTRIES),
          .INDEX_W(INDEX_W)
      ) u_flag_mux (
          .data (entry_flag_bytes),
          .index(flag_byte_index[way_index*INDEX_W+:INDEX_W]),
          .out  (found_flag_bytes[way_index*FLAG_W+:FLAG_W])
      );
    end
  endgenerate

  always @(*) begin
    patch_valid = word_found;
    patch_word = found_words;
    patch_flags = flag_found;
    patch_flag_byte = found_flag_bytes;

    // Apply the staged push, which replaces what it would mark as older
    if (push_take && in_addr_q == patch_addr) begin
      if (in_kind_q != KIND_SLOT) begin
        patch_valid = 8'd0;
        patch_flags = 8'd0;
      end else if (in_flags_q) begin
        patch_flags[in_slot_q] = 1'b1;
        patch_flag_byte[in_slot_q*8+:8] = in_word_q[FLAG_LSB+:8];
      end else begin
        patch_valid[in_slot_q] = 1'b1;
        patch_word[in_slot_q*64+:64] = in_word_q;
        patch_flags[in_slot_q] = 1'b0;
      end
    end
  end

  // A read of a line that the staged push writes or kills waits one cycle, and is then served
  // or sent to DRAM as it would have been a cycle later
  wire serve_wait = (in_whole_q && free_found && in_addr_q == serve_addr) ||
      (in_kill_q && in_kill_addr_q == serve_addr);

  // Newest whole-line write of an entry line
  always @(*) begin
    serve_index = {INDEX_W{1'b0}};
    for (index_4 = 0; index_4 < ENTRIES; index_4 = index_4 + 1) begin
      serve_match[index_4] = valid_q[index_4] && !newer_q[index_4] && kind_q[index_4] == KIND_LINE &&
          serve_line[index_4];
      serve_index = serve_index | (index_4[INDEX_W-1:0] & {INDEX_W{serve_match[index_4]}});
    end
    serve_error = |(serve_match & error_q);
    serve_hit = |serve_match || serve_wait;
  end


  // Failed line writes whose slot still needs its poison flag
  always @(*) begin
    flag_view = flag_pending_q;
    if (push_take && in_cover_q) begin
      flag_view[in_cover_index_q] = 1'b0;
    end
  end

  kn_pick #(
      .WIDTH  (ENTRIES),
      .INDEX_W(INDEX_W),
      .HIGHEST(0)
  ) u_flag_pick (
      .flags(flag_view),
      .found(flag_valid),
      .index(flag_index)
  );

  assign flag_addr  = addr_q[flag_index];
  assign superseded = newer_q | newer_mask | kill_mask;

  // Pick the lowest failed write to issue again
  wire               retry_found;
  wire [INDEX_W-1:0] retry_index;

  kn_pick #(
      .WIDTH  (ENTRIES),
      .INDEX_W(INDEX_W),
      .HIGHEST(0)
  ) u_retry_pick (
      .flags(retry_q),
      .found(retry_found),
      .index(retry_index)
  );

  // Issue and response queues in push order. A retry takes the issue queue only in a cycle
  // without a staged push, bypassing or not, and a retry that a newer write has replaced
  // meanwhile is dropped. A requeued retry shows in the issue queue the next cycle, so no later
  // push can bypass it.
  wire               retry_turn = retry_found && !push_take;
  wire               requeue = retry_turn && !newer_q[retry_index];
  wire               retry_drop = retry_turn && newer_q[retry_index];
  wire               issue_valid;
  wire [INDEX_W-1:0] issue_index;
  wire               issue_pop;
  wire               bq_valid;
  wire [INDEX_W-1:0] bq_index;
  wire               bq_push_ready;
  wire               iq_push_ready;
  wire [  INDEX_W:0] iq_count;
  wire [  INDEX_W:0] bq_count;
  wire               issue_bypass;

  kn_fifo #(
      .WIDTH  (INDEX_W),
      .DEPTH  (ENTRIES),
      .USE_RAM(0)
  ) u_issue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((push_take && !issue_bypass) || requeue),
      .in_ready (iq_push_ready),
      .in_data  (push_take ? free_index : retry_index),
      .out_valid(issue_valid),
      .out_ready(issue_pop),
      .out_data (issue_index),
      .count    (iq_count)
  );

  // Data RAM, written at push and read for serving and issue
  wire ram_write = in_write_q && free_found;

  // Give the RAM port to a staged line push, then to a read that the buffer serves, then to the
  // issue stage. The push's claim on the port equals ram_write but is formed from other flops,
  // so that the choices stay off the write enable net. The serve choice is made here rather than
  // at the request stage, because the RAM address waits for it.
  wire port_write = in_whole_q && in_kind_q == KIND_LINE && free_found;
  assign serve_read = serve_request && |serve_match && !port_write && !serve_wait;
  wire issue_line = issue_valid && kind_q[issue_index] == KIND_LINE;
  wire aw_free = (!m_axi_awvalid || m_axi_awready) && (!m_axi_wvalid || m_axi_wready);
  reg stage_valid_q;
  reg [INDEX_W-1:0] stage_index_q;
  reg stage_from_ram_q;
  reg [511:0] ram_data_hold;
  reg ram_fresh_q;
  wire stage_free = !stage_valid_q || aw_free;
  wire issue_read = issue_line && stage_free && !port_write && !serve_read && bq_push_ready;
  assign issue_pop = issue_valid && stage_free && bq_push_ready && (!issue_line || issue_read);

  // A push that finds the issue queue empty and the issue stage free enters the stage at once,
  // its line taken from the push stage instead of the RAM, so that the push stage adds no cycle
  // before AW
  assign issue_bypass = push_take && !issue_valid && stage_free && bq_push_ready;
  wire [511:0] ram_data;

  kn_ram_sp #(
      .WIDTH(512),
      .DEPTH(ENTRIES)
  ) u_data (
      .clk    (clk),
      .rd_en  (issue_read || serve_read),
      .wr_en  (ram_write),
      .addr   (port_write ? free_index : (serve_read ? serve_index : issue_index)),
      .wr_data(in_data_q),
      .rd_data(ram_data)
  );

  assign serve_data = ram_data;

  // Issue stage, then the AW and W registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
    end else begin
      if (issue_pop || issue_bypass) begin
        stage_valid_q <= 1'b1;
      end else if (stage_valid_q && aw_free) begin
        stage_valid_q <= 1'b0;
      end
      if (stage_valid_q && aw_free) begin
        m_axi_awvalid <= 1'b1;
        m_axi_wvalid  <= 1'b1;
      end else begin
        if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
        end
        if (m_axi_wready) begin
          m_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue_pop) begin
      stage_index_q <= issue_index;
      stage_from_ram_q <= issue_line;
    end else if (issue_bypass) begin
      stage_index_q <= free_index;
      stage_from_ram_q <= 1'b0;
    end
    if (stage_valid_q && aw_free) begin
      m_axi_awaddr <= {addr_q[stage_index_q], 6'd0};
      case (kind_q[stage_index_q])
        KIND_SLOT: begin
          m_axi_wdata <= {448'd0, word_q[stage_index_q]} << (slot_q[stage_index_q] * 64);
          m_axi_wstrb <= (flags_q[stage_index_q] ? 64'h10 : 64'hff) << (slot_q[stage_index_q] * 8);
        end
        KIND_ZERO: begin
          m_axi_wdata <= 512'd0;
          m_axi_wstrb <= {64{1'b1}};
        end
        default: begin
          m_axi_wdata <= ram_fresh_q ? ram_data : ram_data_hold;
          m_axi_wstrb <= {64{1'b1}};
        end
      endcase
    end
  end

  // Keep the RAM word of the staged entry until the AW and W registers are free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_fresh_q <= 1'b0;
    end else begin
      ram_fresh_q <= issue_read;
    end
  end

  always @(posedge clk) begin
    if (issue_bypass) begin
      ram_data_hold <= in_data_q;
    end else if (ram_fresh_q) begin
      ram_data_hold <= ram_data;
    end
  end

  kn_fifo #(
      .WIDTH  (INDEX_W),
      .DEPTH  (ENTRIES),
      .USE_RAM(0)
  ) u_response_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_pop || issue_bypass),
      .in_ready (bq_push_ready),
      .in_data  (issue_bypass ? free_index : issue_index),
      .out_valid(bq_valid),
      .out_ready(m_axi_bvalid),
      .out_data (bq_index),
      .count    (bq_count)
  );

  assign m_axi_bready = 1'b1;
  assign return_addr  = slot_addr_q[read_return_slot];
  wire b_take = m_axi_bvalid && bq_valid;
  wire retry_error = m_axi_bresp[1] && !newer_q[bq_index] &&
      (kind_q[bq_index] != KIND_LINE || claim_q[bq_index]);

  // Release a write that completes without error and that no read holds in the cycle of its B
  // response, which makes up for the cycle its push spent in the stage. A failed write is never
  // released here, because it is retried or waits for its poison flag.
  wire b_release = b_take && !m_axi_bresp[1] && !retained[bq_index] && !cover_wait_q[bq_index];
  assign done_valid = b_take;
  assign done_error = m_axi_bresp[1];
  assign done_addr = addr_q[bq_index];

  // Slot writes still in flight, which an insert must not claim. The mask serves the decide
  // stage, which holds a returned bucket two cycles after its read is taken, and is registered
  // a cycle ahead from the entry state of the next cycle, so that it reaches the insert choice
  // from a flop. Only the push staged in the decide cycle is added behind the register.
  reg [ENTRIES-1:0] done_set;
  reg [   WAYS-1:0] held_next;
  reg [   WAYS-1:0] held_q;
  reg [ ADDR_W-1:0] held_addr_q;

  always @(*) begin
    done_set = {ENTRIES{1'b0}};
    if (b_take && !retry_error) begin
      done_set[bq_index] = 1'b1;
    end
    if (retry_drop) begin
      done_set[retry_index] = 1'b1;
    end
    for (index_3 = 0; index_3 < ENTRIES; index_3 = index_3 + 1) begin
      held_hit[index_3] = valid_q[index_3] && !done_q[index_3] && !done_set[index_3] &&
          kind_q[index_3] == KIND_SLOT && return_line[index_3];
    end
    held_next = {WAYS{1'b0}};
    for (way_2 = 0; way_2 < WAYS; way_2 = way_2 + 1) begin
      for (index_3 = 0; index_3 < ENTRIES; index_3 = index_3 + 1) begin
        held_next[way_2] = held_next[way_2] | (held_hit[index_3] && slot_q[index_3] == way_2[WAY_W-1:0]);
      end
    end
    if (push_take && in_kind_q == KIND_SLOT && in_addr_q == return_addr_q) begin
      held_next[in_slot_q] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {WAYS{1'b0}};
    end else begin
      held_q <= held_next;
    end
  end

  always @(posedge clk) begin
    held_addr_q <= return_addr_q;
  end

  always @(*) begin
    held_mask = held_q;
    if (push_take && in_kind_q == KIND_SLOT && in_addr_q == held_addr_q) begin
      held_mask[in_slot_q] = 1'b1;
    end
  end

  // Entries to release, entries that a new write replaces, and open claims of its line
  reg [ENTRIES-1:0] claim_mask;

  always @(*) begin
    for (entry_1 = 0; entry_1 < ENTRIES; entry_1 = entry_1 + 1) begin
      release_mask[entry_1] = valid_q[entry_1] && done_q[entry_1] && !retained[entry_1] &&
          !cover_wait_q[entry_1] && (!error_q[entry_1] || newer_q[entry_1] || covered_q[entry_1]);
      newer_mask[entry_1] = push_take && valid_q[entry_1] && push_line[entry_1] &&
          (in_kind_q != KIND_SLOT || kind_q[entry_1] != KIND_SLOT ||
           (slot_q[entry_1] == in_slot_q && (!in_flags_q || flags_q[entry_1])));
      kill_mask[entry_1] = in_kill_q && valid_q[entry_1] && kind_q[entry_1] == KIND_LINE &&
          kill_line[entry_1];
      claim_mask[entry_1] = valid_q[entry_1] && claim_q[entry_1] && push_line[entry_1] &&
          !(done_q[entry_1] && !error_q[entry_1]);
      merge_mask[entry_1] = push_take && in_kind_q == KIND_SLOT && in_flags_q && valid_q[entry_1] &&
          !newer_q[entry_1] && kind_q[entry_1] == KIND_SLOT && !flags_q[entry_1] &&
          push_line[entry_1] && slot_q[entry_1] == in_slot_q;
      issue_hit[entry_1] = read_issue && valid_q[entry_1] && read_line[entry_1];
      return_hit[entry_1] = return_q && valid_q[entry_1] && return_line[entry_1];
      retained[entry_1] = |readers_q[entry_1][READERS_W-1:1] ||
          (readers_q[entry_1][0] && !return_hit[entry_1]);
    end
  end

  // A line write that replaces an insert line whose write has not yet succeeded takes over its
  // claim. DRAM may not hold the key yet, so a poison flag in place of a retry would leave the
  // slot pointing at a line without it.
  wire push_claim_taken = in_claim_q || (in_kind_q == KIND_LINE && |claim_mask);

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
      done_q  <= {ENTRIES{1'b0}};
      error_q <= {ENTRIES{1'b0}};
      newer_q <= {ENTRIES{1'b0}};
      claim_q <= {ENTRIES{1'b0}};
      retry_q <= {ENTRIES{1'b0}};
      flags_q <= {ENTRIES{1'b0}};
      cover_q <= {ENTRIES{1'b0}};
      covered_q <= {ENTRIES{1'b0}};
      cover_wait_q <= {ENTRIES{1'b0}};
      flag_pending_q <= {ENTRIES{1'b0}};
    end else begin
      valid_q <= valid_q & ~release_mask;
      if (b_release) begin
        valid_q[bq_index] <= 1'b0;
      end
      newer_q <= newer_q | newer_mask | kill_mask;
      // Write a failed slot word, flag byte, insert entry line or zero line again from its own
      // entry, which stays pending until a retry succeeds
      if (b_take && !retry_error) begin
        done_q[bq_index]  <= 1'b1;
        error_q[bq_index] <= m_axi_bresp[1];
      end
      if (b_take && retry_error) begin
        retry_q[bq_index] <= 1'b1;
      end
      if (requeue || retry_drop) begin
        retry_q[retry_index] <= 1'b0;
      end
      if (retry_drop) begin
        done_q[retry_index]  <= 1'b1;
        error_q[retry_index] <= 1'b1;
      end

      // A failed line write of an existing entry that no later write replaces waits for its
      // slot's poison flag
      if (b_take && m_axi_bresp[1] && kind_q[bq_index] == KIND_LINE && !claim_q[bq_index] &&
          !newer_q[bq_index]) begin
        flag_pending_q[bq_index] <= 1'b1;
        cover_wait_q[bq_index]   <= 1'b1;
      end
      if (flag_drop) begin
        flag_pending_q[flag_drop_index] <= 1'b0;
        cover_wait_q[flag_drop_index]   <= 1'b0;
      end

      // Release a failed line at the response of its slot's poison flag. A flag that failed in
      // turn is retried from its own entry, which keeps the flow poisoned meanwhile.
      if (b_take && cover_q[bq_index]) begin
        cover_wait_q[cover_index_q[bq_index]] <= 1'b0;
        covered_q[cover_index_q[bq_index]] <= 1'b1;
      end
      if (push_take && in_cover_q) begin
        flag_pending_q[in_cover_index_q] <= 1'b0;
      end
      if (push_take) begin
        valid_q[free_index] <= 1'b1;
        done_q[free_index]  <= 1'b0;
        error_q[free_index] <= 1'b0;
        newer_q[free_index] <= 1'b0;
        claim_q[free_index] <= push_claim_taken;
        retry_q[free_index] <= 1'b0;
        flags_q[free_index] <= in_flags_q;
        cover_q[free_index] <= in_cover_q;
        covered_q[free_index] <= 1'b0;
        cover_wait_q[free_index] <= 1'b0;
        flag_pending_q[free_index] <= 1'b0;
      end
    end
  end

  // Merge a flag byte into the older slot word of its slot, so that a retry of the word keeps it
  always @(posedge clk) begin
    for (merge_1 = 0; merge_1 < ENTRIES; merge_1 = merge_1 + 1) begin
      if (merge_mask[merge_1]) begin
        word_q[merge_1][FLAG_LSB+:8] <= in_word_q[FLAG_LSB+:8];
      end
    end
    if (push_take) begin
      kind_q[free_index]        <= in_kind_q;
      addr_q[free_index]        <= in_addr_q;
      slot_q[free_index]        <= in_slot_q;
      word_q[free_index]        <= in_word_q;
      cover_index_q[free_index] <= in_cover_index_q;
    end
  end

  // Read slots and the writes each one must still see
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= {SLOTS{1'b0}};
    end else begin
      if (read_return) begin
        slot_busy_q[read_return_slot] <= 1'b0;
      end
      if (read_issue) begin
        slot_busy_q[read_issue_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      slot_addr_q[read_issue_slot] <= read_issue_addr;
    end
  end

  // Hold the line of a returned read for one cycle, in which its entries count it off
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= 1'b0;
    end else begin
      return_q <= read_return;
    end
  end

  always @(posedge clk) begin
    if (read_return) begin
      return_addr_q <= return_addr;
    end
  end

  // Count the outstanding reads of each entry's line. Every entry of one line carries the same
  // count, so no read needs to remember its entries. A pushed entry starts with the busy read
  // slots of its line, and a returned read is counted off one cycle late, which retained
  // already allows for.
  genvar slot_index;

  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot_addr
      assign slot_addrs[slot_index*ADDR_W+:ADDR_W] = slot_addr_q[slot_index];
    end
  endgenerate

  kn_flk_match #(
      .ENTRIES(SLOTS),
      .ADDR_W (ADDR_W)
  ) u_reader_match (
      .entry_addrs(slot_addrs),
      .addr       (in_addr_q),
      .match      (reader_line)
  );

  wire [SLOTS-1:0] push_readers = slot_busy_q & reader_line;

  wire [READERS_W-1:0] push_reader_count;

  kn_flk_count #(
      .WIDTH  (SLOTS),
      .COUNT_W(READERS_W)
  ) u_reader_count (
      .flags(push_readers),
      .count(push_reader_count)
  );

  wire push_issue = read_issue && read_issue_addr == in_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (reader_1 = 0; reader_1 < ENTRIES; reader_1 = reader_1 + 1) begin
        readers_q[reader_1] <= {READERS_W{1'b0}};
      end
    end else begin
      for (reader_1 = 0; reader_1 < ENTRIES; reader_1 = reader_1 + 1) begin
        if (push_take && free_index == reader_1[INDEX_W-1:0]) begin
          readers_q[reader_1] <= push_reader_count + {{SLOT_W{1'b0}}, push_issue};
        end else if (issue_hit[reader_1] != return_hit[reader_1]) begin
          readers_q[reader_1] <= issue_hit[reader_1] ? readers_q[reader_1] + 1'b1 :
              readers_q[reader_1] - 1'b1;
        end
      end
    end
  end

  wire unused = |{m_axi_bresp[0], iq_count, bq_count, stage_from_ram_q, iq_push_ready};
endmodule
