// Packet buffer cell array
module kn_pbuf_cells #(
    parameter FIX_DEPTH = 4
) (
    clk,
    rst_n,
    init_valid,
    init_row,
    init_done,
    wr_valid,
    wr_cell,
    wr_data,
    wr_next,
    tx_rd_valid,
    tx_rd_ready,
    tx_rd_cell,
    fex_rd_valid,
    fex_rd_ready,
    fex_rd_cell,
    scrub_valid,
    scrub_ready,
    scrub_cell,
    tx_answer_valid,
    fex_answer_valid,
    answer_data,
    answer_next,
    answer_uncorr,
    link_wr_valid,
    link_wr_cell,
    link_wr_code,
    event_valid,
    event_uncorr,
    event_row,
    event_syndrome
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_W = 1152;
  localparam integer LINK_W = 19;
  localparam integer IDX_W = KN_CELL_IDX_W;
  localparam [1:0] KIND_TX = 2'd0;
  localparam [1:0] KIND_FEX = 2'd1;
  localparam [1:0] KIND_REWRITE = 2'd2;
  localparam [1:0] KIND_SCRUB = 2'd3;
  localparam [1:0] MEM_ROW = 2'd0;
  localparam integer HALVES = 2;
  localparam integer SYNDROME_W = 32;

  input wire clk;
  input wire rst_n;
  input wire init_valid;
  input wire [IDX_W-1:0] init_row;
  input wire init_done;
  input wire wr_valid;
  input wire [IDX_W-1:0] wr_cell;
  input wire [KN_CELL_W-1:0] wr_data;
  input wire [IDX_W-1:0] wr_next;
  input wire tx_rd_valid;
  output wire tx_rd_ready;
  input wire [IDX_W-1:0] tx_rd_cell;
  input wire fex_rd_valid;
  output wire fex_rd_ready;
  input wire [IDX_W-1:0] fex_rd_cell;
  input wire scrub_valid;
  output wire scrub_ready;
  input wire [IDX_W-1:0] scrub_cell;
  output reg tx_answer_valid;
  output reg fex_answer_valid;
  output reg [KN_CELL_W-1:0] answer_data;
  output reg [IDX_W-1:0] answer_next;
  output reg [HALVES-1:0] answer_uncorr;
  output wire link_wr_valid;
  output wire [IDX_W-1:0] link_wr_cell;
  output wire [LINK_W-1:0] link_wr_code;
  output reg event_valid;
  output reg event_uncorr;
  output reg [IDX_W-1:0] event_row;
  output reg [SYNDROME_W-1:0] event_syndrome;

  // Register the write request
  reg             write_in_valid;
  reg [IDX_W-1:0] write_in_cell;
  reg [   1023:0] write_in_data;
  reg [IDX_W-1:0] write_in_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_in_valid <= 1'b0;
      write_in_cell  <= {IDX_W{1'b0}};
      write_in_next  <= {IDX_W{1'b0}};
    end else begin
      write_in_valid <= wr_valid;
      if (wr_valid) begin
        write_in_cell <= wr_cell;
        write_in_next <= wr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      write_in_data <= wr_data;
    end
  end

  // Encode the row and its link
  wire [ ROW_W-1:0] encoded_row;
  wire [LINK_W-1:0] encoded_link;

  kn_pbuf_row_enc u_row_enc (
      .data(write_in_data),
      .row (encoded_row)
  );

  kn_pbuf_link_enc u_link_enc (
      .cell_index(write_in_next),
      .code(encoded_link)
  );

  reg              write_valid;
  reg [ IDX_W-1:0] write_cell;
  reg [ ROW_W-1:0] write_row;
  reg [LINK_W-1:0] write_link;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_cell  <= {IDX_W{1'b0}};
    end else begin
      write_valid <= write_in_valid;
      if (write_in_valid) begin
        write_cell <= write_in_cell;
      end
    end
  end

  always @(posedge clk) begin
    if (write_in_valid) begin
      write_row  <= encoded_row;
      write_link <= encoded_link;
    end
  end

  // Rewrite state
  reg                           fix_valid;
  reg     [          IDX_W-1:0] fix_row;
  reg     [          ROW_W-1:0] fix_data;
  reg     [         LINK_W-1:0] fix_link;
  reg                           maint_busy;
  reg                           maint_cancel;
  reg     [          IDX_W-1:0] maint_row;
  reg     [      FIX_DEPTH-1:0] queue_valid;
  reg     [FIX_DEPTH*IDX_W-1:0] queue_row;

  wire                          queue_any = |queue_valid;
  wire    [      FIX_DEPTH-1:0] queue_head = queue_valid & ~(queue_valid - 1'b1);
  reg     [          IDX_W-1:0] queue_head_row;
  integer                       entry;

  always @(*) begin
    queue_head_row = {IDX_W{1'b0}};
    for (entry = 0; entry < FIX_DEPTH; entry = entry + 1) begin
      queue_head_row = queue_head_row | ({IDX_W{queue_head[entry]}} & queue_row[entry*IDX_W+:IDX_W]);
    end
  end

  // Queued rewrites go ahead of scrub reads
  wire maint_want = ~maint_busy & ~fix_valid & (queue_any | scrub_valid);
  wire [IDX_W-1:0] maint_pick = queue_any ? queue_head_row : scrub_cell;

  // Arbitrate the array: writes, then transmit, reissue and maintenance reads
  wire fix_write = fix_valid & ~write_valid;
  wire ram_write = write_valid | init_valid | fix_write;
  wire [IDX_W-1:0] ram_write_row = init_valid ? init_row : (write_valid ? write_cell : fix_row);
  wire [ROW_W-1:0] ram_write_data = init_valid ? {ROW_W{1'b0}} : (write_valid ? write_row : fix_data);
  wire [LINK_W-1:0] ram_write_link = init_valid ? {LINK_W{1'b0}} : (write_valid ? write_link : fix_link);
  wire read_open = init_done & ~write_valid & ~fix_valid;
  wire tx_grant = tx_rd_valid & read_open;
  wire fex_grant = fex_rd_valid & read_open & ~tx_rd_valid;
  wire maint_grant = maint_want & read_open & ~tx_rd_valid & ~fex_rd_valid;
  wire ram_read = tx_grant | fex_grant | maint_grant;
  wire [IDX_W-1:0] ram_read_row = tx_grant ? tx_rd_cell : (fex_grant ? fex_rd_cell : maint_pick);
  wire [IDX_W-1:0] ram_addr = ram_write ? ram_write_row : ram_read_row;
  wire [1:0] read_kind = tx_grant ? KIND_TX : (fex_grant ? KIND_FEX : (queue_any ? KIND_REWRITE : KIND_SCRUB));

  assign tx_rd_ready   = read_open;
  assign fex_rd_ready  = read_open & ~tx_rd_valid;
  assign scrub_ready   = ~maint_busy & ~fix_valid & ~queue_any & read_open & ~tx_rd_valid & ~fex_rd_valid;
  assign link_wr_valid = ram_write;
  assign link_wr_cell  = ram_write_row;
  assign link_wr_code  = ram_write_link;

  // Register the array port. Every address and enable bit drives all tiles of both arrays, so
  // the arbitration ends at these flops and the array works one cycle behind it. The raw row
  // is then taken from the array output unregistered, which keeps the read latency.
  reg              port_read;
  reg              port_write;
  reg [ IDX_W-1:0] port_addr;
  reg [ ROW_W-1:0] port_row;
  reg [LINK_W-1:0] port_link;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_read  <= 1'b0;
      port_write <= 1'b0;
      port_addr  <= {IDX_W{1'b0}};
    end else begin
      port_read  <= ram_read;
      port_write <= ram_write;
      if (ram_read | ram_write) begin
        port_addr <= ram_addr;
      end
    end
  end

  always @(posedge clk) begin
    if (ram_write) begin
      port_row  <= ram_write_data;
      port_link <= ram_write_link;
    end
  end

  wire [ ROW_W-1:0] ram_row;
  wire [LINK_W-1:0] ram_link;

  kn_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(KN_CELLS)
  ) u_row_ram (
      .clk    (clk),
      .rd_en  (port_read),
      .wr_en  (port_write),
      .addr   (port_addr),
      .wr_data(port_row),
      .rd_data(ram_row)
  );

  kn_ram_sp #(
      .WIDTH(LINK_W),
      .DEPTH(KN_CELLS)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (port_read),
      .wr_en  (port_write),
      .addr   (port_addr),
      .wr_data(port_link),
      .rd_data(ram_link)
  );

  // Read pipeline, array output
  reg             read_valid;
  reg [      1:0] read_kind_q;
  reg [IDX_W-1:0] read_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      read_kind_q <= KIND_TX;
      read_row    <= {IDX_W{1'b0}};
    end else begin
      read_valid <= ram_read;
      if (ram_read) begin
        read_kind_q <= read_kind;
        read_row    <= ram_read_row;
      end
    end
  end

  // Read pipeline, raw row
  reg              raw_valid;
  reg [       1:0] raw_kind;
  reg [ IDX_W-1:0] raw_row_index;
  wire [ROW_W-1:0] raw_row = ram_row;
  wire [LINK_W-1:0] raw_link = ram_link;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      raw_kind <= KIND_TX;
      raw_row_index <= {IDX_W{1'b0}};
    end else begin
      raw_valid <= read_valid;
      if (read_valid) begin
        raw_kind <= read_kind_q;
        raw_row_index <= read_row;
      end
    end
  end

  // Decode
  wire [    1023:0] decoded_data;
  wire [ ROW_W-1:0] decoded_fixed;
  wire [      15:0] word_correctable;
  wire [      15:0] word_uncorrectable;
  wire [     127:0] word_syndrome;
  wire [ IDX_W-1:0] link_cell;
  wire [LINK_W-1:0] link_fixed;
  wire [       7:0] link_syndrome;
  wire              link_correctable;
  wire              link_uncorrectable;

  kn_pbuf_row_dec u_row_dec (
      .row          (raw_row),
      .data         (decoded_data),
      .fixed        (decoded_fixed),
      .correctable  (word_correctable),
      .uncorrectable(word_uncorrectable),
      .syndrome     (word_syndrome)
  );

  kn_pbuf_link_dec u_link_dec (
      .code         (raw_link),
      .cell_index   (link_cell),
      .fixed        (link_fixed),
      .syndrome     (link_syndrome),
      .correctable  (link_correctable),
      .uncorrectable(link_uncorrectable)
  );

  wire [16:0] all_correctable = {link_correctable, word_correctable};
  wire [16:0] all_uncorrectable = {link_uncorrectable, word_uncorrectable};
  wire raw_maint = raw_valid & raw_kind[1];
  wire raw_hit_write = write_valid & (write_cell == raw_row_index);
  wire        fix_load = raw_maint & (|all_correctable) & ~(|all_uncorrectable)
      & ~maint_cancel & ~raw_hit_write;

  // Answer and syndrome registers
  reg check_valid;
  reg [1:0] check_kind;
  reg [IDX_W-1:0] check_row;
  reg [16:0] check_correctable;
  reg [16:0] check_uncorrectable;
  reg [135:0] check_syndrome;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_answer_valid <= 1'b0;
      fex_answer_valid <= 1'b0;
      answer_next <= {IDX_W{1'b0}};
      answer_uncorr <= 2'b00;
      check_valid <= 1'b0;
      check_kind <= KIND_TX;
      check_row <= {IDX_W{1'b0}};
      check_correctable <= 17'd0;
      check_uncorrectable <= 17'd0;
    end else begin
      tx_answer_valid <= raw_valid & (raw_kind == KIND_TX);
      fex_answer_valid <= raw_valid & (raw_kind == KIND_FEX);
      check_valid <= raw_valid;
      if (raw_valid) begin
        answer_next <= link_cell;
        answer_uncorr <= {
          (|word_uncorrectable[15:8]) | link_uncorrectable,
          (|word_uncorrectable[7:0]) | link_uncorrectable
        };
        check_kind <= raw_kind;
        check_row <= raw_row_index;
        check_correctable <= all_correctable;
        check_uncorrectable <= all_uncorrectable;
      end
    end
  end

  always @(posedge clk) begin
    if (raw_valid) begin
      answer_data <= decoded_data;
      check_syndrome <= {link_syndrome, word_syndrome};
    end
  end

  // Pick the lowest failing codeword of the worse class
  wire           check_any_uncorr = |check_uncorrectable;
  wire           check_any_corr = |check_correctable;
  wire    [16:0] check_class = check_any_uncorr ? check_uncorrectable : check_correctable;
  wire    [16:0] check_first = check_class & ~(check_class - 1'b1);
  wire    [15:0] check_mask = check_correctable[15:0] | check_uncorrectable[15:0];
  reg     [ 4:0] check_index;
  reg     [ 7:0] check_first_syndrome;
  integer        codeword;

  always @(*) begin
    check_index = 5'd0;
    check_first_syndrome = 8'h00;
    for (codeword = 0; codeword < 17; codeword = codeword + 1) begin
      check_index = check_index | ({5{check_first[codeword]}} & codeword[4:0]);
      check_first_syndrome = check_first_syndrome
          | ({8{check_first[codeword]}} & check_syndrome[codeword*8+:8]);
    end
  end

  wire        check_report = check_valid & (check_kind != KIND_REWRITE) & (check_any_uncorr | check_any_corr);
  wire queue_offer = check_valid & ~check_kind[1] & check_any_corr & ~check_any_uncorr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_uncorr <= 1'b0;
      event_row <= {IDX_W{1'b0}};
      event_syndrome <= 32'd0;
    end else begin
      event_valid <= check_report;
      if (check_report) begin
        event_uncorr <= check_any_uncorr;
        event_row <= check_row;
        event_syndrome <= {check_mask, 1'b0, MEM_ROW, check_index, check_first_syndrome};
      end
    end
  end

  // Rewrite queue, cleared by every write of a queued row
  wire [FIX_DEPTH-1:0] queue_match;
  wire [FIX_DEPTH-1:0] queue_cancel;
  genvar slot;

  wire [FIX_DEPTH-1:0] queue_free = ~queue_valid;
  wire [FIX_DEPTH-1:0] queue_slot = queue_free & ~(queue_free - 1'b1);
  wire                 queue_insert = queue_offer & ~(|queue_match)
      & ~(ram_write & (ram_write_row == check_row)) & ~(maint_busy & (maint_row == check_row));
  wire [FIX_DEPTH-1:0] queue_taken = (maint_grant & queue_any) ? queue_head : {FIX_DEPTH{1'b0}};

  generate
    for (slot = 0; slot < FIX_DEPTH; slot = slot + 1) begin : g_slot
      assign queue_match[slot]  = queue_valid[slot] & (queue_row[slot*IDX_W+:IDX_W] == check_row);
      assign queue_cancel[slot] = ram_write & (queue_row[slot*IDX_W+:IDX_W] == ram_write_row);

      always @(posedge clk) begin
        if (queue_insert & queue_slot[slot]) begin
          queue_row[slot*IDX_W+:IDX_W] <= check_row;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {FIX_DEPTH{1'b0}};
    end else begin
      queue_valid <= (queue_valid & ~queue_cancel & ~queue_taken)
          | (queue_insert ? queue_slot : {FIX_DEPTH{1'b0}});
    end
  end

  // Maintenance read, one at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_busy <= 1'b0;
      maint_cancel <= 1'b0;
      maint_row <= {IDX_W{1'b0}};
    end else begin
      if (maint_grant) begin
        maint_busy <= 1'b1;
        maint_cancel <= 1'b0;
        maint_row <= maint_pick;
      end else if (raw_maint) begin
        maint_busy <= 1'b0;
      end else if (maint_busy & write_valid & (write_cell == maint_row)) begin
        maint_cancel <= 1'b1;
      end
    end
  end

  // Write back a corrected row unless the row was written meanwhile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid <= 1'b0;
      fix_row   <= {IDX_W{1'b0}};
    end else if (fix_load) begin
      fix_valid <= 1'b1;
      fix_row   <= raw_row_index;
    end else if (fix_valid) begin
      fix_valid <= write_valid & (write_cell != fix_row);
    end
  end

  always @(posedge clk) begin
    if (fix_load) begin
      fix_data <= decoded_fixed;
      fix_link <= link_fixed;
    end
  end

endmodule
