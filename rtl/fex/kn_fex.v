// Field extraction engine
module kn_fex (
    clk,
    rst_n,
    cfg_seed,
    cfg_mal_action,
    rx_fex_valid,
    rx_fex_ready,
    rx_fex_desc,
    rx_fex_hdr,
    dsp_fex_ctx_valid,
    dsp_fex_ctx_ready,
    dsp_fex_ctx,
    dsp_fex_rei_valid,
    dsp_fex_rei_ready,
    dsp_fex_rei_ctx,
    dsp_fex_rei_desc,
    fex_pbuf_rd_valid,
    fex_pbuf_rd_ready,
    fex_pbuf_rd_cell,
    pbuf_fex_rd_valid,
    pbuf_fex_rd_data,
    pbuf_fex_rd_next,
    pbuf_fex_rd_uncorr,
    fex_dsp_valid,
    fex_dsp_ready,
    fex_dsp_ctx,
    fex_dsp_desc,
    fex_dsp_fields,
    fex_dsp_key,
    fex_dsp_hash,
    fex_dsp_reissue,
    csr_ucode_we,
    csr_ucode_re,
    csr_ucode_addr,
    csr_ucode_wdata,
    fex_csr_rdata,
    fex_csr_rvalid,
    cnt_event,
    fex_idle
);

  parameter integer PBUF_RD_LATENCY = 3;

  `include "kn_defs.vh"
  `include "kn_fex_ucode.vh"

  localparam integer META_W = KN_FEX_META_W;
  localparam integer FIELDS_W = 16 * 32;
  localparam integer RECORD_W = FIELDS_W + KN_KEY_W + KN_HASH_W + KN_DESC_W + KN_CTX_W + 1;
  localparam integer CHUNKS = 4;
  localparam integer CHUNK_W = RECORD_W / CHUNKS;

  input wire clk;
  input wire rst_n;
  input wire [KN_HASH_W-1:0] cfg_seed;
  input wire [2*KN_MAL_CODES-1:0] cfg_mal_action;
  input wire rx_fex_valid;
  output wire rx_fex_ready;
  input wire [KN_DESC_W-1:0] rx_fex_desc;
  input wire [KN_HDR_W-1:0] rx_fex_hdr;
  input wire dsp_fex_ctx_valid;
  output wire dsp_fex_ctx_ready;
  input wire [KN_CTX_W-1:0] dsp_fex_ctx;
  input wire dsp_fex_rei_valid;
  output wire dsp_fex_rei_ready;
  input wire [KN_CTX_W-1:0] dsp_fex_rei_ctx;
  input wire [KN_DESC_W-1:0] dsp_fex_rei_desc;
  output wire fex_pbuf_rd_valid;
  input wire fex_pbuf_rd_ready;
  output wire [KN_CELL_IDX_W-1:0] fex_pbuf_rd_cell;
  input wire pbuf_fex_rd_valid;
  input wire [KN_CELL_W-1:0] pbuf_fex_rd_data;
  input wire [KN_CELL_IDX_W-1:0] pbuf_fex_rd_next;
  input wire [KN_FEX_HALVES-1:0] pbuf_fex_rd_uncorr;
  output wire fex_dsp_valid;
  input wire fex_dsp_ready;
  output wire [KN_CTX_W-1:0] fex_dsp_ctx;
  output wire [KN_DESC_W-1:0] fex_dsp_desc;
  output wire [FIELDS_W-1:0] fex_dsp_fields;
  output wire [KN_KEY_W-1:0] fex_dsp_key;
  output wire [KN_HASH_W-1:0] fex_dsp_hash;
  output wire fex_dsp_reissue;
  input wire csr_ucode_we;
  input wire csr_ucode_re;
  input wire [KN_UCODE_ADDR_W-1:0] csr_ucode_addr;
  input wire [KN_UCODE_W-1:0] csr_ucode_wdata;
  output wire [KN_UCODE_W-1:0] fex_csr_rdata;
  output reg fex_csr_rvalid;
  output wire [KN_CNT_NUM-1:0] cnt_event;
  output reg fex_idle;

  localparam [1:0] REI_IDLE = 2'd0;
  localparam [1:0] REI_READ = 2'd1;
  localparam [1:0] REI_WAIT = 2'd2;
  localparam [1:0] REI_LANDED = 2'd3;

  integer free_index;
  integer pick_index;
  genvar g;

  // Leave reset one cycle before taking any transfer
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Context held for the next new frame
  reg ctx_held_valid;
  reg [KN_CTX_W-1:0] ctx_held;

  assign dsp_fex_ctx_ready = running && !ctx_held_valid;

  // Output buffer entries
  reg [KN_FEX_ENTRIES-1:0] entry_busy;
  reg [KN_FEX_ENTRIES-1:0] entry_complete;
  reg [KN_FEX_ENTRIES-1:0] entry_reissue;
  reg [KN_FEX_ENTRY_W-1:0] free_entry;
  reg free_entry_valid;

  always @* begin
    free_entry = {KN_FEX_ENTRY_W{1'b0}};
    free_entry_valid = 1'b0;
    for (free_index = KN_FEX_ENTRIES - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!entry_busy[free_index]) begin
        free_entry = free_index[KN_FEX_ENTRY_W-1:0];
        free_entry_valid = 1'b1;
      end
    end
  end

  // Reissue header read
  reg [1:0] rei_state;
  reg [KN_CTX_W-1:0] rei_ctx;
  reg [KN_DESC_W-1:0] rei_desc;
  reg [PBUF_RD_LATENCY-1:0] rei_pipe;
  reg [KN_HDR_W-1:0] rei_hdr;
  reg rei_buffer_error;
  wire [KN_LEN_W-1:0] rei_len = rei_desc[KN_DESC_LEN_LSB+:KN_LEN_W];
  wire [KN_HDR_W-1:0] rei_masked;

  assign dsp_fex_rei_ready = running && (rei_state == REI_IDLE);
  assign fex_pbuf_rd_valid = rei_state == REI_READ;
  assign fex_pbuf_rd_cell  = rei_desc[KN_DESC_HEAD_LSB+:KN_CELL_IDX_W];

  // Clear the cell past the frame's end, as receive does for new frames
  generate
    for (g = 0; g < KN_HDR_BYTES; g = g + 1) begin : g_rei_mask
      assign rei_masked[g*8+:8] = (g < rei_len) ? pbuf_fex_rd_data[g*8+:8] : 8'd0;
    end
  endgenerate

  // Install into the loop, reissues first
  wire loop_install_ready;
  wire order_in_ready;
  wire install_rei = (rei_state == REI_LANDED) && free_entry_valid;
  wire install_new = (rei_state != REI_LANDED) && rx_fex_valid && ctx_held_valid &&
      free_entry_valid && order_in_ready;
  wire install_valid = install_rei || install_new;
  wire install_fire = install_valid && loop_install_ready;
  wire [META_W-1:0] install_meta;

  assign rx_fex_ready = running && loop_install_ready && (rei_state != REI_LANDED) &&
      ctx_held_valid && free_entry_valid && order_in_ready;
  assign install_meta[KN_FEX_META_DESC_LSB+:KN_DESC_W] = install_rei ? rei_desc : rx_fex_desc;
  assign install_meta[KN_FEX_META_CTX_LSB+:KN_CTX_W] = install_rei ? rei_ctx : ctx_held;
  assign install_meta[KN_FEX_META_REISSUE] = install_rei;
  assign install_meta[KN_FEX_META_BUFERR] = install_rei && rei_buffer_error;
  assign install_meta[KN_FEX_META_ENTRY_LSB+:KN_FEX_ENTRY_W] = free_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_held_valid <= 1'b0;
      ctx_held <= {KN_CTX_W{1'b0}};
      rei_state <= REI_IDLE;
      rei_pipe <= {PBUF_RD_LATENCY{1'b0}};
    end else begin
      if (dsp_fex_ctx_valid && dsp_fex_ctx_ready) begin
        ctx_held_valid <= 1'b1;
        ctx_held <= dsp_fex_ctx;
      end else if (install_new && install_fire) begin
        ctx_held_valid <= 1'b0;
      end

      rei_pipe <= (rei_pipe << 1) | {{(PBUF_RD_LATENCY - 1) {1'b0}}, fex_pbuf_rd_valid && fex_pbuf_rd_ready};
      case (rei_state)
        REI_IDLE: if (dsp_fex_rei_valid && dsp_fex_rei_ready) rei_state <= REI_READ;
        REI_READ: if (fex_pbuf_rd_ready) rei_state <= REI_WAIT;
        REI_WAIT: if (rei_pipe[PBUF_RD_LATENCY-1]) rei_state <= REI_LANDED;
        default:  if (install_rei && install_fire) rei_state <= REI_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (dsp_fex_rei_valid && dsp_fex_rei_ready) begin
      rei_ctx  <= dsp_fex_rei_ctx;
      rei_desc <= dsp_fex_rei_desc;
    end
    if ((rei_state == REI_WAIT) && rei_pipe[PBUF_RD_LATENCY-1]) begin
      rei_hdr <= rei_masked;
      rei_buffer_error <= |pbuf_fex_rd_uncorr;
    end
  end

  // Instruction loop
  wire done_valid;
  wire [META_W-1:0] done_meta;
  wire [KN_HDR_W-1:0] done_hdr;
  wire [KN_MAL_W-1:0] done_code;
  wire [KN_CLASS_W-1:0] done_class;
  wire done_l2_ok;
  wire [KN_FEX_VLANS_W-1:0] done_vlans;
  wire [KN_FEX_TCI_W-1:0] done_outer_tci;
  wire [KN_FEX_TCI_W-1:0] done_inner_tci;
  wire [KN_FEX_ETYPE_W-1:0] done_ethertype;
  wire [KN_FEX_L3_TYPE_W-1:0] done_l3_type;
  wire done_chain_ok;
  wire done_v4_header;
  wire [KN_FEX_IHL_W-1:0] done_ihl;
  wire [KN_FEX_BYTE_W-1:0] done_tos;
  wire [KN_FEX_BYTE_W-1:0] done_ttl;
  wire [KN_FEX_BYTE_W-1:0] done_proto;
  wire done_v4_fragment;
  wire done_v6_fragment;
  wire done_nonfirst;
  wire [KN_FEX_END_W-1:0] done_l3_end;
  wire [KN_FEX_OFFSET_W-1:0] done_l4_off;
  wire done_l4_ok;
  wire done_l4_csum;
  wire done_key_ports;
  wire done_echo_rule;
  wire done_is_echo;
  wire done_is_udp;
  wire done_udp_zero;
  wire [KN_FEX_PORT_W-1:0] done_src_port;
  wire [KN_FEX_PORT_W-1:0] done_dst_port;
  wire [KN_FEX_SEQ_W-1:0] done_tcp_seq;
  wire [KN_FEX_BYTE_W-1:0] done_l4_info;

  kn_fex_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .ucode_we        (csr_ucode_we),
      .ucode_addr      (csr_ucode_addr),
      .ucode_wdata     (csr_ucode_wdata),
      .install_ready   (loop_install_ready),
      .install_valid   (install_valid),
      .install_hdr     (install_rei ? rei_hdr : rx_fex_hdr),
      .install_meta    (install_meta),
      .done_valid      (done_valid),
      .done_meta       (done_meta),
      .done_hdr        (done_hdr),
      .done_code       (done_code),
      .done_class      (done_class),
      .done_l2_ok      (done_l2_ok),
      .done_vlans      (done_vlans),
      .done_outer_tci  (done_outer_tci),
      .done_inner_tci  (done_inner_tci),
      .done_ethertype  (done_ethertype),
      .done_l3_type    (done_l3_type),
      .done_chain_ok   (done_chain_ok),
      .done_v4_header  (done_v4_header),
      .done_ihl        (done_ihl),
      .done_tos        (done_tos),
      .done_ttl        (done_ttl),
      .done_proto      (done_proto),
      .done_v4_fragment(done_v4_fragment),
      .done_v6_fragment(done_v6_fragment),
      .done_nonfirst   (done_nonfirst),
      .done_l3_end     (done_l3_end),
      .done_l4_off     (done_l4_off),
      .done_l4_ok      (done_l4_ok),
      .done_l4_csum    (done_l4_csum),
      .done_key_ports  (done_key_ports),
      .done_echo_rule  (done_echo_rule),
      .done_is_echo    (done_is_echo),
      .done_is_udp     (done_is_udp),
      .done_udp_zero   (done_udp_zero),
      .done_src_port   (done_src_port),
      .done_dst_port   (done_dst_port),
      .done_tcp_seq    (done_tcp_seq),
      .done_l4_info    (done_l4_info)
  );

  // Field, key and checksum pipeline
  wire post_valid;
  wire [KN_FEX_ENTRY_W-1:0] post_entry;
  wire [META_W-1:0] post_meta;
  wire [FIELDS_W-1:0] post_fields;
  wire [KN_KEY_W-1:0] post_key;
  wire [KN_HASH_W-1:0] post_hash;
  wire post_malformed;

  kn_fex_post u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_seed        (cfg_seed),
      .cfg_mal_action  (cfg_mal_action),
      .done_valid      (done_valid),
      .done_meta       (done_meta),
      .done_hdr        (done_hdr),
      .done_code       (done_code),
      .done_class      (done_class),
      .done_l2_ok      (done_l2_ok),
      .done_vlans      (done_vlans),
      .done_outer_tci  (done_outer_tci),
      .done_inner_tci  (done_inner_tci),
      .done_ethertype  (done_ethertype),
      .done_l3_type    (done_l3_type),
      .done_chain_ok   (done_chain_ok),
      .done_v4_header  (done_v4_header),
      .done_ihl        (done_ihl),
      .done_tos        (done_tos),
      .done_ttl        (done_ttl),
      .done_proto      (done_proto),
      .done_v4_fragment(done_v4_fragment),
      .done_v6_fragment(done_v6_fragment),
      .done_nonfirst   (done_nonfirst),
      .done_l3_end     (done_l3_end),
      .done_l4_off     (done_l4_off),
      .done_l4_ok      (done_l4_ok),
      .done_l4_csum    (done_l4_csum),
      .done_key_ports  (done_key_ports),
      .done_echo_rule  (done_echo_rule),
      .done_is_echo    (done_is_echo),
      .done_is_udp     (done_is_udp),
      .done_udp_zero   (done_udp_zero),
      .done_src_port   (done_src_port),
      .done_dst_port   (done_dst_port),
      .done_tcp_seq    (done_tcp_seq),
      .done_l4_info    (done_l4_info),
      .out_valid       (post_valid),
      .out_entry       (post_entry),
      .out_meta        (post_meta),
      .out_fields      (post_fields),
      .out_key         (post_key),
      .out_hash        (post_hash),
      .out_malformed   (post_malformed)
  );

  assign cnt_event = {{(KN_CNT_NUM - 1) {1'b0}}, post_malformed} << KN_CNT_MALFORMED;

  // Entry order of new packets
  wire [KN_FEX_ENTRY_W-1:0] order_head;
  wire order_head_valid;
  wire order_pop;
  wire [KN_FEX_ENTRY_W:0] order_count;

  kn_fifo #(
      .WIDTH  (KN_FEX_ENTRY_W),
      .DEPTH  (KN_FEX_ENTRIES),
      .USE_RAM(0)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (install_new && install_fire),
      .in_ready (order_in_ready),
      .in_data  (free_entry),
      .out_valid(order_head_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // Finished records, held until their turn
  wire [RECORD_W-1:0] post_record = {
    post_meta[KN_FEX_META_REISSUE],
    post_meta[KN_FEX_META_CTX_LSB+:KN_CTX_W],
    post_meta[KN_FEX_META_DESC_LSB+:KN_DESC_W],
    post_hash,
    post_key,
    post_fields
  };
  wire [RECORD_W-1:0] read_record;
  wire read_fire;
  reg [KN_FEX_ENTRY_W-1:0] read_entry;

  generate
    for (g = 0; g < CHUNKS; g = g + 1) begin : g_record_ram
      kn_ram_1r1w #(
          .WIDTH (CHUNK_W),
          .DEPTH (KN_FEX_ENTRIES),
          .ADDR_W(KN_FEX_ENTRY_W)
      ) u_record (
          .clk    (clk),
          .wr_en  (post_valid),
          .wr_addr(post_entry),
          .wr_data(post_record[g*CHUNK_W+:CHUNK_W]),
          .rd_en  (read_fire),
          .rd_addr(read_entry),
          .rd_data(read_record[g*CHUNK_W+:CHUNK_W])
      );
    end
  endgenerate

  // Pick a finished reissue, else the oldest new packet once it has finished
  wire [KN_FEX_ENTRIES-1:0] rei_finished = entry_complete & entry_reissue;
  reg [KN_FEX_ENTRY_W-1:0] rei_pick;
  reg read_pending;
  wire [1:0] out_count;
  wire out_fifo_ready;
  wire head_finished = order_head_valid && entry_complete[order_head];
  wire out_room = ({1'b0, out_count} + {2'd0, read_pending}) < 3'd2;

  always @* begin
    rei_pick = {KN_FEX_ENTRY_W{1'b0}};
    for (pick_index = KN_FEX_ENTRIES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (rei_finished[pick_index]) begin
        rei_pick = pick_index[KN_FEX_ENTRY_W-1:0];
      end
    end
    read_entry = (|rei_finished) ? rei_pick : order_head;
  end

  assign read_fire = out_room && ((|rei_finished) || head_finished);
  assign order_pop = read_fire && !(|rei_finished);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_busy <= {KN_FEX_ENTRIES{1'b0}};
      entry_complete <= {KN_FEX_ENTRIES{1'b0}};
      entry_reissue <= {KN_FEX_ENTRIES{1'b0}};
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_fire;
      if (read_fire) begin
        entry_busy[read_entry] <= 1'b0;
        entry_complete[read_entry] <= 1'b0;
      end
      if (post_valid) begin
        entry_complete[post_entry] <= 1'b1;
      end
      if (install_fire) begin
        entry_busy[free_entry] <= 1'b1;
        entry_reissue[free_entry] <= install_rei;
      end
    end
  end

  // Output queue
  wire [RECORD_W-1:0] out_record;

  kn_fifo #(
      .WIDTH  (RECORD_W),
      .DEPTH  (2),
      .USE_RAM(0)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_fifo_ready),
      .in_data  (read_record),
      .out_valid(fex_dsp_valid),
      .out_ready(fex_dsp_ready),
      .out_data (out_record),
      .count    (out_count)
  );

  assign {fex_dsp_reissue, fex_dsp_ctx, fex_dsp_desc, fex_dsp_hash, fex_dsp_key, fex_dsp_fields} =
      out_record;

  // Microcode read-back copy
  kn_ram_1r1w #(
      .WIDTH (KN_UCODE_W),
      .DEPTH (KN_UCODE_WORDS),
      .ADDR_W(KN_UCODE_ADDR_W)
  ) u_ucode_copy (
      .clk    (clk),
      .wr_en  (csr_ucode_we),
      .wr_addr(csr_ucode_addr),
      .wr_data(csr_ucode_wdata),
      .rd_en  (csr_ucode_re),
      .rd_addr(csr_ucode_addr),
      .rd_data(fex_csr_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fex_csr_rvalid <= 1'b0;
    end else begin
      fex_csr_rvalid <= csr_ucode_re;
    end
  end

  // Idle with no packet in the entries, the output queue or a reissue read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fex_idle <= 1'b0;
    end else begin
      fex_idle <= ~(|entry_busy) & ~read_pending & (out_count == 2'd0) & (rei_state == REI_IDLE);
    end
  end

  wire unused_inputs = ^{pbuf_fex_rd_next, out_fifo_ready, order_count, pbuf_fex_rd_valid,
      post_meta[KN_FEX_META_BUFERR], post_meta[KN_FEX_META_ENTRY_LSB+:KN_FEX_ENTRY_W]};

endmodule
