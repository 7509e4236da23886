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
  localparam integer WIN_BYTES = 24;
  localparam integer CHUNK_BYTES = 32;
  localparam [2:0] LAST_STEP = 3'd7;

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
  output reg [1:0] done_vlans;
  output reg [15:0] done_outer_tci;
  output reg [15:0] done_inner_tci;
  output reg [15:0] done_ethertype;
  output reg [1:0] done_l3_type;
  output reg done_v4_header;
  output reg [3:0] done_ihl;
  output reg [7:0] done_tos;
  output reg [7:0] done_ttl;
  output reg [7:0] done_proto;
  output reg done_v4_fragment;
  output reg done_v6_fragment;
  output reg done_nonfirst;
  output reg [16:0] done_l3_end;
  output reg [7:0] done_l4_off;
  output reg done_l4_ok;
  output reg done_l4_csum;
  output reg done_key_ports;
  output reg done_echo_rule;
  output reg done_is_echo;
  output reg done_is_udp;
  output reg done_udp_zero;
  output reg [15:0] done_src_port;
  output reg [15:0] done_dst_port;
  output reg [31:0] done_tcp_seq;
  output reg [7:0] done_l4_info;

  integer slot_index;

  // Slot state
  reg [KN_FEX_SLOTS-1:0] slot_busy;
  reg [KN_UCODE_ADDR_W-1:0] slot_pc[0:KN_FEX_SLOTS-1];
  reg [7:0] slot_offset[0:KN_FEX_SLOTS-1];
  reg [2:0] slot_steps[0:KN_FEX_SLOTS-1];
  reg [KN_HDR_W-1:0] slot_hdr[0:KN_FEX_SLOTS-1];
  reg [META_W-1:0] slot_meta[0:KN_FEX_SLOTS-1];

  // Parse results per slot
  reg [KN_CLASS_W-1:0] slot_class[0:KN_FEX_SLOTS-1];
  reg slot_l2_ok[0:KN_FEX_SLOTS-1];
  reg [1:0] slot_vlans[0:KN_FEX_SLOTS-1];
  reg [15:0] slot_outer_tci[0:KN_FEX_SLOTS-1];
  reg [15:0] slot_inner_tci[0:KN_FEX_SLOTS-1];
  reg [15:0] slot_ethertype[0:KN_FEX_SLOTS-1];
  reg [1:0] slot_l3_type[0:KN_FEX_SLOTS-1];
  reg slot_v4_header[0:KN_FEX_SLOTS-1];
  reg [3:0] slot_ihl[0:KN_FEX_SLOTS-1];
  reg [7:0] slot_tos[0:KN_FEX_SLOTS-1];
  reg [7:0] slot_ttl[0:KN_FEX_SLOTS-1];
  reg [7:0] slot_proto[0:KN_FEX_SLOTS-1];
  reg slot_v4_fragment[0:KN_FEX_SLOTS-1];
  reg slot_v6_fragment[0:KN_FEX_SLOTS-1];
  reg slot_nonfirst[0:KN_FEX_SLOTS-1];
  reg [16:0] slot_l3_end[0:KN_FEX_SLOTS-1];
  reg [1:0] slot_ext_count[0:KN_FEX_SLOTS-1];
  reg [7:0] slot_l4_off[0:KN_FEX_SLOTS-1];

  // Stage A: coarse byte selection
  reg [1:0] phase;
  wire [1:0] a_slot = phase;
  wire [KN_HDR_W-1:0] a_hdr = slot_hdr[a_slot];
  wire [7:0] a_offset = slot_offset[a_slot];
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
  reg [1:0] b_slot;
  reg [7:0] b_offset;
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
  wire [16:0] b_l3_end = slot_l3_end[b_slot];

  reg c_valid;
  reg [1:0] c_slot;
  reg [7:0] c_offset;
  reg [WIN_BYTES*8-1:0] c_window;
  reg [KN_UCODE_W-1:0] c_instr;
  reg [KN_LEN_W-1:0] c_avail;
  reg [16:0] c_l3_room;
  reg [8:0] c_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    c_slot <= b_slot;
    c_offset <= b_offset;
    c_window <= b_window_full[WIN_BYTES*8-1:0];
    c_instr <= b_instr;
    c_avail <= (b_frame_len > {6'd0, b_offset}) ? b_frame_len - {6'd0, b_offset} : {KN_LEN_W{1'b0}};
    c_l3_room <= (b_l3_end > {9'd0, b_offset}) ? b_l3_end - {9'd0, b_offset} : 17'd0;
    c_room <= 9'd128 - {1'b0, b_offset};
  end

  // Stage C: header decode and checks
  wire [7:0] w[0:WIN_BYTES-1];
  genvar g;
  generate
    for (g = 0; g < WIN_BYTES; g = g + 1) begin : g_window_byte
      assign w[g] = c_window[g*8+:8];
    end
  endgenerate

  wire [3:0] c_op = c_instr[KN_FEX_UC_OP_LSB+:4];
  wire [7:0] c_prev_proto = slot_proto[c_slot];
  wire [1:0] c_ext_count = slot_ext_count[c_slot];
  wire [16:0] c_avail_wide = {3'd0, c_avail};

  // Ethernet and VLAN tags
  wire [15:0] eth_type0 = {w[12], w[13]};
  wire [15:0] eth_type1 = {w[16], w[17]};
  wire [15:0] eth_type2 = {w[20], w[21]};
  wire eth_tag0 = (eth_type0 == KN_FEX_TPID_CTAG) || (eth_type0 == KN_FEX_TPID_STAG);
  wire eth_tag1 = eth_tag0 && ((eth_type1 == KN_FEX_TPID_CTAG) || (eth_type1 == KN_FEX_TPID_STAG));
  wire eth_tag2 = eth_tag1 && ((eth_type2 == KN_FEX_TPID_CTAG) || (eth_type2 == KN_FEX_TPID_STAG));
  wire [1:0] eth_vlans = eth_tag1 ? 2'd2 : (eth_tag0 ? 2'd1 : 2'd0);
  wire [5:0] eth_need = eth_tag2 ? 6'd26 : (eth_tag1 ? 6'd22 : (eth_tag0 ? 6'd18 : 6'd14));
  wire [15:0] eth_type = eth_tag1 ? eth_type2 : (eth_tag0 ? eth_type1 : eth_type0);
  wire [7:0] eth_l3_off = 8'd14 + {4'd0, eth_vlans, 2'b00};
  reg [KN_MAL_W-1:0] eth_code;
  reg [2:0] eth_sel;

  always @* begin
    if (c_avail < {8'd0, eth_need}) begin
      eth_code = KN_MAL_L2_TRUNC;
    end else if (eth_tag2) begin
      eth_code = KN_MAL_VLAN_DEPTH;
    end else begin
      eth_code = KN_MAL_NONE;
    end

    case (eth_type)
      KN_FEX_ETYPE_IPV4: eth_sel = KN_FEX_SEL_ETH_IPV4;
      KN_FEX_ETYPE_IPV6: eth_sel = KN_FEX_SEL_ETH_IPV6;
      KN_FEX_ETYPE_ARP: eth_sel = KN_FEX_SEL_ETH_ARP;
      default: eth_sel = KN_FEX_SEL_ETH_OTHER;
    endcase
  end

  // IPv4
  wire [3:0] v4_version = w[0][7:4];
  wire [3:0] v4_ihl = w[0][3:0];
  wire [5:0] v4_header_len = {v4_ihl, 2'b00};
  wire [15:0] v4_total = {w[2], w[3]};
  wire v4_more = w[6][5];
  wire [12:0] v4_frag_offset = {w[6][4:0], w[7]};
  wire v4_trunc = (c_avail < 14'd20) || (c_avail < {8'd0, v4_header_len});
  wire v4_header_ok = !v4_trunc && (v4_version == 4'd4) && (v4_ihl >= 4'd5);
  reg [KN_MAL_W-1:0] v4_code;
  reg [2:0] v4_sel;

  always @* begin
    if (v4_trunc) begin
      v4_code = KN_MAL_IPV4_TRUNC;
    end else if (v4_version != 4'd4) begin
      v4_code = KN_MAL_IPV4_VERSION;
    end else if (v4_ihl < 4'd5) begin
      v4_code = KN_MAL_IPV4_IHL;
    end else if ({1'b0, v4_total} > c_avail_wide) begin
      v4_code = KN_MAL_IPV4_LEN_LONG;
    end else if (v4_total < {10'd0, v4_header_len}) begin
      v4_code = KN_MAL_IPV4_LEN_SHORT;
    end else begin
      v4_code = KN_MAL_NONE;
    end

    if (v4_frag_offset != 13'd0) begin
      v4_sel = KN_FEX_SEL_L3_OTHER;
    end else begin
      case (w[9])
        KN_FEX_PROTO_TCP: v4_sel = KN_FEX_SEL_L3_TCP;
        KN_FEX_PROTO_UDP: v4_sel = KN_FEX_SEL_L3_UDP;
        KN_FEX_PROTO_ICMP: v4_sel = KN_FEX_SEL_L3_ICMP;
        default: v4_sel = KN_FEX_SEL_L3_OTHER;
      endcase
    end
  end

  // IPv6 and its extension headers
  wire [3:0] v6_version = w[0][7:4];
  wire [15:0] v6_payload = {w[4], w[5]};
  reg [KN_MAL_W-1:0] v6_code;
  wire [2:0] v6_sel = next_header_sel(w[6]);

  always @* begin
    if (c_avail < 14'd40) begin
      v6_code = KN_MAL_IPV6_TRUNC;
    end else if (v6_version != 4'd6) begin
      v6_code = KN_MAL_IPV6_VERSION;
    end else if ({1'b0, v6_payload} + 17'd40 > c_avail_wide) begin
      v6_code = KN_MAL_IPV6_LEN_LONG;
    end else begin
      v6_code = KN_MAL_NONE;
    end
  end

  wire ext_is_fragment = c_prev_proto == KN_FEX_PROTO_FRAGMENT;
  wire [8:0] ext_units = {1'b0, w[1]} + 9'd1;
  wire [11:0] ext_len = ext_is_fragment ? 12'd8 : {ext_units, 3'b000};
  wire [12:0] ext_frag_offset = {w[2], w[3][7:3]};
  wire ext_nonfirst = ext_is_fragment && (ext_frag_offset != 13'd0);
  wire ext_fragmented = ext_is_fragment && (w[3][0] || (ext_frag_offset != 13'd0));
  wire [2:0] ext_sel = ext_nonfirst ? KN_FEX_SEL_L3_OTHER : next_header_sel(w[0]);
  reg [KN_MAL_W-1:0] ext_code;

  always @* begin
    if (c_ext_count == 2'd2) begin
      ext_code = KN_MAL_IPV6_EXT_DEPTH;
    end else if (c_avail < 14'd2) begin
      ext_code = KN_MAL_IPV6_EXT_TRUNC;
    end else if (c_room < 9'd2) begin
      ext_code = KN_MAL_BEYOND_WINDOW;
    end else if ({2'd0, c_avail} < {4'd0, ext_len}) begin
      ext_code = KN_MAL_IPV6_EXT_TRUNC;
    end else if ({3'd0, c_room} < ext_len) begin
      ext_code = KN_MAL_BEYOND_WINDOW;
    end else begin
      ext_code = KN_MAL_NONE;
    end
  end

  // TCP, UDP and ICMP
  wire [3:0] tcp_data_offset = w[12][7:4];
  wire [15:0] udp_len = {w[4], w[5]};
  reg [KN_MAL_W-1:0] tcp_code;
  reg [KN_MAL_W-1:0] udp_code;
  reg [KN_MAL_W-1:0] icmp_code;

  always @* begin
    if (c_l3_room < 17'd20) begin
      tcp_code = KN_MAL_TCP_TRUNC;
    end else if (c_room < 9'd20) begin
      tcp_code = KN_MAL_BEYOND_WINDOW;
    end else if ((tcp_data_offset < 4'd5) || (c_l3_room < {11'd0, tcp_data_offset, 2'b00})) begin
      tcp_code = KN_MAL_TCP_OFFSET;
    end else begin
      tcp_code = KN_MAL_NONE;
    end

    if (c_l3_room < 17'd8) begin
      udp_code = KN_MAL_UDP_TRUNC;
    end else if (c_room < 9'd8) begin
      udp_code = KN_MAL_BEYOND_WINDOW;
    end else if ((udp_len < 16'd8) || ({1'b0, udp_len} > c_l3_room)) begin
      udp_code = KN_MAL_UDP_LEN;
    end else begin
      udp_code = KN_MAL_NONE;
    end

    if (c_l3_room < 17'd8) begin
      icmp_code = KN_MAL_ICMP_TRUNC;
    end else if (c_room < 9'd8) begin
      icmp_code = KN_MAL_BEYOND_WINDOW;
    end else begin
      icmp_code = KN_MAL_NONE;
    end
  end

  // Select the result of the instruction's header type
  reg [KN_MAL_W-1:0] c_code;
  reg [2:0] c_sel;
  reg [7:0] c_next_offset;

  always @* begin
    c_code = KN_MAL_NONE;
    c_sel = 3'd0;
    c_next_offset = c_offset;
    case (c_op)
      KN_FEX_OP_ETH: begin
        c_code = eth_code;
        c_sel = eth_sel;
        c_next_offset = eth_l3_off;
      end
      KN_FEX_OP_IPV4: begin
        c_code = v4_code;
        c_sel = v4_sel;
        c_next_offset = c_offset + {2'd0, v4_header_len};
      end
      KN_FEX_OP_IPV6: begin
        c_code = v6_code;
        c_sel = v6_sel;
        c_next_offset = c_offset + 8'd40;
      end
      KN_FEX_OP_EXT: begin
        c_code = ext_code;
        c_sel = ext_sel;
        c_next_offset = c_offset + ext_len[7:0];
      end
      KN_FEX_OP_TCP: c_code = tcp_code;
      KN_FEX_OP_UDP: c_code = udp_code;
      KN_FEX_OP_ICMP, KN_FEX_OP_ICMP6: c_code = icmp_code;
      default: c_code = KN_MAL_NONE;
    endcase
  end

  reg d_valid;
  reg [1:0] d_slot;
  reg [3:0] d_op;
  reg [KN_UCODE_W-1:0] d_instr;
  reg [KN_MAL_W-1:0] d_code;
  reg [2:0] d_sel;
  reg [7:0] d_next_offset;
  reg [WIN_BYTES*8-1:0] d_window;
  reg [1:0] d_vlans;
  reg [15:0] d_ethertype;
  reg d_v4_header_ok;
  reg d_v4_fragment;
  reg d_v4_nonfirst;
  reg d_ext_fragmented;
  reg d_ext_nonfirst;
  reg [16:0] d_l3_end;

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
    d_vlans <= eth_vlans;
    d_ethertype <= eth_type;
    d_v4_header_ok <= v4_header_ok;
    d_v4_fragment <= v4_more || (v4_frag_offset != 13'd0);
    d_v4_nonfirst <= v4_frag_offset != 13'd0;
    d_ext_fragmented <= ext_fragmented;
    d_ext_nonfirst <= ext_nonfirst;
    d_l3_end <= (c_op == KN_FEX_OP_IPV6) ? {9'd0, c_offset} + {1'b0, v6_payload} + 17'd40 :
        {9'd0, c_offset} + {1'b0, v4_total};
  end

  // Stage D: next instruction, slot update and hand-off
  wire [7:0] x[0:WIN_BYTES-1];
  generate
    for (g = 0; g < WIN_BYTES; g = g + 1) begin : g_d_window_byte
      assign x[g] = d_window[g*8+:8];
    end
  endgenerate

  wire [KN_UCODE_ADDR_W-1:0] d_base = d_instr[KN_FEX_UC_BASE_LSB+:KN_UCODE_ADDR_W];
  wire [7:0] d_stop_mask = d_instr[KN_FEX_UC_STOP_LSB+:8];
  wire d_pass = d_code == KN_MAL_NONE;
  wire d_known_op = (d_op >= KN_FEX_OP_ETH) && (d_op <= KN_FEX_OP_ARP);
  wire d_stop = !d_pass || !d_known_op || d_stop_mask[d_sel] || (slot_steps[d_slot] == LAST_STEP);
  wire d_finish = d_valid && d_stop;
  wire [1:0] w_slot = phase + 2'd1;
  wire d_is_l4 = (d_op == KN_FEX_OP_TCP) || (d_op == KN_FEX_OP_UDP) || (d_op == KN_FEX_OP_ICMP) ||
      (d_op == KN_FEX_OP_ICMP6);

  assign install_ready = !slot_busy[w_slot] || d_finish;

  // Merge this instruction's results into the slot's
  reg [KN_CLASS_W-1:0] n_class;
  reg n_l2_ok;
  reg [1:0] n_vlans;
  reg [15:0] n_outer_tci;
  reg [15:0] n_inner_tci;
  reg [15:0] n_ethertype;
  reg [1:0] n_l3_type;
  reg n_v4_header;
  reg [3:0] n_ihl;
  reg [7:0] n_tos;
  reg [7:0] n_ttl;
  reg [7:0] n_proto;
  reg n_v4_fragment;
  reg n_v6_fragment;
  reg n_nonfirst;
  reg [16:0] n_l3_end;
  reg [1:0] n_ext_count;
  reg [7:0] n_l4_off;
  reg n_l4_ok;
  reg n_l4_csum;
  reg n_key_ports;
  reg n_echo_rule;
  reg n_is_echo;
  reg n_is_udp;
  reg n_udp_zero;
  reg [15:0] n_src_port;
  reg [15:0] n_dst_port;
  reg [31:0] n_tcp_seq;
  reg [7:0] n_l4_info;

  always @* begin
    n_class = slot_class[d_slot];
    n_l2_ok = slot_l2_ok[d_slot];
    n_vlans = slot_vlans[d_slot];
    n_outer_tci = slot_outer_tci[d_slot];
    n_inner_tci = slot_inner_tci[d_slot];
    n_ethertype = slot_ethertype[d_slot];
    n_l3_type = slot_l3_type[d_slot];
    n_v4_header = slot_v4_header[d_slot];
    n_ihl = slot_ihl[d_slot];
    n_tos = slot_tos[d_slot];
    n_ttl = slot_ttl[d_slot];
    n_proto = slot_proto[d_slot];
    n_v4_fragment = slot_v4_fragment[d_slot];
    n_v6_fragment = slot_v6_fragment[d_slot];
    n_nonfirst = slot_nonfirst[d_slot];
    n_l3_end = slot_l3_end[d_slot];
    n_ext_count = slot_ext_count[d_slot];
    n_l4_off = slot_l4_off[d_slot];
    n_l4_ok = 1'b0;
    n_l4_csum = d_instr[KN_FEX_UC_CSUM];
    n_key_ports = d_instr[KN_FEX_UC_PORTS];
    n_echo_rule = d_instr[KN_FEX_UC_ECHO];
    n_is_echo = 1'b0;
    n_is_udp = d_op == KN_FEX_OP_UDP;
    n_udp_zero = {x[6], x[7]} == 16'd0;
    n_src_port = {x[0], x[1]};
    n_dst_port = {x[2], x[3]};
    n_tcp_seq = {x[4], x[5], x[6], x[7]};
    n_l4_info = 8'd0;

    if (d_pass) begin
      n_class = d_instr[KN_FEX_UC_CLASS_LSB+:KN_CLASS_W];
    end

    case (d_op)
      KN_FEX_OP_ETH: begin
        if (d_pass) begin
          n_l2_ok = 1'b1;
          n_vlans = d_vlans;
          n_outer_tci = (d_vlans != 2'd0) ? {x[14], x[15]} : 16'd0;
          n_inner_tci = (d_vlans == 2'd2) ? {x[18], x[19]} : 16'd0;
          n_ethertype = d_ethertype;
        end
      end
      KN_FEX_OP_IPV4: begin
        n_v4_header = d_v4_header_ok;
        n_ihl = x[0][3:0];
        if (d_pass) begin
          n_l3_type = KN_KEY_IPV4;
          n_tos = x[1];
          n_ttl = x[8];
          n_proto = x[9];
          n_v4_fragment = d_v4_fragment;
          n_nonfirst = d_v4_nonfirst;
          n_l3_end = d_l3_end;
          n_l4_off = d_next_offset;
        end
      end
      KN_FEX_OP_IPV6: begin
        if (d_pass) begin
          n_l3_type = KN_KEY_IPV6;
          n_tos = {x[0][3:0], x[1][7:4]};
          n_ttl = x[7];
          n_proto = x[6];
          n_l3_end = d_l3_end;
          n_l4_off = d_next_offset;
        end
      end
      KN_FEX_OP_EXT: begin
        if (d_pass) begin
          n_proto = x[0];
          n_ext_count = slot_ext_count[d_slot] + 2'd1;
          n_v6_fragment = slot_v6_fragment[d_slot] || d_ext_fragmented;
          n_nonfirst = slot_nonfirst[d_slot] || d_ext_nonfirst;
          n_l4_off = d_next_offset;
        end else begin
          n_l3_type = KN_KEY_NONE;
          n_l4_off  = 8'd0;
        end
      end
      default: ;
    endcase

    if (d_is_l4 && d_pass) begin
      n_l4_ok = 1'b1;
      n_is_echo = (d_op == KN_FEX_OP_ICMP) ? (x[0] == KN_FEX_ICMP_ECHO_REQUEST) ||
          (x[0] == KN_FEX_ICMP_ECHO_REPLY) : (x[0] == KN_FEX_ICMP6_ECHO_REQUEST) ||
          (x[0] == KN_FEX_ICMP6_ECHO_REPLY);
      if (d_op == KN_FEX_OP_TCP) begin
        n_l4_info = x[13];
      end
      if ((d_op == KN_FEX_OP_ICMP) || (d_op == KN_FEX_OP_ICMP6)) begin
        n_l4_info  = x[0];
        n_src_port = n_is_echo ? {x[4], x[5]} : 16'd0;
        n_dst_port = 16'd0;
      end
    end
  end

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

  // Parse results, cleared when a packet is installed
  always @(posedge clk) begin
    if (d_valid) begin
      slot_class[d_slot] <= n_class;
      slot_l2_ok[d_slot] <= n_l2_ok;
      slot_vlans[d_slot] <= n_vlans;
      slot_outer_tci[d_slot] <= n_outer_tci;
      slot_inner_tci[d_slot] <= n_inner_tci;
      slot_ethertype[d_slot] <= n_ethertype;
      slot_l3_type[d_slot] <= n_l3_type;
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

  // Map a next header to a jump-table selector
  function automatic [2:0] next_header_sel;
    input [7:0] next_header;
    begin
      case (next_header)
        KN_FEX_PROTO_TCP: next_header_sel = KN_FEX_SEL_L3_TCP;
        KN_FEX_PROTO_UDP: next_header_sel = KN_FEX_SEL_L3_UDP;
        KN_FEX_PROTO_ICMP6: next_header_sel = KN_FEX_SEL_L3_ICMP;
        KN_FEX_PROTO_HOP, KN_FEX_PROTO_ROUTING, KN_FEX_PROTO_FRAGMENT, KN_FEX_PROTO_DEST_OPTS:
        next_header_sel = KN_FEX_SEL_L3_EXT;
        default: next_header_sel = KN_FEX_SEL_L3_OTHER;
      endcase
    end
  endfunction

endmodule
