// Receive frame sum
module kn_rx_sum (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         beat_valid,
    input  wire         beat_source,
    input  wire         beat_first,
    input  wire         beat_last,
    input  wire [511:0] beat_data,
    input  wire         end_keep,
    output wire         sum_valid,
    output wire [ 15:0] sum_value
);

  localparam integer WORDS = 32;
  localparam integer BYTES = 64;
  localparam integer ACC_W = 30;
  localparam integer END_W = 17;
  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [15:0] TPID_STAG = 16'h88A8;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] ETYPE_IPV6 = 16'h86DD;

  reg                 limit_valid;
  reg                 limit_source;
  reg                 limit_first;
  reg                 limit_last;
  reg  [       511:0] limit_data;
  reg  [   END_W-1:0] limit_l3_end;
  reg  [ 2*END_W-1:0] left_ctx;

  reg                 masked_valid;
  reg                 masked_source;
  reg                 masked_first;
  reg                 masked_keep;
  reg  [       511:0] masked_data;

  reg                 part_valid;
  reg                 part_source;
  reg                 part_first;
  reg                 part_keep;
  reg  [    8*18-1:0] part_sum;

  reg                 half_valid;
  reg                 half_source;
  reg                 half_first;
  reg                 half_keep;
  reg  [    2*20-1:0] half_sum;

  reg                 beat_sum_valid;
  reg                 beat_sum_source;
  reg                 beat_sum_first;
  reg                 beat_sum_keep;
  reg  [        20:0] beat_sum;

  reg  [ 2*ACC_W-1:0] acc;
  reg                 total_valid;
  reg  [   ACC_W-1:0] total;

  wire [WORDS*16-1:0] words;
  wire [    8*18-1:0] part_next;
  wire [   ACC_W-1:0] acc_base;
  wire [   ACC_W-1:0] acc_next;
  wire [ BYTES*8-1:0] byte_mask;
  genvar word;
  genvar group;
  genvar position;

  // Read the L2 header of a first beat
  wire [15:0] type0 = {beat_data[12*8+:8], beat_data[13*8+:8]};
  wire [15:0] type1 = {beat_data[16*8+:8], beat_data[17*8+:8]};
  wire [15:0] type2 = {beat_data[20*8+:8], beat_data[21*8+:8]};
  wire tag0 = (type0 == TPID_CTAG) || (type0 == TPID_STAG);
  wire tag1 = tag0 && ((type1 == TPID_CTAG) || (type1 == TPID_STAG));
  wire [15:0] ether_type = tag1 ? type2 : (tag0 ? type1 : type0);
  wire [4:0] l3_off = tag1 ? 5'd22 : (tag0 ? 5'd18 : 5'd14);
  wire [15:0] v4_total = tag1 ? {beat_data[24*8+:8], beat_data[25*8+:8]} :
      (tag0 ? {beat_data[20*8+:8], beat_data[21*8+:8]} : {beat_data[16*8+:8], beat_data[17*8+:8]});
  wire [15:0] v6_payload = tag1 ? {beat_data[26*8+:8], beat_data[27*8+:8]} :
      (tag0 ? {beat_data[22*8+:8], beat_data[23*8+:8]} : {beat_data[18*8+:8], beat_data[19*8+:8]});
  wire is_ipv4 = ether_type == ETYPE_IPV4;
  wire is_ipv6 = ether_type == ETYPE_IPV6;

  // Find the L3 end. A frame that is not IP gets an end past any frame, so no byte is masked.
  wire [15:0] l3_length = is_ipv6 ? v6_payload : v4_total;
  wire [END_W-1:0] l3_end = (is_ipv4 | is_ipv6) ?
      ({1'b0, l3_length} + (is_ipv6 ? 17'd40 : 17'd0) + {12'd0, l3_off}) : {END_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid  <= 1'b0;
      limit_source <= 1'b0;
      limit_first  <= 1'b0;
      limit_last   <= 1'b0;
    end else begin
      limit_valid  <= beat_valid;
      limit_source <= beat_source;
      limit_first  <= beat_first;
      limit_last   <= beat_last;
    end
  end

  always @(posedge clk) begin
    limit_data   <= beat_data;
    limit_l3_end <= l3_end;
  end

  // Mask the bytes at and past the L3 end. Each source keeps the bytes left to its L3 end,
  // counted down by 64 at every beat and held at zero. The keep flag is sampled here because
  // the frame outcome is decided one cycle after its last beat.
  wire [END_W-1:0] left_now = limit_first ? limit_l3_end : left_ctx[limit_source*END_W+:END_W];
  wire left_beat = |left_now[END_W-1:6];
  wire left_far = |left_now[END_W-1:7];
  wire [END_W-1:0] left_after = left_beat ? left_now - {{(END_W - 7) {1'b0}}, 7'd64} :
      {END_W{1'b0}};

  generate
    for (position = 0; position < BYTES; position = position + 1) begin : g_mask
      localparam [6:0] INDEX = position;
      assign byte_mask[position*8+:8] = {8{left_far | (left_now[6:0] > INDEX)}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ctx <= {(2 * END_W) {1'b0}};
      masked_valid <= 1'b0;
      masked_source <= 1'b0;
      masked_first <= 1'b0;
      masked_keep <= 1'b0;
    end else begin
      if (limit_valid) begin
        left_ctx[limit_source*END_W+:END_W] <= left_after;
      end
      masked_valid  <= limit_valid;
      masked_source <= limit_source;
      masked_first  <= limit_first;
      masked_keep   <= limit_valid & limit_last & end_keep;
    end
  end

  always @(posedge clk) begin
    masked_data <= limit_data & byte_mask;
  end

  // Swap each byte pair into a big-endian word
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      assign words[word*16+:16] = {masked_data[word*16+:8], masked_data[word*16+8+:8]};
    end

    for (group = 0; group < 8; group = group + 1) begin : g_group
      wire [16:0] low_pair = words[group*64+:16] + words[group*64+16+:16];
      wire [16:0] high_pair = words[group*64+32+:16] + words[group*64+48+:16];
      assign part_next[group*18+:18] = low_pair + high_pair;
    end
  endgenerate

  // Add four words per group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid  <= 1'b0;
      part_source <= 1'b0;
      part_first  <= 1'b0;
      part_keep   <= 1'b0;
    end else begin
      part_valid  <= masked_valid;
      part_source <= masked_source;
      part_first  <= masked_first;
      part_keep   <= masked_keep;
    end
  end

  always @(posedge clk) begin
    part_sum <= part_next;
  end

  // Add four groups per half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid  <= 1'b0;
      half_source <= 1'b0;
      half_first  <= 1'b0;
      half_keep   <= 1'b0;
    end else begin
      half_valid  <= part_valid;
      half_source <= part_source;
      half_first  <= part_first;
      half_keep   <= part_keep;
    end
  end

  always @(posedge clk) begin
    half_sum[0+:20] <= ({2'b00, part_sum[0+:18]} + {2'b00, part_sum[18+:18]})
        + ({2'b00, part_sum[36+:18]} + {2'b00, part_sum[54+:18]});
    half_sum[20+:20] <= ({2'b00, part_sum[72+:18]} + {2'b00, part_sum[90+:18]})
        + ({2'b00, part_sum[108+:18]} + {2'b00, part_sum[126+:18]});
  end

  // Add the halves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum_valid  <= 1'b0;
      beat_sum_source <= 1'b0;
      beat_sum_first  <= 1'b0;
      beat_sum_keep   <= 1'b0;
    end else begin
      beat_sum_valid  <= half_valid;
      beat_sum_source <= half_source;
      beat_sum_first  <= half_first;
      beat_sum_keep   <= half_keep;
    end
  end

  always @(posedge clk) begin
    beat_sum <= {1'b0, half_sum[0+:20]} + {1'b0, half_sum[20+:20]};
  end

  // Accumulate per source
  assign acc_base = beat_sum_first ? {ACC_W{1'b0}} : acc[beat_sum_source*ACC_W+:ACC_W];
  assign acc_next = acc_base + {{(ACC_W - 21) {1'b0}}, beat_sum};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= {(2 * ACC_W) {1'b0}};
      total_valid <= 1'b0;
      total <= {ACC_W{1'b0}};
    end else begin
      if (beat_sum_valid) begin
        acc[beat_sum_source*ACC_W+:ACC_W] <= acc_next;
      end
      total_valid <= beat_sum_valid & beat_sum_keep;
      if (beat_sum_valid & beat_sum_keep) begin
        total <= acc_next;
      end
    end
  end

  // Fold the carries back in. Both carry cases are added side by side, so the fold fits
  // in the cycle that writes the sum queue.
  wire [16:0] fold_plain = {1'b0, total[15:0]} + {3'b000, total[ACC_W-1:16]};
  wire [15:0] fold_bumped = total[15:0] + {2'b00, total[ACC_W-1:16]} + 16'd1;

  assign sum_valid = total_valid;
  assign sum_value = fold_plain[16] ? fold_bumped : fold_plain[15:0];

endmodule
