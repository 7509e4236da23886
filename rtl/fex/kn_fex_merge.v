// Parser result merge
module kn_fex_merge (
    d_op,
    d_instr,
    d_pass,
    d_window,
    d_vlans,
    d_ethertype,
    d_v4_header_ok,
    d_v4_fragment,
    d_v4_nonfirst,
    d_ext_fragmented,
    d_ext_nonfirst,
    d_l3_end,
    d_next_offset,
    slot_class,
    slot_l2_ok,
    slot_vlans,
    slot_outer_tci,
    slot_inner_tci,
    slot_ethertype,
    slot_l3_type,
    slot_chain_ok,
    slot_v4_header,
    slot_ihl,
    slot_tos,
    slot_ttl,
    slot_proto,
    slot_v4_fragment,
    slot_v6_fragment,
    slot_nonfirst,
    slot_l3_end,
    slot_ext_count,
    slot_l4_off,
    slot_l4_ok,
    slot_l4_csum,
    slot_key_ports,
    slot_echo_rule,
    slot_is_echo,
    slot_is_udp,
    slot_udp_zero,
    slot_src_port,
    slot_dst_port,
    slot_tcp_seq,
    slot_l4_info,
    new_class,
    new_l2_ok,
    new_vlans,
    new_outer_tci,
    new_inner_tci,
    new_ethertype,
    new_l3_type,
    new_chain_ok,
    new_v4_header,
    new_ihl,
    new_tos,
    new_ttl,
    new_proto,
    new_v4_fragment,
    new_v6_fragment,
    new_nonfirst,
    new_l3_end,
    new_ext_count,
    new_l4_off,
    new_l4_ok,
    new_l4_csum,
    new_key_ports,
    new_echo_rule,
    new_is_echo,
    new_is_udp,
    new_udp_zero,
    new_src_port,
    new_dst_port,
    new_tcp_seq,
    new_l4_info
);

  `include "kn_defs.vh"
  `include "kn_fex_ucode.vh"

  input wire [KN_FEX_OP_W-1:0] d_op;
  input wire [KN_UCODE_W-1:0] d_instr;
  input wire d_pass;
  input wire [KN_FEX_WIN_BYTES*8-1:0] d_window;
  input wire [KN_FEX_VLANS_W-1:0] d_vlans;
  input wire [KN_FEX_ETYPE_W-1:0] d_ethertype;
  input wire d_v4_header_ok;
  input wire d_v4_fragment;
  input wire d_v4_nonfirst;
  input wire d_ext_fragmented;
  input wire d_ext_nonfirst;
  input wire [KN_FEX_END_W-1:0] d_l3_end;
  input wire [KN_FEX_OFFSET_W-1:0] d_next_offset;
  input wire [KN_CLASS_W-1:0] slot_class;
  input wire slot_l2_ok;
  input wire [KN_FEX_VLANS_W-1:0] slot_vlans;
  input wire [KN_FEX_TCI_W-1:0] slot_outer_tci;
  input wire [KN_FEX_TCI_W-1:0] slot_inner_tci;
  input wire [KN_FEX_ETYPE_W-1:0] slot_ethertype;
  input wire [KN_FEX_L3_TYPE_W-1:0] slot_l3_type;
  input wire slot_chain_ok;
  input wire slot_v4_header;
  input wire [KN_FEX_IHL_W-1:0] slot_ihl;
  input wire [KN_FEX_BYTE_W-1:0] slot_tos;
  input wire [KN_FEX_BYTE_W-1:0] slot_ttl;
  input wire [KN_FEX_BYTE_W-1:0] slot_proto;
  input wire slot_v4_fragment;
  input wire slot_v6_fragment;
  input wire slot_nonfirst;
  input wire [KN_FEX_END_W-1:0] slot_l3_end;
  input wire [KN_FEX_EXT_COUNT_W-1:0] slot_ext_count;
  input wire [KN_FEX_OFFSET_W-1:0] slot_l4_off;
  input wire slot_l4_ok;
  input wire slot_l4_csum;
  input wire slot_key_ports;
  input wire slot_echo_rule;
  input wire slot_is_echo;
  input wire slot_is_udp;
  input wire slot_udp_zero;
  input wire [KN_FEX_PORT_W-1:0] slot_src_port;
  input wire [KN_FEX_PORT_W-1:0] slot_dst_port;
  input wire [KN_FEX_SEQ_W-1:0] slot_tcp_seq;
  input wire [KN_FEX_BYTE_W-1:0] slot_l4_info;
  output reg [KN_CLASS_W-1:0] new_class;
  output reg new_l2_ok;
  output reg [KN_FEX_VLANS_W-1:0] new_vlans;
  output reg [KN_FEX_TCI_W-1:0] new_outer_tci;
  output reg [KN_FEX_TCI_W-1:0] new_inner_tci;
  output reg [KN_FEX_ETYPE_W-1:0] new_ethertype;
  output reg [KN_FEX_L3_TYPE_W-1:0] new_l3_type;
  output reg new_chain_ok;
  output reg new_v4_header;
  output reg [KN_FEX_IHL_W-1:0] new_ihl;
  output reg [KN_FEX_BYTE_W-1:0] new_tos;
  output reg [KN_FEX_BYTE_W-1:0] new_ttl;
  output reg [KN_FEX_BYTE_W-1:0] new_proto;
  output reg new_v4_fragment;
  output reg new_v6_fragment;
  output reg new_nonfirst;
  output reg [KN_FEX_END_W-1:0] new_l3_end;
  output reg [KN_FEX_EXT_COUNT_W-1:0] new_ext_count;
  output reg [KN_FEX_OFFSET_W-1:0] new_l4_off;
  output reg new_l4_ok;
  output reg new_l4_csum;
  output reg new_key_ports;
  output reg new_echo_rule;
  output reg new_is_echo;
  output reg new_is_udp;
  output reg new_udp_zero;
  output reg [KN_FEX_PORT_W-1:0] new_src_port;
  output reg [KN_FEX_PORT_W-1:0] new_dst_port;
  output reg [KN_FEX_SEQ_W-1:0] new_tcp_seq;
  output reg [KN_FEX_BYTE_W-1:0] new_l4_info;

  // Window bytes
  wire [7:0] x[0:KN_FEX_WIN_BYTES-1];
  genvar g;
  generate
    for (g = 0; g < KN_FEX_WIN_BYTES; g = g + 1) begin : g_window_byte
      assign x[g] = d_window[g*8+:8];
    end
  endgenerate

  wire d_is_l4 = (d_op == KN_FEX_OP_TCP) || (d_op == KN_FEX_OP_UDP) || (d_op == KN_FEX_OP_ICMP) ||
      (d_op == KN_FEX_OP_ICMP6);

  // Start from the slot's results
  always @* begin
    new_class = slot_class;
    new_l2_ok = slot_l2_ok;
    new_vlans = slot_vlans;
    new_outer_tci = slot_outer_tci;
    new_inner_tci = slot_inner_tci;
    new_ethertype = slot_ethertype;
    new_l3_type = slot_l3_type;
    new_chain_ok = slot_chain_ok;
    new_v4_header = slot_v4_header;
    new_ihl = slot_ihl;
    new_tos = slot_tos;
    new_ttl = slot_ttl;
    new_proto = slot_proto;
    new_v4_fragment = slot_v4_fragment;
    new_v6_fragment = slot_v6_fragment;
    new_nonfirst = slot_nonfirst;
    new_l3_end = slot_l3_end;
    new_ext_count = slot_ext_count;
    new_l4_off = slot_l4_off;
    new_l4_ok = slot_l4_ok;
    new_l4_csum = slot_l4_csum;
    new_key_ports = slot_key_ports;
    new_echo_rule = slot_echo_rule;
    new_is_echo = slot_is_echo;
    new_is_udp = slot_is_udp;
    new_udp_zero = slot_udp_zero;
    new_src_port = slot_src_port;
    new_dst_port = slot_dst_port;
    new_tcp_seq = slot_tcp_seq;
    new_l4_info = slot_l4_info;

    if (d_pass) begin
      new_class = d_instr[KN_FEX_UC_CLASS_LSB+:KN_CLASS_W];
    end

    // Keep every result once an L4 header has passed. A later instruction only runs its checks
    // and sets the class, because its header would move the offsets of the L4 checksum.
    if (!slot_l4_ok) begin
      // Ignore CSUM on the ICMP operation, whose checksum has no pseudo-header
      new_l4_csum = d_instr[KN_FEX_UC_CSUM] && (d_op != KN_FEX_OP_ICMP);
      new_key_ports = d_instr[KN_FEX_UC_PORTS];
      new_echo_rule = d_instr[KN_FEX_UC_ECHO];
      new_is_echo = 1'b0;
      new_is_udp = d_op == KN_FEX_OP_UDP;
      new_udp_zero = {x[6], x[7]} == 16'd0;
      new_src_port = {x[0], x[1]};
      new_dst_port = {x[2], x[3]};
      new_tcp_seq = {x[4], x[5], x[6], x[7]};
      new_l4_info = 8'd0;

      case (d_op)
        KN_FEX_OP_ETH: begin
          if (d_pass) begin
            new_l2_ok = 1'b1;
            new_vlans = d_vlans;
            new_outer_tci = (d_vlans != 2'd0) ? {x[14], x[15]} : 16'd0;
            new_inner_tci = (d_vlans == 2'd2) ? {x[18], x[19]} : 16'd0;
            new_ethertype = d_ethertype;
          end
        end
        KN_FEX_OP_IPV4: begin
          new_v4_header = d_v4_header_ok;
          new_ihl = x[0][3:0];
          if (d_pass) begin
            new_l3_type = KN_KEY_IPV4;
            new_chain_ok = 1'b1;
            new_tos = x[1];
            new_ttl = x[8];
            new_proto = x[9];
            new_v4_fragment = d_v4_fragment;
            new_nonfirst = d_v4_nonfirst;
            new_l3_end = d_l3_end;
            new_l4_off = d_next_offset;
          end
        end
        KN_FEX_OP_IPV6: begin
          if (d_pass) begin
            new_l3_type = KN_KEY_IPV6;
            new_chain_ok = 1'b1;
            new_tos = {x[0][3:0], x[1][7:4]};
            new_ttl = x[7];
            new_proto = x[6];
            new_l3_end = d_l3_end;
            new_l4_off = d_next_offset;
          end
        end
        KN_FEX_OP_EXT: begin
          if (d_pass) begin
            new_proto = x[0];
            new_ext_count = slot_ext_count + 2'd1;
            new_v6_fragment = slot_v6_fragment || d_ext_fragmented;
            new_nonfirst = slot_nonfirst || d_ext_nonfirst;
            new_l4_off = d_next_offset;
          end else begin
            new_chain_ok = 1'b0;
            new_l4_off   = 8'd0;
          end
        end
        default: ;
      endcase

      if (d_is_l4 && d_pass) begin
        new_l4_ok = 1'b1;
        new_is_echo = (d_op == KN_FEX_OP_ICMP) ? (x[0] == KN_FEX_ICMP_ECHO_REQUEST) ||
            (x[0] == KN_FEX_ICMP_ECHO_REPLY) : (x[0] == KN_FEX_ICMP6_ECHO_REQUEST) ||
            (x[0] == KN_FEX_ICMP6_ECHO_REPLY);
        if (d_op == KN_FEX_OP_TCP) begin
          new_l4_info = x[13];
        end
        if ((d_op == KN_FEX_OP_ICMP) || (d_op == KN_FEX_OP_ICMP6)) begin
          new_l4_info  = x[0];
          new_src_port = new_is_echo ? {x[4], x[5]} : 16'd0;
          new_dst_port = 16'd0;
        end
      end
    end
  end

endmodule
