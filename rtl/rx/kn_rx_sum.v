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
  localparam integer ACC_W = 30;

  reg                 part_valid;
  reg                 part_source;
  reg                 part_first;
  reg                 part_last;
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
  reg                 fold_valid;
  reg  [        16:0] fold;

  wire [WORDS*16-1:0] words;
  wire [    8*18-1:0] part_next;
  wire [   ACC_W-1:0] acc_base;
  wire [   ACC_W-1:0] acc_next;
  genvar word;
  genvar group;

  // Swap each byte pair into a big-endian word
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      assign words[word*16+:16] = {beat_data[word*16+:8], beat_data[word*16+8+:8]};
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
      part_last   <= 1'b0;
    end else begin
      part_valid  <= beat_valid;
      part_source <= beat_source;
      part_first  <= beat_first;
      part_last   <= beat_last;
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
      half_keep   <= part_valid & part_last & end_keep;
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

  // Fold the carries back in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
      fold <= 17'd0;
    end else begin
      fold_valid <= total_valid;
      if (total_valid) begin
        fold <= {1'b0, total[15:0]} + {3'b000, total[ACC_W-1:16]};
      end
    end
  end

  assign sum_valid = fold_valid;
  assign sum_value = fold[15:0] + {15'd0, fold[16]};

endmodule
