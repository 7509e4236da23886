// Field vector, flow key and checksum pipeline
module kn_fex_post (
    clk,
    rst_n,
    cfg_seed,
    cfg_mal_action,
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
    done_l4_info,
    out_valid,
    out_entry,
    out_meta,
    out_fields,
    out_key,
    out_hash,
    out_malformed
);

  `include "kn_defs.vh"
  `include "kn_fex_ucode.vh"
  `include "kn_key_order.vh"

  localparam integer META_W = KN_FEX_META_W;
  localparam integer FIELDS_W = 16 * 32;
  localparam integer WORDS_W = 15 * 32;
  localparam integer CARRY_W = META_W + 20;

  input wire clk;
  input wire rst_n;
  input wire [KN_HASH_W-1:0] cfg_seed;
  input wire [2*KN_MAL_CODES-1:0] cfg_mal_action;
  input wire done_valid;
  input wire [META_W-1:0] done_meta;
  input wire [KN_HDR_W-1:0] done_hdr;
  input wire [KN_MAL_W-1:0] done_code;
  input wire [KN_CLASS_W-1:0] done_class;
  input wire done_l2_ok;
  input wire [KN_FEX_VLANS_W-1:0] done_vlans;
  input wire [KN_FEX_TCI_W-1:0] done_outer_tci;
  input wire [KN_FEX_TCI_W-1:0] done_inner_tci;
  input wire [KN_FEX_ETYPE_W-1:0] done_ethertype;
  input wire [KN_FEX_L3_TYPE_W-1:0] done_l3_type;
  input wire done_chain_ok;
  input wire done_v4_header;
  input wire [KN_FEX_IHL_W-1:0] done_ihl;
  input wire [KN_FEX_BYTE_W-1:0] done_tos;
  input wire [KN_FEX_BYTE_W-1:0] done_ttl;
  input wire [KN_FEX_BYTE_W-1:0] done_proto;
  input wire done_v4_fragment;
  input wire done_v6_fragment;
  input wire done_nonfirst;
  input wire [KN_FEX_END_W-1:0] done_l3_end;
  input wire [KN_FEX_OFFSET_W-1:0] done_l4_off;
  input wire done_l4_ok;
  input wire done_l4_csum;
  input wire done_key_ports;
  input wire done_echo_rule;
  input wire done_is_echo;
  input wire done_is_udp;
  input wire done_udp_zero;
  input wire [KN_FEX_PORT_W-1:0] done_src_port;
  input wire [KN_FEX_PORT_W-1:0] done_dst_port;
  input wire [KN_FEX_SEQ_W-1:0] done_tcp_seq;
  input wire [KN_FEX_BYTE_W-1:0] done_l4_info;
  output reg out_valid;
  output reg [KN_FEX_ENTRY_W-1:0] out_entry;
  output reg [META_W-1:0] out_meta;
  output reg [FIELDS_W-1:0] out_fields;
  output reg [KN_KEY_W-1:0] out_key;
  output reg [KN_HASH_W-1:0] out_hash;
  output reg out_malformed;

  integer pair_index;
  integer group_index;
  integer addr_index;
  integer half_index;
  genvar g;

  // Stage 1: L3 header bytes, bytes before L4 and word pairs
  wire [KN_LEN_W-1:0] e1_frame_len = done_meta[KN_FEX_META_DESC_LSB+KN_DESC_LEN_LSB+:KN_LEN_W];
  reg [479:0] e1_region;
  wire [KN_HDR_W-1:0] e1_excluded;
  wire [16:0] e1_pair_sum[0:31];

  always @* begin
    case (done_vlans)
      2'd0: e1_region = done_hdr[14*8+:480];
      2'd1: e1_region = done_hdr[18*8+:480];
      default: e1_region = done_hdr[22*8+:480];
    endcase
  end

  generate
    for (g = 0; g < KN_HDR_BYTES; g = g + 1) begin : g_excluded
      wire skip = g < done_l4_off;
      assign e1_excluded[g*8+:8] = skip ? done_hdr[g*8+:8] : 8'd0;
    end
    for (g = 0; g < 32; g = g + 1) begin : g_pairs
      assign e1_pair_sum[g] = {1'b0, be_word(
          e1_excluded, 4 * g
      )} + {1'b0, be_word(
          e1_excluded, 4 * g + 2
      )};
    end
  endgenerate

  // Addresses as big-endian numbers for the key, and in bank byte order for the fields
  wire [127:0] e1_src_addr = (done_l3_type == KN_KEY_IPV4) ? {96'd0, byte_swap4(
      e1_region[12*8+:32]
  )} : (done_l3_type == KN_KEY_IPV6) ? byte_swap16(
      e1_region[8*8+:128]
  ) : 128'd0;
  wire [127:0] e1_dst_addr = (done_l3_type == KN_KEY_IPV4) ? {96'd0, byte_swap4(
      e1_region[16*8+:32]
  )} : (done_l3_type == KN_KEY_IPV6) ? byte_swap16(
      e1_region[24*8+:128]
  ) : 128'd0;
  wire [127:0] e1_src_field = (done_l3_type == KN_KEY_IPV4) ? {96'd0, e1_region[12*8+:32]} :
      (done_l3_type == KN_KEY_IPV6) ? e1_region[8*8+:128] : 128'd0;
  wire [127:0] e1_dst_field = (done_l3_type == KN_KEY_IPV4) ? {96'd0, e1_region[16*8+:32]} :
      (done_l3_type == KN_KEY_IPV6) ? e1_region[24*8+:128] : 128'd0;
  wire e1_echo_key = done_l4_ok && done_echo_rule && done_is_echo;
  wire e1_port_key = done_l4_ok && done_key_ports;
  wire [15:0] e1_key_src_port = (e1_port_key || e1_echo_key) ? done_src_port : 16'd0;
  wire [15:0] e1_key_dst_port = e1_port_key ? done_dst_port : (e1_echo_key ? done_src_port : 16'd0);
  wire e1_ip = done_chain_ok;
  wire e1_l4_check = done_l4_ok && done_l4_csum && !done_v4_fragment && !done_v6_fragment &&
      !(done_is_udp && done_udp_zero);

  // Bank words 1 to 15
  wire [7:0] e1_l3_off = done_l2_ok ? 8'd14 + {4'd0, done_vlans, 2'b00} : 8'd0;
  wire [WORDS_W-1:0] e1_words;
  wire [KN_DESC_W-1:0] e1_desc = done_meta[KN_FEX_META_DESC_LSB+:KN_DESC_W];
  wire [KN_TS_W-1:0] e1_ts = e1_desc[KN_DESC_TS_LSB+:KN_TS_W];

  assign e1_words[0*32+:32] = {done_ethertype, 2'd0, e1_frame_len};
  assign e1_words[1*32+:32] = e1_ts[31:0];
  assign e1_words[2*32+:32] = {done_outer_tci, e1_ts[47:32]};
  assign e1_words[3*32+:32] = {done_tos, done_ttl, done_inner_tci};
  assign e1_words[4*32+:32] = {
    e1_ip ? done_l4_off : 8'd0,
    e1_l3_off,
    done_l4_ok ? done_l4_info : 8'd0,
    e1_ip ? done_proto : 8'd0
  };
  assign e1_words[5*32+:32] = done_l4_ok ? {done_dst_port, done_src_port} : 32'd0;
  assign e1_words[6*32+:32] = (done_l4_ok && (done_proto == KN_FEX_PROTO_TCP)) ? done_tcp_seq : 32'd0;
  assign e1_words[7*32+:128] = e1_src_field;
  assign e1_words[11*32+:128] = e1_dst_field;

  wire [CARRY_W-1:0] e1_carry = {
    done_meta,
    done_code,
    done_class,
    done_vlans,
    done_ihl > 4'd5,
    done_v4_fragment,
    done_l3_type,
    done_chain_ok,
    done_nonfirst,
    done_v4_header,
    done_l4_ok,
    e1_l4_check
  };

  reg e2_valid;
  reg [CARRY_W-1:0] e2_carry;
  reg [WORDS_W-1:0] e2_words;
  reg [479:0] e2_region;
  reg [3:0] e2_ihl;
  reg [16:0] e2_pair_sum[0:31];
  reg [127:0] e2_src_addr;
  reg [127:0] e2_dst_addr;
  reg [15:0] e2_src_port;
  reg [15:0] e2_dst_port;
  reg [7:0] e2_proto;
  reg [1:0] e2_l3_type;
  reg [15:0] e2_l4_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
    end else begin
      e2_valid <= done_valid;
    end
  end

  always @(posedge clk) begin
    e2_carry <= e1_carry;
    e2_words <= e1_words;
    e2_region <= e1_region;
    e2_ihl <= done_ihl;
    for (pair_index = 0; pair_index < 32; pair_index = pair_index + 1) begin
      e2_pair_sum[pair_index] <= e1_pair_sum[pair_index];
    end
    e2_src_addr <= e1_src_addr;
    e2_dst_addr <= e1_dst_addr;
    e2_src_port <= e1_key_src_port;
    e2_dst_port <= e1_key_dst_port;
    e2_proto <= e1_ip ? done_proto : 8'd0;
    e2_l3_type <= done_l3_type;
    e2_l4_len <= done_l3_end[15:0] - {8'd0, done_l4_off};
  end

  // Stage 2: first sums and the key order compare
  wire [17:0] e2_v4_group[0:7];
  wire [18:0] e2_excl_group[0:7];
  wire [17:0] e2_addr_group[0:3];
  wire [255:0] e2_addr_words = {e2_src_addr, e2_dst_addr};
  wire [143:0] e2_src_string = {e2_src_addr, e2_src_port};
  wire [143:0] e2_dst_string = {e2_dst_addr, e2_dst_port};
  wire [3:0] e2_greater = key_chunk_greater(e2_src_string, e2_dst_string);
  wire [3:0] e2_equal = key_chunk_equal(e2_src_string, e2_dst_string);

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_v4_group
      assign e2_v4_group[g] = {2'd0, v4_word(
          e2_region, e2_ihl, 4 * g
      )} + {2'd0, v4_word(
          e2_region, e2_ihl, 4 * g + 1
      )} + {2'd0, v4_word(
          e2_region, e2_ihl, 4 * g + 2
      )} + {2'd0, v4_word(
          e2_region, e2_ihl, 4 * g + 3
      )};
      assign e2_excl_group[g] = {2'd0, e2_pair_sum[4*g]} + {2'd0, e2_pair_sum[4*g+1]} +
          {2'd0, e2_pair_sum[4*g+2]} + {2'd0, e2_pair_sum[4*g+3]};
    end
    for (g = 0; g < 4; g = g + 1) begin : g_addr_group
      assign e2_addr_group[g] = {2'd0, e2_addr_words[g*64+48+:16]} +
          {2'd0, e2_addr_words[g*64+32+:16]} + {2'd0, e2_addr_words[g*64+16+:16]} +
          {2'd0, e2_addr_words[g*64+:16]};
    end
  endgenerate

  reg e3_valid;
  reg [CARRY_W-1:0] e3_carry;
  reg [WORDS_W-1:0] e3_words;
  reg [17:0] e3_v4_group[0:7];
  reg [18:0] e3_excl_group[0:7];
  reg [17:0] e3_addr_group[0:3];
  reg [127:0] e3_src_addr;
  reg [127:0] e3_dst_addr;
  reg [15:0] e3_src_port;
  reg [15:0] e3_dst_port;
  reg [7:0] e3_proto;
  reg [1:0] e3_l3_type;
  reg [15:0] e3_l4_len;
  reg [3:0] e3_greater;
  reg [3:0] e3_equal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid <= 1'b0;
    end else begin
      e3_valid <= e2_valid;
    end
  end

  always @(posedge clk) begin
    e3_carry <= e2_carry;
    e3_words <= e2_words;
    for (group_index = 0; group_index < 8; group_index = group_index + 1) begin
      e3_v4_group[group_index]   <= e2_v4_group[group_index];
      e3_excl_group[group_index] <= e2_excl_group[group_index];
    end
    for (addr_index = 0; addr_index < 4; addr_index = addr_index + 1) begin
      e3_addr_group[addr_index] <= e2_addr_group[addr_index];
    end
    e3_src_addr <= e2_src_addr;
    e3_dst_addr <= e2_dst_addr;
    e3_src_port <= e2_src_port;
    e3_dst_port <= e2_dst_port;
    e3_proto <= e2_proto;
    e3_l3_type <= e2_l3_type;
    e3_l4_len <= e2_l4_len;
    e3_greater <= e2_greater;
    e3_equal <= e2_equal;
  end

  // Stage 3: canonical key and second sums
  wire e3_swap = key_swap(e3_greater, e3_equal[3:1]);
  wire [127:0] e3_addr_a = e3_swap ? e3_dst_addr : e3_src_addr;
  wire [127:0] e3_addr_b = e3_swap ? e3_src_addr : e3_dst_addr;
  wire [15:0] e3_port_a = e3_swap ? e3_dst_port : e3_src_port;
  wire [15:0] e3_port_b = e3_swap ? e3_src_port : e3_dst_port;
  wire [KN_KEY_W-1:0] e3_key = {
    16'd0,
    6'd0,
    e3_l3_type,
    e3_proto,
    byte_swap2(e3_port_b),
    byte_swap2(e3_port_a),
    byte_swap16(e3_addr_b),
    byte_swap16(e3_addr_a)
  };

  reg e4_valid;
  reg [CARRY_W-1:0] e4_carry;
  reg [WORDS_W-1:0] e4_words;
  reg [KN_KEY_W-1:0] e4_key;
  reg e4_swap;
  reg [19:0] e4_v4_half[0:1];
  reg [20:0] e4_excl_half[0:1];
  reg [19:0] e4_pseudo_half[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4_valid <= 1'b0;
    end else begin
      e4_valid <= e3_valid;
    end
  end

  always @(posedge clk) begin
    e4_carry <= e3_carry;
    e4_words <= e3_words;
    e4_key   <= e3_key;
    e4_swap  <= e3_swap;
    for (half_index = 0; half_index < 2; half_index = half_index + 1) begin
      e4_v4_half[half_index] <= {2'd0, e3_v4_group[4*half_index]} + {2'd0, e3_v4_group[4*half_index+1]} +
          {2'd0, e3_v4_group[4*half_index+2]} + {2'd0, e3_v4_group[4*half_index+3]};
      e4_excl_half[half_index] <= {2'd0, e3_excl_group[4*half_index]} + {2'd0, e3_excl_group[4*half_index+1]} +
          {2'd0, e3_excl_group[4*half_index+2]} + {2'd0, e3_excl_group[4*half_index+3]};
    end
    e4_pseudo_half[0] <= {2'd0, e3_addr_group[0]} + {2'd0, e3_addr_group[1]} +
        {2'd0, e3_addr_group[2]};
    e4_pseudo_half[1] <= {2'd0, e3_addr_group[3]} + {12'd0, e3_proto} + {4'd0, e3_l4_len};
  end

  // Stage 4: whole sums, hash first half
  wire [KN_HASH_W-1:0] e6_hash;

  kn_fex_hash u_hash (
      .clk (clk),
      .key (e4_key),
      .seed(cfg_seed),
      .hash(e6_hash)
  );

  reg e5_valid;
  reg [CARRY_W-1:0] e5_carry;
  reg [WORDS_W-1:0] e5_words;
  reg [KN_KEY_W-1:0] e5_key;
  reg e5_swap;
  reg [20:0] e5_v4_sum;
  reg [21:0] e5_excl_sum;
  reg [20:0] e5_pseudo_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e5_valid <= 1'b0;
    end else begin
      e5_valid <= e4_valid;
    end
  end

  always @(posedge clk) begin
    e5_carry <= e4_carry;
    e5_words <= e4_words;
    e5_key <= e4_key;
    e5_swap <= e4_swap;
    e5_v4_sum <= {1'b0, e4_v4_half[0]} + {1'b0, e4_v4_half[1]};
    e5_excl_sum <= {1'b0, e4_excl_half[0]} + {1'b0, e4_excl_half[1]};
    e5_pseudo_sum <= {1'b0, e4_pseudo_half[0]} + {1'b0, e4_pseudo_half[1]};
  end

  // Stage 5: fold to 16 bits
  reg e6_valid;
  reg [CARRY_W-1:0] e6_carry;
  reg [WORDS_W-1:0] e6_words;
  reg [KN_KEY_W-1:0] e6_key;
  reg e6_swap;
  reg [15:0] e6_v4_sum;
  reg [15:0] e6_excl_sum;
  reg [15:0] e6_pseudo_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e6_valid <= 1'b0;
    end else begin
      e6_valid <= e5_valid;
    end
  end

  always @(posedge clk) begin
    e6_carry <= e5_carry;
    e6_words <= e5_words;
    e6_key <= e5_key;
    e6_swap <= e5_swap;
    e6_v4_sum <= fold16(e5_v4_sum[15:0], {1'b0, e5_v4_sum[20:16]});
    e6_excl_sum <= fold16(e5_excl_sum[15:0], e5_excl_sum[21:16]);
    e6_pseudo_sum <= fold16(e5_pseudo_sum[15:0], {1'b0, e5_pseudo_sum[20:16]});
  end

  // Stage 6: frame sum plus pseudo-header
  wire [META_W-1:0] e6_meta = e6_carry[CARRY_W-1-:META_W];
  wire [15:0] e6_frame_sum = e6_meta[KN_FEX_META_DESC_LSB+KN_DESC_SUM_LSB+:16];
  wire [16:0] e6_frame_pseudo = {1'b0, e6_frame_sum} + {1'b0, e6_pseudo_sum};

  reg e7_valid;
  reg [CARRY_W-1:0] e7_carry;
  reg [WORDS_W-1:0] e7_words;
  reg [KN_KEY_W-1:0] e7_key;
  reg [KN_HASH_W-1:0] e7_hash;
  reg e7_swap;
  reg e7_v4_bad;
  reg [15:0] e7_excl_sum;
  reg [15:0] e7_frame_pseudo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e7_valid <= 1'b0;
    end else begin
      e7_valid <= e6_valid;
    end
  end

  always @(posedge clk) begin
    e7_carry <= e6_carry;
    e7_words <= e6_words;
    e7_key <= e6_key;
    e7_hash <= e6_hash;
    e7_swap <= e6_swap;
    e7_v4_bad <= (e6_v4_sum != 16'hFFFF) && (e6_v4_sum != 16'h0000);
    e7_excl_sum <= e6_excl_sum;
    e7_frame_pseudo <= fold16(e6_frame_pseudo[15:0], {5'd0, e6_frame_pseudo[16]});
  end

  // Stage 7: less the excluded bytes, then verify
  wire [16:0] e7_l4_sum = {1'b0, e7_frame_pseudo} + {1'b0, ~e7_excl_sum};

  reg e8_valid;
  reg [CARRY_W-1:0] e8_carry;
  reg [WORDS_W-1:0] e8_words;
  reg [KN_KEY_W-1:0] e8_key;
  reg [KN_HASH_W-1:0] e8_hash;
  reg e8_swap;
  reg e8_v4_bad;
  reg [15:0] e8_l4_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e8_valid <= 1'b0;
    end else begin
      e8_valid <= e7_valid;
    end
  end

  always @(posedge clk) begin
    e8_carry <= e7_carry;
    e8_words <= e7_words;
    e8_key <= e7_key;
    e8_hash <= e7_hash;
    e8_swap <= e7_swap;
    e8_v4_bad <= e7_v4_bad;
    e8_l4_sum <= fold16(e7_l4_sum[15:0], {5'd0, e7_l4_sum[16]});
  end

  // Stage 8: malformed code, key gating and info word
  wire [META_W-1:0] e8_meta;
  wire [KN_MAL_W-1:0] e8_loop_code;
  wire [KN_CLASS_W-1:0] e8_loop_class;
  wire [1:0] e8_vlans;
  wire e8_options;
  wire e8_v4_fragment;
  wire [1:0] e8_l3_type;
  wire e8_chain_ok;
  wire e8_nonfirst;
  wire e8_v4_header;
  wire e8_l4_ok;
  wire e8_l4_check;

  assign {e8_meta, e8_loop_code, e8_loop_class, e8_vlans, e8_options, e8_v4_fragment, e8_l3_type,
          e8_chain_ok, e8_nonfirst, e8_v4_header, e8_l4_ok, e8_l4_check} = e8_carry;

  wire e8_l4_bad = e8_l4_check && (e8_l4_sum != 16'hFFFF) && (e8_l4_sum != 16'h0000);
  wire e8_early_code = (e8_loop_code != KN_MAL_NONE) && !e8_l4_ok;
  reg [KN_MAL_W-1:0] e8_code;

  // The IPv4 checksum ranks after the IHL check and ahead of every later check, so it can
  // replace a loop code from the length checks onward. A loop code raised after an L4 header
  // that passed ranks after that header's checksum.
  always @* begin
    if (e8_meta[KN_FEX_META_BUFERR]) begin
      e8_code = KN_MAL_BUFFER_ERROR;
    end else if (e8_early_code && (e8_loop_code < KN_MAL_IPV4_CSUM)) begin
      e8_code = e8_loop_code;
    end else if (e8_v4_header && e8_v4_bad) begin
      e8_code = KN_MAL_IPV4_CSUM;
    end else if (e8_early_code) begin
      e8_code = e8_loop_code;
    end else if (e8_l4_bad) begin
      e8_code = KN_MAL_L4_CSUM;
    end else if (e8_loop_code != KN_MAL_NONE) begin
      e8_code = e8_loop_code;
    end else begin
      e8_code = KN_MAL_NONE;
    end
  end

  wire [1:0] e8_action = cfg_mal_action[{e8_code, 1'b0}+:2];
  wire e8_has_key = e8_chain_ok && !e8_nonfirst &&
      (e8_code != KN_MAL_IPV4_CSUM) && ((e8_code == KN_MAL_NONE) || (e8_action == KN_MACT_FLOW));
  wire [KN_DESC_W-1:0] e8_desc = e8_meta[KN_FEX_META_DESC_LSB+:KN_DESC_W];
  wire [31:0] e8_info;
  wire unused_meta = ^{e1_desc, e6_meta, e8_desc, e3_equal[0], done_l3_end[16]};

  assign e8_info[KN_INFO_STATUS_LSB+:4] = 4'd0;
  assign e8_info[KN_INFO_CLASS_LSB+:4] = (e8_code != KN_MAL_NONE) ? KN_CLASS_MALFORMED :
      e8_loop_class;
  assign e8_info[KN_INFO_MAL_LSB+:8] = {3'd0, e8_code};
  assign e8_info[KN_INFO_PORT_LSB+:4] = e8_desc[KN_DESC_PORT_LSB+:KN_PORT_W];
  assign e8_info[KN_INFO_DIR] = e8_has_key && e8_swap;
  assign e8_info[KN_INFO_KEY_TYPE_LSB+:2] = e8_has_key ? e8_l3_type : KN_KEY_NONE;
  assign e8_info[23] = 1'b0;
  assign e8_info[KN_INFO_VLANS_LSB+:2] = e8_vlans;
  assign e8_info[KN_INFO_IPV4_OPTIONS] = (e8_l3_type == KN_KEY_IPV4) && e8_options;
  assign e8_info[KN_INFO_FRAGMENT] = (e8_l3_type == KN_KEY_IPV4) && e8_v4_fragment;
  assign e8_info[KN_INFO_REISSUED] = e8_meta[KN_FEX_META_REISSUE];
  assign e8_info[31:29] = 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_malformed <= 1'b0;
    end else begin
      out_valid <= e8_valid;
      out_malformed <= e8_valid && (e8_code != KN_MAL_NONE);
    end
  end

  always @(posedge clk) begin
    out_entry <= e8_meta[KN_FEX_META_ENTRY_LSB+:KN_FEX_ENTRY_W];
    out_meta <= e8_meta;
    out_fields <= {e8_words, e8_info};
    out_key <= e8_has_key ? e8_key : {KN_KEY_W{1'b0}};
    out_hash <= e8_has_key ? e8_hash : {KN_HASH_W{1'b0}};
  end

  // Big-endian 16-bit word at a byte offset
  function automatic [15:0] be_word;
    input [KN_HDR_W-1:0] bytes;
    input integer offset;
    begin
      be_word = {bytes[offset*8+:8], bytes[(offset+1)*8+:8]};
    end
  endfunction

  // IPv4 header word, zero past the IHL
  function automatic [15:0] v4_word;
    input [479:0] region;
    input [3:0] ihl;
    input integer index;
    begin
      if (index < 30 && index < {ihl, 1'b0}) begin
        v4_word = {region[(2*index)*8+:8], region[(2*index+1)*8+:8]};
      end else begin
        v4_word = 16'd0;
      end
    end
  endfunction

  // One's complement fold with a parallel end-around carry
  function automatic [15:0] fold16;
    input [15:0] low;
    input [5:0] high;
    reg [16:0] plain;
    reg [15:0] plus_one;
    begin
      plain = {1'b0, low} + {11'd0, high};
      plus_one = low + {10'd0, high} + 16'd1;
      fold16 = plain[16] ? plus_one[15:0] : plain[15:0];
    end
  endfunction

  function automatic [31:0] byte_swap4;
    input [31:0] value;
    begin
      byte_swap4 = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

endmodule
