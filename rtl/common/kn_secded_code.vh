// Hsiao (72,64) check matrix

function integer bit_weight;
  input integer value;
  integer position;
  begin
    bit_weight = 0;
    for (position = 0; position < 8; position = position + 1) begin
      bit_weight = bit_weight + ((value >> position) & 1);
    end
  end
endfunction

// Data bits 0 to 55 take the weight-3 bytes in rising order, 56 to 63 take 8'h1f rotated left
function [7:0] secded_column;
  input integer index;
  integer value;
  integer found;
  begin
    secded_column = 8'h00;
    found = 0;
    if (index < 56) begin
      for (value = 0; value < 256; value = value + 1) begin
        if (bit_weight(value) == 3) begin
          if (found == index) begin
            secded_column = value[7:0];
          end
          found = found + 1;
        end
      end
    end else begin
      secded_column = (8'h1f << (index - 56)) | (8'h1f >> (64 - index));
    end
  end
endfunction

function [63:0] secded_row;
  input integer row;
  integer index;
  reg [7:0] column;
  begin
    secded_row = 64'd0;
    for (index = 0; index < 64; index = index + 1) begin
      column = secded_column(index);
      secded_row[index] = |(column & (8'h01 << row));
    end
  end
endfunction
