// Parser instruction loop
module kn_fex_loop (
    clk,
    rst_n,
    ucode_we,
    ucode_addr,
    ucode_wdata,
    install_ready,
    install_valid,
    install_hdr,
    install_meta,
    done_valid,
    done_meta,
    done_hdr,
    done_code,
    done_class,
    done_l2_ok,
    done_vlans,
    done_outer_tci,
    done_inner_tci,
    done_ethertype,
    done_l3_type,
    done_chain_ok,
    done_v4_header,
    done_ihl,
    done_tos,
    done_ttl,
    done_proto,
    done_v4_fragment,
    done_v6_fragment,
    done_nonfirst,
    done_l3_end,
    done_l4_off,
    done_l4_ok,
    done_l4_csum,
    done_key_ports,
    done_echo_rule,
    done_is_echo,
    done_is_udp,
    done_udp_zero,
    done_src_port,
    done_dst_port,
    done_tcp_seq,
    done_l4_info
);

  `include "kn_defs.vh"
  `include "kn_fex_ucode.vh"

  localparam integer META_W = KN_FEX_META_W;
  localparam integer WIN_BYTES = KN_FEX_WIN_BYTES;
  localparam integer CHUNK_BYTES = KN_FEX_CHUNK_BYTES;
  localparam [KN_FEX_STEP_W-1:0] LAST_STEP = {KN_FEX_STEP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ucode_we;
  input wire [KN_UCODE_ADDR_W-1:0] ucode_addr;
  input wire [KN_UCODE_W-1:0] ucode_wdata;
  output wire install_ready;
  input wire install_valid;
  input wire [KN_HDR_W-1:0] install_hdr;
  input wire [META_W-1:0] install_meta;
  output reg done_valid;
  output reg [META_W-1:0] done_meta;
  output reg [KN_HDR_W-1:0] done_hdr;
  output reg [KN_MAL_W-1:0] done_code;
  output reg [KN_CLASS_W-1:0] done_class;
  output reg done_l2_ok;
  output reg [KN_FEX_VLANS_W-1:0] done_vlans;
  output reg [KN_FEX_TCI_W-1:0] done_outer_tci;
  output reg [KN_FEX_TCI_W-1:0] done_inner_tci;
  output reg [KN_FEX_ETYPE_W-1:0] done_ethertype;
  output reg [KN_FEX_L3_TYPE_W-1:0] done_l3_type;
  output reg done_chain_ok;
  output reg done_v4_header;
  output reg [KN_FEX_IHL_W-1:0] done_ihl;
  output reg [KN_FEX_BYTE_W-1:0] done_tos;
  output reg [KN_FEX_BYTE_W-1:0] done_ttl;
  output reg [KN_FEX_BYTE_W-1:0] done_proto;
  output reg done_v4_fragment;
  output reg done_v6_fragment;
  output reg done_nonfirst;
  output reg [KN_FEX_END_W-1:0] done_l3_end;
  output reg [KN_FEX_OFFSET_W-1:0] done_l4_off;
  output reg done_l4_ok;
  output reg done_l4_csum;
  output reg done_key_ports;
  output reg done_echo_rule;
  output reg done_is_echo;
  output reg done_is_udp;
  output reg done_udp_zero;
  output reg [KN_FEX_PORT_W-1:0] done_src_port;
  output reg [KN_FEX_PORT_W-1:0] done_dst_port;
  output reg [KN_FEX_SEQ_W-1:0] done_tcp_seq;
  output reg [KN_FEX_BYTE_W-1:0] done_l4_info;

  integer slot_index;

  // Slot state
  reg [KN_FEX_SLOTS-1:0] slot_busy;
  reg [KN_UCODE_ADDR_W-1:0] slot_pc[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_OFFSET_W-1:0] slot_offset[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_STEP_W-1:0] slot_steps[0:KN_FEX_SLOTS-1];
  reg [KN_HDR_W-1:0] slot_hdr[0:KN_FEX_SLOTS-1];
  reg [META_W-1:0] slot_meta[0:KN_FEX_SLOTS-1];

  // Parse results per slot
  reg [KN_CLASS_W-1:0] slot_class[0:KN_FEX_SLOTS-1];
  reg slot_l2_ok[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_VLANS_W-1:0] slot_vlans[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_TCI_W-1:0] slot_outer_tci[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_TCI_W-1:0] slot_inner_tci[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_ETYPE_W-1:0] slot_ethertype[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_L3_TYPE_W-1:0] slot_l3_type[0:KN_FEX_SLOTS-1];
  reg slot_chain_ok[0:KN_FEX_SLOTS-1];
  reg slot_v4_header[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_IHL_W-1:0] slot_ihl[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_BYTE_W-1:0] slot_tos[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_BYTE_W-1:0] slot_ttl[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_BYTE_W-1:0] slot_proto[0:KN_FEX_SLOTS-1];
  reg slot_v4_fragment[0:KN_FEX_SLOTS-1];
  reg slot_v6_fragment[0:KN_FEX_SLOTS-1];
  reg slot_nonfirst[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_END_W-1:0] slot_l3_end[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_EXT_COUNT_W-1:0] slot_ext_count[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_OFFSET_W-1:0] slot_l4_off[0:KN_FEX_SLOTS-1];
  reg slot_l4_ok[0:KN_FEX_SLOTS-1];
  reg slot_l4_csum[0:KN_FEX_SLOTS-1];
  reg slot_key_ports[0:KN_FEX_SLOTS-1];
  reg slot_echo_rule[0:KN_FEX_SLOTS-1];
  reg slot_is_echo[0:KN_FEX_SLOTS-1];
  reg slot_is_udp[0:KN_FEX_SLOTS-1];
  reg slot_udp_zero[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_PORT_W-1:0] slot_src_port[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_PORT_W-1:0] slot_dst_port[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_SEQ_W-1:0] slot_tcp_seq[0:KN_FEX_SLOTS-1];
  reg [KN_FEX_BYTE_W-1:0] slot_l4_info[0:KN_FEX_SLOTS-1];

  // Stage A: coarse byte selection
  reg [KN_FEX_SLOT_W-1:0] phase;
  wire [KN_FEX_SLOT_W-1:0] a_slot = phase;
  wire [KN_HDR_W-1:0] a_hdr = slot_hdr[a_slot];
  wire [KN_FEX_OFFSET_W-1:0] a_offset = slot_offset[a_slot];
  wire [KN_HDR_W+CHUNK_BYTES*8-1:0] a_hdr_padded = {{(CHUNK_BYTES * 8) {1'b0}}, a_hdr};
  wire [CHUNK_BYTES*8-1:0] a_chunk = a_hdr_padded[a_offset[7:3]*64+:CHUNK_BYTES*8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 2'd0;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  // Microcode store
  wire [KN_UCODE_W-1:0] b_instr;

  kn_ram_1r1w #(
      .WIDTH (KN_UCODE_W),
      .DEPTH (KN_UCODE_WORDS),
      .ADDR_W(KN_UCODE_ADDR_W)
  ) u_ucode (
      .clk    (clk),
      .wr_en  (ucode_we),
      .wr_addr(ucode_addr),
      .wr_data(ucode_wdata),
      .rd_en  (1'b1),
      .rd_addr(slot_pc[a_slot]),
      .rd_data(b_instr)
  );

  reg b_valid;
  reg [KN_FEX_SLOT_W-1:0] b_slot;
  reg [KN_FEX_OFFSET_W-1:0] b_offset;
  reg [CHUNK_BYTES*8-1:0] b_chunk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= slot_busy[a_slot];
    end
  end

  always @(posedge clk) begin
    b_slot   <= a_slot;
    b_offset <= a_offset;
    b_chunk  <= a_chunk;
  end

  // Stage B: fine byte selection and room left
  wire [CHUNK_BYTES*8-1:0] b_window_full = b_chunk >> {b_offset[2:0], 3'b000};
  wire unused_window_tail = ^b_window_full[CHUNK_BYTES*8-1:WIN_BYTES*8];
  wire [KN_LEN_W-1:0] b_frame_len = slot_meta[b_slot][KN_DESC_LEN_LSB+:KN_LEN_W];
  wire [KN_FEX_END_W-1:0] b_l3_end = slot_l3_end[b_slot];

  // Read the ETH operation's window and room at byte 0, whatever the slot's offset
  wire b_from_start = b_instr[KN_FEX_UC_OP_LSB+:KN_FEX_OP_W] == KN_FEX_OP_ETH;
  wire [WIN_BYTES*8-1:0] b_start_window = slot_hdr[b_slot][WIN_BYTES*8-1:0];

  reg c_valid;
  reg [KN_FEX_SLOT_W-1:0] c_slot;
  reg [KN_FEX_OFFSET_W-1:0] c_offset;
  reg [WIN_BYTES*8-1:0] c_window;
  reg [KN_UCODE_W-1:0] c_instr;
  reg [KN_LEN_W-1:0] c_avail;
  reg [KN_FEX_END_W-1:0] c_l3_room;
  reg [KN_FEX_ROOM_W-1:0] c_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    c_slot  <= b_slot;
    c_instr <= b_instr;
    if (b_from_start) begin
      c_offset <= 8'd0;
      c_window <= b_start_window;
      c_avail <= b_frame_len;
      c_l3_room <= b_l3_end;
      c_room <= 9'd128;
    end else begin
      c_offset <= b_offset;
      c_window <= b_window_full[WIN_BYTES*8-1:0];
      c_avail <= (b_frame_len > {6'd0, b_offset}) ? b_frame_len - {6'd0, b_offset} : {KN_LEN_W{1'b0}};
      c_l3_room <= (b_l3_end > {9'd0, b_offset}) ? b_l3_end - {9'd0, b_offset} : 17'd0;
      c_room <= 9'd128 - {1'b0, b_offset};
    end
  end

  // Stage C: header decode and checks
  wire [KN_FEX_OP_W-1:0] c_op = c_instr[KN_FEX_UC_OP_LSB+:KN_FEX_OP_W];
  wire [KN_MAL_W-1:0] c_code;
  wire [KN_FEX_SEL_W-1:0] c_sel;
  wire [KN_FEX_OFFSET_W-1:0] c_next_offset;
  wire [KN_FEX_VLANS_W-1:0] c_vlans;
  wire [KN_FEX_ETYPE_W-1:0] c_ethertype;
  wire c_v4_header_ok;
  wire c_v4_fragment;
  wire c_v4_nonfirst;
  wire c_ext_fragmented;
  wire c_ext_nonfirst;
  wire [KN_FEX_END_W-1:0] c_l3_end;

  kn_fex_decode u_decode (
      .window        (c_window),
      .op            (c_op),
      .offset        (c_offset),
      .avail         (c_avail),
      .l3_room       (c_l3_room),
      .room          (c_room),
      .prev_proto    (slot_proto[c_slot]),
      .ext_count     (slot_ext_count[c_slot]),
      .code          (c_code),
      .sel           (c_sel),
      .next_offset   (c_next_offset),
      .vlans         (c_vlans),
      .ethertype     (c_ethertype),
      .v4_header_ok  (c_v4_header_ok),
      .v4_fragment   (c_v4_fragment),
      .v4_nonfirst   (c_v4_nonfirst),
      .ext_fragmented(c_ext_fragmented),
      .ext_nonfirst  (c_ext_nonfirst),
      .l3_end        (c_l3_end)
  );

  reg d_valid;
  reg [KN_FEX_SLOT_W-1:0] d_slot;
  reg [KN_FEX_OP_W-1:0] d_op;
  reg [KN_UCODE_W-1:0] d_instr;
  reg [KN_MAL_W-1:0] d_code;
  reg [KN_FEX_SEL_W-1:0] d_sel;
  reg [KN_FEX_OFFSET_W-1:0] d_next_offset;
  reg [WIN_BYTES*8-1:0] d_window;
  reg [KN_FEX_VLANS_W-1:0] d_vlans;
  reg [KN_FEX_ETYPE_W-1:0] d_ethertype;
  reg d_v4_header_ok;
  reg d_v4_fragment;
  reg d_v4_nonfirst;
  reg d_ext_fragmented;
  reg d_ext_nonfirst;
  reg [KN_FEX_END_W-1:0] d_l3_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid;
    end
  end

  always @(posedge clk) begin
    d_slot <= c_slot;
    d_op <= c_op;
    d_instr <= c_instr;
    d_code <= c_code;
    d_sel <= c_sel;
    d_next_offset <= c_next_offset;
    d_window <= c_window;
    d_vlans <= c_vlans;
    d_ethertype <= c_ethertype;
    d_v4_header_ok <= c_v4_header_ok;
    d_v4_fragment <= c_v4_fragment;
    d_v4_nonfirst <= c_v4_nonfirst;
    d_ext_fragmented <= c_ext_fragmented;
    d_ext_nonfirst <= c_ext_nonfirst;
    d_l3_end <= c_l3_end;
  end

  // Stage D: next instruction, slot update and hand-off
  wire [KN_UCODE_ADDR_W-1:0] d_base = d_instr[KN_FEX_UC_BASE_LSB+:KN_UCODE_ADDR_W];
  wire [KN_FEX_STOP_W-1:0] d_stop_mask = d_instr[KN_FEX_UC_STOP_LSB+:KN_FEX_STOP_W];
  wire d_pass = d_code == KN_MAL_NONE;
  wire d_known_op = (d_op >= KN_FEX_OP_ETH) && (d_op <= KN_FEX_OP_ARP);
  wire d_stop = !d_pass || !d_known_op || d_stop_mask[d_sel] || (slot_steps[d_slot] == LAST_STEP);
  wire d_finish = d_valid && d_stop;
  wire [KN_FEX_SLOT_W-1:0] w_slot = phase + 2'd1;

  assign install_ready = !slot_busy[w_slot] || d_finish;

  // Merge this instruction's results into the slot's
  wire [KN_CLASS_W-1:0] n_class;
  wire n_l2_ok;
  wire [KN_FEX_VLANS_W-1:0] n_vlans;
  wire [KN_FEX_TCI_W-1:0] n_outer_tci;
  wire [KN_FEX_TCI_W-1:0] n_inner_tci;
  wire [KN_FEX_ETYPE_W-1:0] n_ethertype;
  wire [KN_FEX_L3_TYPE_W-1:0] n_l3_type;
  wire n_chain_ok;
  wire n_v4_header;
  wire [KN_FEX_IHL_W-1:0] n_ihl;
  wire [KN_FEX_BYTE_W-1:0] n_tos;
  wire [KN_FEX_BYTE_W-1:0] n_ttl;
  wire [KN_FEX_BYTE_W-1:0] n_proto;
  wire n_v4_fragment;
  wire n_v6_fragment;
  wire n_nonfirst;
  wire [KN_FEX_END_W-1:0] n_l3_end;
  wire [KN_FEX_EXT_COUNT_W-1:0] n_ext_count;
  wire [KN_FEX_OFFSET_W-1:0] n_l4_off;
  wire n_l4_ok;
  wire n_l4_csum;
  wire n_key_ports;
  wire n_echo_rule;
  wire n_is_echo;
  wire n_is_udp;
  wire n_udp_zero;
  wire [KN_FEX_PORT_W-1:0] n_src_port;
  wire [KN_FEX_PORT_W-1:0] n_dst_port;
  wire [KN_FEX_SEQ_W-1:0] n_tcp_seq;
  wire [KN_FEX_BYTE_W-1:0] n_l4_info;

  kn_fex_merge u_merge (
      .d_op            (d_op),
      .d_instr         (d_instr),
      .d_pass          (d_pass),
      .d_window        (d_window),
      .d_vlans         (d_vlans),
      .d_ethertype     (d_ethertype),
      .d_v4_header_ok  (d_v4_header_ok),
      .d_v4_fragment   (d_v4_fragment),
      .d_v4_nonfirst   (d_v4_nonfirst),
      .d_ext_fragmented(d_ext_fragmented),
      .d_ext_nonfirst  (d_ext_nonfirst),
      .d_l3_end        (d_l3_end),
      .d_next_offset   (d_next_offset),
      .slot_class      (slot_class[d_slot]),
      .slot_l2_ok      (slot_l2_ok[d_slot]),
      .slot_vlans      (slot_vlans[d_slot]),
      .slot_outer_tci  (slot_outer_tci[d_slot]),
      .slot_inner_tci  (slot_inner_tci[d_slot]),
      .slot_ethertype  (slot_ethertype[d_slot]),
      .slot_l3_type    (slot_l3_type[d_slot]),
      .slot_chain_ok   (slot_chain_ok[d_slot]),
      .slot_v4_header  (slot_v4_header[d_slot]),
      .slot_ihl        (slot_ihl[d_slot]),
      .slot_tos        (slot_tos[d_slot]),
      .slot_ttl        (slot_ttl[d_slot]),
      .slot_proto      (slot_proto[d_slot]),
      .slot_v4_fragment(slot_v4_fragment[d_slot]),
      .slot_v6_fragment(slot_v6_fragment[d_slot]),
      .slot_nonfirst   (slot_nonfirst[d_slot]),
      .slot_l3_end     (slot_l3_end[d_slot]),
      .slot_ext_count  (slot_ext_count[d_slot]),
      .slot_l4_off     (slot_l4_off[d_slot]),
      .slot_l4_ok      (slot_l4_ok[d_slot]),
      .slot_l4_csum    (slot_l4_csum[d_slot]),
      .slot_key_ports  (slot_key_ports[d_slot]),
      .slot_echo_rule  (slot_echo_rule[d_slot]),
      .slot_is_echo    (slot_is_echo[d_slot]),
      .slot_is_udp     (slot_is_udp[d_slot]),
      .slot_udp_zero   (slot_udp_zero[d_slot]),
      .slot_src_port   (slot_src_port[d_slot]),
      .slot_dst_port   (slot_dst_port[d_slot]),
      .slot_tcp_seq    (slot_tcp_seq[d_slot]),
      .slot_l4_info    (slot_l4_info[d_slot]),
      .new_class       (n_class),
      .new_l2_ok       (n_l2_ok),
      .new_vlans       (n_vlans),
      .new_outer_tci   (n_outer_tci),
      .new_inner_tci   (n_inner_tci),
      .new_ethertype   (n_ethertype),
      .new_l3_type     (n_l3_type),
      .new_chain_ok    (n_chain_ok),
      .new_v4_header   (n_v4_header),
      .new_ihl         (n_ihl),
      .new_tos         (n_tos),
      .new_ttl         (n_ttl),
      .new_proto       (n_proto),
      .new_v4_fragment (n_v4_fragment),
      .new_v6_fragment (n_v6_fragment),
      .new_nonfirst    (n_nonfirst),
      .new_l3_end      (n_l3_end),
      .new_ext_count   (n_ext_count),
      .new_l4_off      (n_l4_off),
      .new_l4_ok       (n_l4_ok),
      .new_l4_csum     (n_l4_csum),
      .new_key_ports   (n_key_ports),
      .new_echo_rule   (n_echo_rule),
      .new_is_echo     (n_is_echo),
      .new_is_udp      (n_is_udp),
      .new_udp_zero    (n_udp_zero),
      .new_src_port    (n_src_port),
      .new_dst_port    (n_dst_port),
      .new_tcp_seq     (n_tcp_seq),
      .new_l4_info     (n_l4_info)
  );

  // Slot registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= {KN_FEX_SLOTS{1'b0}};
      for (slot_index = 0; slot_index < KN_FEX_SLOTS; slot_index = slot_index + 1) begin
        slot_pc[slot_index] <= {KN_UCODE_ADDR_W{1'b0}};
        slot_offset[slot_index] <= 8'd0;
        slot_steps[slot_index] <= 3'd0;
      end
    end else begin
      if (d_valid && !d_stop) begin
        slot_pc[d_slot] <= d_base + {3'd0, d_sel};
        slot_offset[d_slot] <= d_next_offset;
        slot_steps[d_slot] <= slot_steps[d_slot] + 3'd1;
      end
      if (d_finish) begin
        slot_busy[d_slot] <= 1'b0;
      end
      if (install_valid && install_ready) begin
        slot_busy[w_slot] <= 1'b1;
        slot_pc[w_slot] <= {KN_UCODE_ADDR_W{1'b0}};
        slot_offset[w_slot] <= 8'd0;
        slot_steps[w_slot] <= 3'd0;
      end
    end
  end

  // Parse results, cleared when a packet is installed. The L4 results behind slot_l4_ok are
  // read only while it is set, so they are left as they are.
  always @(posedge clk) begin
    if (d_valid) begin
      slot_class[d_slot] <= n_class;
      slot_l2_ok[d_slot] <= n_l2_ok;
      slot_vlans[d_slot] <= n_vlans;
      slot_outer_tci[d_slot] <= n_outer_tci;
      slot_inner_tci[d_slot] <= n_inner_tci;
      slot_ethertype[d_slot] <= n_ethertype;
      slot_l3_type[d_slot] <= n_l3_type;
      slot_chain_ok[d_slot] <= n_chain_ok;
      slot_v4_header[d_slot] <= n_v4_header;
      slot_ihl[d_slot] <= n_ihl;
      slot_tos[d_slot] <= n_tos;
      slot_ttl[d_slot] <= n_ttl;
      slot_proto[d_slot] <= n_proto;
      slot_v4_fragment[d_slot] <= n_v4_fragment;
      slot_v6_fragment[d_slot] <= n_v6_fragment;
      slot_nonfirst[d_slot] <= n_nonfirst;
      slot_l3_end[d_slot] <= n_l3_end;
      slot_ext_count[d_slot] <= n_ext_count;
      slot_l4_off[d_slot] <= n_l4_off;
      slot_l4_ok[d_slot] <= n_l4_ok;
      slot_l4_csum[d_slot] <= n_l4_csum;
      slot_key_ports[d_slot] <= n_key_ports;
      slot_echo_rule[d_slot] <= n_echo_rule;
      slot_is_echo[d_slot] <= n_is_echo;
      slot_is_udp[d_slot] <= n_is_udp;
      slot_udp_zero[d_slot] <= n_udp_zero;
      slot_src_port[d_slot] <= n_src_port;
      slot_dst_port[d_slot] <= n_dst_port;
      slot_tcp_seq[d_slot] <= n_tcp_seq;
      slot_l4_info[d_slot] <= n_l4_info;
    end
    if (install_valid && install_ready) begin
      slot_hdr[w_slot] <= install_hdr;
      slot_meta[w_slot] <= install_meta;
      slot_class[w_slot] <= KN_CLASS_OTHER;
      slot_l2_ok[w_slot] <= 1'b0;
      slot_vlans[w_slot] <= 2'd0;
      slot_outer_tci[w_slot] <= 16'd0;
      slot_inner_tci[w_slot] <= 16'd0;
      slot_ethertype[w_slot] <= 16'd0;
      slot_l3_type[w_slot] <= KN_KEY_NONE;
      slot_chain_ok[w_slot] <= 1'b0;
      slot_v4_header[w_slot] <= 1'b0;
      slot_ihl[w_slot] <= 4'd0;
      slot_tos[w_slot] <= 8'd0;
      slot_ttl[w_slot] <= 8'd0;
      slot_proto[w_slot] <= 8'd0;
      slot_v4_fragment[w_slot] <= 1'b0;
      slot_v6_fragment[w_slot] <= 1'b0;
      slot_nonfirst[w_slot] <= 1'b0;
      slot_l3_end[w_slot] <= 17'd0;
      slot_ext_count[w_slot] <= 2'd0;
      slot_l4_off[w_slot] <= 8'd0;
      slot_l4_ok[w_slot] <= 1'b0;
    end
  end

  // Hand-off to the field and checksum pipelines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= d_finish;
    end
  end

  always @(posedge clk) begin
    if (d_finish) begin
      done_meta <= slot_meta[d_slot];
      done_hdr <= slot_hdr[d_slot];
      done_code <= d_code;
      done_class <= n_class;
      done_l2_ok <= n_l2_ok;
      done_vlans <= n_vlans;
      done_outer_tci <= n_outer_tci;
      done_inner_tci <= n_inner_tci;
      done_ethertype <= n_ethertype;
      done_l3_type <= n_l3_type;
      done_chain_ok <= n_chain_ok;
      done_v4_header <= n_v4_header;
      done_ihl <= n_ihl;
      done_tos <= n_tos;
      done_ttl <= n_ttl;
      done_proto <= n_proto;
      done_v4_fragment <= n_v4_fragment;
      done_v6_fragment <= n_v6_fragment;
      done_nonfirst <= n_nonfirst;
      done_l3_end <= n_l3_end;
      done_l4_off <= n_l4_off;
      done_l4_ok <= n_l4_ok;
      done_l4_csum <= n_l4_csum;
      done_key_ports <= n_key_ports;
      done_echo_rule <= n_echo_rule;
      done_is_echo <= n_is_echo;
      done_is_udp <= n_is_udp;
      done_udp_zero <= n_udp_zero;
      done_src_port <= n_src_port;
      done_dst_port <= n_dst_port;
      done_tcp_seq <= n_tcp_seq;
      done_l4_info <= n_l4_info;
    end
  end

endmodule
