// Seeded CRC-64 flow hash
module kn_fex_hash (
    clk,
    key,
    seed,
    hash
);

  `include "kn_defs.vh"

  localparam [63:0] POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam integer KEY_BITS = KN_KEY_W;
  localparam integer IN_BITS = KEY_BITS + KN_HASH_W;
  localparam integer GROUPS = 4;
  localparam integer GROUP_BITS = IN_BITS / GROUPS;

  input wire clk;
  input wire [KN_KEY_W-1:0] key;
  input wire [KN_HASH_W-1:0] seed;
  output reg [KN_HASH_W-1:0] hash;

  // Put the key in CRC bit order, first bit (byte 0 bit 7) at index 0
  wire [IN_BITS-1:0] inputs;
  genvar bit_index;
  genvar out_index;
  genvar group_index;

  generate
    for (bit_index = 0; bit_index < KEY_BITS; bit_index = bit_index + 1) begin : g_stream
      assign inputs[bit_index] = key[(bit_index/8)*8+7-(bit_index%8)];
    end
  endgenerate

  assign inputs[IN_BITS-1:KEY_BITS] = seed;

  // Partial XOR trees, one register stage
  reg [KN_HASH_W-1:0] partial[0:GROUPS-1];

  generate
    for (out_index = 0; out_index < KN_HASH_W; out_index = out_index + 1) begin : g_out
      localparam [IN_BITS-1:0] ROW = crc_row(out_index);
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
        always @(posedge clk) begin
          partial[group_index][out_index] <=
              ^(inputs[group_index*GROUP_BITS+:GROUP_BITS] & ROW[group_index*GROUP_BITS+:GROUP_BITS]);
        end
      end
    end
  endgenerate

  // Combine the groups
  always @(posedge clk) begin
    hash <= partial[0] ^ partial[1] ^ partial[2] ^ partial[3];
  end

  // Row j marks the inputs that reach hash bit j. Key bit k enters as x^64 and is shifted through
  // the remaining key bits. Seed bit s ends as x^(s+320), which is also the column of key bit 63-s.
  function automatic [IN_BITS-1:0] crc_row;
    input [5:0] out_bit;
    reg [63:0] column;
    integer position;
    integer seed_bit;
    begin
      crc_row = 0;
      column  = POLY;
      for (position = KEY_BITS - 1; position >= 0; position = position - 1) begin
        crc_row[position] = column[out_bit];
        column = {column[62:0], 1'b0} ^ (column[63] ? POLY : 64'd0);
      end
      for (seed_bit = 0; seed_bit < KN_HASH_W; seed_bit = seed_bit + 1) begin
        crc_row[KEY_BITS+seed_bit] = crc_row[63-seed_bit];
      end
    end
  endfunction

endmodule
