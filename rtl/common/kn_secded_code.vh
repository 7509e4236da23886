// Hsiao (72,64) check matrix

// Data bits 0 to 55 take the weight-3 bytes in rising order, 56 to 63 take 8'h1f rotated left.
// The columns are listed rather than searched for, because a search loop here slows every
// elaboration of a SECDED instance.
function [7:0] secded_column;
  input integer index;
  begin
    case (index)
      0: secded_column = 8'h07;
      1: secded_column = 8'h0b;
      2: secded_column = 8'h0d;
      3: secded_column = 8'h0e;
      4: secded_column = 8'h13;
      5: secded_column = 8'h15;
      6: secded_column = 8'h16;
      7: secded_column = 8'h19;
      8: secded_column = 8'h1a;
      9: secded_column = 8'h1c;
      10: secded_column = 8'h23;
      11: secded_column = 8'h25;
      12: secded_column = 8'h26;
      13: secded_column = 8'h29;
      14: secded_column = 8'h2a;
      15: secded_column = 8'h2c;
      16: secded_column = 8'h31;
      17: secded_column = 8'h32;
      18: secded_column = 8'h34;
      19: secded_column = 8'h38;
      20: secded_column = 8'h43;
      21: secded_column = 8'h45;
      22: secded_column = 8'h46;
      23: secded_column = 8'h49;
      24: secded_column = 8'h4a;
      25: secded_column = 8'h4c;
      26: secded_column = 8'h51;
      27: secded_column = 8'h52;
      28: secded_column = 8'h54;
      29: secded_column = 8'h58;
      30: secded_column = 8'h61;
      31: secded_column = 8'h62;
      32: secded_column = 8'h64;
      33: secded_column = 8'h68;
      34: secded_column = 8'h70;
      35: secded_column = 8'h83;
      36: secded_column = 8'h85;
      37: secded_column = 8'h86;
      38: secded_column = 8'h89;
      39: secded_column = 8'h8a;
      40: secded_column = 8'h8c;
      41: secded_column = 8'h91;
      42: secded_column = 8'h92;
      43: secded_column = 8'h94;
      44: secded_column = 8'h98;
      45: secded_column = 8'ha1;
      46: secded_column = 8'ha2;
      47: secded_column = 8'ha4;
      48: secded_column = 8'ha8;
      49: secded_column = 8'hb0;
      50: secded_column = 8'hc1;
      51: secded_column = 8'hc2;
      52: secded_column = 8'hc4;
      53: secded_column = 8'hc8;
      54: secded_column = 8'hd0;
      55: secded_column = 8'he0;
      56: secded_column = 8'h1f;
      57: secded_column = 8'h3e;
      58: secded_column = 8'h7c;
      59: secded_column = 8'hf8;
      60: secded_column = 8'hf1;
      61: secded_column = 8'he3;
      62: secded_column = 8'hc7;
      63: secded_column = 8'h8f;
      default: secded_column = 8'h00;
    endcase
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
