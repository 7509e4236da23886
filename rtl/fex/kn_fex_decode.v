// Parser header decode
module kn_fex_decode (
    window,
    op,
    offset,
    avail,
    l3_room,
    room,
    prev_proto,
    ext_count,
    code,
    sel,
    next_offset,
    vlans,
    ethertype,
    v4_header_ok,
    v4_fragment,
    v4_nonfirst,
    ext_fragmented,
    ext_nonfirst,
    l3_end
);

  `include "kn_defs.vh"
  `include "kn_fex_ucode.vh"

  input wire [KN_FEX_WIN_BYTES*8-1:0] window;
  input wire [KN_FEX_OP_W-1:0] op;
  input wire [KN_FEX_OFFSET_W-1:0] offset;
  input wire [KN_LEN_W-1:0] avail;
  input wire [KN_FEX_END_W-1:0] l3_room;
  input wire [KN_FEX_ROOM_W-1:0] room;
  input wire [KN_FEX_BYTE_W-1:0] prev_proto;
  input wire [KN_FEX_EXT_COUNT_W-1:0] ext_count;
  output reg [KN_MAL_W-1:0] code;
  output reg [KN_FEX_SEL_W-1:0] sel;
  output reg [KN_FEX_OFFSET_W-1:0] next_offset;
  output wire [KN_FEX_VLANS_W-1:0] vlans;
  output wire [KN_FEX_ETYPE_W-1:0] ethertype;
  output wire v4_header_ok;
  output wire v4_fragment;
  output wire v4_nonfirst;
  output wire ext_fragmented;
  output wire ext_nonfirst;
  output wire [KN_FEX_END_W-1:0] l3_end;

  // Window bytes
  wire [7:0] w[0:KN_FEX_WIN_BYTES-1];
  genvar g;
  generate
    for (g = 0; g < KN_FEX_WIN_BYTES; g = g + 1) begin : g_window_byte
      assign w[g] = window[g*8+:8];
    end
  endgenerate

  wire [16:0] avail_wide = {3'd0, avail};

  // Ethernet and VLAN tags
  wire [15:0] eth_type0 = {w[12], w[13]};
  wire [15:0] eth_type1 = {w[16], w[17]};
  wire [15:0] eth_type2 = {w[20], w[21]};
  wire eth_tag0 = (eth_type0 == KN_FEX_TPID_CTAG) || (eth_type0 == KN_FEX_TPID_STAG);
  wire eth_tag1 = eth_tag0 && ((eth_type1 == KN_FEX_TPID_CTAG) || (eth_type1 == KN_FEX_TPID_STAG));
  wire eth_tag2 = eth_tag1 && ((eth_type2 == KN_FEX_TPID_CTAG) || (eth_type2 == KN_FEX_TPID_STAG));
  wire [5:0] eth_need = eth_tag2 ? 6'd26 : (eth_tag1 ? 6'd22 : (eth_tag0 ? 6'd18 : 6'd14));
  wire [7:0] eth_l3_off = 8'd14 + {4'd0, vlans, 2'b00};
  reg [KN_MAL_W-1:0] eth_code;
  reg [2:0] eth_sel;

  assign vlans = eth_tag1 ? 2'd2 : (eth_tag0 ? 2'd1 : 2'd0);
  assign ethertype = eth_tag1 ? eth_type2 : (eth_tag0 ? eth_type1 : eth_type0);

  always @* begin
    if (avail < {8'd0, eth_need}) begin
      eth_code = KN_MAL_L2_TRUNC;
    end else if (eth_tag2) begin
      eth_code = KN_MAL_VLAN_DEPTH;
    end else begin
      eth_code = KN_MAL_NONE;
    end

    case (ethertype)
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
  wire v4_trunc = (avail < 14'd20) || (avail < {8'd0, v4_header_len});
  reg [KN_MAL_W-1:0] v4_code;
  reg [2:0] v4_sel;

  assign v4_header_ok = !v4_trunc && (v4_version == 4'd4) && (v4_ihl >= 4'd5);
  assign v4_fragment = v4_more || (v4_frag_offset != 13'd0);
  assign v4_nonfirst = v4_frag_offset != 13'd0;

  always @* begin
    if (v4_trunc) begin
      v4_code = KN_MAL_IPV4_TRUNC;
    end else if (v4_version != 4'd4) begin
      v4_code = KN_MAL_IPV4_VERSION;
    end else if (v4_ihl < 4'd5) begin
      v4_code = KN_MAL_IPV4_IHL;
    end else if ({1'b0, v4_total} > avail_wide) begin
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
    if (avail < 14'd40) begin
      v6_code = KN_MAL_IPV6_TRUNC;
    end else if (v6_version != 4'd6) begin
      v6_code = KN_MAL_IPV6_VERSION;
    end else if ({1'b0, v6_payload} + 17'd40 > avail_wide) begin
      v6_code = KN_MAL_IPV6_LEN_LONG;
    end else begin
      v6_code = KN_MAL_NONE;
    end
  end

  wire ext_is_fragment = prev_proto == KN_FEX_PROTO_FRAGMENT;
  wire [8:0] ext_units = {1'b0, w[1]} + 9'd1;
  wire [11:0] ext_len = ext_is_fragment ? 12'd8 : {ext_units, 3'b000};
  wire [12:0] ext_frag_offset = {w[2], w[3][7:3]};
  wire [2:0] ext_sel = ext_nonfirst ? KN_FEX_SEL_L3_OTHER : next_header_sel(w[0]);
  reg [KN_MAL_W-1:0] ext_code;

  assign ext_nonfirst = ext_is_fragment && (ext_frag_offset != 13'd0);
  assign ext_fragmented = ext_is_fragment && (w[3][0] || (ext_frag_offset != 13'd0));

  always @* begin
    if (ext_count == 2'd2) begin
      ext_code = KN_MAL_IPV6_EXT_DEPTH;
    end else if (avail < 14'd2) begin
      ext_code = KN_MAL_IPV6_EXT_TRUNC;
    end else if (room < 9'd2) begin
      ext_code = KN_MAL_BEYOND_WINDOW;
    end else if ({2'd0, avail} < {4'd0, ext_len}) begin
      ext_code = KN_MAL_IPV6_EXT_TRUNC;
    end else if ({3'd0, room} < ext_len) begin
      ext_code = KN_MAL_BEYOND_WINDOW;
    end else begin
      ext_code = KN_MAL_NONE;
    end
  end

  // End of the L3 payload
  assign l3_end = (op == KN_FEX_OP_IPV6) ? {9'd0, offset} + {1'b0, v6_payload} + 17'd40 :
      {9'd0, offset} + {1'b0, v4_total};

  // TCP, UDP and ICMP
  wire [3:0] tcp_data_offset = w[12][7:4];
  wire [15:0] udp_len = {w[4], w[5]};
  reg [KN_MAL_W-1:0] tcp_code;
  reg [KN_MAL_W-1:0] udp_code;
  reg [KN_MAL_W-1:0] icmp_code;

  always @* begin
    if (l3_room < 17'd20) begin
      tcp_code = KN_MAL_TCP_TRUNC;
    end else if (room < 9'd20) begin
      tcp_code = KN_MAL_BEYOND_WINDOW;
    end else if ((tcp_data_offset < 4'd5) || (l3_room < {11'd0, tcp_data_offset, 2'b00})) begin
      tcp_code = KN_MAL_TCP_OFFSET;
    end else begin
      tcp_code = KN_MAL_NONE;
    end

    if (l3_room < 17'd8) begin
      udp_code = KN_MAL_UDP_TRUNC;
    end else if (room < 9'd8) begin
      udp_code = KN_MAL_BEYOND_WINDOW;
    end else if ((udp_len < 16'd8) || ({1'b0, udp_len} > l3_room)) begin
      udp_code = KN_MAL_UDP_LEN;
    end else begin
      udp_code = KN_MAL_NONE;
    end

    if (l3_room < 17'd8) begin
      icmp_code = KN_MAL_ICMP_TRUNC;
    end else if (room < 9'd8) begin
      icmp_code = KN_MAL_BEYOND_WINDOW;
    end else begin
      icmp_code = KN_MAL_NONE;
    end
  end

  // Select the result of the instruction's header type
  always @* begin
    code = KN_MAL_NONE;
    sel = 3'd0;
    next_offset = offset;
    case (op)
      KN_FEX_OP_ETH: begin
        code = eth_code;
        sel = eth_sel;
        next_offset = eth_l3_off;
      end
      KN_FEX_OP_IPV4: begin
        code = v4_code;
        sel = v4_sel;
        next_offset = offset + {2'd0, v4_header_len};
      end
      KN_FEX_OP_IPV6: begin
        code = v6_code;
        sel = v6_sel;
        next_offset = offset + 8'd40;
      end
      KN_FEX_OP_EXT: begin
        code = ext_code;
        sel = ext_sel;
        next_offset = offset + ext_len[7:0];
      end
      KN_FEX_OP_TCP: code = tcp_code;
      KN_FEX_OP_UDP: code = udp_code;
      KN_FEX_OP_ICMP, KN_FEX_OP_ICMP6: code = icmp_code;
      default: code = KN_MAL_NONE;
    endcase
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
