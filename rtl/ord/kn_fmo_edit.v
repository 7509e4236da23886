// Header edit pipeline
module kn_fmo_edit (
    clk,
    rst_n,
    advance,
    in_valid,
    in_side,
    in_len,
    in_punt,
    in_result,
    in_edit,
    in_hdr_info,
    in_cell,
    out_valid,
    out_side,
    out_shift,
    out_data,
    out_residue
);

  parameter integer SIDE_W = 113;

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  `include "kn_ord_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EDIT_W = 16 * 32;
  localparam integer W3_BYTES = 48;
  localparam integer W4_BYTES = 28;
  localparam integer W3_W = W3_BYTES * 8;
  localparam integer W4_W = W4_BYTES * 8;
  localparam integer RESULT_W = 32;
  localparam integer HDR_INFO_W = 32;
  localparam integer SHIFT_W = 2;
  localparam integer RESIDUE_W = 32;
  localparam integer MAC_W = 48;
  localparam integer TCI_W = 16;

  // Flags carried from stage 3 to stage 6
  localparam integer FLAG_POP = 0;
  localparam integer FLAG_PUSH = 1;
  localparam integer FLAG_TCP = 2;
  localparam integer FLAG_UDP = 3;
  localparam integer FLAG_L4_UPDATE = 4;
  localparam integer FLAG_IP_UPDATE = 5;
  localparam integer FLAG_L4 = 6;
  localparam integer FLAG_IP = 7;
  localparam integer FLAGS_W = 8;

  // MAC rewrites carried beside the sums
  localparam integer MAC_SRC = 0;
  localparam integer MAC_DST = 1;
  localparam integer MACS_W = 2;

  // Late fields: both new MAC addresses and the pushed tag
  localparam integer LATE_DST_MAC_LSB = 0;
  localparam integer LATE_SRC_MAC_LSB = LATE_DST_MAC_LSB + MAC_W;
  localparam integer LATE_TCI_LSB = LATE_SRC_MAC_LSB + MAC_W;
  localparam integer LATE_W = LATE_TCI_LSB + TCI_W;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire in_valid;
  input wire [SIDE_W-1:0] in_side;
  input wire [KN_LEN_W-1:0] in_len;
  input wire in_punt;
  input wire [RESULT_W-1:0] in_result;
  input wire [EDIT_W-1:0] in_edit;
  input wire [HDR_INFO_W-1:0] in_hdr_info;
  input wire [KN_CELL_W-1:0] in_cell;
  output reg out_valid;
  output reg [SIDE_W-1:0] out_side;
  output reg [SHIFT_W-1:0] out_shift;
  output reg [KN_CELL_W-1:0] out_data;
  output reg [RESIDUE_W-1:0] out_residue;

  // Add ~old + new for a field that an applied edit changes
  function [16:0] delta;
    input applied;
    input [15:0] old_value;
    input [15:0] new_value;
    delta = applied ? {1'b0, ~old_value} + {1'b0, new_value} : 17'd0;
  endfunction

  genvar i;

  // Stage 1: capture
  reg s1_valid;
  reg [SIDE_W-1:0] s1_side;
  reg [KN_LEN_W-1:0] s1_len;
  reg s1_punt;
  reg [RESULT_W-1:0] s1_result;
  reg [EDIT_W-1:0] s1_edit;
  reg [HDR_INFO_W-1:0] s1_hdr_info;
  reg [KN_CELL_W-1:0] s1_cell;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s1_side <= in_side;
      s1_len <= in_len;
      s1_punt <= in_punt;
      s1_result <= in_result;
      s1_edit <= in_edit;
      s1_hdr_info <= in_hdr_info;
      s1_cell <= in_cell;
    end
  end

  // Locate the headers
  wire [7:0] l3_offset = s1_hdr_info[KN_HI_L3_LSB+:8];
  wire [7:0] l4_offset = s1_hdr_info[KN_HI_L4_LSB+:8];
  wire [7:0] protocol = s1_hdr_info[KN_HI_PROTO_LSB+:8];
  wire [1:0] vlans = s1_hdr_info[KN_HI_VLANS_LSB+:2];
  reg [W3_W-1:0] w3;
  reg [15:0] ether_type;
  reg l3_known;

  always @(*) begin
    l3_known = 1'b1;
    case (l3_offset)
      8'd14: begin
        w3 = s1_cell[14*8+:W3_W];
        ether_type = {s1_cell[12*8+:8], s1_cell[13*8+:8]};
      end
      8'd18: begin
        w3 = s1_cell[18*8+:W3_W];
        ether_type = {s1_cell[16*8+:8], s1_cell[17*8+:8]};
      end
      8'd22: begin
        w3 = s1_cell[22*8+:W3_W];
        ether_type = {s1_cell[20*8+:8], s1_cell[21*8+:8]};
      end
      default: begin
        w3 = {W3_W{1'b0}};
        ether_type = 16'd0;
        l3_known = 1'b0;
      end
    endcase
  end

  // Take the 8 bytes before the L4 header with it, for the IPv6 fragment check
  wire [7:0] l4_base = l4_offset - 8'd8;
  wire [KN_CELL_W-1:0] l4_shifted = s1_cell >> {l4_base, 3'b000};
  wire [W4_W-1:0] w4 = l4_shifted[W4_W-1:0];

  // Classify the packet
  wire [7:0] window = (s1_len >= 14'd128) ? 8'd128 : s1_len[7:0];
  wire [7:0] l4_room = (window > l4_offset) ? window - l4_offset : 8'd0;
  wire chain_ok = l3_known & (l4_offset != 8'd0) & (l4_offset >= l3_offset + 8'd20);
  wire ipv4 = chain_ok & (ether_type == 16'h0800);
  wire ipv6 = chain_ok & (ether_type == 16'h86DD);
  wire ip = ipv4 | ipv6;
  wire ipv4_later_fragment = {w3[6*8+:5], w3[7*8+:8]} != 13'd0;
  wire [7:0] ext_bytes = l4_offset - l3_offset - 8'd40;
  wire ipv6_fragment_last = ((ext_bytes == 8'd8) & (w3[6*8+:8] == 8'd44)) |
      ((ext_bytes > 8'd8) & (w3[40*8+:8] == 8'd44));
  wire ipv6_later_fragment = ipv6_fragment_last & ({w4[2*8+:8], w4[3*8+3+:5]} != 13'd0);
  wire l4_present = (ipv4 & ~ipv4_later_fragment) | (ipv6 & ~ipv6_later_fragment);
  wire tcp = l4_present & (protocol == 8'd6) & (l4_room >= 8'd20);
  wire udp = l4_present & (protocol == 8'd17) & (l4_room >= 8'd8);
  wire icmpv6 = l4_present & ipv6 & (protocol == 8'd58) & (l4_room >= 8'd8);

  // Decide which edits apply
  wire edit_on = ~s1_punt;
  wire [7:0] ttl_old = ipv4 ? w3[8*8+:8] : w3[7*8+:8];
  wire apply_dst_mac = edit_on & s1_result[KN_RES_DST_MAC];
  wire apply_src_mac = edit_on & s1_result[KN_RES_SRC_MAC];
  wire apply_src_addr = edit_on & s1_result[KN_RES_SRC_ADDR] & ip;
  wire apply_dst_addr = edit_on & s1_result[KN_RES_DST_ADDR] & ip;
  wire apply_src_port = edit_on & s1_result[KN_RES_SRC_PORT] & (tcp | udp);
  wire apply_dst_port = edit_on & s1_result[KN_RES_DST_PORT] & (tcp | udp);
  wire apply_ttl = edit_on & s1_result[KN_RES_TTL_DEC] & ip & (ttl_old != 8'd0);
  wire apply_dscp = edit_on & s1_result[KN_RES_DSCP] & ip;
  wire apply_push = edit_on & s1_result[KN_RES_VLAN_PUSH];
  wire apply_pop = edit_on & s1_result[KN_RES_VLAN_POP] & (vlans != 2'd0);

  // Stage 2: classified packet
  reg s2_valid;
  reg [SIDE_W-1:0] s2_side;
  reg [KN_CELL_W-1:0] s2_cell;
  reg [EDIT_W-1:0] s2_edit;
  reg [5:0] s2_dscp;
  reg [W3_W-1:0] s2_w3;
  reg [W4_W-1:0] s2_w4;
  reg [7:0] s2_l3_offset;
  reg [7:0] s2_l4_offset;
  reg s2_ipv4;
  reg s2_ipv6;
  reg s2_tcp;
  reg s2_udp;
  reg s2_icmpv6;
  reg s2_dst_mac;
  reg s2_src_mac;
  reg s2_src_addr;
  reg s2_dst_addr;
  reg s2_src_port;
  reg s2_dst_port;
  reg s2_ttl;
  reg s2_dscp_on;
  reg s2_push;
  reg s2_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s2_side <= s1_side;
      s2_cell <= s1_cell;
      s2_edit <= s1_edit;
      s2_dscp <= s1_result[KN_RES_DSCP_LSB+:6];
      s2_w3 <= w3;
      s2_w4 <= w4;
      s2_l3_offset <= l3_offset;
      s2_l4_offset <= l4_offset;
      s2_ipv4 <= ipv4;
      s2_ipv6 <= ipv6;
      s2_tcp <= tcp;
      s2_udp <= udp;
      s2_icmpv6 <= icmpv6;
      s2_dst_mac <= apply_dst_mac;
      s2_src_mac <= apply_src_mac;
      s2_src_addr <= apply_src_addr;
      s2_dst_addr <= apply_dst_addr;
      s2_src_port <= apply_src_port;
      s2_dst_port <= apply_dst_port;
      s2_ttl <= apply_ttl;
      s2_dscp_on <= apply_dscp;
      s2_push <= apply_push;
      s2_pop <= apply_pop;
    end
  end

  // Gather old and new words
  // IPv4 addresses use words 0 and 1 of each address, IPv6 all eight.
  wire [15:0] new_src_port = s2_edit[(KN_BW_NEW_PORTS-8)*32+:16];
  wire [15:0] new_dst_port = s2_edit[(KN_BW_NEW_PORTS-8)*32+16+:16];
  wire [7:0] s2_ttl_old = s2_ipv4 ? s2_w3[8*8+:8] : s2_w3[7*8+:8];
  wire l4_sum_on = s2_tcp | s2_udp | s2_icmpv6;
  wire addr_in_l4 = l4_sum_on & (s2_ipv6 | s2_tcp | s2_udp);
  wire [15:0] old_tos_word = {s2_w3[0+:8], s2_w3[8+:8]};
  wire [15:0] new_tos_word = {s2_w3[0+:8], s2_dscp, s2_w3[8+:2]};
  wire [15:0] old_ttl_word = {s2_w3[8*8+:8], s2_w3[9*8+:8]};
  wire [15:0] new_ttl_word = {s2_w3[8*8+:8] - 8'd1, s2_w3[9*8+:8]};
  wire [15:0] old_src_port = {s2_w4[8*8+:8], s2_w4[9*8+:8]};
  wire [15:0] old_dst_port = {s2_w4[10*8+:8], s2_w4[11*8+:8]};
  wire [8*17-1:0] src_delta;
  wire [8*17-1:0] dst_delta;
  wire [16*8-1:0] old_src_addr = s2_ipv4 ? {96'd0, s2_w3[12*8+:32]} : s2_w3[8*8+:128];
  wire [16*8-1:0] old_dst_addr = s2_ipv4 ? {96'd0, s2_w3[16*8+:32]} : s2_w3[24*8+:128];
  wire [16*8-1:0] new_src_addr = s2_ipv4 ? {96'd0, s2_edit[0+:32]} : s2_edit[0+:128];
  wire [16*8-1:0] new_dst_addr = s2_ipv4 ? {96'd0, s2_edit[128+:32]} : s2_edit[128+:128];

  generate
    for (i = 0; i < 8; i = i + 1) begin : g_addr_delta
      wire word_used = s2_ipv6 | (i < 2);
      assign src_delta[i*17+:17] = delta(
          s2_src_addr & word_used,
          {
            old_src_addr[16*i+:8], old_src_addr[16*i+8+:8]
          },
          {
            new_src_addr[16*i+:8], new_src_addr[16*i+8+:8]
          }
      );
      assign dst_delta[i*17+:17] = delta(
          s2_dst_addr & word_used,
          {
            old_dst_addr[16*i+:8], old_dst_addr[16*i+8+:8]
          },
          {
            new_dst_addr[16*i+:8], new_dst_addr[16*i+8+:8]
          }
      );
    end
  endgenerate

  wire [16:0] tos_delta = delta(s2_dscp_on & s2_ipv4, old_tos_word, new_tos_word);
  wire [16:0] ttl_delta = delta(s2_ttl & s2_ipv4, old_ttl_word, new_ttl_word);
  wire [16:0] src_port_delta = delta(s2_src_port, old_src_port, new_src_port);
  wire [16:0] dst_port_delta = delta(s2_dst_port, old_dst_port, new_dst_port);

  // Pick the old checksums
  wire [15:0] old_ip_sum = {s2_w3[10*8+:8], s2_w3[11*8+:8]};
  reg  [15:0] old_l4_sum;

  always @(*) begin
    if (s2_tcp) begin
      old_l4_sum = {s2_w4[24*8+:8], s2_w4[25*8+:8]};
    end else if (s2_udp) begin
      old_l4_sum = {s2_w4[14*8+:8], s2_w4[15*8+:8]};
    end else begin
      old_l4_sum = {s2_w4[10*8+:8], s2_w4[11*8+:8]};
    end
  end

  wire ip_update = s2_ipv4 & (s2_dscp_on | s2_ttl | s2_src_addr | s2_dst_addr);
  wire udp_zero = s2_udp & s2_ipv4 & (old_l4_sum == 16'd0);
  wire l4_update = l4_sum_on & ~udp_zero &
      (((s2_src_addr | s2_dst_addr) & addr_in_l4) | s2_src_port | s2_dst_port);

  // Build the edited windows apart from the checksums
  reg [W3_W-1:0] new_w3;
  reg [W4_W-1:0] new_w4;

  always @(*) begin
    new_w3 = s2_w3;
    if (s2_ipv4) begin
      if (s2_dscp_on) new_w3[8+:8] = {s2_dscp, s2_w3[8+:2]};
      if (s2_ttl) new_w3[8*8+:8] = s2_ttl_old - 8'd1;
      if (s2_src_addr) new_w3[12*8+:32] = s2_edit[0+:32];
      if (s2_dst_addr) new_w3[16*8+:32] = s2_edit[128+:32];
    end else begin
      if (s2_dscp_on) begin
        new_w3[0+:4]   = s2_dscp[5:2];
        new_w3[8+6+:2] = s2_dscp[1:0];
      end
      if (s2_ttl) new_w3[7*8+:8] = s2_ttl_old - 8'd1;
      if (s2_src_addr) new_w3[8*8+:128] = s2_edit[0+:128];
      if (s2_dst_addr) new_w3[24*8+:128] = s2_edit[128+:128];
    end
  end

  always @(*) begin
    new_w4 = s2_w4;
    if (s2_src_port) begin
      new_w4[8*8+:8] = new_src_port[15:8];
      new_w4[9*8+:8] = new_src_port[7:0];
    end
    if (s2_dst_port) begin
      new_w4[10*8+:8] = new_dst_port[15:8];
      new_w4[11*8+:8] = new_dst_port[7:0];
    end
  end

  // Stage 3: pair sums
  reg s3_valid;
  reg [SIDE_W-1:0] s3_side;
  reg [KN_CELL_W-1:0] s3_cell;
  reg [LATE_W-1:0] s3_late;
  reg [W3_W-1:0] s3_w3;
  reg [W4_W-1:0] s3_w4;
  reg [7:0] s3_l3_offset;
  reg [7:0] s3_l4_offset;
  reg [FLAGS_W-1:0] s3_flags;
  reg [15:0] s3_old_ip_sum;
  reg [15:0] s3_old_l4_sum;
  reg [4*18-1:0] s3_src_pairs;
  reg [4*18-1:0] s3_dst_pairs;
  reg [17:0] s3_port_pair;
  reg [17:0] s3_l3_pair;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (advance) begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s3_side <= s2_side;
      s3_cell <= s2_cell;
      s3_late[LATE_TCI_LSB+:TCI_W] <= s2_edit[(KN_BW_VLAN_PUSH-8)*32+:TCI_W];
      s3_late[LATE_SRC_MAC_LSB+:MAC_W] <= s2_edit[(KN_BW_NEW_SRC_MAC-8)*32+:MAC_W];
      s3_late[LATE_DST_MAC_LSB+:MAC_W] <= s2_edit[(KN_BW_NEW_DST_MAC-8)*32+:MAC_W];
      s3_w3 <= new_w3;
      s3_w4 <= new_w4;
      s3_l3_offset <= s2_l3_offset;
      s3_l4_offset <= s2_l4_offset;
      s3_flags[FLAG_IP] <= s2_ipv4 | s2_ipv6;
      s3_flags[FLAG_L4] <= l4_sum_on;
      s3_flags[FLAG_IP_UPDATE] <= ip_update;
      s3_flags[FLAG_L4_UPDATE] <= l4_update;
      s3_flags[FLAG_UDP] <= s2_udp;
      s3_flags[FLAG_TCP] <= s2_tcp;
      s3_flags[FLAG_PUSH] <= s2_push;
      s3_flags[FLAG_POP] <= s2_pop;
      s3_old_ip_sum <= old_ip_sum;
      s3_old_l4_sum <= old_l4_sum;
      for (k = 0; k < 4; k = k + 1) begin
        s3_src_pairs[k*18+:18] <= src_delta[2*k*17+:17] + src_delta[(2*k+1)*17+:17];
        s3_dst_pairs[k*18+:18] <= dst_delta[2*k*17+:17] + dst_delta[(2*k+1)*17+:17];
      end
      s3_port_pair <= src_port_delta + dst_port_delta;
      s3_l3_pair   <= tos_delta + ttl_delta;
    end
  end

  // Carry the MAC edits beside the sums
  reg [MACS_W-1:0] s3_mac;

  always @(posedge clk) begin
    if (advance) begin
      s3_mac[MAC_DST] <= s2_dst_mac;
      s3_mac[MAC_SRC] <= s2_src_mac;
    end
  end

  // Stage 4: partial sums
  reg s4_valid;
  reg [SIDE_W-1:0] s4_side;
  reg [KN_CELL_W-1:0] s4_cell;
  reg [LATE_W-1:0] s4_late;
  reg [W3_W-1:0] s4_w3;
  reg [W4_W-1:0] s4_w4;
  reg [7:0] s4_l3_offset;
  reg [7:0] s4_l4_offset;
  reg [FLAGS_W-1:0] s4_flags;
  reg [MACS_W-1:0] s4_mac;
  reg [19:0] s4_src_sum;
  reg [19:0] s4_dst_sum;
  reg [18:0] s4_port_sum;
  reg [19:0] s4_ip_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else if (advance) begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s4_side <= s3_side;
      s4_cell <= s3_cell;
      s4_late <= s3_late;
      s4_w3 <= s3_w3;
      s4_w4 <= s3_w4;
      s4_l3_offset <= s3_l3_offset;
      s4_l4_offset <= s3_l4_offset;
      s4_flags <= s3_flags;
      s4_mac <= s3_mac;
      s4_src_sum <= ({2'b00, s3_src_pairs[0+:18]} + {2'b00, s3_src_pairs[18+:18]}) +
          ({2'b00, s3_src_pairs[36+:18]} + {2'b00, s3_src_pairs[54+:18]});
      s4_dst_sum <= ({2'b00, s3_dst_pairs[0+:18]} + {2'b00, s3_dst_pairs[18+:18]}) +
          ({2'b00, s3_dst_pairs[36+:18]} + {2'b00, s3_dst_pairs[54+:18]});
      s4_port_sum <= {1'b0, s3_port_pair} + {3'b000, ~s3_old_l4_sum};
      s4_ip_sum <= ({2'b00, s3_l3_pair} + {2'b00, s3_src_pairs[0+:18]}) +
          ({2'b00, s3_dst_pairs[0+:18]} + {4'h0, ~s3_old_ip_sum});
    end
  end

  // Stage 5: totals
  reg s5_valid;
  reg [SIDE_W-1:0] s5_side;
  reg [KN_CELL_W-1:0] s5_cell;
  reg [LATE_W-1:0] s5_late;
  reg [W3_W-1:0] s5_w3;
  reg [W4_W-1:0] s5_w4;
  reg [7:0] s5_l3_offset;
  reg [7:0] s5_l4_offset;
  reg [FLAGS_W-1:0] s5_flags;
  reg [MACS_W-1:0] s5_mac;
  reg [21:0] s5_l4_total;
  reg [16:0] s5_ip_fold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else if (advance) begin
      s5_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s5_side <= s4_side;
      s5_cell <= s4_cell;
      s5_late <= s4_late;
      s5_w3 <= s4_w3;
      s5_w4 <= s4_w4;
      s5_l3_offset <= s4_l3_offset;
      s5_l4_offset <= s4_l4_offset;
      s5_flags <= s4_flags;
      s5_mac <= s4_mac;
      s5_l4_total <= ({2'b00, s4_src_sum} + {2'b00, s4_dst_sum}) + {3'b000, s4_port_sum};
      s5_ip_fold <= s4_ip_sum[15:0] + {12'd0, s4_ip_sum[19:16]};
    end
  end

  // Fold the sums and complement
  wire [16:0] l4_fold1 = s5_l4_total[15:0] + {11'd0, s5_l4_total[21:16]};
  wire [15:0] l4_fold2 = l4_fold1[15:0] + {15'd0, l4_fold1[16]};
  wire [15:0] ip_fold2 = s5_ip_fold[15:0] + {15'd0, s5_ip_fold[16]};
  wire [15:0] new_ip_sum = ~ip_fold2;
  wire [15:0] l4_sum_raw = ~l4_fold2;
  wire s5_ip_update = s5_flags[FLAG_IP_UPDATE];
  wire s5_l4_update = s5_flags[FLAG_L4_UPDATE];
  wire s5_udp = s5_flags[FLAG_UDP];
  wire s5_tcp = s5_flags[FLAG_TCP];

  // A computed UDP checksum of zero is sent as all ones
  wire [15:0] new_l4_sum = (s5_udp && l4_sum_raw == 16'd0) ? 16'hFFFF : l4_sum_raw;

  reg [W3_W-1:0] final_w3;
  reg [W4_W-1:0] final_w4;

  always @(*) begin
    final_w3 = s5_w3;
    final_w4 = s5_w4;
    if (s5_ip_update) begin
      final_w3[10*8+:8] = new_ip_sum[15:8];
      final_w3[11*8+:8] = new_ip_sum[7:0];
    end
    if (s5_l4_update) begin
      if (s5_tcp) begin
        final_w4[24*8+:8] = new_l4_sum[15:8];
        final_w4[25*8+:8] = new_l4_sum[7:0];
      end else if (s5_udp) begin
        final_w4[14*8+:8] = new_l4_sum[15:8];
        final_w4[15*8+:8] = new_l4_sum[7:0];
      end else begin
        final_w4[10*8+:8] = new_l4_sum[15:8];
        final_w4[11*8+:8] = new_l4_sum[7:0];
      end
    end
  end

  // Stage 6: edited windows
  reg s6_valid;
  reg [SIDE_W-1:0] s6_side;
  reg [KN_CELL_W-1:0] s6_cell;
  reg [2*MAC_W-1:0] s6_macs;
  reg [TCI_W-1:0] s6_tci;
  reg [40*8-1:0] s6_w3;
  reg [20*8-1:0] s6_l4_header;
  reg [7:0] s6_l3_offset;
  reg [7:0] s6_l4_offset;
  reg s6_ip;
  reg s6_l4;
  reg s6_push;
  reg s6_pop;
  reg [MACS_W-1:0] s6_mac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else if (advance) begin
      s6_valid <= s5_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s6_side <= s5_side;
      s6_cell <= s5_cell;
      s6_macs <= s5_late[LATE_DST_MAC_LSB+:2*MAC_W];
      s6_tci <= s5_late[LATE_TCI_LSB+:TCI_W];
      s6_w3 <= final_w3[0+:40*8];
      s6_l4_header <= final_w4[8*8+:20*8];
      s6_l3_offset <= s5_l3_offset;
      s6_l4_offset <= s5_l4_offset;
      s6_ip <= s5_flags[FLAG_IP];
      s6_l4 <= s5_flags[FLAG_L4];
      s6_push <= s5_flags[FLAG_PUSH];
      s6_pop <= s5_flags[FLAG_POP];
      s6_mac <= s5_mac;
    end
  end

  // Write the IP header back
  reg [KN_CELL_W-1:0] l3_merged;

  always @(*) begin
    l3_merged = s6_cell;
    if (s6_ip) begin
      case (s6_l3_offset)
        8'd14:   l3_merged[14*8+:40*8] = s6_w3;
        8'd18:   l3_merged[18*8+:40*8] = s6_w3;
        default: l3_merged[22*8+:40*8] = s6_w3;
      endcase
    end
  end

  // Write the L4 header back
  wire [KN_CELL_W-1:0] l4_mask = {{(KN_CELL_W - 160) {1'b0}}, {160{1'b1}}} << {s6_l4_offset, 3'b000};
  wire [KN_CELL_W-1:0] l4_bytes = {{(KN_CELL_W - 160) {1'b0}}, s6_l4_header} << {s6_l4_offset, 3'b000};
  wire [KN_CELL_W-1:0] l4_merged = s6_l4 ? (l3_merged & ~l4_mask) | l4_bytes : l3_merged;

  // Rewrite the MAC addresses
  reg [KN_CELL_W-1:0] edited;

  always @(*) begin
    edited = l4_merged;
    if (s6_mac[MAC_DST]) edited[0+:MAC_W] = s6_macs[LATE_DST_MAC_LSB+:MAC_W];
    if (s6_mac[MAC_SRC]) edited[MAC_W+:MAC_W] = s6_macs[LATE_SRC_MAC_LSB+:MAC_W];
  end

  // Place the VLAN change for the realigner
  // A push moves bytes 4 to 11 down and sends bytes 0 to 3 ahead as the residue. A pop moves
  // bytes 0 to 11 up over the tag, so dropping the first 4 bytes restores the frame.
  wire [31:0] tag = {s6_tci[7:0], s6_tci[15:8], 8'h00, 8'h81};
  reg [KN_CELL_W-1:0] placed;
  reg [SHIFT_W-1:0] shift;
  reg [RESIDUE_W-1:0] residue;

  always @(*) begin
    placed  = edited;
    shift   = KN_SHIFT_NONE;
    residue = 32'd0;
    if (s6_push && s6_pop) begin
      placed[12*8+:32] = tag;
    end else if (s6_push) begin
      placed[0+:64] = edited[4*8+:64];
      placed[8*8+:32] = tag;
      residue = edited[0+:32];
      shift = KN_SHIFT_INSERT;
    end else if (s6_pop) begin
      placed[0+:32] = 32'd0;
      placed[4*8+:96] = edited[0+:96];
      shift = KN_SHIFT_REMOVE;
    end
  end

  wire unused_ok = ^{
    s2_edit[511:432],
    s2_edit[383:368],
    s2_edit[319:304],
    s1_hdr_info[31:30],
    s1_hdr_info[27:24],
    l4_shifted[KN_CELL_W-1:W4_W],
    final_w4[0+:8*8],
    final_w3[40*8+:8*8]
  };

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= s6_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_side <= s6_side;
      out_shift <= shift;
      out_data <= placed;
      out_residue <= residue;
    end
  end

endmodule
